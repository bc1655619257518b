# DDR5 stripe-port model and its self-test
UNIT_TESTS += test-ddr5

DDR5_BUILD_DIR := $(BUILD_DIR)/ddr5
DDR5_TB_SOURCES := rtl/common/rga_pkg.sv $(shell cat dv/ddr5/ddr5.f) dv/ddr5/rga_ddr5_tb.sv

.PHONY: build-ddr5 test-ddr5
build-ddr5:
	@mkdir -p $(DDR5_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) --top-module rga_ddr5_tb -Mdir $(DDR5_BUILD_DIR) \
	  -o rga_ddr5_tb $(DDR5_TB_SOURCES) > $(DDR5_BUILD_DIR)/build.log 2>&1 || \
	  { tail -40 $(DDR5_BUILD_DIR)/build.log; exit 1; }

test-ddr5: build-ddr5
	@$(DDR5_BUILD_DIR)/rga_ddr5_tb +verilator+rand+reset+2 +verilator+seed+11 \
	  +DUMP=$(DDR5_BUILD_DIR)/ddr5.dump
	@$(PYTHON) -c "import sys; sys.path.insert(0, 'dv/ref'); import rga_dump; \
	  dump = rga_dump.read(['$(DDR5_BUILD_DIR)/ddr5.dump']); \
	  assert dump.stripes[(0, 0x700)] == bytes(range(80)), 'dump byte order'; \
	  print('test-ddr5: dump of %d stripes read back by the reference checker' % len(dump.stripes))"
