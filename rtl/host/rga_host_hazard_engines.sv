// Entry-changing operations of the hazard table. A commit, zero-range step
// or poison request placed at stage H waits here, one engine each, for the
// reads of its page placed before it to resolve, and then executes on the
// op lane ahead of new requests. Each engine keeps its slot index, so its
// counts are read without a lookup. A poison request that finds its raw page
// on the failing slab executes a second time, to reserve and mark the
// page's frame for the fill and eviction that convert the page.
module rga_host_hazard_engines
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input  logic               clk,
    input  logic               rst_n,
    // Placement at H
    input  logic               lane_engine_commit_place_h,
    input  evict_commit_t      lane_engine_commit_h,
    input  logic               lane_engine_zero_place_h,
    input  page_t              lane_engine_zero_page_h,
    input  logic               lane_engine_poison_place_h,
    input  page_t              lane_engine_poison_page_h,
    input  sub_t               lane_engine_poison_sub_h,
    input  stripe_addr_t       lane_engine_poison_stripe_h,
    input  slot_t              lane_engine_slot_h,
    input  logic               lane_engine_generation_h,
    input  logic               lane_engine_barrier_h,
    input  logic               reader_poison_held_h,
    input  epoch_t             reader_poison_epoch_h,
    input  frame_bank_t        lane_engine_read_bank_h,
    // Execution
    input  haz_slot_t          slot_engine_state          [SLOTS],
    input  logic               lane_engine_credit_h,
    input  logic               pbuf_haz_frame_ready,
    input  logic               window_engine_zero_recent_h,
    output logic               engine_lane_commit_exec_h,
    output logic               engine_lane_poison_exec_h,
    output logic               engine_lane_zero_exec_h,
    output haz_op_t            engine_lane_op_h,
    output logic               haz_csr_zero_done,
    // Poison completion and the epoch it holds
    input  logic               map_haz_poison_done,
    input  logic               map_haz_poison_convert,
    output logic               poison_reader_release_valid,
    input  logic               poison_reader_release_ready,
    output haz_commit_engine_t engine_commit_q,
    output haz_zero_engine_t   engine_zero_q,
    output haz_poison_engine_t engine_poison_q
);

  unresolved_t [GENERATIONS-1:0] commit_unresolved;
  unresolved_t [GENERATIONS-1:0] zero_unresolved;
  unresolved_t [GENERATIONS-1:0] poison_unresolved;
  logic commit_drained;

  // Engine state by slot index
  assign commit_unresolved = slot_engine_state[engine_commit_q.slot].unresolved;
  assign zero_unresolved = slot_engine_state[engine_zero_q.slot].unresolved;
  assign poison_unresolved = slot_engine_state[engine_poison_q.slot].unresolved;

  // Execution, commit first
  // A commit placed behind a pending zero-range step or poison request
  // cannot open a generation of its own, so it waits for both and drains
  // its page of new reads meanwhile. Without the drain, a read of the page
  // in every cycle keeps both counts above zero, and the commit and the
  // poison request waiting for it never run.
  assign commit_drained = engine_commit_q.wait_all ? (commit_unresolved == '0) :
      (commit_unresolved[engine_commit_q.wait_generation] == '0);
  assign engine_lane_commit_exec_h = engine_commit_q.valid && commit_drained &&
      lane_engine_credit_h;
  assign engine_lane_poison_exec_h = !engine_lane_commit_exec_h && engine_poison_q.valid &&
      ((!engine_poison_q.issued && (poison_unresolved[engine_poison_q.wait_generation] == '0)) ||
       engine_poison_q.convert) &&
      !slot_engine_state[engine_poison_q.slot].evict && lane_engine_credit_h &&
      pbuf_haz_frame_ready;
  assign engine_lane_zero_exec_h = !engine_lane_commit_exec_h && !engine_lane_poison_exec_h &&
      engine_zero_q.valid && (zero_unresolved[engine_zero_q.wait_generation] == '0) &&
      !slot_engine_state[engine_zero_q.slot].evict && !window_engine_zero_recent_h &&
      lane_engine_credit_h;

  // Stage A payload of the executing engine
  always_comb begin
    engine_lane_op_h = '0;
    if (engine_lane_commit_exec_h) begin
      engine_lane_op_h.kind  = HAZ_OP_EVICT_COMMIT;
      engine_lane_op_h.page  = engine_commit_q.commit.page;
      engine_lane_op_h.frame = engine_commit_q.commit.frame;
      engine_lane_op_h.entry = engine_commit_q.commit.entry;
    end else if (engine_lane_poison_exec_h && engine_poison_q.convert) begin
      // The reservation writes no byte, and its line takes a bank other
      // than that of the read the lane may place beside it
      engine_lane_op_h.kind = HAZ_OP_CONVERT;
      engine_lane_op_h.page = engine_poison_q.page;
      engine_lane_op_h.line = line_t'({
        lane_engine_read_bank_h[FRAME_BANK_WIDTH-1:1], !lane_engine_read_bank_h[0]
      });
    end else if (engine_lane_poison_exec_h) begin
      engine_lane_op_h.kind = HAZ_OP_POISON;
      engine_lane_op_h.page = engine_poison_q.page;
      engine_lane_op_h.sub = engine_poison_q.sub;
      engine_lane_op_h.start_stripe = engine_poison_q.start_stripe;
    end else begin
      engine_lane_op_h.kind = HAZ_OP_ZERO;
      engine_lane_op_h.page = engine_zero_q.page;
    end
  end

  // Commit engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_commit_q <= '0;
    end else if (lane_engine_commit_place_h) begin
      engine_commit_q.valid <= 1'b1;
      engine_commit_q.slot <= lane_engine_slot_h;
      engine_commit_q.wait_generation <= lane_engine_generation_h;
      engine_commit_q.wait_all <= lane_engine_barrier_h;
      engine_commit_q.commit <= lane_engine_commit_h;
    end else if (engine_lane_commit_exec_h) begin
      engine_commit_q.valid <= 1'b0;
    end
  end

  // Zero-range engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_zero_q <= '0;
    end else if (lane_engine_zero_place_h) begin
      engine_zero_q.valid <= 1'b1;
      engine_zero_q.slot <= lane_engine_slot_h;
      engine_zero_q.wait_generation <= lane_engine_generation_h;
      engine_zero_q.page <= lane_engine_zero_page_h;
    end else if (engine_lane_zero_exec_h) begin
      engine_zero_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_csr_zero_done <= 1'b0;
    end else begin
      haz_csr_zero_done <= engine_lane_zero_exec_h;
    end
  end

  // Poison engine
  // It stays busy after issue until rga_map has applied or logged the
  // request, and on a raw page until the frame reservation has executed.
  // It then hands back the failed reader's epoch.
  assign poison_reader_release_valid = engine_poison_q.valid && engine_poison_q.done &&
      !engine_poison_q.convert && engine_poison_q.epoch_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_poison_q <= '0;
    end else if (lane_engine_poison_place_h) begin
      engine_poison_q.valid <= 1'b1;
      engine_poison_q.issued <= 1'b0;
      engine_poison_q.done <= 1'b0;
      engine_poison_q.convert <= 1'b0;
      engine_poison_q.slot <= lane_engine_slot_h;
      engine_poison_q.wait_generation <= lane_engine_generation_h;
      engine_poison_q.epoch_held <= reader_poison_held_h;
      engine_poison_q.epoch <= reader_poison_epoch_h;
      engine_poison_q.page <= lane_engine_poison_page_h;
      engine_poison_q.sub <= lane_engine_poison_sub_h;
      engine_poison_q.start_stripe <= lane_engine_poison_stripe_h;
    end else begin
      if (engine_lane_poison_exec_h) begin
        engine_poison_q.issued  <= 1'b1;
        engine_poison_q.convert <= 1'b0;
      end
      if (map_haz_poison_done) begin
        engine_poison_q.done    <= 1'b1;
        engine_poison_q.convert <= map_haz_poison_convert;
      end
      if (engine_poison_q.done && !engine_poison_q.convert &&
          (!engine_poison_q.epoch_held || poison_reader_release_ready)) begin
        engine_poison_q.valid <= 1'b0;
      end
    end
  end

endmodule
