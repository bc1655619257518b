# rga_lzc unit test, lint and elaboration entries
UNIT_TESTS += test-lzc test-lzc-ratio
LINT_TOPS += rga_lzc:rtl/lzc/lzc_lint.f
ELAB_TOPS += rga_lzc:rtl/lzc/lzc.f

LZC_BUILD := $(BUILD_DIR)/lzc

.PHONY: build-lzc test-lzc test-lzc-ratio
build-lzc:
	@mkdir -p $(LZC_BUILD)
	@$(PYTHON) dv/tests/cases/lzc/gen_pages.py --out $(LZC_BUILD) > $(LZC_BUILD)/page_count
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(LZC_BUILD)/obj --top-module tb_lzc \
	  -f rtl/lzc/lzc_lint.f dv/lzc/tb_lzc.sv -o tb_lzc > $(LZC_BUILD)/build.log 2>&1 \
	  || { tail -40 $(LZC_BUILD)/build.log; exit 1; }

test-lzc: build-lzc
	@$(LZC_BUILD)/obj/tb_lzc +verilator+rand+reset+2 +verilator+seed+7 \
	  +pages=$(LZC_BUILD)/pages.hex +count=$$(cat $(LZC_BUILD)/page_count) \
	  +backpressure_pages=16 +dump=$(LZC_BUILD)/dump.txt | tee $(LZC_BUILD)/sim.log
	@grep -q "^tb_lzc: phase backpressure" $(LZC_BUILD)/sim.log
	@$(PYTHON) dv/lzc/check_lzc.py --pages $(LZC_BUILD)/pages.bin --labels $(LZC_BUILD)/pages.txt \
	  --dump $(LZC_BUILD)/dump.txt | tee $(LZC_BUILD)/check.log

# The corpus ratio target, read from the last test-lzc run
test-lzc-ratio:
	@test -f $(LZC_BUILD)/check.log || $(MAKE) --no-print-directory test-lzc
	@grep "ratio" $(LZC_BUILD)/check.log | head -n 1
	@! grep -q "^MISS" $(LZC_BUILD)/check.log
