# SymbiYosys proofs on the landed units and the same properties in Verilator
SBY ?= sby
FORMAL_BUILD := $(abspath $(BUILD_DIR))/formal
# Proofs that must pass: bounded ones at their stated depth, the read-grant
# bound by induction, and the covers that show each depth reaches its case
FORMAL_TASKS := alloc_epoch:bmc alloc:bmc chan:bmc chan_grant:prove chan_grant:cover host:bmc \
  host_wr:bmc host_wr:cover hazard:bmc hazard:cover integ:bmc integ:cover pbuf:bmc pbuf:cover
FORMAL_UNBOUNDED := alloc_epoch:prove chan:prove hazard:prove integ:prove
FORMAL_SIM_SOURCES := -f rtl/common/common.f rtl/integ/rga_integ_table_pkg.sv \
  rtl/integ/rga_integ_pkg.sv rtl/integ/rga_integ_crc_check.sv rtl/integ/rga_integ_rd_pack.sv \
  rtl/integ/rga_integ_rd_report.sv \
  rtl/integ/rga_integ_rd.sv rtl/chan/rga_chan_pkg.sv rtl/chan/rga_chan_expand.sv \
  rtl/chan/rga_chan_ring.sv rtl/chan/rga_chan_wq.sv rtl/chan/rga_chan_ecc_addr.sv \
  rtl/chan/rga_chan_return.sv rtl/chan/rga_chan.sv rtl/alloc/rga_alloc_pkg.sv \
  rtl/integ/rga_integ_rsdec_bm.sv rtl/integ/rga_integ_rsdec_forney.sv \
  rtl/integ/rga_integ_rsdec.sv rtl/integ/rga_integ_rsdec_arb.sv \
  rtl/integ/rga_integ_rsdec_share.sv rtl/alloc/rga_alloc_node.sv rtl/alloc/rga_alloc_epoch.sv \
  rtl/alloc/rga_alloc.sv rtl/host/rga_host_pkg.sv \
  rtl/host/rga_host_hazard_pkg.sv rtl/host/rga_host_hazard_readers.sv \
  rtl/host/rga_host_hazard_park.sv rtl/host/rga_host_hazard_engines.sv \
  rtl/host/rga_host_hazard_window.sv rtl/host/rga_host_hazard_release.sv \
  rtl/host/rga_host_hazard_slots.sv rtl/host/rga_host_hazard.sv rtl/common/rga_fifo_ram.sv \
  rtl/host/rga_host_pick.sv rtl/host/rga_host_order.sv rtl/host/rga_host_rd.sv \
  rtl/host/rga_host_wr.sv rtl/host/rga_host_axi.sv formal/rga_chan_grant_checker.sv \
  formal/rga_chan_grant_bind.sv formal/rga_formal_epoch.sv formal/rga_alloc_own_checker.sv \
  formal/rga_formal_alloc.sv formal/rga_formal_chan.sv formal/rga_formal_host.sv \
  formal/rga_formal_host_wr.sv formal/rga_integ_rd_fetch_checker.sv formal/rga_formal_integ.sv \
  formal/rga_host_hazard_order_checker.sv formal/rga_formal_hazard.sv rtl/pbuf/rga_pbuf_pkg.sv \
  rtl/pbuf/rga_pbuf_victim.sv rtl/pbuf/rga_pbuf_offer.sv rtl/pbuf/rga_pbuf_pick.sv rtl/pbuf/rga_pbuf_wipe.sv \
  rtl/pbuf/rga_pbuf_free.sv rtl/pbuf/rga_pbuf_cmd.sv rtl/pbuf/rga_pbuf_lines.sv \
  rtl/pbuf/rga_pbuf_stream.sv rtl/pbuf/rga_pbuf.sv formal/rga_pbuf_order_checker.sv \
  formal/rga_formal_pbuf.sv formal/rga_formal_tb.sv

.PHONY: formal formal-tasks formal-unbounded formal-sim

formal: formal-tasks formal-sim

# Every task must end in PASS; a timeout or an unknown result fails it. Each
# task is a target of its own, so make -j runs them side by side.
formal_run = ( cd formal && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$(1)_$(2) $(1).sby $(2) \
  > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1 ); rc=$$?; \
  grep -h "summary: Elapsed clock" $(FORMAL_BUILD)/$(1)_$(2).log | tail -1; \
  if [ $$rc -eq 0 ]; then echo "PASS $(1) $(2)"; \
  else echo "FAIL $(1) $(2) (rc $$rc, see $(FORMAL_BUILD)/$(1)_$(2).log)"; exit 1; fi

formal-tasks: $(addprefix formal-task-,$(subst :,.,$(FORMAL_TASKS)))

formal-unbounded: $(addprefix formal-task-,$(subst :,.,$(FORMAL_UNBOUNDED)))

formal-task-%:
	@mkdir -p $(FORMAL_BUILD)
	@$(call formal_run,$(basename $*),$(patsubst .%,%,$(suffix $*)))

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+RGA_BUILD_REDUCED --top-module rga_formal_tb \
	  -Mdir $(FORMAL_BUILD)/sim -o rga_formal_tb $(FORMAL_SIM_SOURCES) \
	  > $(FORMAL_BUILD)/sim/build.log 2>&1 || { tail -40 $(FORMAL_BUILD)/sim/build.log; exit 1; }
	@$(FORMAL_BUILD)/sim/rga_formal_tb +verilator+rand+reset+2 +verilator+seed+7 \
	  | tee $(FORMAL_BUILD)/sim/run.log
	@grep -q "^PASS rga_formal_tb" $(FORMAL_BUILD)/sim/run.log
