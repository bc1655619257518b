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
