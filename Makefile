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

# Verilator's C++ builds go through ccache when it is installed, so mutant copies reuse them
export OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= /
export CCACHE_NOHASHDIR ?= true

LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
VERILATOR_SIM_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j $(JOBS) -CFLAGS -O1

# Each unit registers its test target, lint tops and elaboration tops here
UNIT_TESTS :=
LINT_TOPS :=
ELAB_TOPS :=
include $(sort $(wildcard dv/*/unit.mk))
include formal/formal.mk
include syn/synth.mk

SV_SOURCES := $(shell find rtl dv formal -name '*.sv' -not -path '*/$(BUILD_DIR)/*' | sort)

.PHONY: help lint lint-format test elab model mutants clean

help:
	@echo "targets: lint elab test model formal synth-units mutants clean"

# Verilator -Wall and slang on every lint top, for each shipped build
lint: lint-format
	@set -e; for entry in $(LINT_TOPS); do \
	  top=$${entry%%:*}; list=$${entry#*:}; \
	  for build in LARGE SMALL; do \
	    echo "lint $$top ($$build)"; \
	    $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) +define+RGA_BUILD_$$build \
	      -f $$list --top-module $$top; \
	    $(SLANG) -q --error-limit=20 -D RGA_BUILD_$$build -f $$list --top $$top; \
	  done; \
	done

lint-format:
	@status=0; for file in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || \
	    { echo "lint: $$file is not in Verible format"; status=1; }; \
	done; exit $$status

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; for entry in $(ELAB_TOPS); do \
	  top=$${entry%%:*}; list=$${entry#*:}; \
	  echo "elab $$top"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$$top.log \
	    -p "read_slang -D SYNTHESIS -f $$list --top $$top; hierarchy -check -top $$top; script syn/elab_checks.ys"; \
	done

# Runs every registered test; a test listed in dv/known_failing.txt may fail
test:
	@$(PYTHON) dv/run_tests.py --make "$(MAKE)" --known dv/known_failing.txt $(UNIT_TESTS)

model:
	@$(MAKE) -C dv/model

# Deliberate one-line RTL faults from dv/mutants/mutants.tsv, each run against its test
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)
