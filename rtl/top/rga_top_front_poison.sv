// Poison requests from the memory side, turned into requests of the hazard
// table's poison port. The memory side names the failed job by its read tag
// or its fill frame, so we keep the page of every placed read and of every
// frame passed on for eviction in two small RAMs. A request reads both in one
// cycle and then waits in a holding register until the hazard table takes it.
// The memory side's request is taken in that same cycle, because a failed
// read's line must not end its reader registration before the hazard table
// has handed it to the request.
module rga_top_front_poison
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_lzd_pkg::*;
  import rga_top_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned FRAMES = CFG.frames,
    localparam int unsigned FRAME_ADDR_WIDTH = (FRAMES > 1) ? $clog2(FRAMES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Pages of placed reads and of frames passed on for eviction
    input logic        haz_poison_read_valid_a,
    input haz_read_t   haz_poison_read_a,
    input logic        evict_poison_victim_valid,
    input haz_victim_t evict_poison_victim,

    // Requests from the memory side
    input  logic        mem_poison_valid,
    output logic        poison_mem_ready,
    input  top_poison_t mem_poison,

    // Toward the hazard table
    output logic            poison_haz_valid,
    input  logic            haz_poison_ready,
    output haz_poison_req_t poison_haz,

    output logic poison_top_idle
);

  // Page lookup
  logic lookup_go;
  logic lookup_valid_q;
  top_poison_t lookup_q;
  page_t read_page_r;
  page_t fill_page_r;

  // The memory side keeps its request offered until it is placed, so a new
  // lookup starts only once the previous request has left
  assign lookup_go = mem_poison_valid && !lookup_valid_q && !poison_haz_valid;
  assign poison_mem_ready = poison_haz_valid && haz_poison_ready;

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

  rga_ram_1r1w #(
      .DEPTH(FRAMES),
      .WIDTH(PAGE_WIDTH)
  ) fill_pages (
      .clk           (clk),
      .ram_read      (lookup_go),
      .ram_read_addr (FRAME_ADDR_WIDTH'(mem_poison.frame)),
      .ram_rdata     (fill_page_r),
      .ram_write     (evict_poison_victim_valid),
      .ram_write_addr(FRAME_ADDR_WIDTH'(evict_poison_victim.frame)),
      .ram_wdata     (evict_poison_victim.page)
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

  // Request toward the hazard table
  // A host read hands its reader registration over to the request, so the
  // old slab cannot be reused before the location check has run.
  haz_poison_req_t request;

  always_comb begin
    request = '0;
    request.sub = lookup_q.sub;
    request.start_stripe = lookup_q.start_stripe;
    if (lookup_q.kind == LZD_HOST_READ) begin
      request.page = read_page_r;
      request.reader_valid = 1'b1;
      request.reader = reader_t'(lookup_q.tag);
    end else begin
      request.page = fill_page_r;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_haz_valid <= 1'b0;
    end else if (lookup_valid_q) begin
      poison_haz_valid <= 1'b1;
    end else if (haz_poison_ready) begin
      poison_haz_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      poison_haz <= request;
    end
  end

  assign poison_top_idle = !lookup_valid_q && !poison_haz_valid;

endmodule
