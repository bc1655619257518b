# Memory-side cluster: allocator, dispatcher, subchannels, read-side integrity, LZ4 decoders
UNIT_TESTS += test-memory
LINT_TOPS += rga_top_memory:rtl/top/memory_lint.f
ELAB_TOPS += rga_top_memory:rtl/top/memory.f

MEMORY_BUILD_DIR := $(BUILD_DIR)/memory

.PHONY: build-memory test-memory test-memory-fault-latency test-memory-crowded
build-memory:
	@mkdir -p $(MEMORY_BUILD_DIR)
	@$(PYTHON) dv/memory/memory_cases.py $(MEMORY_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) +define+RGA_BUILD_REDUCED \
	  --top-module rga_top_memory_tb -Mdir $(MEMORY_BUILD_DIR)/obj -o rga_top_memory_tb \
	  -f rtl/top/memory_lint.f -f dv/ddr5/ddr5.f dv/integ/tb_rsdec_rival.sv \
	  dv/memory/rga_top_memory_tb.sv \
	  > $(MEMORY_BUILD_DIR)/build.log 2>&1 || { tail -40 $(MEMORY_BUILD_DIR)/build.log; exit 1; }

test-memory: build-memory
	@$(MEMORY_BUILD_DIR)/obj/rga_top_memory_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +dir=$(MEMORY_BUILD_DIR) | tee $(MEMORY_BUILD_DIR)/run.log
	@grep -q "^PASS rga_top_memory_tb" $(MEMORY_BUILD_DIR)/run.log

# The same run with the single-device latency bound enforced, outside make test
test-memory-fault-latency: build-memory
	@$(MEMORY_BUILD_DIR)/obj/rga_top_memory_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +dir=$(MEMORY_BUILD_DIR) +fault_latency > $(MEMORY_BUILD_DIR)/run_fault_latency.log
	@grep "single-device" $(MEMORY_BUILD_DIR)/run_fault_latency.log
	@grep -q "^PASS rga_top_memory_tb" $(MEMORY_BUILD_DIR)/run_fault_latency.log

# The same run with the crowded phase's loaded bounds enforced. It builds the
# same folder as test-memory, so make test runs it after that one.
UNIT_TESTS += test-memory-crowded
test-memory-crowded: build-memory
	@$(MEMORY_BUILD_DIR)/obj/rga_top_memory_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +dir=$(MEMORY_BUILD_DIR) +crowded_bound > $(MEMORY_BUILD_DIR)/run_crowded.log
	@grep "^crowded phase" $(MEMORY_BUILD_DIR)/run_crowded.log
	@grep -q "^PASS rga_top_memory_tb" $(MEMORY_BUILD_DIR)/run_crowded.log

# Deflate pool: two lanes offering lines while the pool's outputs wait
UNIT_TESTS += test-memory-deflate-pool
MEMORY_POOL_BUILD_DIR := $(BUILD_DIR)/memory_deflate_pool

.PHONY: build-memory-deflate-pool test-memory-deflate-pool
build-memory-deflate-pool:
	@mkdir -p $(MEMORY_POOL_BUILD_DIR)
	@$(PYTHON) dv/memory/deflate_pool_cases.py $(MEMORY_POOL_BUILD_DIR)
	@$(VERILATOR) $(VERILATOR_UNIT_FLAGS) $(LINT_WAIVERS) +define+RGA_BUILD_REDUCED \
	  --top-module rga_top_memory_deflate_tb -Mdir $(MEMORY_POOL_BUILD_DIR)/obj \
	  -o rga_top_memory_deflate_tb -f rtl/top/memory_lint.f dv/memory/rga_top_memory_deflate_tb.sv \
	  > $(MEMORY_POOL_BUILD_DIR)/build.log 2>&1 || { tail -40 $(MEMORY_POOL_BUILD_DIR)/build.log; exit 1; }

test-memory-deflate-pool: build-memory-deflate-pool
	@$(MEMORY_POOL_BUILD_DIR)/obj/rga_top_memory_deflate_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  +dir=$(MEMORY_POOL_BUILD_DIR) | tee $(MEMORY_POOL_BUILD_DIR)/run.log
	@grep -q "^PASS rga_top_memory_deflate_tb" $(MEMORY_POOL_BUILD_DIR)/run.log
