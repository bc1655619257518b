# Register block
UNIT_TESTS += test-csr
LINT_TOPS += rga_csr:rtl/csr/csr_lint.f
ELAB_TOPS += rga_csr:rtl/csr/csr.f

CSR_BUILD_DIR := $(BUILD_DIR)/csr
CSR_BUILDS := large small

.PHONY: build-csr test-csr
build-csr:
	@mkdir -p $(CSR_BUILD_DIR)
	@set -e; for build in $(CSR_BUILDS); do \
	  define=RGA_BUILD_$$(echo $$build | tr a-z A-Z); \
	  $(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) +define+$$define --top-module tb_csr \
	    -Mdir $(CSR_BUILD_DIR)/$$build -o tb_csr -f rtl/csr/csr_lint.f dv/csr/tb_csr.sv \
	    > $(CSR_BUILD_DIR)/build_$$build.log 2>&1 || { tail -40 $(CSR_BUILD_DIR)/build_$$build.log; exit 1; }; \
	done

test-csr: build-csr
	@set -e; for build in $(CSR_BUILDS); do \
	  $(CSR_BUILD_DIR)/$$build/tb_csr +verilator+rand+reset+2 +verilator+seed+11 \
	    | tee $(CSR_BUILD_DIR)/run_$$build.log; \
	  grep -q "^PASS: tb_csr" $(CSR_BUILD_DIR)/run_$$build.log; \
	done
