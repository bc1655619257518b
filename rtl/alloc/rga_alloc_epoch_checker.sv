// Reader epoch checks
module rga_alloc_epoch_checker
  import rga_pkg::*;
  import rga_alloc_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          reader_alloc_enter,
    input logic          reader_alloc_leave,
    input epoch_t        reader_alloc_leave_epoch,
    input epoch_t        current_q,
    input epoch_t        oldest_q,
    input reader_count_t leave_count,
    input reader_count_t enter_count,
    input logic          epoch_alloc_release_valid,
    input epoch_t        head_epoch
);

  leave_has_reader_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_alloc_leave && !(reader_alloc_enter && (reader_alloc_leave_epoch == current_q)) |->
      leave_count != '0);

  enter_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_alloc_enter |-> enter_count != '1);

  // Every epoch from the oldest live one up to a released tag is empty
  release_after_readers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_alloc_release_valid |-> (head_epoch - oldest_q) > (current_q - oldest_q));

endmodule
