# Synthesis on ASAP7 at the slow corner, unit by unit or for the whole design
SYNTH_DIR := $(BUILD_DIR)/syn
SYNTH_BUILD ?= LARGE
SYNTH_TOP ?= rga_top
SYNTH_LIST ?= rtl/top/top.f
# Blocks synthesized at a time; other builds share the machine
SYNTH_JOBS ?= 2

# Unit tops are synthesized and timed on their own, once per distinct body,
# and the logic above them is timed against their timing models
SYNTH_BLOCKS ?= $(filter-out rga_fifo rga_top%,$(foreach entry,$(ELAB_TOPS),$(firstword $(subst :, ,$(entry))))) \
  rga_infl

# Units whose designers are still at work are run last
SYNTH_LATE := rga_lzc rga_lzd rga_integ_wr rga_integ_rd rga_integ_rsdec rga_integ_rsdec_share rga_host_hazard \
  rga_map rga_pbuf
# rga_top and its clusters are left to make synth
SYNTH_UNIT_TOPS := $(filter-out rga_top%,$(ELAB_TOPS))
SYNTH_ENTRIES := $(filter-out $(addsuffix :%,$(SYNTH_LATE)),$(SYNTH_UNIT_TOPS)) \
  $(filter $(addsuffix :%,$(SYNTH_LATE)),$(SYNTH_UNIT_TOPS))
SYNTH_TOPS := $(foreach entry,$(SYNTH_ENTRIES),$(firstword $(subst :, ,$(entry))))

# The read side's subchannel index only reaches its error log, so all eight
# are timed from one body
SYNTH_MERGE ?= rga_integ_rd

# FSM extraction is skipped for the Deflate decoder. On its decode tables it
# ran for over 40 minutes without finishing, and the decoder's few state
# machines gain nothing from recoding.
SYNTH_NOFSM ?= rga_infl

# Arguments: top, file list, blocks
synth_run = SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_MERGE="$(SYNTH_MERGE)" SYNTH_NOFSM="$(SYNTH_NOFSM)" \
  SYNTH_BLOCKS="$(3)" \
  syn/synth.sh $(1) $(2) $(SYNTH_DIR)/$(1) RGA_BUILD_$(SYNTH_BUILD)

.PHONY: synth synth-unit synth-units $(addprefix synth-unit-,$(SYNTH_TOPS))

# One rule per unit, so make -j runs several at once. A unit that fails is
# reported at the end instead of stopping the others.
define SYNTH_UNIT_RULE
synth-unit-$(1):
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@$(call synth_run,$(1),$(2),$(1)) > $(SYNTH_DIR)/$(1).log 2>&1 || \
	  echo "synth $(1) failed, see $(SYNTH_DIR)/$(1).log"
endef
$(foreach entry,$(SYNTH_ENTRIES),$(eval $(call SYNTH_UNIT_RULE,$(firstword $(subst :, ,$(entry))),$(lastword $(subst :, ,$(entry))))))

synth-units: $(addprefix synth-unit-,$(SYNTH_TOPS))
	@for top in $(SYNTH_TOPS); do \
	  if [ -f $(SYNTH_DIR)/$$top/blocks/$$top/summary.txt ]; then \
	    cat $(SYNTH_DIR)/$$top/blocks/$$top/summary.txt; \
	  else \
	    echo "$$top FAILED"; \
	  fi; \
	done | tee $(SYNTH_DIR)/summary.txt; \
	! grep -q FAILED $(SYNTH_DIR)/summary.txt

# Any top and file list, for example TOP=rga_top_front LIST=rtl/top/front.f
synth-unit:
	@test -n "$(TOP)" -a -f "$(LIST)" || { echo "synth-unit: set TOP and LIST"; exit 1; }
	@$(call synth_run,$(TOP),$(LIST),$(SYNTH_BLOCKS))

# The whole design, every distinct block once
synth:
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) not found"; exit 1; }
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_BLOCKS))
