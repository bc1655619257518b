# Compression cluster: rga_lzc, rga_enc and write-side rga_integ per compressor
UNIT_TESTS += test-compress
LINT_TOPS += rga_top_compress:rtl/top/compress_lint.f
ELAB_TOPS += rga_top_compress:rtl/top/compress.f

COMPRESS_BUILD := $(BUILD_DIR)/compress

.PHONY: build-compress test-compress
build-compress:
	@mkdir -p $(COMPRESS_BUILD)/run
	@$(PYTHON) dv/compress/compress_cases.py --corpus dv/tests/cases/corpus/pages.bin \
	  --out $(COMPRESS_BUILD)/run
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) -Mdir $(COMPRESS_BUILD)/obj --top-module tb_compress \
	  +incdir+$(COMPRESS_BUILD)/run -f rtl/top/compress_lint.f dv/compress/tb_compress.sv \
	  -o tb_compress > $(COMPRESS_BUILD)/build.log 2>&1 || { tail -40 $(COMPRESS_BUILD)/build.log; exit 1; }

test-compress: build-compress
	@$(COMPRESS_BUILD)/obj/tb_compress +verilator+rand+reset+2 +verilator+seed+7 \
	  +dir=$(COMPRESS_BUILD)/run | tee $(COMPRESS_BUILD)/sim.log
	@grep -q "simulation finished" $(COMPRESS_BUILD)/sim.log
	@cd dv/compress && $(PYTHON) check_compress.py --corpus ../tests/cases/corpus/pages.bin \
	  --log $(abspath $(COMPRESS_BUILD))/run/events.log | tee $(abspath $(COMPRESS_BUILD))/check.log
