# Synthesis on ASAP7 at the slow corner, unit by unit or for the whole design
SYNTH_DIR := $(BUILD_DIR)/syn
SYNTH_BUILD ?= LARGE
SYNTH_TOP ?= rga_top
SYNTH_LIST ?= rtl/top/top.f

# Units whose designers are still at work are run last
SYNTH_LATE := rga_lzc rga_lzd rga_integ_wr rga_integ_rd rga_integ_rsdec rga_host_hazard \
  rga_map rga_pbuf
SYNTH_ENTRIES := $(filter-out $(addsuffix :%,$(SYNTH_LATE)),$(ELAB_TOPS)) \
  $(filter $(addsuffix :%,$(SYNTH_LATE)),$(ELAB_TOPS))
SYNTH_TOPS := $(foreach entry,$(SYNTH_ENTRIES),$(firstword $(subst :, ,$(entry))))

.PHONY: synth synth-unit synth-units $(addprefix synth-unit-,$(SYNTH_TOPS))

# One rule per unit, so make -j runs several at once. A unit that fails is
# reported at the end instead of stopping the others.
define SYNTH_UNIT_RULE
synth-unit-$(1):
	@mkdir -p $(SYNTH_DIR)/$(1)
	@rm -f $(SYNTH_DIR)/$(1)/summary.txt
	@echo "synth $(1)"
	@syn/synth_unit.sh $(1) $(2) $(SYNTH_DIR)/$(1) RGA_BUILD_$(SYNTH_BUILD) \
	  > $(SYNTH_DIR)/$(1)/run.log 2>&1 || echo "synth $(1) failed, see $(SYNTH_DIR)/$(1)/run.log"
endef
$(foreach entry,$(SYNTH_ENTRIES),$(eval $(call SYNTH_UNIT_RULE,$(firstword $(subst :, ,$(entry))),$(lastword $(subst :, ,$(entry))))))

synth-units: $(addprefix synth-unit-,$(SYNTH_TOPS))
	@for top in $(SYNTH_TOPS); do \
	  if [ -f $(SYNTH_DIR)/$$top/summary.txt ]; then \
	    cat $(SYNTH_DIR)/$$top/summary.txt; \
	  else \
	    echo "$$top FAILED"; \
	  fi; \
	done | tee $(SYNTH_DIR)/summary.txt; \
	! grep -q FAILED $(SYNTH_DIR)/summary.txt

# Any top and file list, for example TOP=rga_chan LIST=rtl/chan/chan.f
synth-unit:
	@test -n "$(TOP)" -a -f "$(LIST)" || { echo "synth-unit: set TOP and LIST"; exit 1; }
	@syn/synth_unit.sh $(TOP) $(LIST) $(SYNTH_DIR)/$(TOP) RGA_BUILD_$(SYNTH_BUILD)

# The whole design in one netlist
synth:
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) not found"; exit 1; }
	@syn/synth_unit.sh $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_DIR)/$(SYNTH_TOP) RGA_BUILD_$(SYNTH_BUILD)
