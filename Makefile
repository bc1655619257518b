# Riga-IMC build, lint and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)
# Test targets run side by side, at most four at a time
TEST_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# Verilator's C++ builds go through ccache when it is installed, so mutant copies reuse them.
# The base directory is this tree and not /, because ccache rewrites paths below it as
# relative ones and a copy at another depth would then miss on the Verilator include path.
export OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR ?= true

LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
VERILATOR_BASE_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j $(JOBS)
VERILATOR_SIM_FLAGS := $(VERILATOR_BASE_FLAGS) -CFLAGS -O1
# Unit testbenches that run for a few seconds build their C++ unoptimized,
# which saves more compile time than their runs lose. The units with longer
# runs (lzd, lzc, enc, front, pbuf) and the top level keep -O1.
VERILATOR_UNIT_FLAGS := $(VERILATOR_BASE_FLAGS) -CFLAGS -O0

# Each unit registers its test target, lint tops and elaboration tops here
UNIT_TESTS :=
LINT_TOPS :=
ELAB_TOPS :=
include $(sort $(wildcard dv/*/unit.mk))
include formal/formal.mk
include syn/synth.mk

# The top-level suites take longest, so they start first
UNIT_TESTS := $(filter test-top-large test-top-small,$(UNIT_TESTS)) \
  $(filter-out test-top-large test-top-small,$(UNIT_TESTS))

SV_SOURCES := $(shell find rtl dv formal -name '*.sv' -not -path '*/$(BUILD_DIR)/*' | sort)

.PHONY: help lint lint-units lint-format test elab elab-units model mutants clean

help:
	@echo "targets: lint lint-units elab elab-units test model formal synth-units synth mutants clean"

# File list of a registered top, from its top:list entry
top_list = $(word 2,$(subst :, ,$(filter $(1):%,$(2))))
LINT_NAMES := $(foreach entry,$(LINT_TOPS),$(firstword $(subst :, ,$(entry))))
ELAB_NAMES := $(foreach entry,$(ELAB_TOPS),$(firstword $(subst :, ,$(entry))))

# rga_top contains every unit below, so make lint and make elab run it and the
# registered tops it does not contain; make lint-units and make elab-units
# run every registered top
IN_TOP := rga_alloc rga_chan rga_chan_dispatch rga_fifo rga_csr rga_enc rga_host_hazard \
  rga_host_axi rga_integ_wr rga_integ_rd rga_lzc rga_lzd rga_map rga_pbuf rga_top_front \
  rga_top_compress rga_top_memory rga_infl
LINT_CI_NAMES := $(filter-out $(IN_TOP),$(LINT_NAMES))

lint: lint-format $(foreach name,$(LINT_CI_NAMES),lint-LARGE-$(name) lint-SMALL-$(name))

lint-units: lint-format $(addprefix lint-top-,$(LINT_NAMES))

lint-top-%: lint-LARGE-% lint-SMALL-%
	@true

define LINT_BUILD_RULE
lint-$(1)-%:
	@echo "lint $$* ($(1))"
	@$$(VERILATOR) --lint-only -Wall $$(LINT_WAIVERS) +define+RGA_BUILD_$(1) \
	  -f $$(call top_list,$$*,$$(LINT_TOPS)) --top-module $$*
	@$$(SLANG) -q --error-limit=20 -D RGA_BUILD_$(1) -f $$(call top_list,$$*,$$(LINT_TOPS)) --top $$*
endef
$(foreach build,LARGE SMALL,$(eval $(call LINT_BUILD_RULE,$(build))))

lint-format:
	@status=0; for file in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || \
	    { echo "lint: $$file is not in Verible format"; status=1; }; \
	done; exit $$status

# Yosys elaboration: no latch, loop, undriven or multiply driven net.
# read_slang runs single-threaded because its threaded elaboration has
# crashed at random on the larger units. The Small build is the whole
# design at about half the time and memory of the Large one, so elab uses
# it unless ELAB_BUILD=LARGE.
ELAB_BUILD ?= SMALL

elab: $(addprefix elab-top-,$(filter-out $(IN_TOP),$(ELAB_NAMES)))

elab-units: $(addprefix elab-top-,$(ELAB_NAMES))

elab-top-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $* ($(ELAB_BUILD))"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang --threads 1 -D SYNTHESIS -D RGA_BUILD_$(ELAB_BUILD) -f $(call top_list,$*,$(ELAB_TOPS)) --top $*; hierarchy -check -top $*; script syn/elab_checks.ys"

# Runs every registered test; a test listed in dv/known_failing.txt may fail
test:
	@$(PYTHON) dv/run_tests.py --jobs $(TEST_JOBS) --make "$(MAKE)" --known dv/known_failing.txt \
	  --after test-lzc-ratio=test-lzc --after test-memory-crowded=test-memory $(UNIT_TESTS)

model:
	@$(MAKE) -C dv/model

# Deliberate one-line RTL faults from dv/mutants/mutants.tsv, each run against its test
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
