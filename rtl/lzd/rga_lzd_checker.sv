// rga_lzd handshake and invariant checks
module rga_lzd_checker
  import rga_lzd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       disp_lzd_job_valid,
    input logic                                       lzd_disp_job_ready,
    input lzd_job_t                                   disp_lzd_job,
    input logic                                       integ_lzd_beat_valid,
    input logic                                       lzd_integ_beat_ready,
    input rga_pkg::dec_beat_t                         integ_lzd_beat,
    input logic                                       lzd_host_line_valid,
    input logic                                       host_lzd_line_ready,
    input rga_pkg::dec_line_t                         lzd_host_line,
    input logic                                       lzd_pbuf_fill_valid,
    input logic                                       pbuf_lzd_fill_ready,
    input lzd_fill_line_t                             lzd_pbuf_fill,
    input logic                                       job_active,
    input lzd_job_t                                   job,
    input pos_t                                       stream_write_pos,
    input pos_t                                       release_pos,
    input logic               [  SEQ_COUNT_WIDTH-1:0] queue_count,
    input logic               [            SLOTS-1:0] parse_queue_push_f,
    input slot_count_t                                sched_queue_pop,
    input logic                                       sched_lanes_valid_sc,
    input lzd_plan_t                                  sched_lanes_plan_sc,
    input window_t                                    pick_mark_window,
    input logic               [WINDOW_SLOT_WIDTH-1:0] pick_stream_slot,
    input lzd_pick_t          [            SLOTS-1:0] pick_parse_token,
    input slot_count_t                                parse_pick_take,
    input slot_count_t                                pick_parse_take,
    input logic                                       lanes_gather_valid_ln,
    input logic                                       gather_out_line_valid_wb,
    input logic                                       restart_hold,
    input logic                                       restart_taken,
    input logic                                       restart_load
);

  int unsigned plan_lanes;

  // Partners hold a request until it is taken
  job_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_lzd_job_valid && !lzd_disp_job_ready |=> disp_lzd_job_valid && $stable(
      disp_lzd_job
  ));

  beat_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lzd_beat_valid && !lzd_integ_beat_ready |=> integ_lzd_beat_valid && $stable(
      integ_lzd_beat
  ));

  beat_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lzd_beat_valid |-> integ_lzd_beat.count <= 7'(BEAT_BYTES));

  // The decoder holds its lines the same way
  host_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_host_line_valid && !host_lzd_line_ready |=> lzd_host_line_valid && $stable(
      lzd_host_line
  ));

  fill_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_pbuf_fill_valid && !pbuf_lzd_fill_ready |=> lzd_pbuf_fill_valid && $stable(
      lzd_pbuf_fill
  ));

  // Nothing moves outside a job, and each output matches the job kind
  idle_no_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_active |-> !lzd_integ_beat_ready && !lzd_host_line_valid && !lzd_pbuf_fill_valid);

  host_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_host_line_valid |-> job.kind == LZD_HOST_READ);

  fill_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_pbuf_fill_valid |-> job.kind == LZD_FILL);

  // One host line per job, fill lines in order from the chunk's first line
  logic host_line_sent;
  rga_pkg::line_t fill_next_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_line_sent <= 1'b0;
      fill_next_line <= '0;
    end else if (disp_lzd_job_valid && lzd_disp_job_ready) begin
      host_line_sent <= 1'b0;
      fill_next_line <= disp_lzd_job.first_line;
    end else begin
      if (lzd_host_line_valid && host_lzd_line_ready) begin
        host_line_sent <= 1'b1;
      end
      if (lzd_pbuf_fill_valid && pbuf_lzd_fill_ready) begin
        fill_next_line <= fill_next_line + 1'b1;
      end
    end
  end

  one_host_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_host_line_valid |-> !host_line_sent && lzd_host_line.line == job.req_line);

  fill_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzd_pbuf_fill_valid |-> lzd_pbuf_fill.line == fill_next_line);

  // Stream buffer never overwrites a byte still needed
  stream_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active |-> (stream_write_pos - release_pos) <= pos_t'(STREAM_BYTES));

  // Sequence queue
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= SEQ_COUNT_WIDTH'(SEQ_QUEUE_DEPTH));

  queue_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sched_queue_pop) <= 32'(queue_count));

  queue_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(queue_count) + 32'($countones(
      parse_queue_push_f
  ))) <= SEQ_QUEUE_DEPTH);

  // Pushes fill the lowest slots
  push_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((parse_queue_push_f + 1'b1) & parse_queue_push_f) == '0);

  // Picked tokens come in stream order, and the parser takes only those
  logic picks_ordered;

  always_comb begin
    picks_ordered = 1'b1;
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (pick_parse_token[slot].valid && (!pick_parse_token[slot-1].valid ||
                                           pick_parse_token[slot].pos <= pick_parse_token[slot-1].pos)) begin
        picks_ordered = 1'b0;
      end
    end
  end

  picks_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n) picks_ordered);

  take_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_pick_take != '0 |-> pick_parse_token[parse_pick_take-1'b1].valid);

  // The pick's copy of the take, which moves the cursor, is the parser's
  take_agrees_a :
  assert property (@(posedge clk) disable iff (!rst_n) pick_parse_take == parse_pick_take);

  // The pick's region lies inside the block of summaries built for it
  logic [WINDOW_SLOT_WIDTH-1:0] pick_block_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_block_slot <= '0;
    end else begin
      pick_block_slot <= pick_stream_slot;
    end
  end

  pick_in_block_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      WINDOW_SLOT_WIDTH'(pick_mark_window[WINDOW_SLOT_WIDTH-1:0] - pick_block_slot) <=
      WINDOW_SLOT_WIDTH'(BLOCK_WINDOWS - 2));

  // A restart beat is taken only after the rewind, and the rewind loads the
  // decoder only once the executor pipeline is empty
  restart_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_hold |-> !lzd_integ_beat_ready);

  restart_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lzd_beat_valid && lzd_integ_beat_ready && integ_lzd_beat.restart |-> restart_taken);

  restart_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_load |-> !sched_lanes_valid_sc && !lanes_gather_valid_ln && !gather_out_line_valid_wb);

  // A cycle plan never exceeds the cycle model's limits
  always_comb begin
    plan_lanes = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      plan_lanes = plan_lanes + 32'(sched_lanes_plan_sc.slot[slot].lit) +
          32'(sched_lanes_plan_sc.slot[slot].match);
    end
  end

  plan_width_a :
  assert property (@(posedge clk) disable iff (!rst_n) sched_lanes_valid_sc |-> plan_lanes <= LANES);

endmodule
