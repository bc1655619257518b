# Page-lifecycle models: rumur to C to verifier, each run under a time limit
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= ../../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300
RUMUR_FLAGS := --threads $(THREADS) --pack-state off --deadlock-detection off
CFLAGS := -O2 -mcx16
LDLIBS := -lpthread

# Runs: name, model, sed edit of the budget constants
RUNS := msg_order msg_zero msg_zero_read msg_poison msg_poison_reads pipe
msg_order_MODEL := rga_page_msg.m
msg_order_EDIT := s/^  MAX_BREAKS: 1;/  MAX_BREAKS: 0;/;s/^  MAX_ZEROS: 1;/  MAX_ZEROS: 0;/;s/^  MAX_READS: 2;/  MAX_READS: 1;/
msg_zero_MODEL := rga_page_msg.m
msg_zero_EDIT := s/^  MAX_BREAKS: 1;/  MAX_BREAKS: 0;/;s/^  MAX_READS: 2;/  MAX_READS: 0;/
msg_zero_read_MODEL := rga_page_msg.m
msg_zero_read_EDIT := s/^  MAX_BREAKS: 1;/  MAX_BREAKS: 0;/;s/^  MAX_WRITES: 3;/  MAX_WRITES: 2;/;s/^  MAX_READS: 2;/  MAX_READS: 1;/
msg_poison_MODEL := rga_page_msg.m
msg_poison_EDIT := s/^  MAX_ZEROS: 1;/  MAX_ZEROS: 0;/;s/^  MAX_READS: 2;/  MAX_READS: 1;/
msg_poison_reads_MODEL := rga_page_msg.m
msg_poison_reads_EDIT := s/^  MAX_ZEROS: 1;/  MAX_ZEROS: 0;/;s/^  MAX_WRITES: 3;/  MAX_WRITES: 2;/;s/^  MAX_READS: 2;/  MAX_READS: 3;/
pipe_MODEL := rga_page_pipe.m
pipe_EDIT :=

# Deliberately broken variants: name, the run it starts from, and a sed
# edit that must make the verifier report an error
MUTANTS := r1_stale_map_read r2_zero_during_evict r3_read_ignores_frame \
  rule6_fill_overwrites r5_no_redirty r6_poison_any_location \
  r6_poison_slab_reused \
  rule3_commit_before_resolve rule4_free_ignores_readers \
  r9_fill_poisons_written_line case3_evict_holds_page zero_before_reads_resolve \
  pipe_no_pbuf_forward pipe_no_map_forward \
  pipe_dirty_at_merge pipe_victim_not_reserved pipe_redirty_at_accept

r1_stale_map_read_RUN := msg_order
r1_stale_map_read_EDIT := s/^    if wbb.valid \& wbb.page = p then$$/    if false then/

r2_zero_during_evict_RUN := msg_zero
r2_zero_during_evict_EDIT := s/^  zero.state = ZERO_WAIT \& !evicting(zero.page) \& cached(zero.page)$$/  zero.state = ZERO_WAIT \& cached(zero.page)/

r3_read_ignores_frame_RUN := msg_order
r3_read_ignores_frame_EDIT := s/^            reads\[r\].copy_valid\[b\] := true;$$/            reads[r].copy_valid[b] := false;/

rule6_fill_overwrites_RUN := msg_order
rule6_fill_overwrites_EDIT := s/^          if !frames\[f\].valid\[l\]\[b\] then$$/          if true then/

r5_no_redirty_RUN := msg_order
r5_no_redirty_EDIT := s/^      frames\[f\].redirty := true;$$/      frames[f].redirty := false;/

r6_poison_any_location_RUN := msg_poison_reads
r6_poison_any_location_EDIT := s/^  if e.mode = MODE_COMP \& e.slab = poison_req.slab then$$/  if e.mode = MODE_COMP then/

r6_poison_slab_reused_RUN := msg_poison
r6_poison_slab_reused_EDIT := s/^  HOLD_FAILED_READER: true;/  HOLD_FAILED_READER: false;/

rule3_commit_before_resolve_RUN := msg_order
rule3_commit_before_resolve_EDIT := s/^  \& !unresolved_reads(evict.page)$$/  \& true/

rule4_free_ignores_readers_RUN := msg_order
rule4_free_ignores_readers_EDIT := s/^  free_wait.valid \& epoch_readers\[free_wait.epoch\] = 0$$/  free_wait.valid/

r9_fill_poisons_written_line_RUN := msg_poison_reads
r9_fill_poisons_written_line_EDIT := s/^    if !line_whole(f, l) then$$/    if true then/

case3_evict_holds_page_RUN := msg_zero
case3_evict_holds_page_EDIT := s/^  evict.state = EVICT_ALLOC \& !slab_free_exists()$$/  false/

zero_before_reads_resolve_RUN := msg_zero_read
zero_before_reads_resolve_EDIT := s/^  \& !unresolved_reads(zero.page)$$/  \& true/

pipe_no_pbuf_forward_RUN := pipe
pipe_no_pbuf_forward_EDIT := s/^  PBUF_FORWARD: true;/  PBUF_FORWARD: false;/

pipe_no_map_forward_RUN := pipe
pipe_no_map_forward_EDIT := s/^  MAP_FORWARD: true;/  MAP_FORWARD: false;/

pipe_dirty_at_merge_RUN := pipe
pipe_dirty_at_merge_EDIT := s/^  DIRTY_AT_ACCEPT: true;/  DIRTY_AT_ACCEPT: false;/

pipe_victim_not_reserved_RUN := pipe
pipe_victim_not_reserved_EDIT := s/^    mshr\[p\].state = MSHR_WAIT_ISSUE \& !(wbb.valid \& wbb.pending \& wbb.page = p)$$/    mshr[p].state = MSHR_WAIT_ISSUE/

pipe_redirty_at_accept_RUN := pipe
pipe_redirty_at_accept_EDIT := s/^  REDIRTY_AT_MERGE: true;/  REDIRTY_AT_MERGE: false;/

.PHONY: all mutants clean $(addprefix run-,$(RUNS)) $(addprefix mutant-,$(MUTANTS))

all: $(addprefix run-,$(RUNS))

$(BUILD) $(BUILD)/mutants:
	@mkdir -p $@

# Build one verifier from a model file and up to two sed edits (the run's
# budget, then a mutant), and run it. A non-empty edit must change the file.
define build_and_run
	@sed -e '$(3)' $(2) > $(1).base.m
	@if [ -n '$(3)' ] && cmp -s $(2) $(1).base.m; then \
	  echo "$(notdir $(1)): the run edit did not apply"; exit 1; fi
	@sed -e '$(4)' $(1).base.m > $(1).m
	@if [ -n '$(4)' ] && cmp -s $(1).base.m $(1).m; then \
	  echo "$(notdir $(1)): the mutant edit did not apply"; exit 1; fi
	@$(RUMUR) $(RUMUR_FLAGS) --output $(1).c $(1).m > $(1).rumur.log 2>&1 || \
	  { cat $(1).rumur.log; exit 1; }
	@$(CC) $(CFLAGS) -o $(1) $(1).c $(LDLIBS)
	@start=$$(date +%s); status=0; \
	  timeout $(TIME_LIMIT) $(1) > $(1).log 2>&1 || status=$$?; \
	  echo "$(notdir $(1)): verifier exit $$status after $$(( $$(date +%s) - start )) s" >> $(1).log; \
	  if [ $$status -eq 124 ]; then echo "$(notdir $(1)): time-out after $(TIME_LIMIT) s"; fi
endef

$(addprefix run-,$(RUNS)): run-%: | $(BUILD)
	$(call build_and_run,$(BUILD)/$*,$($*_MODEL),$($*_EDIT),)
	@tail -n 4 $(BUILD)/$*.log | sed -n '/states/p'
	@tail -n 1 $(BUILD)/$*.log
	@grep -q "No error found" $(BUILD)/$*.log || { echo "$*: FAILED, see $(BUILD)/$*.log"; exit 1; }
	@echo "$*: passed"

mutants: $(addprefix mutant-,$(MUTANTS))

$(addprefix mutant-,$(MUTANTS)): mutant-%: | $(BUILD)/mutants
	$(call build_and_run,$(BUILD)/mutants/$*,$($($*_RUN)_MODEL),$($($*_RUN)_EDIT),$($*_EDIT))
	@if grep -q "error(s) found" $(BUILD)/mutants/$*.log; then \
	  echo "$*: caught ($$(grep -m1 -E -A2 'error trace for|property .* violated' $(BUILD)/mutants/$*.log \
	    | grep -m1 -E 'failed|violated|undefined' | sed 's/^[[:space:]]*//'))"; \
	else \
	  echo "$*: NOT caught, see $(BUILD)/mutants/$*.log"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
