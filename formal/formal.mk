# SymbiYosys proofs on the landed units and the same properties in Verilator
SBY ?= sby
FORMAL_BUILD := $(abspath $(BUILD_DIR))/formal
FORMAL_BOUNDED := alloc_epoch:bmc alloc:bmc chan:bmc host:bmc hazard:bmc hazard:cover integ:bmc \
  integ:cover
FORMAL_UNBOUNDED := alloc_epoch:prove chan:prove hazard:prove integ:prove
FORMAL_SIM_SOURCES := -f rtl/common/common.f rtl/integ/rga_integ_table_pkg.sv \
  rtl/integ/rga_integ_pkg.sv rtl/integ/rga_integ_crc_check.sv rtl/integ/rga_integ_rd_pack.sv \
  rtl/integ/rga_integ_rd.sv rtl/chan/rga_chan_pkg.sv rtl/chan/rga_chan_expand.sv \
  rtl/chan/rga_chan_ring.sv rtl/chan/rga_chan_wq.sv rtl/chan/rga_chan_ecc_addr.sv \
  rtl/chan/rga_chan_return.sv rtl/chan/rga_chan.sv rtl/alloc/rga_alloc_pkg.sv \
  rtl/alloc/rga_alloc_epoch.sv rtl/alloc/rga_alloc.sv rtl/host/rga_host_pkg.sv \
  rtl/host/rga_host_hazard_pkg.sv rtl/host/rga_host_hazard_readers.sv \
  rtl/host/rga_host_hazard_park.sv rtl/host/rga_host_hazard.sv \
  rtl/host/rga_host_pick.sv rtl/host/rga_host_order.sv rtl/host/rga_host_rd.sv \
  rtl/host/rga_host_wr.sv rtl/host/rga_host_axi.sv formal/rga_formal_epoch.sv \
  formal/rga_formal_alloc.sv formal/rga_formal_chan.sv formal/rga_formal_host.sv \
  formal/rga_integ_rd_fetch_checker.sv formal/rga_formal_integ.sv \
  formal/rga_host_hazard_order_checker.sv formal/rga_formal_hazard.sv formal/rga_formal_tb.sv

.PHONY: formal formal-bounded formal-unbounded formal-sim

formal: formal-bounded formal-sim

# Every task must end in PASS; a timeout or an unknown result fails the target
formal-bounded:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; for entry in $(FORMAL_BOUNDED); do \
	  proof=$${entry%%:*}; task=$${entry#*:}; \
	  ( cd formal && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$${proof}_$$task $$proof.sby $$task \
	    > $(FORMAL_BUILD)/$${proof}_$$task.log 2>&1 ); rc=$$?; \
	  grep -h "summary: Elapsed clock" $(FORMAL_BUILD)/$${proof}_$$task.log | tail -1; \
	  if [ $$rc -eq 0 ]; then echo "PASS $$proof $$task"; \
	  else echo "FAIL $$proof $$task (rc $$rc, see $(FORMAL_BUILD)/$${proof}_$$task.log)"; status=1; fi; \
	done; exit $$status

formal-unbounded:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; for entry in $(FORMAL_UNBOUNDED); do \
	  proof=$${entry%%:*}; task=$${entry#*:}; \
	  ( cd formal && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$${proof}_$$task $$proof.sby $$task \
	    > $(FORMAL_BUILD)/$${proof}_$$task.log 2>&1 ); rc=$$?; \
	  grep -h "summary: Elapsed clock" $(FORMAL_BUILD)/$${proof}_$$task.log | tail -1; \
	  if [ $$rc -eq 0 ]; then echo "PASS $$proof $$task"; \
	  else echo "FAIL $$proof $$task (rc $$rc, see $(FORMAL_BUILD)/$${proof}_$$task.log)"; status=1; fi; \
	done; exit $$status

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+RGA_BUILD_REDUCED --top-module rga_formal_tb \
	  -Mdir $(FORMAL_BUILD)/sim -o rga_formal_tb $(FORMAL_SIM_SOURCES) \
	  > $(FORMAL_BUILD)/sim/build.log 2>&1 || { tail -40 $(FORMAL_BUILD)/sim/build.log; exit 1; }
	@$(FORMAL_BUILD)/sim/rga_formal_tb +verilator+rand+reset+2 +verilator+seed+7 \
	  | tee $(FORMAL_BUILD)/sim/run.log
	@grep -q "^PASS rga_formal_tb" $(FORMAL_BUILD)/sim/run.log
