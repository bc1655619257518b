// Segment correction handshakes and pass bookkeeping
module rga_integ_fix_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   path_fix_req_valid,
    input logic                                                   path_fix_req_ready,
    input fix_req_t                                               path_fix_req,
    input logic                                                   path_fix_codeword_valid,
    input logic                                                   path_fix_codeword_ready,
    input logic                                                   fix_path_beat_valid,
    input logic                                                   fix_path_beat_ready,
    input fix_beat_t                                              fix_path_beat,
    input logic       [                  4:0]                     inflight_q,
    input logic                                                   out_push,
    input logic                                                   out_ready,
    input logic       [FIX_MAX_CODEWORDS-1:0]                     pending_a_q,
    input logic       [FIX_MAX_CODEWORDS-1:0]                     pending_b_q,
    input logic       [FIX_MAX_CODEWORDS-1:0][RS_GROUP_WIDTH-1:0] group_q,
    input logic                                                   erase_found,
    input logic                                                   erase_pass_b,
    input logic                                                   erase_issue,
    input logic       [FIX_MAX_CODEWORDS-1:0]                     erase_select_a,
    input logic       [FIX_MAX_CODEWORDS-1:0]                     erase_select_b,
    input fix_index_t                                             erase_index,
    input logic       [   RS_GROUP_WIDTH-1:0]                     erase_group
);

  function automatic int unsigned run_bytes(input fix_req_t req);
    int unsigned total;
    total = 0;
    for (int unit = 0; unit < FIX_UNITS; unit++) begin
      if (unit <= int'(req.last_unit)) total += 32'(req.unit_bytes[unit]);
    end
    return total;
  endfunction

  // A request names 1 to 66 codewords that hold the whole run, and every
  // segment of it holds at least its CRC
  req_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_fix_req_valid |-> path_fix_req.codewords != '0 &&
      32'(path_fix_req.codewords) <= FIX_MAX_CODEWORDS &&
      32'(path_fix_req.seg_lane) + run_bytes(
      path_fix_req
  ) <= 32'(path_fix_req.codewords) * CODEWORD_DATA_BYTES && 32'(path_fix_req.seg_lane) + run_bytes(
      path_fix_req
  ) > (32'(path_fix_req.codewords) - 1) * CODEWORD_DATA_BYTES);

  req_unit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_fix_req_valid |-> path_fix_req.unit_bytes[0] >= 4 &&
      (path_fix_req.last_unit < 1 || path_fix_req.unit_bytes[1] >= 4) &&
      (path_fix_req.last_unit < 2 || path_fix_req.unit_bytes[2] >= 4) &&
      (path_fix_req.last_unit < 3 || path_fix_req.unit_bytes[3] >= 4));

  req_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_fix_req_valid && !path_fix_req_ready |=> path_fix_req_valid && $stable(
      path_fix_req
  ));

  codeword_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_fix_codeword_valid && !path_fix_codeword_ready |=> path_fix_codeword_valid);

  beat_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_path_beat_valid && !fix_path_beat_ready |=> fix_path_beat_valid && $stable(
      fix_path_beat
  ));

  // A result names one of the ten devices, or DEVICE_SPREAD
  beat_device_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_path_beat_valid |-> (fix_path_beat.device < DEVICE_WIDTH'(10)) ||
      (fix_path_beat.device == DEVICE_SPREAD));

  // The read-ahead credit keeps the result queue from overflowing
  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  inflight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_q) <= FIX_MAX_CODEWORDS);

  // Erasure pick, against a two's-complement lowest set bit
  logic [FIX_MAX_CODEWORDS-1:0] select;
  logic [FIX_MAX_CODEWORDS-1:0] expect_select_a;
  logic [FIX_MAX_CODEWORDS-1:0] expect_select_b;

  assign select = erase_select_a | erase_select_b;
  assign expect_select_a = pending_a_q & (~pending_a_q + 1'b1);
  assign expect_select_b = (pending_a_q != '0) ? '0 : pending_b_q & (~pending_b_q + 1'b1);

  pick_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      select
  ) && (erase_found == (select != '0)));

  pick_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((erase_select_a & ~pending_a_q) == '0) && ((erase_select_b & ~pending_b_q) == '0));

  // The lowest pending codeword of hypothesis A, else the lowest of B
  pick_lowest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (erase_select_a == expect_select_a) && (erase_select_b == expect_select_b));

  pick_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue |-> (erase_pass_b ? pending_b_q[erase_index] : pending_a_q[erase_index]) &&
      select[erase_index] && (erase_group == group_q[erase_index]));

endmodule
