# Map cache
UNIT_TESTS += test-map
LINT_TOPS += rga_map:rtl/map/map_lint.f
ELAB_TOPS += rga_map:rtl/map/map.f

MAP_BUILD_DIR := $(BUILD_DIR)/map

.PHONY: build-map test-map
build-map:
	@mkdir -p $(MAP_BUILD_DIR)
	@$(PYTHON) dv/map/map_stripes.py gen $(MAP_BUILD_DIR)/table.hex --seed 11
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) --top-module rga_map_tb -Mdir $(MAP_BUILD_DIR)/obj \
	  -o rga_map_tb -f rtl/map/map_lint.f -f rtl/integ/rsdec.f \
	  dv/integ/tb_rsdec_rival.sv dv/map/rga_map_tb.sv \
	  > $(MAP_BUILD_DIR)/build.log 2>&1 || { tail -40 $(MAP_BUILD_DIR)/build.log; exit 1; }

test-map: build-map
	@$(MAP_BUILD_DIR)/obj/rga_map_tb +verilator+rand+reset+2 +verilator+seed+9 \
	  +table=$(MAP_BUILD_DIR)/table.hex +writes=$(MAP_BUILD_DIR)/writes.txt | tee $(MAP_BUILD_DIR)/run.log
	@grep -q "^PASS rga_map_tb" $(MAP_BUILD_DIR)/run.log
	@$(PYTHON) dv/map/map_stripes.py check $(MAP_BUILD_DIR)/writes.txt
