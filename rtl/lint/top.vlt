`verilator_config
// The front end sees init completion through the open-page count of the register set
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top.sv" -match "*csr_unit_init_done*"
// The register block compares the free-stripe counts with CAPACITY_LOW itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top.sv" -match "*mem_csr_capacity_low*"
// Free-list errors reach the counters and the log as node events, and the level is for the memory-side testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top.sv" -match "*mem_csr_list_error*"
