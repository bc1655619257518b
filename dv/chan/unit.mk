# Subchannel scheduler
UNIT_TESTS += test-chan
LINT_TOPS += rga_chan:rtl/chan/chan_lint.f
ELAB_TOPS += rga_chan:rtl/chan/chan.f

CHAN_BUILD_DIR := $(BUILD_DIR)/chan

.PHONY: build-chan test-chan
build-chan:
	@mkdir -p $(CHAN_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) --top-module rga_chan_tb -Mdir $(CHAN_BUILD_DIR) \
	  -o rga_chan_tb -f rtl/chan/chan_lint.f -f dv/ddr5/ddr5.f dv/chan/rga_chan_tb.sv \
	  > $(CHAN_BUILD_DIR)/build.log 2>&1 || { tail -40 $(CHAN_BUILD_DIR)/build.log; exit 1; }

test-chan: build-chan
	@$(CHAN_BUILD_DIR)/rga_chan_tb +verilator+rand+reset+2 +verilator+seed+3 | tee $(CHAN_BUILD_DIR)/run.log
	@grep -q "^PASS rga_chan_tb" $(CHAN_BUILD_DIR)/run.log

# Shared job dispatcher
UNIT_TESTS += test-dispatch
LINT_TOPS += rga_chan_dispatch:rtl/chan/dispatch_lint.f
ELAB_TOPS += rga_chan_dispatch:rtl/chan/dispatch.f

DISPATCH_BUILD_DIR := $(BUILD_DIR)/chan/dispatch

.PHONY: build-dispatch test-dispatch
build-dispatch:
	@mkdir -p $(DISPATCH_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) --top-module rga_chan_dispatch_tb \
	  -Mdir $(DISPATCH_BUILD_DIR) -o rga_chan_dispatch_tb -f rtl/chan/dispatch_lint.f \
	  dv/chan/rga_chan_dispatch_tb.sv > $(DISPATCH_BUILD_DIR)/build.log 2>&1 || \
	  { tail -40 $(DISPATCH_BUILD_DIR)/build.log; exit 1; }

test-dispatch: build-dispatch
	@$(DISPATCH_BUILD_DIR)/rga_chan_dispatch_tb +verilator+rand+reset+2 +verilator+seed+7 \
	  | tee $(DISPATCH_BUILD_DIR)/run.log
	@grep -q "^PASS rga_chan_dispatch_tb" $(DISPATCH_BUILD_DIR)/run.log
