// Least-recently-written victim search over frame registers, one group per cycle
//
// We sweep the frames sixteen at a time and keep the oldest eligible frame seen
// in the sweep. Sweeps alternate between clean frames (drop candidates) and
// dirty frames (eviction candidates), and each result is held until the next
// sweep of its kind ends. A result can be stale by one sweep, so the caller
// checks the frame again before offering it.
module rga_pbuf_victim
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned GROUPS = FRAMES / SWEEP_GROUP,
    localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [FRAMES-1:0] frame_victim_evict_ok,
    input  logic   [FRAMES-1:0] frame_victim_drop_ok,
    input  age_t                frame_victim_age     [FRAMES],
    output logic                victim_evict_valid_q,
    output frame_t              victim_evict_frame_q,
    output logic                victim_drop_valid_q,
    output frame_t              victim_drop_frame_q
);

  typedef logic [GROUP_WIDTH-1:0] group_t;

  typedef struct packed {
    logic   valid;
    frame_t frame;
    age_t   age;
  } candidate_t;

  typedef struct packed {
    logic evict;
    logic first;
    logic last;
  } sweep_tag_t;

  function automatic candidate_t pick_older(input candidate_t a, input candidate_t b);
    if (a.valid && (!b.valid || age_older(a.age, b.age))) begin
      return a;
    end
    return b;
  endfunction

  // Sweep position
  group_t group_q;
  logic   evict_sweep_q;
  logic   group_last;

  assign group_last = (group_q == group_t'(GROUPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      evict_sweep_q <= 1'b0;
    end else begin
      group_q <= group_last ? '0 : group_q + 1'b1;
      if (group_last) begin
        evict_sweep_q <= !evict_sweep_q;
      end
    end
  end

  // Group select
  candidate_t [SWEEP_GROUP-1:0] group_s0;
  sweep_tag_t tag_s0;

  always_comb begin
    for (int m = 0; m < SWEEP_GROUP; m++) begin
      group_s0[m].valid = evict_sweep_q ? frame_victim_evict_ok[int'(group_q)*SWEEP_GROUP+m] :
          frame_victim_drop_ok[int'(group_q)*SWEEP_GROUP+m];
      group_s0[m].frame = frame_t'(int'(group_q) * SWEEP_GROUP + m);
      group_s0[m].age = frame_victim_age[int'(group_q)*SWEEP_GROUP+m];
    end
    tag_s0.evict = evict_sweep_q;
    tag_s0.first = (group_q == '0);
    tag_s0.last  = group_last;
  end

  candidate_t [SWEEP_GROUP-1:0] group_s1_q;
  sweep_tag_t tag_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_s1_q <= '0;
      tag_s1_q   <= '0;
    end else begin
      group_s1_q <= group_s0;
      tag_s1_q   <= tag_s0;
    end
  end

  // Sixteen to four
  candidate_t [3:0] quad_s1;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_s1[q] = pick_older(
        pick_older(
          group_s1_q[4*q], group_s1_q[4*q+1]
        ),
        pick_older(
          group_s1_q[4*q+2], group_s1_q[4*q+3])
      );
    end
  end

  candidate_t [3:0] quad_s2_q;
  sweep_tag_t tag_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_s2_q <= '0;
      tag_s2_q  <= '0;
    end else begin
      quad_s2_q <= quad_s1;
      tag_s2_q  <= tag_s1_q;
    end
  end

  // Four to one
  candidate_t winner_s2;

  assign winner_s2 = pick_older(
      pick_older(quad_s2_q[0], quad_s2_q[1]), pick_older(quad_s2_q[2], quad_s2_q[3])
  );

  candidate_t winner_s3_q;
  sweep_tag_t tag_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      winner_s3_q <= '0;
      tag_s3_q    <= '0;
    end else begin
      winner_s3_q <= winner_s2;
      tag_s3_q    <= tag_s2_q;
    end
  end

  // Running best over the sweep
  candidate_t best_q;
  candidate_t best_next;

  assign best_next = tag_s3_q.first ? winner_s3_q : pick_older(best_q, winner_s3_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q <= '0;
    end else begin
      best_q <= best_next;
    end
  end

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_evict_valid_q <= 1'b0;
      victim_evict_frame_q <= '0;
      victim_drop_valid_q  <= 1'b0;
      victim_drop_frame_q  <= '0;
    end else begin
      if (tag_s3_q.last && tag_s3_q.evict) begin
        victim_evict_valid_q <= best_next.valid;
        victim_evict_frame_q <= best_next.frame;
      end
      if (tag_s3_q.last && !tag_s3_q.evict) begin
        victim_drop_valid_q <= best_next.valid;
        victim_drop_frame_q <= best_next.frame;
      end
    end
  end

endmodule
