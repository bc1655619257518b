// LZ4 decoder cycle scheduler
//
// Each cycle takes up to 32 output bytes from at most four sequences, greedily,
// which is the decoder cycle model itself. The head sequence may be partly
// done from earlier cycles. A sequence whose match is still being parsed
// (open) can only give the literal bytes that have already arrived, and it
// ends the cycle.
module rga_lzd_sched
  import rga_lzd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              job_sched_clear,
    input  logic                              out_sched_enable,
    input  logic                              restart_sched_load,
    input  length_t                           restart_sched_out_len,
    input  pos_t                              stream_write_pos,
    input  logic        [SEQ_COUNT_WIDTH-1:0] queue_count,
    input  lzd_seq_t    [          SLOTS-1:0] queue_sched_head,
    output slot_count_t                       sched_queue_pop,
    output pos_t                              sched_restart_out_pos,
    output logic                              sched_restart_halted,
    output logic                              sched_lanes_valid_sc,
    output lzd_plan_t                         sched_lanes_plan_sc
);

  localparam length_t LANES_LENGTH = length_t'(LANES);

  length_t consumed_sc;
  pos_t out_pos_sc;
  logic halted_sc;

  lzd_seq_t [SLOTS-1:0] seq;
  logic [SLOTS-1:0] valid;
  logic [SLOTS-1:0] used;
  logic [SLOTS-1:0] done;
  length_t [SLOTS-1:0] take;
  length_t [SLOTS-1:0] lit;
  length_t literal_done_head;
  length_t remaining_head;
  logic fire;
  length_t consumed_next;
  length_t total_take;
  slot_count_t done_count;
  lzd_plan_t plan;

  assign seq = queue_sched_head;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      valid[slot] = queue_count > SEQ_COUNT_WIDTH'(slot);
    end
  end

  // Head sequence, partly done
  assign literal_done_head = (consumed_sc < seq[0].literal_len) ? consumed_sc : seq[0].literal_len;
  assign remaining_head = (seq[0].open ? seq[0].literal_len : seq[0].total_len) - consumed_sc;

  // Greedy fill: each sequence starts only when the one before it ends in
  // this cycle, and takes what is left of the 32 lanes
  always_comb begin
    length_t room;
    length_t reach;
    length_t available;
    length_t literal_left;
    logic previous_done;
    logic previous_final;
    room = LANES_LENGTH;
    previous_done = 1'b0;
    previous_final = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot == 0) begin
        used[slot] = valid[slot];
        available = length_t'(stream_write_pos - seq[slot].literal_pos) - consumed_sc;
        reach = remaining_head;
        literal_left = (consumed_sc < seq[slot].literal_len) ? seq[slot].literal_len - consumed_sc : '0;
      end else begin
        used[slot] = previous_done && valid[slot] && !seq[slot].error && !previous_final;
        available = length_t'(stream_write_pos - seq[slot].literal_pos);
        reach = seq[slot].open ? seq[slot].literal_len : seq[slot].total_len;
        literal_left = seq[slot].literal_len;
      end
      if (seq[slot].open && (available < reach)) begin
        reach = available;
      end
      take[slot] = !used[slot] ? '0 : ((reach < room) ? reach : room);
      lit[slot]  = (literal_left < take[slot]) ? literal_left : take[slot];
      if (slot == 0) begin
        done[slot] = used[slot] && !seq[slot].open && !seq[slot].error && (remaining_head <= room);
        room = room - (done[slot] ? remaining_head : room);
      end else begin
        done[slot] = used[slot] && !seq[slot].open && (seq[slot].total_len <= room);
        room = room - (done[slot] ? seq[slot].total_len : room);
      end
      previous_done  = done[slot];
      previous_final = seq[slot].final_seq;
    end
  end

  // Pops, and what is left of the first sequence not done
  always_comb begin
    done_count = '0;
    total_take = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      total_take = total_take + take[slot];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (done[slot]) begin
        done_count = slot_count_t'(slot + 1);
      end
    end
    if (!done[0]) begin
      consumed_next = consumed_sc + take[0];
    end else begin
      consumed_next = '0;
      for (int slot = 1; slot < SLOTS; slot++) begin
        if (done[slot-1] && used[slot] && !done[slot]) begin
          consumed_next = take[slot];
        end
      end
    end
  end

  assign fire = valid[0] && out_sched_enable && !halted_sc &&
      ((take[0] != '0) || done[0] || seq[0].error);
  assign sched_queue_pop = fire ? done_count : '0;
  assign sched_restart_out_pos = out_pos_sc;
  assign sched_restart_halted = halted_sc;

  // Plan for the lanes stage
  always_comb begin
    plan = '0;
    plan.error = seq[0].error;
    plan.out_pos = out_pos_sc;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (done[slot] && seq[slot].final_seq) begin
        plan.last = 1'b1;
      end
      plan.slot[slot].lit = lane_count_t'(lit[slot]);
      plan.slot[slot].match = lane_count_t'(take[slot] - lit[slot]);
      plan.slot[slot].literal_pos = seq[slot].literal_pos;
      plan.slot[slot].offset = seq[slot].offset;
      plan.slot[slot].seg = seq[slot].seg;
    end
    plan.slot[0].literal_pos = seq[0].literal_pos + pos_t'(consumed_sc);
    plan.release_pos = seq[0].literal_pos + pos_t'(literal_done_head);
    if (seq[0].error) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        plan.slot[slot].lit   = '0;
        plan.slot[slot].match = '0;
      end
    end
  end

  // Scheduler state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_sc <= '0;
      out_pos_sc <= '0;
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else if (job_sched_clear) begin
      consumed_sc <= '0;
      out_pos_sc <= '0;
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else if (restart_sched_load) begin
      consumed_sc <= '0;
      out_pos_sc <= pos_t'(restart_sched_out_len);
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else begin
      sched_lanes_valid_sc <= fire;
      if (fire) begin
        consumed_sc <= consumed_next;
        out_pos_sc  <= out_pos_sc + pos_t'(total_take);
        if (seq[0].error || plan.last) begin
          halted_sc <= 1'b1;
        end
      end
    end
  end

  // The plan loads whenever a sequence is waiting, because the late fire
  // decision would otherwise drive the enable of every plan bit
  always_ff @(posedge clk) begin
    if (valid[0]) begin
      sched_lanes_plan_sc <= plan;
    end
  end

endmodule
