// LZ4 decoder cycle scheduler
//
// Each cycle takes up to 32 output bytes from at most two sequences, greedily,
// which is the decoder cycle model itself. The head sequence may be partly
// done from earlier cycles. A sequence whose match is still being parsed
// (open) can only give the literal bytes that have already arrived.
module rga_lzd_sched
  import rga_lzd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            job_sched_clear,
    input  logic                            out_sched_enable,
    input  pos_t                            stream_write_pos,
    input  logic      [SEQ_COUNT_WIDTH-1:0] queue_count,
    input  lzd_seq_t  [                1:0] queue_sched_head,
    output logic      [                1:0] sched_queue_pop,
    output logic                            sched_lanes_valid_sc,
    output lzd_plan_t                       sched_lanes_plan_sc
);

  localparam length_t LANES_LENGTH = length_t'(LANES);

  length_t consumed_sc;
  pos_t out_pos_sc;
  logic halted_sc;

  lzd_seq_t seq_a;
  lzd_seq_t seq_b;
  logic valid_a;
  logic valid_b;
  length_t remaining_a;
  length_t available_a;
  length_t take_a;
  length_t literal_left_a;
  length_t lit_a;
  logic done_a;
  logic use_b;
  length_t room_b;
  length_t available_b;
  length_t reach_b;
  length_t take_b;
  length_t lit_b;
  logic done_b;
  logic fire;
  length_t consumed_next;
  lzd_plan_t plan;

  assign seq_a   = queue_sched_head[0];
  assign seq_b   = queue_sched_head[1];
  assign valid_a = (queue_count != '0);
  assign valid_b = (queue_count > SEQ_COUNT_WIDTH'(1));

  // Current sequence
  length_t literal_done_a;

  assign literal_done_a = (consumed_sc < seq_a.literal_len) ? consumed_sc : seq_a.literal_len;
  assign available_a = length_t'(stream_write_pos - seq_a.literal_pos) - consumed_sc;
  assign remaining_a = (seq_a.open ? seq_a.literal_len : seq_a.total_len) - consumed_sc;
  always_comb begin
    take_a = (remaining_a < LANES_LENGTH) ? remaining_a : LANES_LENGTH;
    if (seq_a.open && (available_a < take_a)) begin
      take_a = available_a;
    end
  end
  assign literal_left_a = (consumed_sc < seq_a.literal_len) ? seq_a.literal_len - consumed_sc : '0;
  assign lit_a = (literal_left_a < take_a) ? literal_left_a : take_a;
  assign done_a = !seq_a.open && !seq_a.error && (remaining_a <= LANES_LENGTH);

  // Next sequence, only when the current one finishes in this cycle
  assign use_b = done_a && valid_b && !seq_b.error && !seq_a.final_seq;
  assign room_b = LANES_LENGTH - remaining_a;
  assign available_b = length_t'(stream_write_pos - seq_b.literal_pos);
  always_comb begin
    reach_b = seq_b.open ? seq_b.literal_len : seq_b.total_len;
    if (seq_b.open && (available_b < reach_b)) begin
      reach_b = available_b;
    end
    take_b = use_b ? ((reach_b < room_b) ? reach_b : room_b) : '0;
  end
  assign lit_b = (seq_b.literal_len < take_b) ? seq_b.literal_len : take_b;
  assign done_b = use_b && !seq_b.open && (seq_b.total_len <= room_b);

  assign fire = valid_a && out_sched_enable && !halted_sc && ((take_a != '0) || done_a || seq_a.error);
  assign sched_queue_pop = fire ? {done_a && done_b, done_a} : 2'b00;

  always_comb begin
    if (done_a) begin
      consumed_next = (use_b && !done_b) ? take_b : '0;
    end else begin
      consumed_next = consumed_sc + take_a;
    end
  end

  // Plan for the lanes stage
  always_comb begin
    plan = '0;
    plan.error = seq_a.error;
    plan.last = (done_a && seq_a.final_seq) || (done_b && seq_b.final_seq);
    plan.out_pos = out_pos_sc;
    plan.lit_a = lane_count_t'(lit_a);
    plan.match_a = lane_count_t'(take_a - lit_a);
    plan.lit_b = lane_count_t'(lit_b);
    plan.match_b = lane_count_t'(take_b - lit_b);
    plan.literal_pos_a = seq_a.literal_pos + pos_t'(consumed_sc);
    plan.literal_pos_b = seq_b.literal_pos;
    plan.offset_a = seq_a.offset;
    plan.offset_b = seq_b.offset;
    plan.seg_a = seq_a.seg;
    plan.seg_b = seq_b.seg;
    plan.release_pos = seq_a.literal_pos + pos_t'(literal_done_a);
    if (seq_a.error) begin
      plan.lit_a   = '0;
      plan.match_a = '0;
      plan.lit_b   = '0;
      plan.match_b = '0;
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
    end else begin
      sched_lanes_valid_sc <= fire;
      if (fire) begin
        consumed_sc <= consumed_next;
        out_pos_sc  <= out_pos_sc + pos_t'(take_a) + pos_t'(take_b);
        if (seq_a.error || plan.last) begin
          halted_sc <= 1'b1;
        end
      end
    end
  end

  // The plan loads whenever a sequence is waiting, because the late fire
  // decision would otherwise drive the enable of every plan bit
  always_ff @(posedge clk) begin
    if (valid_a) begin
      sched_lanes_plan_sc <= plan;
    end
  end

endmodule
