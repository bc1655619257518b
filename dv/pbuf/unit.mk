# Page buffer (loop unrolling is capped to keep the testbench build short)
UNIT_TESTS += test-pbuf
LINT_TOPS += rga_pbuf:rtl/pbuf/pbuf_lint.f
ELAB_TOPS += rga_pbuf:rtl/pbuf/pbuf.f

PBUF_BUILD_DIR := $(BUILD_DIR)/pbuf

.PHONY: build-pbuf test-pbuf
build-pbuf:
	@mkdir -p $(PBUF_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --unroll-count 4 $(LINT_WAIVERS) --top-module tb_pbuf -Mdir $(PBUF_BUILD_DIR) \
	  -o tb_pbuf -f rtl/pbuf/pbuf_lint.f dv/pbuf/tb_pbuf.sv \
	  > $(PBUF_BUILD_DIR)/build.log 2>&1 || { tail -40 $(PBUF_BUILD_DIR)/build.log; exit 1; }

test-pbuf: build-pbuf
	@$(PBUF_BUILD_DIR)/tb_pbuf +verilator+rand+reset+2 +verilator+seed+11 | tee $(PBUF_BUILD_DIR)/run.log
	@grep -q "^PASS: tb_pbuf" $(PBUF_BUILD_DIR)/run.log
