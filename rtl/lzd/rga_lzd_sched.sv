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
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      job_sched_clear,
    input  logic                                                      out_sched_enable,
    input  logic                                                      restart_sched_load,
    input  length_t                                                   restart_sched_out_len,
    input  pos_t                                                      stream_write_pos,
    input  logic        [SEQ_COUNT_WIDTH-1:0]                         queue_count,
    input  lzd_seq_t    [          SLOTS-1:0]                         queue_sched_head,
    output slot_count_t                                               sched_queue_pop,
    output pos_t                                                      sched_restart_out_pos,
    output logic                                                      sched_restart_halted,
    output logic                                                      sched_stream_read,
    output logic        [          SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] sched_stream_read_start,
    output logic                                                      sched_lanes_valid_sc,
    output lzd_plan_t                                                 sched_lanes_plan_sc
);

  // Lengths are compared against the room left in the cycle, which is at
  // most 32, so they are cut to six bits with everything above 32 as 33
  localparam int unsigned ROOM_WIDTH = LANE_COUNT_WIDTH;
  localparam int unsigned SUM_WIDTH = ROOM_WIDTH + SLOT_WIDTH;

  typedef logic [ROOM_WIDTH-1:0] room_t;
  typedef logic [SUM_WIDTH-1:0] sum_t;

  localparam room_t LANES_ROOM = room_t'(LANES);

  function automatic room_t saturate(input length_t value);
    return (value > length_t'(LANES)) ? room_t'(LANES + 1) : room_t'(value);
  endfunction

  function automatic room_t smaller(input room_t first, input room_t second);
    return (first < second) ? first : second;
  endfunction

  length_t consumed_sc;
  length_t consumed_room_sc;
  pos_t out_pos_sc;
  logic halted_sc;

  lzd_seq_t [SLOTS-1:0] seq;
  logic [SLOTS-1:0] valid;
  logic [SLOTS-1:0] used;
  logic [SLOTS-1:0] done;
  room_t [SLOTS-1:0] take;
  room_t [SLOTS-1:0] lit;
  room_t [SLOTS-1:0] length_sat;
  room_t [SLOTS-1:0] reach_sat;
  room_t [SLOTS-1:0] literal_left_sat;
  sum_t [SLOTS:0] prior;
  length_t literal_done_head;
  length_t length_head;
  logic fits_head;
  room_t rest_head;
  length_t literal_left_head;
  length_t [SLOTS-1:0] available;
  logic fire;
  logic run;
  length_t consumed_next;
  pos_t out_pos_next;
  slot_count_t done_count;
  lzd_plan_t plan;

  assign seq = queue_sched_head;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      valid[slot] = queue_count > SEQ_COUNT_WIDTH'(slot);
    end
  end

  // Head sequence, partly done. Whether its rest fits in the cycle is a
  // compare against consumed + 32, which is kept in a register, and a rest
  // that fits is exact in its low six bits, so no 13-bit subtract sits in
  // front of the sums below.
  assign literal_done_head = (consumed_sc < seq[0].literal_len) ? consumed_sc : seq[0].literal_len;
  assign length_head = seq[0].open ? seq[0].literal_len : seq[0].total_len;
  assign fits_head = (length_head <= consumed_room_sc);
  assign rest_head = room_t'(length_head[ROOM_WIDTH-1:0] - consumed_sc[ROOM_WIDTH-1:0]);
  assign literal_left_head = seq[0].literal_len - literal_done_head;

  // Bytes each sequence could give this cycle. An open sequence gives only
  // the literals that have arrived.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot == 0) begin
        length_sat[slot] = fits_head ? rest_head : room_t'(LANES + 1);
        available[slot] = length_t'(stream_write_pos - seq[slot].literal_pos) - consumed_sc;
        literal_left_sat[slot] = saturate(literal_left_head);
      end else begin
        length_sat[slot] = saturate(seq[slot].open ? seq[slot].literal_len : seq[slot].total_len);
        available[slot] = length_t'(stream_write_pos - seq[slot].literal_pos);
        literal_left_sat[slot] = saturate(seq[slot].literal_len);
      end
      reach_sat[slot] = seq[slot].open ? smaller(length_sat[slot], saturate(available[slot])) :
          length_sat[slot];
    end
  end

  // Greedy fill. Sequence k starts only when every one before it ends in
  // this cycle, so the room it finds is 32 less the lengths before it, and
  // those sums are formed side by side instead of slot after slot. A later
  // slot is only used when the head fits, so its sums take the head's short
  // rest.
  always_comb begin
    prior[0] = '0;
    for (int slot = 1; slot <= SLOTS; slot++) begin
      prior[slot] = sum_t'(rest_head);
      for (int earlier = 1; earlier < slot; earlier++) begin
        prior[slot] = prior[slot] + sum_t'(length_sat[earlier]);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot == 0) begin
        used[slot] = valid[slot];
        done[slot] = used[slot] && !seq[slot].open && !seq[slot].error && fits_head;
      end else begin
        used[slot] = done[slot-1] && valid[slot] && !seq[slot].error && !seq[slot-1].final_seq;
        done[slot] = used[slot] && !seq[slot].open && (prior[slot+1] <= sum_t'(LANES));
      end
      take[slot] = !used[slot] ? '0 : smaller(reach_sat[slot], LANES_ROOM - room_t'(prior[slot]));
      lit[slot]  = smaller(literal_left_sat[slot], take[slot]);
    end
  end

  // Pops, and what is left of the first sequence not done
  always_comb begin
    done_count   = '0;
    out_pos_next = out_pos_sc;
    for (int slot = 0; slot < SLOTS; slot++) begin
      out_pos_next = out_pos_next + pos_t'(take[slot]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (done[slot]) begin
        done_count = slot_count_t'(slot + 1);
      end
    end
    if (!done[0]) begin
      consumed_next = consumed_sc + length_t'(take[0]);
    end else begin
      consumed_next = '0;
      for (int slot = 1; slot < SLOTS; slot++) begin
        if (done[slot-1] && used[slot] && !done[slot]) begin
          consumed_next = length_t'(take[slot]);
        end
      end
    end
  end

  // A pop needs the head done, and a done head always fires, so the pop
  // does not wait for the take of an open head
  assign run = valid[0] && out_sched_enable && !halted_sc;
  assign fire = run && ((take[0] != '0) || done[0] || seq[0].error);
  assign sched_queue_pop = run ? done_count : '0;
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

  // Literal windows of the plan, read from the stream RAM copies together
  // with the plan register's load
  assign sched_stream_read = valid[0];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      sched_stream_read_start[slot] = plan.slot[slot].literal_pos[STREAM_INDEX_WIDTH-1:0];
    end
  end

  // Scheduler state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_sc <= '0;
      consumed_room_sc <= length_t'(LANES);
      out_pos_sc <= '0;
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else if (job_sched_clear) begin
      consumed_sc <= '0;
      consumed_room_sc <= length_t'(LANES);
      out_pos_sc <= '0;
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else if (restart_sched_load) begin
      consumed_sc <= '0;
      consumed_room_sc <= length_t'(LANES);
      out_pos_sc <= pos_t'(restart_sched_out_len);
      halted_sc <= 1'b0;
      sched_lanes_valid_sc <= 1'b0;
    end else begin
      sched_lanes_valid_sc <= fire;
      if (fire) begin
        consumed_sc <= consumed_next;
        consumed_room_sc <= consumed_next + length_t'(LANES);
        out_pos_sc <= out_pos_next;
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
