// Least-recently-written victim search, one group of frames per cycle
//
// Every frame keeps the value of a write counter at its latest write, in
// sixteen RAMs so that a group of sixteen frames is read in one cycle. We
// sweep the groups and keep the oldest eligible frame seen in the sweep.
// Sweeps alternate between clean frames (drop candidates) and dirty frames
// (eviction candidates), and each result is held until the next sweep of its
// kind ends. A result can be stale by one sweep, so the caller checks the
// frame again before offering it.
module rga_pbuf_victim
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned GROUPS = FRAMES / SWEEP_GROUP,
    localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic   [    FRAMES-1:0] frame_victim_evict_ok,
    input  logic   [    FRAMES-1:0] frame_victim_drop_ok,
    input  logic                    lane_victim_write,
    input  logic   [FRAME_BITS-1:0] lane_victim_write_frame,
    output logic                    victim_evict_valid_q,
    output frame_t                  victim_evict_frame_q,
    output logic                    victim_drop_valid_q,
    output frame_t                  victim_drop_frame_q
);

  typedef logic [GROUP_WIDTH-1:0] group_t;
  typedef logic [$clog2(SWEEP_GROUP)-1:0] member_t;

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

  // Write ages, column m of group g holding frame 16g + m
  age_t write_age_q;
  logic [SWEEP_GROUP-1:0] age_write;
  group_t age_write_addr[SWEEP_GROUP];
  age_t age_wdata[SWEEP_GROUP];
  age_t age_s1[SWEEP_GROUP];
  group_t write_group;
  member_t write_member;

  assign write_group  = group_t'(lane_victim_write_frame >> $clog2(SWEEP_GROUP));
  assign write_member = member_t'(lane_victim_write_frame);

  for (genvar m = 0; m < SWEEP_GROUP; m++) begin : g_age
    rga_ram_1r1w #(
        .DEPTH(GROUPS),
        .WIDTH(AGE_WIDTH)
    ) age_ram (
        .clk(clk),
        .ram_read(1'b1),
        .ram_read_addr(group_q),
        .ram_rdata(age_s1[m]),
        .ram_write(age_write[m]),
        .ram_write_addr(age_write_addr[m]),
        .ram_wdata(age_wdata[m])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_age_q <= '0;
    end else if (lane_victim_write) begin
      write_age_q <= write_age_q + 1'b1;
    end
  end

  // Group select: eligibility sampled beside the age read
  logic [SWEEP_GROUP-1:0] ok_s1_q;
  group_t group_s1_q;
  sweep_tag_t tag_s0;
  sweep_tag_t tag_s1_q;

  assign tag_s0.evict = evict_sweep_q;
  assign tag_s0.first = (group_q == '0);
  assign tag_s0.last  = group_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_s1_q    <= '0;
      group_s1_q <= '0;
      tag_s1_q   <= '0;
    end else begin
      for (int m = 0; m < SWEEP_GROUP; m++) begin
        ok_s1_q[m] <= evict_sweep_q ? frame_victim_evict_ok[int'(group_q)*SWEEP_GROUP+m] :
            frame_victim_drop_ok[int'(group_q)*SWEEP_GROUP+m];
      end
      group_s1_q <= group_q;
      tag_s1_q   <= tag_s0;
    end
  end

  candidate_t [SWEEP_GROUP-1:0] group_s1;

  always_comb begin
    for (int m = 0; m < SWEEP_GROUP; m++) begin
      group_s1[m].valid = ok_s1_q[m];
      group_s1[m].frame = frame_t'(int'(group_s1_q) * SWEEP_GROUP + m);
      group_s1[m].age   = age_s1[m];
    end
  end

  // Age clamp on the group just read: an age more than 2^14 writes old is
  // pulled up to 2^14 behind the counter, which keeps all ages within half
  // the range. A host write takes the RAM first, and a frame written in the
  // cycle of the read is skipped because its age from the RAM is already
  // old. Either one is clamped on the next pass.
  logic    last_write_q;
  group_t  last_write_group_q;
  member_t last_write_member_q;
  age_t    clamp_distance[SWEEP_GROUP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q        <= 1'b0;
      last_write_group_q  <= '0;
      last_write_member_q <= '0;
    end else begin
      last_write_q        <= lane_victim_write;
      last_write_group_q  <= write_group;
      last_write_member_q <= write_member;
    end
  end

  always_comb begin
    for (int m = 0; m < SWEEP_GROUP; m++) begin
      clamp_distance[m] = write_age_q - age_s1[m];
      age_write[m] = (clamp_distance[m][AGE_WIDTH-1:AGE_CLAMP_BIT] != '0) &&
          !(last_write_q && (last_write_group_q == group_s1_q) &&
            (int'(last_write_member_q) == m));
      age_write_addr[m] = group_s1_q;
      age_wdata[m] = write_age_q - age_t'(1 << AGE_CLAMP_BIT);
      if (lane_victim_write && (int'(write_member) == m)) begin
        age_write[m] = 1'b1;
        age_write_addr[m] = write_group;
        age_wdata[m] = write_age_q;
      end
    end
  end

  // Sixteen to four
  candidate_t [3:0] quad_s1;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_s1[q] = pick_older(pick_older(group_s1[4*q], group_s1[4*q+1]),
                              pick_older(group_s1[4*q+2], group_s1[4*q+3]));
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
