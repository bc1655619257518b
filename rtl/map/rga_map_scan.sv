// Set scan of the map cache for the flush and invalidate commands
//
// We walk the sets through stage A of the map pipeline, one set per cycle
// when the pipeline is free. A flush op writes back the lowest dirty way of
// its set, and a set that still holds dirty ways, or found the write-back
// buffer full, comes back through a small retry queue. An invalidate op
// clears every clean way of its set in one pass.
module rga_map_scan
  import rga_pkg::*;
  import rga_map_pkg::*;
#(
    parameter int unsigned SETS = 64,
    localparam int unsigned SET_BITS = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // Command
    input  logic           top_scan_start,
    input  map_scan_mode_e top_scan_mode,
    output logic           scan_top_busy,

    // Dirty lines parked in MSHRs, installed before a flush walks
    input logic [MAP_MSHRS-1:0] map_scan_mshr_dirty,

    // Stage A
    output logic                          scan_map_valid,
    input  logic                          map_scan_go,
    output logic           [SET_BITS-1:0] scan_map_set,
    output map_scan_mode_e                scan_map_mode,

    // Stage B asks for another pass over a set
    input logic                map_scan_again,
    input logic [SET_BITS-1:0] map_scan_again_set,

    // Scan ops in stages C and D, and marked write-backs not yet accepted
    input  logic map_scan_in_flight,
    input  logic wb_scan_flush_pending,
    output logic scan_wb_mark
);

  localparam int unsigned RETRY_DEPTH = 4;
  localparam int unsigned RETRY_COUNT_WIDTH = $clog2(RETRY_DEPTH + 1);

  typedef logic [SET_BITS-1:0] set_t;

  map_scan_mode_e mode_q;
  logic walk_active_q;
  set_t walk_set_q;
  logic [MAP_MSHRS-1:0] mshr_wait_q;
  logic at_b_q;
  logic walk_busy;

  // Retry queue
  logic retry_valid;
  set_t retry_set;
  logic retry_pop;
  logic retry_room;
  logic [RETRY_COUNT_WIDTH-1:0] retry_count;

  rga_fifo #(
      .DEPTH (RETRY_DEPTH),
      .data_t(set_t)
  ) retry_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (map_scan_again),
      .in_ready  (retry_room),
      .in_data   (map_scan_again_set),
      .out_valid (retry_valid),
      .out_ready (retry_pop),
      .out_data  (retry_set),
      .fifo_count(retry_count)
  );

  // Stage A offer
  // A new set goes only while the queue has room for the op now in stage B
  // and for this one, because each op can push its set back once.
  logic walk_offer;

  assign walk_offer = walk_active_q && (mshr_wait_q == '0) &&
      ((32'(retry_count) + 32'(at_b_q)) < RETRY_DEPTH);
  assign scan_map_valid = retry_valid || walk_offer;
  assign scan_map_set = retry_valid ? retry_set : walk_set_q;
  assign scan_map_mode = mode_q;
  assign retry_pop = retry_valid && map_scan_go;

  // Walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q        <= MAP_SCAN_FLUSH;
      walk_active_q <= 1'b0;
      walk_set_q    <= '0;
      mshr_wait_q   <= '0;
      at_b_q        <= 1'b0;
    end else begin
      at_b_q <= map_scan_go;
      if (top_scan_start) begin
        mode_q        <= top_scan_mode;
        walk_active_q <= 1'b1;
        walk_set_q    <= '0;
        mshr_wait_q   <= (top_scan_mode == MAP_SCAN_FLUSH) ? map_scan_mshr_dirty : '0;
      end else begin
        mshr_wait_q <= mshr_wait_q & map_scan_mshr_dirty;
        if (map_scan_go && !retry_valid) begin
          walk_set_q <= walk_set_q + 1'b1;
          if (walk_set_q == set_t'(SETS - 1)) begin
            walk_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // Write-backs reserved while the walk runs are marked, so the flush waits
  // for them and the buffer never cancels them
  assign walk_busy = walk_active_q || retry_valid || at_b_q || map_scan_in_flight;
  assign scan_wb_mark = walk_busy && (mode_q == MAP_SCAN_FLUSH);
  assign scan_top_busy = walk_busy || ((mode_q == MAP_SCAN_FLUSH) && wb_scan_flush_pending);

endmodule
