# Top-level tests. They join UNIT_TESTS once rga_top and its file list exist.
TOP_BUILD_DIR := $(BUILD_DIR)/top
TOP_RTL_LIST ?= rtl/top/top.f
TOP_SEED ?= 1
TOP_TESTS := top_write_read top_partial_write top_read_after_partial_write \
  top_same_line_order top_write_waits_frame top_evict_write_race top_old_slab_read \
  top_zero_range_during_evict top_map_thrash top_crc_stripe_boundary top_capacity_exhausted \
  top_fill_starvation top_commands top_csr top_axi_errors top_backpressure top_idle_latency \
  top_loaded_latency top_fault_device_sweep top_fault_latency top_fault_misnamed_device \
  top_fault_under_load top_two_device_fault top_poisoned_page_write top_poison_raw_page \
  top_map_stripe_fault top_scrub top_deflate_single_symbol top_reset_alone \
  top_reset_mid_traffic top_reset_first_cycle
TOP_FAULT_TESTS := top_fault_device_sweep top_fault_latency top_fault_misnamed_device \
  top_fault_under_load top_two_device_fault top_poisoned_page_write top_poison_raw_page \
  top_map_stripe_fault top_scrub

.PHONY: test-top build-top

build-top:
	@test -f $(TOP_RTL_LIST) || { echo "test-top: $(TOP_RTL_LIST) not found"; exit 1; }
	@mkdir -p $(TOP_BUILD_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Idv/top --top-module rga_top_tb -Mdir $(TOP_BUILD_DIR) \
	  -o rga_top_tb -f $(TOP_RTL_LIST) -f dv/top/top.f > $(TOP_BUILD_DIR)/build.log 2>&1 || \
	  { tail -40 $(TOP_BUILD_DIR)/build.log; exit 1; }

# Each test runs alone, then the reference checker decodes its stripe dump
test-top: build-top
	@status=0; for test in $(TOP_TESTS); do \
	  echo "== $$test"; \
	  $(TOP_BUILD_DIR)/rga_top_tb +TEST=$$test +DUMP=$(TOP_BUILD_DIR)/$$test \
	    +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) || { status=1; continue; }; \
	  flags=--error-free; \
	  case " $(TOP_FAULT_TESTS) " in *" $$test "*) flags=;; esac; \
	  $(PYTHON) dv/ref/rga_check.py $$flags $(TOP_BUILD_DIR)/$$test.dump \
	    $(TOP_BUILD_DIR)/$$test.trace* || status=1; \
	done; exit $$status
