# Integrity unit: CRC-32C, RS(80,64) encoder, write side, read side
INTEG_BUILD := $(BUILD_DIR)/integ
INTEG_TESTS ?= blocks wr rd rsdec fix fixrate share

UNIT_TESTS += test-integ
LINT_TOPS += rga_integ_wr:rtl/integ/integ_lint.f rga_integ_rd:rtl/integ/integ_lint.f \
  rga_integ_rsdec:rtl/integ/integ_lint.f rga_integ_rsdec_share:rtl/integ/integ_lint.f \
  rga_integ_fix:rtl/integ/integ_lint.f
ELAB_TOPS += rga_integ_wr:rtl/integ/integ.f rga_integ_rd:rtl/integ/integ.f \
  rga_integ_rsdec:rtl/integ/integ.f rga_integ_rsdec_share:rtl/integ/integ.f \
  rga_integ_fix:rtl/integ/integ.f

.PHONY: build-integ test-integ
build-integ:
	@mkdir -p $(INTEG_BUILD)
	@$(PYTHON) dv/integ/integ_cases.py gen $(INTEG_BUILD)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) -Mdir $(INTEG_BUILD)/obj --top-module tb_integ \
	  -f rtl/integ/integ_lint.f dv/integ/tb_integ.sv -o tb_integ > $(INTEG_BUILD)/build.log 2>&1 || \
	  { tail -40 $(INTEG_BUILD)/build.log; exit 1; }

test-integ: build-integ
	@set -e; for test in $(INTEG_TESTS); do \
	  $(INTEG_BUILD)/obj/tb_integ +verilator+rand+reset+2 +verilator+seed+7 +dir=$(INTEG_BUILD) \
	    +test=$$test | tail -3; \
	done
	$(PYTHON) dv/integ/integ_cases.py check $(INTEG_BUILD) $(INTEG_TESTS)
