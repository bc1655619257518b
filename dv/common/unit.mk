# Shared building blocks
LINT_TOPS += rga_fifo:rtl/common/common_lint.f
ELAB_TOPS += rga_fifo:rtl/common/common.f
UNIT_TESTS += test-common

COMMON_BUILD := $(BUILD_DIR)/common

.PHONY: build-common test-common
build-common:
	@mkdir -p $(COMMON_BUILD)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) -Mdir $(COMMON_BUILD) -o tb_rga_common \
	  -f rtl/common/common_lint.f dv/common/tb_rga_common.sv --top-module tb_rga_common \
	  > $(COMMON_BUILD)/build.log 2>&1 || { cat $(COMMON_BUILD)/build.log; exit 1; }

test-common: build-common
	@$(COMMON_BUILD)/tb_rga_common +verilator+rand+reset+2 +verilator+seed+7 | tee $(COMMON_BUILD)/run.log
	@grep -q "^PASS" $(COMMON_BUILD)/run.log
