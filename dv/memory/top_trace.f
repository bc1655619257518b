// rga_top with its checkers and the memory-side event trace
-f rtl/top/top_lint.f
dv/memory/rga_top_memory_trace.sv
dv/memory/rga_top_memory_sub_trace.sv
dv/memory/rga_host_hazard_trace.sv
dv/memory/rga_top_memory_trace_bind.sv
