// Crossbar from the read-side integrity outputs to the LZ4 and Deflate
// decoder slots. A slot takes beats of one job at a time and its job's
// stripes come from one subchannel, so at most one subchannel addresses a
// slot in any cycle. Every slot queues a whole chunk, so a decoder that
// takes its input slower than the stripes come never holds its subchannel's
// output. Every slot output is registered, which keeps the route decode and
// the select off the decoders' inputs and the decoders' readies off the
// integrity units.
module rga_top_memory_xbar
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG           = CFG_DEFAULT,
    localparam int unsigned SUBS          = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS     = CFG.lz4_decoders,
    localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Integrity side
    input  logic                             sub_xbar_beat_valid    [         SUBS],
    output logic                             xbar_sub_beat_ready    [         SUBS],
    input  dec_beat_t                        sub_xbar_beat          [         SUBS],
    input  rd_route_t                        sub_xbar_beat_route    [         SUBS],
    input  logic                             sub_xbar_verdict_valid [         SUBS],
    input  seg_verdict_t                     sub_xbar_verdict       [         SUBS],
    input  rd_route_t                        sub_xbar_verdict_route [         SUBS],
    // LZ4 decoders
    input  logic         [    LZ4_SLOTS-1:0] jobs_lzd_open,
    input  ticket_t                          jobs_lzd_ticket        [    LZ4_SLOTS],
    output logic                             xbar_lzd_beat_valid    [    LZ4_SLOTS],
    input  logic                             lzd_xbar_beat_ready    [    LZ4_SLOTS],
    output dec_beat_t                        xbar_lzd_beat          [    LZ4_SLOTS],
    output logic                             xbar_lzd_verdict_valid [    LZ4_SLOTS],
    output seg_verdict_t                     xbar_lzd_verdict       [    LZ4_SLOTS],
    // Deflate slots
    input  logic         [DEFLATE_SLOTS-1:0] deflate_xbar_open,
    input  ticket_t                          deflate_xbar_ticket    [DEFLATE_SLOTS],
    output logic                             xbar_infl_beat_valid   [DEFLATE_SLOTS],
    input  logic                             infl_xbar_beat_ready   [DEFLATE_SLOTS],
    output dec_beat_t                        xbar_infl_beat         [DEFLATE_SLOTS],
    output logic                             xbar_infl_verdict_valid[DEFLATE_SLOTS],
    output seg_verdict_t                     xbar_infl_verdict      [DEFLATE_SLOTS]
);

  localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1;
  localparam int unsigned DEFLATE_INDEX_WIDTH = (DEFLATE_SLOTS > 1) ? $clog2(DEFLATE_SLOTS) : 1;

  logic [SUBS-1:0] beat_select[LZ4_SLOTS];
  logic [SUBS-1:0] verdict_select[LZ4_SLOTS];
  logic [SUBS-1:0] deflate_beat_select[DEFLATE_SLOTS];
  logic [SUBS-1:0] deflate_verdict_select[DEFLATE_SLOTS];

  // Selects per slot
  always_comb begin
    for (int slot = 0; slot < LZ4_SLOTS; slot++) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        beat_select[slot][sub] = sub_xbar_beat_valid[sub] && !sub_xbar_beat_route[sub].deflate &&
            (LZ4_INDEX_WIDTH'(sub_xbar_beat_route[sub].decoder) == LZ4_INDEX_WIDTH'(slot));
        verdict_select[slot][sub] = sub_xbar_verdict_valid[sub] &&
            !sub_xbar_verdict_route[sub].deflate &&
            (LZ4_INDEX_WIDTH'(sub_xbar_verdict_route[sub].decoder) == LZ4_INDEX_WIDTH'(slot)) &&
            (ticket_t'(sub_xbar_verdict_route[sub].tag) == jobs_lzd_ticket[slot]);
      end
    end
    for (int slot = 0; slot < DEFLATE_SLOTS; slot++) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        deflate_beat_select[slot][sub] = sub_xbar_beat_valid[sub] &&
            sub_xbar_beat_route[sub].deflate &&
            (DEFLATE_INDEX_WIDTH'(sub_xbar_beat_route[sub].decoder) ==
             DEFLATE_INDEX_WIDTH'(slot));
        deflate_verdict_select[slot][sub] = sub_xbar_verdict_valid[sub] &&
            sub_xbar_verdict_route[sub].deflate &&
            (DEFLATE_INDEX_WIDTH'(sub_xbar_verdict_route[sub].decoder) ==
             DEFLATE_INDEX_WIDTH'(slot)) &&
            (ticket_t'(sub_xbar_verdict_route[sub].tag) == deflate_xbar_ticket[slot]);
      end
    end
  end

  // Slot inputs, an OR over one-hot selects
  logic lzd_in_valid[LZ4_SLOTS];
  logic lzd_in_ready[LZ4_SLOTS];
  dec_beat_t lzd_in_beat[LZ4_SLOTS];
  logic lzd_in_verdict_valid[LZ4_SLOTS];
  seg_verdict_t lzd_in_verdict[LZ4_SLOTS];
  logic infl_in_valid[DEFLATE_SLOTS];
  logic infl_in_ready[DEFLATE_SLOTS];
  dec_beat_t infl_in_beat[DEFLATE_SLOTS];
  logic infl_in_verdict_valid[DEFLATE_SLOTS];
  seg_verdict_t infl_in_verdict[DEFLATE_SLOTS];

  always_comb begin
    for (int slot = 0; slot < LZ4_SLOTS; slot++) begin
      lzd_in_valid[slot] = (beat_select[slot] != '0);
      lzd_in_beat[slot] = '0;
      lzd_in_verdict[slot] = '0;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (beat_select[slot][sub]) begin
          lzd_in_beat[slot] = lzd_in_beat[slot] | sub_xbar_beat[sub];
        end
        if (verdict_select[slot][sub]) begin
          lzd_in_verdict[slot] = lzd_in_verdict[slot] | sub_xbar_verdict[sub];
        end
      end
      // A verdict that trails a finished job (an empty last segment) is
      // dropped rather than handed to the decoder's next job, by the
      // ticket and by the job still being open
      lzd_in_verdict_valid[slot] = (verdict_select[slot] != '0) && jobs_lzd_open[slot];
    end
    for (int slot = 0; slot < DEFLATE_SLOTS; slot++) begin
      infl_in_valid[slot] = (deflate_beat_select[slot] != '0);
      infl_in_beat[slot] = '0;
      infl_in_verdict[slot] = '0;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (deflate_beat_select[slot][sub]) begin
          infl_in_beat[slot] = infl_in_beat[slot] | sub_xbar_beat[sub];
        end
        if (deflate_verdict_select[slot][sub]) begin
          infl_in_verdict[slot] = infl_in_verdict[slot] | sub_xbar_verdict[sub];
        end
      end
      infl_in_verdict_valid[slot] = (deflate_verdict_select[slot] != '0) && deflate_xbar_open[slot];
    end
  end

  // Ready back to each subchannel
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      xbar_sub_beat_ready[sub] = 1'b0;
      for (int slot = 0; slot < LZ4_SLOTS; slot++) begin
        if (beat_select[slot][sub] && lzd_in_ready[slot]) begin
          xbar_sub_beat_ready[sub] = 1'b1;
        end
      end
      for (int slot = 0; slot < DEFLATE_SLOTS; slot++) begin
        if (deflate_beat_select[slot][sub] && infl_in_ready[slot]) begin
          xbar_sub_beat_ready[sub] = 1'b1;
        end
      end
    end
  end

  // Output registers
  for (genvar slot = 0; slot < LZ4_SLOTS; slot++) begin : g_lzd
    rga_top_memory_xbar_slot #(
        .BEAT_DEPTH(LZ4_BEAT_DEPTH),
        .VERDICT_DEPTH(LZ4_VERDICT_DEPTH)
    ) stage (
        .clk(clk),
        .rst_n(rst_n),
        .xbar_slot_beat_valid(lzd_in_valid[slot]),
        .slot_xbar_beat_ready(lzd_in_ready[slot]),
        .xbar_slot_beat(lzd_in_beat[slot]),
        .xbar_slot_verdict_valid(lzd_in_verdict_valid[slot]),
        .xbar_slot_verdict(lzd_in_verdict[slot]),
        .xbar_slot_verdict_ticket(jobs_lzd_ticket[slot]),
        .jobs_slot_open(jobs_lzd_open[slot]),
        .jobs_slot_ticket(jobs_lzd_ticket[slot]),
        .slot_dec_beat_valid(xbar_lzd_beat_valid[slot]),
        .dec_slot_beat_ready(lzd_xbar_beat_ready[slot]),
        .slot_dec_beat(xbar_lzd_beat[slot]),
        .slot_dec_verdict_valid(xbar_lzd_verdict_valid[slot]),
        .slot_dec_verdict(xbar_lzd_verdict[slot])
    );
  end

  for (genvar slot = 0; slot < DEFLATE_SLOTS; slot++) begin : g_infl
    rga_top_memory_xbar_slot #(
        .BEAT_DEPTH(DEFLATE_BEAT_DEPTH),
        .VERDICT_DEPTH(DEFLATE_VERDICT_DEPTH)
    ) stage (
        .clk(clk),
        .rst_n(rst_n),
        .xbar_slot_beat_valid(infl_in_valid[slot]),
        .slot_xbar_beat_ready(infl_in_ready[slot]),
        .xbar_slot_beat(infl_in_beat[slot]),
        .xbar_slot_verdict_valid(infl_in_verdict_valid[slot]),
        .xbar_slot_verdict(infl_in_verdict[slot]),
        .xbar_slot_verdict_ticket(deflate_xbar_ticket[slot]),
        .jobs_slot_open(deflate_xbar_open[slot]),
        .jobs_slot_ticket(deflate_xbar_ticket[slot]),
        .slot_dec_beat_valid(xbar_infl_beat_valid[slot]),
        .dec_slot_beat_ready(infl_xbar_beat_ready[slot]),
        .slot_dec_beat(xbar_infl_beat[slot]),
        .slot_dec_verdict_valid(xbar_infl_verdict_valid[slot]),
        .slot_dec_verdict(xbar_infl_verdict[slot])
    );
  end

endmodule
