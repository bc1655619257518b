# Host front end
UNIT_TESTS += test-host
LINT_TOPS += rga_host_axi:rtl/host/host_lint.f
ELAB_TOPS += rga_host_axi:rtl/host/host.f

HOST_BUILD_DIR := $(BUILD_DIR)/host

.PHONY: build-host test-host
build-host:
	@mkdir -p $(HOST_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) --top-module tb_host -Mdir $(HOST_BUILD_DIR) \
	  -o tb_host -f rtl/host/host_lint.f dv/host/tb_host.sv \
	  > $(HOST_BUILD_DIR)/build.log 2>&1 || { tail -40 $(HOST_BUILD_DIR)/build.log; exit 1; }

test-host: build-host
	@$(HOST_BUILD_DIR)/tb_host +verilator+rand+reset+2 +verilator+seed+5 | tee $(HOST_BUILD_DIR)/run.log
	@grep -q "^PASS: tb_host" $(HOST_BUILD_DIR)/run.log
