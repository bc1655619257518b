// Poison requests from the memory side, turned into requests of the hazard
// table's poison port. The memory side names a failed host read by its tag,
// so we keep the page of every placed read in a small RAM. A request is
// looked up and taken from the memory side in the next cycle, whatever the
// hazard table is doing, and waits in a queue for its place in page order.
// The read's own line is held back by the read completion until then, so
// its SLVERR still follows the placement.
module rga_top_front_poison
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_lzd_pkg::*;
  import rga_top_pkg::*;
  import rga_top_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pages of placed reads
    input logic      haz_poison_read_valid_a,
    input haz_read_t haz_poison_read_a,

    // Placement count of the request's read tag, and whether that read has
    // already been answered
    output read_tag_t       poison_read_tag,
    input  tag_generation_t read_poison_generation,
    input  logic            read_poison_answered,

    // Requests from the memory side
    input  logic        mem_poison_valid,
    output logic        poison_mem_ready,
    input  top_poison_t mem_poison,

    // Reads whose line is held back, and their placement
    output logic      poison_read_hold_valid,
    output read_tag_t poison_read_hold_tag,
    output logic      poison_read_place_valid,
    output read_tag_t poison_read_place_tag,

    // Toward the hazard table
    output logic            poison_haz_valid,
    input  logic            haz_poison_ready,
    output haz_poison_req_t poison_haz,
    input  logic            map_poison_done,

    // A placed request still without its map result
    output logic poison_cmd_open,

    output logic poison_top_idle
);

  localparam int unsigned COUNT_WIDTH = $clog2(READ_TRACKERS + 1);

  // Page lookup
  logic lookup_go;
  logic lookup_valid_q;
  top_poison_t lookup_q;
  page_t read_page_r;

  // The memory side keeps its request offered until we take it, one cycle
  // after the lookup starts
  assign lookup_go = mem_poison_valid && !lookup_valid_q;
  assign poison_mem_ready = lookup_valid_q;

  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH(PAGE_WIDTH)
  ) read_pages (
      .clk           (clk),
      .ram_read      (lookup_go),
      .ram_read_addr (mem_poison.tag),
      .ram_rdata     (read_page_r),
      .ram_write     (haz_poison_read_valid_a),
      .ram_write_addr(haz_poison_read_a.tag),
      .ram_wdata     (haz_poison_read_a.page)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_go;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_go) begin
      lookup_q <= mem_poison;
    end
  end

  // Which requests are kept
  // A fill's request is dropped. It could only be applied after its own
  // eviction has committed, which moves the entry off the failing slab, and
  // the filled frame already carries the poisoned lines into the page's
  // line-poison mask. A host read's request is dropped when its tag has
  // been placed again since the job was built (its page is no longer
  // known) or when the read has already been answered. The segment is
  // still counted and logged, and a later read of its lines fails and
  // raises its own request.
  logic stale;
  logic keep;

  assign poison_read_tag = lookup_q.tag;
  assign stale = tag_generation_t'(lookup_q.frame) != read_poison_generation;
  assign keep = lookup_valid_q && (lookup_q.kind == LZD_HOST_READ) && !stale &&
      !read_poison_answered;

  assign poison_read_hold_valid = keep;
  assign poison_read_hold_tag = lookup_q.tag;

  // Requests waiting for placement, registered once on the way in so that
  // the hazard table's placement does not depend on the read completion.
  // Every kept request holds back the line of an unanswered read, so no
  // two share a tag and the queue never fills.
  haz_poison_req_t request;
  logic keep_q;
  haz_poison_req_t request_q;
  logic [COUNT_WIDTH-1:0] queue_count;
  logic queue_ready;

  always_comb begin
    request = '0;
    request.page = read_page_r;
    request.sub = lookup_q.sub;
    request.start_stripe = lookup_q.start_stripe;
    request.reader_valid = 1'b1;
    request.reader = reader_t'(lookup_q.tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= 1'b0;
    end else begin
      keep_q <= keep;
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      request_q <= request;
    end
  end

  rga_top_front_ramq #(
      .DEPTH (READ_TRACKERS),
      .data_t(haz_poison_req_t)
  ) queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (keep_q),
      .in_ready   (queue_ready),
      .in_data    (request_q),
      .out_valid  (poison_haz_valid),
      .out_ready  (haz_poison_ready),
      .out_data   (poison_haz),
      .queue_count(queue_count)
  );

  assign poison_read_place_valid = poison_haz_valid && haz_poison_ready;
  assign poison_read_place_tag   = read_tag_t'(poison_haz.reader);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_cmd_open <= 1'b0;
    end else if (poison_haz_valid && haz_poison_ready) begin
      poison_cmd_open <= 1'b1;
    end else if (map_poison_done) begin
      poison_cmd_open <= 1'b0;
    end
  end

  assign poison_top_idle = !lookup_valid_q && !keep_q && (queue_count == '0) && !poison_cmd_open;

endmodule
