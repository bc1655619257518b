# Encoder: token buffers, LZ4 serializer and mode selection
UNIT_TESTS += test-enc
LINT_TOPS += rga_enc:rtl/enc/enc_lint.f
ELAB_TOPS += rga_enc:rtl/enc/enc.f

ENC_BUILD := $(BUILD_DIR)/enc

.PHONY: build-enc test-enc
build-enc:
	@mkdir -p $(ENC_BUILD)/run
	@cd dv/enc && $(PYTHON) enc_cases.py --cases ../tests/cases/enc/enc_cases.txt \
	  --corpus ../tests/cases/corpus/pages.bin --out $(abspath $(ENC_BUILD))/run
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(ENC_BUILD)/obj -Wno-fatal \
	  +incdir+$(ENC_BUILD)/run -f rtl/enc/enc_lint.f dv/enc/tb_enc.sv --top-module tb_enc \
	  -o tb_enc > $(ENC_BUILD)/build.log 2>&1 || { tail -40 $(ENC_BUILD)/build.log; exit 1; }

test-enc: build-enc
	@cd $(ENC_BUILD)/run && ../obj/tb_enc +verilator+rand+reset+2 +verilator+seed+7 | tee ../sim.log
	@grep -q "simulation finished" $(ENC_BUILD)/sim.log
	@$(PYTHON) dv/enc/enc_check.py --expect $(ENC_BUILD)/run/expect.json --log $(ENC_BUILD)/run/out.log

# Deflate code construction on its own
UNIT_TESTS += test-enc-code
LINT_TOPS += rga_enc_code:rtl/enc/enc_lint.f
ELAB_TOPS += rga_enc_code:rtl/enc/enc.f

.PHONY: build-enc-code test-enc-code
build-enc-code:
	@mkdir -p $(ENC_BUILD)/code
	@cd dv/enc && $(PYTHON) code_cases.py --corpus ../tests/cases/corpus/pages.bin \
	  --out $(abspath $(ENC_BUILD))/code
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(ENC_BUILD)/code_obj -f rtl/enc/enc_lint.f \
	  dv/enc/tb_enc_code.sv --top-module tb_enc_code -o tb_enc_code > $(ENC_BUILD)/code_build.log \
	  2>&1 || { tail -40 $(ENC_BUILD)/code_build.log; exit 1; }

test-enc-code: build-enc-code
	@$(ENC_BUILD)/code_obj/tb_enc_code +verilator+rand+reset+2 +verilator+seed+7 \
	  +dir=$(ENC_BUILD)/code | tee $(ENC_BUILD)/code_sim.log
	@grep -q "simulation finished" $(ENC_BUILD)/code_sim.log
	@cd dv/enc && $(PYTHON) code_check.py --sets $(abspath $(ENC_BUILD))/code/code_sets.json \
	  --log $(abspath $(ENC_BUILD))/code/code_out.log | tee $(abspath $(ENC_BUILD))/code_check.log
