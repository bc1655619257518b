# LZ4 decoder
UNIT_TESTS += test-lzd
LINT_TOPS += rga_lzd:rtl/lzd/lzd_lint.f
ELAB_TOPS += rga_lzd:rtl/lzd/lzd.f

LZD_BUILD_DIR := $(BUILD_DIR)/lzd

.PHONY: build-lzd test-lzd
build-lzd:
	@mkdir -p $(LZD_BUILD_DIR)
	@$(PYTHON) dv/lzd/gen_vectors.py --corpus dv/tests/cases/corpus/pages.bin --out $(LZD_BUILD_DIR)/vectors
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(LINT_WAIVERS) --top-module rga_lzd_tb -Mdir $(LZD_BUILD_DIR)/obj \
	  -o rga_lzd_tb -f rtl/lzd/lzd_lint.f dv/lzd/rga_lzd_parse_stop_checker.sv \
	  dv/lzd/rga_lzd_parse_stop_bind.sv dv/lzd/rga_lzd_mark_walk_checker.sv \
	  dv/lzd/rga_lzd_mark_walk_bind.sv dv/lzd/rga_lzd_tb.sv \
	  > $(LZD_BUILD_DIR)/build.log 2>&1 || { tail -40 $(LZD_BUILD_DIR)/build.log; exit 1; }

test-lzd: build-lzd
	@$(LZD_BUILD_DIR)/obj/rga_lzd_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +vectors=$(LZD_BUILD_DIR)/vectors | tee $(LZD_BUILD_DIR)/run.log
	@grep -q "^lzd: PASS" $(LZD_BUILD_DIR)/run.log
