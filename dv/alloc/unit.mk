# Slab allocator
UNIT_TESTS += test-alloc
LINT_TOPS += rga_alloc:rtl/alloc/alloc_lint.f
ELAB_TOPS += rga_alloc:rtl/alloc/alloc.f

ALLOC_BUILD_DIR := $(BUILD_DIR)/alloc

.PHONY: build-alloc test-alloc
build-alloc:
	@mkdir -p $(ALLOC_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) +define+RGA_BUILD_REDUCED \
	  --top-module rga_alloc_tb -Mdir $(ALLOC_BUILD_DIR) -o rga_alloc_tb \
	  -f rtl/alloc/alloc_lint.f -f rtl/integ/rsdec.f \
	  dv/integ/tb_rsdec_rival.sv dv/alloc/rga_alloc_tb.sv \
	  > $(ALLOC_BUILD_DIR)/build.log 2>&1 || { tail -40 $(ALLOC_BUILD_DIR)/build.log; exit 1; }

test-alloc: build-alloc
	@$(ALLOC_BUILD_DIR)/rga_alloc_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +writes=$(ALLOC_BUILD_DIR)/writes.txt | tee $(ALLOC_BUILD_DIR)/run.log
	@grep -q "^PASS rga_alloc_tb" $(ALLOC_BUILD_DIR)/run.log
	@$(PYTHON) dv/alloc/node_stripes.py $(ALLOC_BUILD_DIR)/writes.txt
