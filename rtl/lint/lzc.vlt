`verilator_config
// The beat bookkeeping struct travels whole down the pipeline and each stage reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzc/*.sv" -match "*beat_info_s*"
