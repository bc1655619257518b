# Top-level tests with every unit's bound checkers, on the reduced build unless
# TOP_BUILD names a shipped one (LARGE or SMALL, with +PAGES in TOP_ARGS to keep
# init short). make test runs the CI set on the Small build. The Large
# build's set (test-top-large) stays outside it, because its build alone
# would take the CI run past its time on two cores.
UNIT_TESTS += test-top-small
LINT_TOPS += rga_top:rtl/top/top_lint.f
ELAB_TOPS += rga_top:rtl/top/top.f

TOP_BUILD_DIR ?= $(BUILD_DIR)/top
TOP_RTL_LIST ?= rtl/top/top_lint.f
TOP_SEED ?= 1
TOP_BUILD ?= REDUCED
TOP_ARGS ?=
TOP_JOBS ?= $(TEST_JOBS)
TOP_TIMEOUT ?= 1800
# Block-level steps and request issue are compiled once (see the step
# process in rga_top_tests.svh), which keeps the test sequence near 50,000
# lines of C++, so the testbench builds at -O1 and runs several times
# faster than at -O0.
TOP_VERILATOR_FLAGS ?= $(VERILATOR_SIM_FLAGS)

# The CI set needs only the LZ4 path, eviction under pressure and init
TOP_CI_TESTS := top_write_read top_partial_write top_read_after_partial_write \
  top_evict_pressure top_map_thrash top_reset_alone top_reset_mid_traffic \
  top_reset_first_cycle top_idle_latency top_backpressure top_axi_errors

# The shipped builds run the CI set at a configured capacity of +PAGES,
# which keeps init short
TOP_SHIPPED_ARGS ?= +PAGES=4096

# Flush, invalidate and the other commands
TOP_COMMAND_TESTS := top_flush_invalidate_idle top_flush_under_traffic top_flush_write_mid \
  top_flush_evict_fill top_zero_range_during_flush top_flush_slab_full top_reset_mid_command \
  top_command_first_cycle top_flush_poison

# Deflate pages and their bounds
TOP_DEFLATE_TESTS := top_deflate_single_symbol top_deflate_idle_latency top_deflate_loaded \
  top_deflate_traffic top_deflate_reset_mid_traffic

# The rest, some of which need flush, invalidate, zero-range, fault recovery,
# scrub or Deflate
TOP_OTHER_TESTS := top_same_line_order top_write_waits_frame top_evict_write_race \
  top_old_slab_read top_zero_range_during_evict top_crc_stripe_boundary top_capacity_exhausted \
  top_fill_starvation top_commands top_csr top_loaded_latency top_fault_device_sweep \
  top_fault_latency top_fault_misnamed_device top_fault_under_load top_two_device_fault \
  top_poisoned_page_write top_poison_raw_page top_map_stripe_fault top_scrub top_poison_race \
  top_held_read_other_pages top_fault_every_mode top_read_tag_reuse top_init_half_write \
  top_poison_during_flush $(TOP_COMMAND_TESTS) $(TOP_DEFLATE_TESTS)
TOP_FAULT_TESTS := top_fault_device_sweep top_fault_latency top_fault_misnamed_device \
  top_fault_under_load top_two_device_fault top_poisoned_page_write top_poison_raw_page \
  top_map_stripe_fault top_scrub top_poison_race top_fault_every_mode top_poison_during_flush

# Loaded reads over every stored mode, and single-device fault cases
TOP_OTHER_TESTS += top_loaded_mixed top_fault_deflate4k top_fault_log_device
TOP_FAULT_TESTS += top_fault_deflate4k top_fault_log_device

# Tests whose dump may hold poisoned pages
TOP_FAULTED_TESTS := $(TOP_FAULT_TESTS) top_flush_poison

# Zero-range against a pending eviction, raw-page poison conversion and
# free stripes against the slab area
TOP_PAGE_OP_TESTS := top_zero_range_evict_race top_poison_raw_convert top_free_stripes
TOP_OTHER_TESTS += $(TOP_PAGE_OP_TESTS)
TOP_FAULTED_TESTS += top_poison_raw_convert

# Loaded reads crowding one subchannel, 8 of 16 or drawn at random, and
# one device failed in every stripe of a large LZ4-4K or a Deflate-4K slab
TOP_OTHER_TESTS += top_loaded_crowded top_loaded_crowded_drawn top_fault_lz4k_tail \
  top_fault_deflate4k_slab

# Loaded reads on two large LZ4-4K pages stored while one subchannel alone
# had a slab area (+PAGES=256 on the shipped builds)
TOP_OTHER_TESTS += top_loaded_one_subchannel
TOP_FAULT_TESTS += top_fault_lz4k_tail top_fault_deflate4k_slab
TOP_FAULTED_TESTS += top_fault_lz4k_tail top_fault_deflate4k_slab

.PHONY: build-top top-set test-top test-top-small test-top-large test-top-all \
  top-report test-top-campaign top-campaign

build-top:
	@test -f $(TOP_RTL_LIST) || { echo "build-top: $(TOP_RTL_LIST) not found"; exit 1; }
	@mkdir -p $(TOP_BUILD_DIR)
	@$(VERILATOR) $(TOP_VERILATOR_FLAGS) +define+RGA_BUILD_$(TOP_BUILD) -Idv/top \
	  --top-module rga_top_tb -Mdir $(TOP_BUILD_DIR) -o rga_top_tb -f $(TOP_RTL_LIST) \
	  -f dv/top/top.f > $(TOP_BUILD_DIR)/build.log 2>&1 || \
	  { tail -40 $(TOP_BUILD_DIR)/build.log; exit 1; }

# One test, then the reference checker on its stripe dump. The log and a
# one-line result stay in the build folder.
top-run-%:
	@flags=--error-free; \
	case " $(TOP_FAULTED_TESTS) " in *" $* "*) flags=;; esac; \
	rm -f $(TOP_BUILD_DIR)/$*.dump $(TOP_BUILD_DIR)/$*.trace* $(TOP_BUILD_DIR)/$*.result; \
	start=$$(date +%s); \
	{ timeout $(TOP_TIMEOUT) $(TOP_BUILD_DIR)/rga_top_tb +TEST=$* +DUMP=$(TOP_BUILD_DIR)/$* \
	    +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $(TOP_ARGS) && \
	  $(PYTHON) dv/ref/rga_check.py --require-modes $$flags $(TOP_BUILD_DIR)/$*.dump \
	    $(TOP_BUILD_DIR)/$*.trace*; } > $(TOP_BUILD_DIR)/$*.log 2>&1; \
	status=$$?; \
	result=PASS; test $$status -eq 0 || result=FAIL; \
	echo "$* $$result $$(( $$(date +%s) - start )) s" > $(TOP_BUILD_DIR)/$*.result; \
	cat $(TOP_BUILD_DIR)/$*.log; echo "== $* $$result"

top-report:
	@status=0; for test in $(TOP_SELECTED); do \
	  if test -f $(TOP_BUILD_DIR)/$$test.result; then cat $(TOP_BUILD_DIR)/$$test.result; \
	  else echo "$$test FAIL (no result)"; status=1; fi; \
	  grep -q " PASS " $(TOP_BUILD_DIR)/$$test.result 2> /dev/null || status=1; \
	done; exit $$status

# Build, then run TOP_SET and report it
top-set: build-top
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(TOP_JOBS) $(addprefix top-run-,$(TOP_SET)); \
	echo "$(TOP_BUILD) set: $$(( $$(date +%s) - start )) s on $(TOP_JOBS) jobs"; \
	$(MAKE) --no-print-directory top-report TOP_SELECTED="$(TOP_SET)"

test-top:
	@$(MAKE) --no-print-directory top-set TOP_SET="$(TOP_CI_TESTS)"

test-top-small:
	@$(MAKE) --no-print-directory top-set TOP_BUILD=SMALL TOP_BUILD_DIR=$(BUILD_DIR)/top_small \
	  TOP_ARGS="$(TOP_SHIPPED_ARGS)" TOP_SET="$(TOP_CI_TESTS)"

test-top-large:
	@$(MAKE) --no-print-directory top-set TOP_BUILD=LARGE TOP_BUILD_DIR=$(BUILD_DIR)/top_large \
	  TOP_ARGS="$(TOP_SHIPPED_ARGS)" TOP_SET="$(TOP_CI_TESTS)"

test-top-all: build-top
	@$(MAKE) --no-print-directory -k -j $(TOP_JOBS) \
	  $(addprefix top-run-,$(TOP_CI_TESTS) $(TOP_OTHER_TESTS)); \
	$(MAKE) --no-print-directory top-report \
	  TOP_SELECTED="$(TOP_CI_TESTS) $(TOP_OTHER_TESTS)"

# Fault-injection campaign on a shipped build, outside make test. Each
# seed is one run within the watchdog, and the judge takes all their logs.
CAMPAIGN_BUILD ?= SMALL
CAMPAIGN_SEEDS ?= 1 2 3 4
CAMPAIGN_ARGS ?=

test-top-campaign:
	@build=$$(echo $(CAMPAIGN_BUILD) | tr A-Z a-z); \
	$(MAKE) --no-print-directory top-campaign TOP_BUILD=$(CAMPAIGN_BUILD) \
	  TOP_BUILD_DIR=$(BUILD_DIR)/top_$$build TOP_ARGS="$(TOP_SHIPPED_ARGS) $(CAMPAIGN_ARGS)"

top-campaign: build-top
	@status=0; rm -f $(TOP_BUILD_DIR)/campaign_*; \
	for seed in $(CAMPAIGN_SEEDS); do \
	  run=$(TOP_BUILD_DIR)/campaign_$$seed; start=$$(date +%s); \
	  { timeout $(TOP_TIMEOUT) $(TOP_BUILD_DIR)/rga_top_tb +TEST=top_fault_campaign +DUMP=$$run \
	      +verilator+rand+reset+2 +verilator+seed+$$seed $(TOP_ARGS) && \
	    $(PYTHON) dv/ref/rga_check.py $$run.dump $$run.trace*; } > $$run.log 2>&1 || status=1; \
	  echo "campaign seed $$seed: $$(grep -c '^T ' $$run.campaign 2> /dev/null) trials," \
	    "$$(( $$(date +%s) - start )) s, $$(grep -h 'top_fault_campaign: \|ref-check: [PF]A' $$run.log | tr '\n' ' ')"; \
	done; \
	$(PYTHON) dv/ref/rga_campaign.py $(addprefix $(TOP_BUILD_DIR)/campaign_,$(addsuffix .campaign,$(CAMPAIGN_SEEDS))) || status=1; \
	exit $$status
