`verilator_config
// PPROT is ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/rga_csr.sv" -match "*apb_pprot*"
