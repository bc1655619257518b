# Hazard table of rga_host
UNIT_TESTS += test-hazard
LINT_TOPS += rga_host_hazard:rtl/host/hazard_lint.f
ELAB_TOPS += rga_host_hazard:rtl/host/hazard.f

HAZARD_BUILD_DIR := $(BUILD_DIR)/hazard

.PHONY: build-hazard test-hazard
build-hazard:
	@mkdir -p $(HAZARD_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) --top-module tb_hazard \
	  -Mdir $(HAZARD_BUILD_DIR) -o tb_hazard -f rtl/host/hazard_lint.f dv/hazard/tb_hazard.sv \
	  > $(HAZARD_BUILD_DIR)/build.log 2>&1 || { tail -40 $(HAZARD_BUILD_DIR)/build.log; exit 1; }

test-hazard: build-hazard
	@$(HAZARD_BUILD_DIR)/tb_hazard +verilator+rand+reset+2 +verilator+seed+3 +seed=11 \
	  | tee $(HAZARD_BUILD_DIR)/run.log
	@grep -q "^PASS: tb_hazard" $(HAZARD_BUILD_DIR)/run.log
