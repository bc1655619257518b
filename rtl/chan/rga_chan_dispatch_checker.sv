// Decoder pool checks
module rga_chan_dispatch_checker #(
    parameter int unsigned DECODERS = 2,
    parameter int unsigned DECODER_WIDTH = 4,
    parameter bit QUEUED = 1'b0,
    parameter int unsigned SUBS = 2,
    parameter int unsigned BACKLOG_WIDTH = 13,
    parameter int unsigned PARK_STRIPES = 208,
    parameter int unsigned PARK_JOBS = 4,
    parameter int unsigned PARK_WIDTH = 8,
    parameter int unsigned PARK_JOB_WIDTH = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pool_disp_valid,
    input logic                      pool_disp_ready,
    input logic [ DECODER_WIDTH-1:0] pool_disp_decoder,
    input logic [      DECODERS-1:0] busy_q,
    input logic [      DECODERS-1:0] queued_q,
    input logic [      DECODERS-1:0] fill_busy_q,
    input logic [      DECODERS-1:0] dec_pool_done,
    input logic                      take_fill,
    input logic                      reads_waiting,
    input logic                      starving_q,
    input logic                      disp_pool_read_valid,
    input logic                      disp_pool_read_ready,
    input logic                      disp_pool_fill_valid,
    input logic                      disp_pool_fill_ready,
    input logic                      entry_backlog_short,
    input logic [          SUBS-1:0] disp_pool_stripe_valid,
    input logic [ BACKLOG_WIDTH-1:0] disp_pool_backlog_limit,
    input logic [ BACKLOG_WIDTH-1:0] backlog_q              [SUBS],
    input logic [    PARK_WIDTH-1:0] park_room_q            [SUBS],
    input logic [PARK_JOB_WIDTH-1:0] park_jobs_q            [SUBS]
);

  // A job goes only to a subchannel whose backlog is short, so the backlog
  // stays below the limit plus one job
  assign_short_backlog_a :
  assert property (@(posedge clk) disable iff (!rst_n) pool_disp_valid |-> entry_backlog_short);

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    backlog_stripe_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        disp_pool_stripe_valid[sub] |-> (backlog_q[sub] != '0));

    backlog_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(backlog_q[sub]) < 32'(disp_pool_backlog_limit) + 128);

    // Room comes back only for a read that took it
    park_room_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(park_room_q[sub]) <= PARK_STRIPES) && (32'(park_jobs_q[sub]) <= PARK_JOBS));
  end

  // A read may queue behind a read, a fill only goes to a free decoder
  assign_to_free_decoder_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid && (take_fill || !QUEUED) |->
      (busy_q & (DECODERS'(1) << pool_disp_decoder)) == '0);

  assign_to_spare_decoder_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid |->
      ((queued_q | fill_busy_q) & (DECODERS'(1) << pool_disp_decoder)) == '0);

  queued_behind_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) (queued_q & ~busy_q) == '0);

  nothing_behind_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n) (queued_q & fill_busy_q) == '0);

  done_from_busy_decoder_a :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_pool_done & ~busy_q) == '0);

  // A fill passes a waiting read only when it is starving
  fill_yields_to_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid && take_fill && reads_waiting |-> starving_q);

  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pool_read_valid && !disp_pool_read_ready |=> disp_pool_read_valid);

  fill_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pool_fill_valid && !disp_pool_fill_ready |=> disp_pool_fill_valid);

  offer_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) pool_disp_valid |-> pool_disp_ready);

  offer_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid && !pool_disp_ready && !$past(
      !rst_n
  ) |=> pool_disp_valid);

endmodule
