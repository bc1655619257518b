// Output buffer release and record table checks
module rga_lzc_out_checker
  import rga_lzc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        out_read_issue,
    input logic                        read_pending,
    input logic                        skid_ready,
    input logic                        job_valid,
    input logic                        buffer_write,
    input logic [ OUT_COUNT_WIDTH-1:0] out_count,
    input logic [RECORD_INDEX_WIDTH:0] pending_4k,
    input logic [RECORD_INDEX_WIDTH:0] pending_1k
);

  buffer_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count <= OUT_COUNT_WIDTH'(OUT_DEPTH)
      && !(buffer_write && !out_read_issue && out_count == OUT_COUNT_WIDTH'(OUT_DEPTH)));

  skid_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> skid_ready);

  beat_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> job_valid);

  records_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_4k <= (RECORD_INDEX_WIDTH + 1)'(RECORDS)
      && pending_1k <= (RECORD_INDEX_WIDTH + 1)'(RECORDS));

endmodule
