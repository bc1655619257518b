// FIFO handshake and occupancy checks
module rga_fifo_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [COUNT_WIDTH-1:0] fifo_count
);

  // A depth that fills the whole count range makes the range check constant
  if (DEPTH + 1 < (1 << COUNT_WIDTH)) begin : gen_range
    count_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= COUNT_WIDTH'(DEPTH));
  end

  count_tracks_handshakes_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == $past(
      fifo_count
  ) + COUNT_WIDTH'($past(
      in_valid && in_ready
  )) - COUNT_WIDTH'($past(
      out_valid && out_ready
  )) || $past(
      !rst_n
  ));

  full_refuses_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_count == COUNT_WIDTH'(DEPTH)) |-> !in_ready);

  empty_not_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count == '0) |-> !out_valid);

endmodule
