// Free frames of the page buffer: the wipe of dropped frames, the free map and the reserved frame
//
// A dropped frame waits in the to-be-wiped map until rga_pbuf_wipe has
// cleared its lines, and only then joins the free map. A spare is picked
// from the free map in two registered stages and refills the reserved
// frame in the cycle a write takes it, so one allocation per cycle needs no
// search behind the tag compare.
module rga_pbuf_free
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned FREE_COUNT_WIDTH = FRAME_BITS + 1,
    localparam int unsigned ROW_WIDTH = LINE_INDEX_WIDTH - BANK_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic top_pbuf_clear,

    // Dropped frames, and how many of them in this cycle
    input logic [          FRAMES-1:0] frame_free_dropped,
    input logic [FREE_COUNT_WIDTH-1:0] frame_free_drops,

    // The write at A that takes the reserved frame
    input  logic                        lane_free_alloc_a,
    output logic                        free_lane_reserve_valid_q,
    output logic [      FRAME_BITS-1:0] free_lane_reserve_frame_q,
    output logic                        free_lane_spare_valid_q,
    output logic [FREE_COUNT_WIDTH-1:0] free_lane_count_q,

    // Frame counts, and whether drops and evictions are wanted
    input  logic [  FREE_LOW_WIDTH-1:0] csr_pbuf_free_low,
    input  logic                        cmd_free_flush,
    input  logic [FREE_COUNT_WIDTH-1:0] frame_free_clean_up,
    input  logic [FREE_COUNT_WIDTH-1:0] frame_free_clean_down,
    input  logic                        frame_free_evict_start,
    input  logic                        frame_free_evict_end,
    output logic                        free_victim_drop_wanted_q,
    output logic                        free_victim_evict_wanted_q,
    output logic [FREE_COUNT_WIDTH-1:0] clean_count_q,
    output logic [FREE_COUNT_WIDTH-1:0] evicting_count_q,

    // Wipe writes toward the line store, in banks the lanes leave free
    input  logic [LINE_BANKS-1:0]                lane_free_bank_busy_a,
    output logic [LINE_BANKS-1:0]                free_lines_wipe_go_a,
    output logic [FRAME_BITS-1:0]                free_lines_wipe_frame_a,
    output logic [LINE_BANKS-1:0][ROW_WIDTH-1:0] free_lines_wipe_row_a,

    // Maps and the frame being wiped, for the checker
    output logic [    FRAMES-1:0] free_q,
    output logic [    FRAMES-1:0] wipe_q,
    output logic                  wipe_busy,
    output logic [FRAME_BITS-1:0] spare_frame_q
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;
  typedef logic [FREE_COUNT_WIDTH-1:0] free_count_t;

  logic         refill;
  logic         wipe_pick_valid_q;
  frame_index_t wipe_pick_frame_q;
  logic         wipe_take;
  logic         wipe_free_valid;
  frame_index_t wipe_free_frame;

  // Next spare and next frame to wipe
  rga_pbuf_pick #(
      .FRAMES(FRAMES)
  ) spare_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_pick_clear      (top_pbuf_clear),
      .frame_pick_candidate(free_q),
      .frame_pick_take     (refill),
      .pick_frame_valid_q  (free_lane_spare_valid_q),
      .pick_frame_q        (spare_frame_q)
  );

  rga_pbuf_pick #(
      .FRAMES(FRAMES)
  ) wipe_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_pick_clear      (top_pbuf_clear),
      .frame_pick_candidate(wipe_q),
      .frame_pick_take     (wipe_take),
      .pick_frame_valid_q  (wipe_pick_valid_q),
      .pick_frame_q        (wipe_pick_frame_q)
  );

  rga_pbuf_wipe #(
      .FRAMES(FRAMES)
  ) wipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_pbuf_clear       (top_pbuf_clear),
      .pick_wipe_valid      (wipe_pick_valid_q),
      .pick_wipe_frame      (wipe_pick_frame_q),
      .wipe_pick_take       (wipe_take),
      .lane_wipe_bank_busy_a(lane_free_bank_busy_a),
      .wipe_lines_go_a      (free_lines_wipe_go_a),
      .wipe_lines_frame_a   (free_lines_wipe_frame_a),
      .wipe_lines_row_a     (free_lines_wipe_row_a),
      .wipe_free_valid      (wipe_free_valid),
      .wipe_busy            (wipe_busy),
      .wipe_free_frame      (wipe_free_frame)
  );

  assign refill = (!free_lane_reserve_valid_q || lane_free_alloc_a) && free_lane_spare_valid_q &&
      !top_pbuf_clear;

  // Every frame is wiped after reset and init, because the line RAM keeps
  // no reset state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q                    <= '0;
      wipe_q                    <= '1;
      free_lane_reserve_valid_q <= 1'b0;
      free_lane_reserve_frame_q <= '0;
      free_lane_count_q         <= free_count_t'(FRAMES);
    end else if (top_pbuf_clear) begin
      free_q                    <= '0;
      wipe_q                    <= '1;
      free_lane_reserve_valid_q <= 1'b0;
      free_lane_count_q         <= free_count_t'(FRAMES);
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (refill && (spare_frame_q == frame_index_t'(f))) begin
          free_q[f] <= 1'b0;
        end
        if (wipe_free_valid && (wipe_free_frame == frame_index_t'(f))) begin
          free_q[f] <= 1'b1;
        end
        if (wipe_take && (wipe_pick_frame_q == frame_index_t'(f))) begin
          wipe_q[f] <= 1'b0;
        end
        if (frame_free_dropped[f]) begin
          wipe_q[f] <= 1'b1;
        end
      end
      if (refill) begin
        free_lane_reserve_frame_q <= spare_frame_q;
      end
      if (refill || lane_free_alloc_a) begin
        free_lane_reserve_valid_q <= refill;
      end
      free_lane_count_q <= free_lane_count_q + frame_free_drops - free_count_t'(lane_free_alloc_a);
    end
  end

  // Drops are wanted while fewer than FREE_FRAME_LOW frames are free, and
  // evictions while free, clean and evicting frames together are fewer
  typedef logic [FREE_LOW_WIDTH-1:0] low_count_t;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_count_q              <= '0;
      evicting_count_q           <= '0;
      free_victim_drop_wanted_q  <= 1'b0;
      free_victim_evict_wanted_q <= 1'b0;
    end else if (top_pbuf_clear) begin
      clean_count_q              <= '0;
      evicting_count_q           <= '0;
      free_victim_drop_wanted_q  <= 1'b0;
      free_victim_evict_wanted_q <= 1'b0;
    end else begin
      clean_count_q <= clean_count_q + frame_free_clean_up - frame_free_clean_down;
      if (frame_free_evict_start != frame_free_evict_end) begin
        evicting_count_q <= frame_free_evict_start ? evicting_count_q + 1'b1 :
            evicting_count_q - 1'b1;
      end
      free_victim_drop_wanted_q <= (low_count_t'(free_lane_count_q) < csr_pbuf_free_low);
      free_victim_evict_wanted_q <= cmd_free_flush ||
          (low_count_t'(free_lane_count_q) + low_count_t'(clean_count_q) +
           low_count_t'(evicting_count_q) < csr_pbuf_free_low);
    end
  end

endmodule
