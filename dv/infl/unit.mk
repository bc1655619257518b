# Deflate decoder
UNIT_TESTS += test-infl test-infl-small
LINT_TOPS += rga_infl:rtl/infl/infl_lint.f
ELAB_TOPS += rga_infl:rtl/infl/infl.f

INFL_BUILD_DIR := $(BUILD_DIR)/infl
INFL_SMALL_BUILD_DIR := $(BUILD_DIR)/infl_small

.PHONY: build-infl test-infl build-infl-small test-infl-small
build-infl:
	@mkdir -p $(INFL_BUILD_DIR)
	@$(PYTHON) dv/infl/gen_vectors.py --corpus dv/tests/cases/corpus/pages.bin --out $(INFL_BUILD_DIR)/vectors
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(LINT_WAIVERS) --top-module rga_infl_tb -Mdir $(INFL_BUILD_DIR)/obj \
	  -o rga_infl_tb -f rtl/infl/infl_lint.f dv/infl/rga_infl_tb.sv \
	  > $(INFL_BUILD_DIR)/build.log 2>&1 || { tail -40 $(INFL_BUILD_DIR)/build.log; exit 1; }

test-infl: build-infl
	@$(INFL_BUILD_DIR)/obj/rga_infl_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +vectors=$(INFL_BUILD_DIR)/vectors | tee $(INFL_BUILD_DIR)/run.log
	@grep -q "^infl: PASS" $(INFL_BUILD_DIR)/run.log

# The Small build, two lanes per decoder
build-infl-small:
	@mkdir -p $(INFL_SMALL_BUILD_DIR)
	@$(PYTHON) dv/infl/gen_vectors.py --corpus dv/tests/cases/corpus/pages.bin --out $(INFL_SMALL_BUILD_DIR)/vectors
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(LINT_WAIVERS) +define+RGA_BUILD_SMALL --top-module rga_infl_tb \
	  -Mdir $(INFL_SMALL_BUILD_DIR)/obj -o rga_infl_tb -f rtl/infl/infl_lint.f dv/infl/rga_infl_tb.sv \
	  > $(INFL_SMALL_BUILD_DIR)/build.log 2>&1 || { tail -40 $(INFL_SMALL_BUILD_DIR)/build.log; exit 1; }

test-infl-small: build-infl-small
	@$(INFL_SMALL_BUILD_DIR)/obj/rga_infl_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +vectors=$(INFL_SMALL_BUILD_DIR)/vectors | tee $(INFL_SMALL_BUILD_DIR)/run.log
	@grep -q "^infl: PASS" $(INFL_SMALL_BUILD_DIR)/run.log
