// Page-buffer victim offers to the hazard table
//
// The sweep of rga_pbuf_victim names the oldest clean and the oldest dirty
// frame. We check the chosen frame when it is picked and again a cycle later,
// when it is offered beside its page from a RAM copy of the tags. Drops of
// the invalidate walk go ahead of the sweep. The full-line counts that tell
// the hazard table whether an eviction needs a fill are kept here as well.
module rga_pbuf_offer
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES)
) (
    input logic clk,
    input logic rst_n,
    input logic top_pbuf_clear,

    // Frame state
    input logic [FRAMES-1:0] frame_offer_valid,
    input logic [FRAMES-1:0] frame_offer_dirty,
    input logic [FRAMES-1:0] frame_offer_withdrawn,
    input logic [FRAMES-1:0] frame_offer_idle,
    input logic [FRAMES-1:0] cmd_offer_evict_mask,

    // Writes at A, and lines that became full at C
    input logic                   lane_offer_write_a,
    input logic  [FRAME_BITS-1:0] lane_offer_write_frame_a,
    input logic                   lane_offer_alloc_a,
    input logic  [FRAME_BITS-1:0] lane_offer_alloc_frame_a,
    input page_t                  lane_offer_alloc_page_a,
    input logic                   lines_offer_write_full_c,
    input logic  [FRAME_BITS-1:0] lines_offer_write_frame_c,
    input logic                   lines_offer_fill_full_c,
    input logic  [FRAME_BITS-1:0] lines_offer_fill_frame_c,

    // Wanted flags and the invalidate walk
    input logic                  free_offer_drop_wanted_q,
    input logic                  free_offer_evict_wanted_q,
    input logic                  cmd_offer_scan_valid,
    input logic [FRAME_BITS-1:0] cmd_offer_scan_frame,

    // Offer
    output logic                          pbuf_haz_victim_valid,
    input  logic                          haz_pbuf_victim_ready,
    output pbuf_victim_t                  pbuf_haz_victim,
    output logic         [    FRAMES-1:0] offer_frame_drop_ok,
    output logic                          offer_frame_drop_go,
    output logic                          offer_frame_evict_go,
    output logic                          offer_frame_scan,
    output logic         [FRAME_BITS-1:0] offer_frame_index
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;

  typedef struct packed {
    logic valid;
    logic drop;
    logic scan;
    frame_index_t frame;
  } offer_t;

  // Eligible frames
  logic [FRAMES-1:0] evict_ok;
  logic [FRAMES-1:0] drop_ok;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      evict_ok[f] = frame_offer_valid[f] && frame_offer_dirty[f] && !frame_offer_withdrawn[f] &&
          frame_offer_idle[f];
      drop_ok[f] = frame_offer_valid[f] && !frame_offer_dirty[f] && frame_offer_idle[f];
    end
  end

  assign offer_frame_drop_ok = drop_ok;

  // Sweep
  logic         victim_evict_valid_q;
  frame_t       victim_evict_frame_q;
  logic         victim_drop_valid_q;
  frame_t       victim_drop_frame_q;
  frame_index_t evict_index;
  frame_index_t drop_index;

  rga_pbuf_victim #(
      .FRAMES(FRAMES)
  ) victim (
      .clk(clk),
      .rst_n(rst_n),
      .frame_victim_evict_ok(evict_ok & cmd_offer_evict_mask),
      .frame_victim_drop_ok(drop_ok),
      .lane_victim_write(lane_offer_write_a),
      .lane_victim_write_frame(lane_offer_write_frame_a),
      .victim_evict_valid_q(victim_evict_valid_q),
      .victim_evict_frame_q(victim_evict_frame_q),
      .victim_drop_valid_q(victim_drop_valid_q),
      .victim_drop_frame_q(victim_drop_frame_q)
  );

  assign evict_index = victim_evict_frame_q[FRAME_BITS-1:0];
  assign drop_index  = victim_drop_frame_q[FRAME_BITS-1:0];

  // Chosen frame. A frame allocated before the offer leaves keeps its new
  // page from being offered.
  offer_t offer_next;
  offer_t offer_q;
  logic   offer_realloc_q;

  always_comb begin
    offer_next.scan = cmd_offer_scan_valid;
    offer_next.drop = cmd_offer_scan_valid ||
        (free_offer_drop_wanted_q && victim_drop_valid_q && drop_ok[drop_index]);
    offer_next.valid = offer_next.drop ||
        (free_offer_evict_wanted_q && victim_evict_valid_q && evict_ok[evict_index]);
    offer_next.frame = cmd_offer_scan_valid ? cmd_offer_scan_frame :
        (offer_next.drop ? drop_index : evict_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q         <= '0;
      offer_realloc_q <= 1'b0;
    end else begin
      offer_q         <= offer_next;
      offer_realloc_q <= lane_offer_alloc_a && (lane_offer_alloc_frame_a == offer_next.frame);
    end
  end

  rga_ram_1r1w #(
      .DEPTH(FRAMES),
      .WIDTH($bits(page_t))
  ) page_ram (
      .clk(clk),
      .ram_read(1'b1),
      .ram_read_addr(offer_next.frame),
      .ram_rdata(pbuf_haz_victim.page),
      .ram_write(lane_offer_alloc_a),
      .ram_write_addr(lane_offer_alloc_frame_a),
      .ram_wdata(lane_offer_alloc_page_a)
  );

  // Full lines per frame. A count never passes 64, so its top bit alone
  // means full.
  line_count_t              full_lines_q[FRAMES];
  logic        [FRAMES-1:0] frame_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FRAMES; f++) begin
        full_lines_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        logic write_here;
        logic fill_here;
        write_here = lines_offer_write_full_c && (lines_offer_write_frame_c == frame_index_t'(f));
        fill_here  = lines_offer_fill_full_c && (lines_offer_fill_frame_c == frame_index_t'(f));
        if (top_pbuf_clear || (lane_offer_alloc_a && (lane_offer_alloc_frame_a == frame_index_t'(f))))
        begin
          full_lines_q[f] <= '0;
        end else if (write_here || fill_here) begin
          full_lines_q[f] <= full_lines_q[f] + line_count_t'(write_here) + line_count_t'(fill_here);
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      frame_full[f] = full_lines_q[f][LINE_INDEX_WIDTH];
    end
  end

  // Offer
  logic offer_drop;
  logic offer_evict;
  logic offer_go;

  assign offer_drop = offer_q.valid && offer_q.drop && !offer_realloc_q && drop_ok[offer_q.frame] &&
      (offer_q.scan || free_offer_drop_wanted_q);
  assign offer_evict = offer_q.valid && !offer_q.drop && !offer_realloc_q &&
      evict_ok[offer_q.frame] && free_offer_evict_wanted_q;

  assign pbuf_haz_victim_valid = offer_drop || offer_evict;
  assign pbuf_haz_victim.kind = offer_q.drop ? VICTIM_DROP : VICTIM_EVICT;
  assign pbuf_haz_victim.frame = frame_t'(offer_q.frame);
  assign pbuf_haz_victim.full = frame_full[offer_q.frame];

  assign offer_go = pbuf_haz_victim_valid && haz_pbuf_victim_ready;
  assign offer_frame_drop_go = offer_go && offer_drop;
  assign offer_frame_evict_go = offer_go && offer_evict;
  assign offer_frame_scan = offer_q.scan;
  assign offer_frame_index = offer_q.frame;

endmodule
