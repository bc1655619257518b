// Segment correction handshakes and pass bookkeeping
module rga_integ_fix_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            path_fix_req_valid,
    input logic            path_fix_req_ready,
    input fix_req_t        path_fix_req,
    input logic            path_fix_codeword_valid,
    input logic            path_fix_codeword_ready,
    input logic            fix_path_beat_valid,
    input logic            fix_path_beat_ready,
    input fix_beat_t       fix_path_beat,
    input logic      [4:0] inflight_q,
    input logic            out_push,
    input logic            out_ready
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

endmodule
