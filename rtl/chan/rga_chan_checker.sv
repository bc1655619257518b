// Subchannel scheduler checks: stripe port, credits, priorities, ordering
module rga_chan_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter int unsigned WQ_ENTRIES = WQ_DEPTH
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   stripe_cmd_valid,
    input logic                                   stripe_cmd_ready,
    input stripe_cmd_t                            stripe_cmd,
    input stripe_data_t                           stripe_cmd_wdata,
    input logic                                   cmd_push,
    input chan_cmd_t                              cmd_in,
    input logic                                   cmd_room,
    input logic            [      WQ_ENTRIES-1:0] wq_valid,
    input stripe_addr_t    [      WQ_ENTRIES-1:0] wq_addr,
    input logic                                   grant_err,
    input logic                                   grant_meta,
    input logic                                   grant_host,
    input logic                                   grant_bulk,
    input logic                                   grant_write,
    input logic                                   err_ok,
    input logic                                   meta_ok,
    input logic                                   host_ok,
    input logic                                   wq_out_valid,
    input chan_arb_state_e                        arb_state_q,
    input logic            [$clog2(WQ_BATCH)-1:0] batch_q,
    input logic                                   disp_chan_job_valid,
    input logic                                   disp_chan_job_ready,
    input logic                                   integ_chan_ecc_valid,
    input logic                                   integ_chan_ecc_ready,
    input chan_ecc_req_t                          integ_chan_ecc_req,
    input read_job_t                              disp_chan_job,
    input logic                                   chan_integ_valid,
    input logic                                   chan_integ_ready,
    input stripe_beat_t                           chan_integ_beat,
    input read_job_t                              chan_integ_job,
    input logic                                   chan_integ_ecc_valid,
    input logic                                   chan_integ_ecc_ready,
    input stripe_beat_t                           chan_integ_ecc_beat,
    input chan_ecc_req_t                          chan_integ_ecc_job,
    input logic                                   chan_map_rsp_valid,
    input logic                                   chan_map_rsp_ready,
    input chan_meta_rsp_t                         chan_map_rsp,
    input logic                                   chan_alloc_rsp_valid,
    input logic                                   chan_alloc_rsp_ready,
    input chan_meta_rsp_t                         chan_alloc_rsp
);

  logic [WQ_ENTRIES-1:0] old_match;

  // Stripe port
  rga_chan_hold_checker #(
      .WIDTH($bits(stripe_cmd_t) + $bits(stripe_data_t))
  ) cmd_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(stripe_cmd_valid),
      .ready(stripe_cmd_ready),
      .payload({stripe_cmd, stripe_cmd_wdata})
  );

  push_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_room);

  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_err, grant_meta, grant_host, grant_bulk, grant_write}
  ));

  // A read never passes a write that was already queued for its stripe
  logic [WQ_ENTRIES-1:0] wq_valid_past;
  stripe_addr_t [WQ_ENTRIES-1:0] wq_addr_past;

  always_ff @(posedge clk) begin
    wq_valid_past <= wq_valid;
    wq_addr_past  <= wq_addr;
  end

  always_comb begin
    for (int entry = 0; entry < WQ_ENTRIES; entry++) begin
      old_match[entry] = wq_valid[entry] && wq_valid_past[entry] &&
          (wq_addr[entry] == wq_addr_past[entry]) && (wq_addr[entry] == cmd_in.cmd.addr);
    end
  end

  read_after_queued_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_push && (cmd_in.cmd.op == STRIPE_READ) && $past(
      rst_n
  ) |-> old_match == '0);

  // Priorities
  err_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_room && err_ok |-> grant_err);

  host_over_bulk_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_bulk |-> !host_ok && !meta_ok);

  reads_over_idle_writes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_write && (arb_state_q == ARB_READS) |-> !err_ok && !meta_ok && !host_ok && !grant_bulk);

  drain_writes_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_room && (arb_state_q == ARB_DRAIN) && wq_out_valid && !err_ok |-> grant_write);

  batch_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(batch_q) < WQ_BATCH);

  // Inputs
  rga_chan_hold_checker #(
      .WIDTH($bits(read_job_t))
  ) job_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(disp_chan_job_valid),
      .ready(disp_chan_job_ready),
      .payload(disp_chan_job)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(chan_ecc_req_t))
  ) ecc_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(integ_chan_ecc_valid),
      .ready(integ_chan_ecc_ready),
      .payload(integ_chan_ecc_req)
  );

  // Outputs hold until taken
  rga_chan_hold_checker #(
      .WIDTH($bits(stripe_beat_t) + $bits(read_job_t))
  ) integ_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chan_integ_valid),
      .ready(chan_integ_ready),
      .payload({chan_integ_beat, chan_integ_job})
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(stripe_beat_t) + $bits(chan_ecc_req_t))
  ) ecc_beat_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chan_integ_ecc_valid),
      .ready(chan_integ_ecc_ready),
      .payload({chan_integ_ecc_beat, chan_integ_ecc_job})
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(chan_meta_rsp_t))
  ) map_rsp_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chan_map_rsp_valid),
      .ready(chan_map_rsp_ready),
      .payload(chan_map_rsp)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(chan_meta_rsp_t))
  ) alloc_rsp_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(chan_alloc_rsp_valid),
      .ready(chan_alloc_rsp_ready),
      .payload(chan_alloc_rsp)
  );

  ecc_fetches_something_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_chan_ecc_valid |-> (integ_chan_ecc_req.fetch_data || integ_chan_ecc_req.fetch_ecc) &&
      (integ_chan_ecc_req.codeword_first <= integ_chan_ecc_req.codeword_last) &&
      (integ_chan_ecc_req.codeword_last < integ_chan_ecc_req.codewords));

endmodule
