# Front-end cluster of rga_top
UNIT_TESTS += test-front
LINT_TOPS += rga_top_front:rtl/top/front_lint.f
ELAB_TOPS += rga_top_front:rtl/top/front.f

FRONT_BUILD_DIR := $(BUILD_DIR)/front

.PHONY: build-front test-front
build-front:
	@mkdir -p $(FRONT_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --unroll-count 4 $(LINT_WAIVERS) --top-module tb_front \
	  -Mdir $(FRONT_BUILD_DIR)/obj -o tb_front -f rtl/top/front_lint.f -f rtl/integ/rsdec.f \
	  dv/front/tb_front.sv \
	  > $(FRONT_BUILD_DIR)/build.log 2>&1 || { tail -40 $(FRONT_BUILD_DIR)/build.log; exit 1; }

# The second and third runs stop the eviction stream in random bursts
test-front: build-front
	@$(FRONT_BUILD_DIR)/obj/tb_front +verilator+rand+reset+2 +verilator+seed+7 \
	  | tee $(FRONT_BUILD_DIR)/run.log
	@grep -q "^PASS: tb_front" $(FRONT_BUILD_DIR)/run.log
	@for seed in 7 11; do \
	  $(FRONT_BUILD_DIR)/obj/tb_front +verilator+rand+reset+2 +verilator+seed+$$seed +stream_stalls \
	    | tee $(FRONT_BUILD_DIR)/run_stalls_$$seed.log; \
	  grep -q "^PASS: tb_front" $(FRONT_BUILD_DIR)/run_stalls_$$seed.log || exit 1; \
	done
