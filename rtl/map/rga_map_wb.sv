// Write-back buffer of the map cache. A dirty victim is reserved at stage B
// and filled at stage C, then sent in order toward its subchannel, and it
// stays visible to lookups until the stripe port has accepted its write.
module rga_map_wb
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic clk,
    input logic rst_n,

    // Entry state seen by the pipeline
    output logic         [MAP_WB_DEPTH-1:0] wb_map_valid,
    output logic         [MAP_WB_DEPTH-1:0] wb_map_full,
    output logic         [MAP_WB_DEPTH-1:0] wb_map_ghost,
    output line_number_t [MAP_WB_DEPTH-1:0] wb_map_line,
    output map_line_t    [MAP_WB_DEPTH-1:0] wb_map_data,

    // Victim reserved at stage B and filled at stage C
    input logic         map_wb_reserve,
    input wb_index_t    map_wb_reserve_index,
    input line_number_t map_wb_reserve_line,
    input logic         map_wb_fill,
    input wb_index_t    map_wb_fill_index,
    input map_line_t    map_wb_fill_data,

    // Line taken back into the cache
    input logic      map_wb_ghost,
    input wb_index_t map_wb_ghost_index,

    // Flush marks
    input  logic map_wb_flush_start,
    input  logic map_wb_flush_mark,
    output logic wb_map_flush_pending,

    // Toward the walker's encoder
    output logic         wb_walk_write_valid,
    input  logic         walk_wb_write_ready,
    output line_number_t wb_walk_write_line,
    output map_line_t    wb_walk_write_data,

    input logic             chan_write_done_valid[SUBS],
    input chan_write_done_t chan_write_done      [SUBS]
);

  localparam int unsigned SUB_BITS = $clog2(SUBS);

  logic [MAP_WB_DEPTH-1:0] sent_q;
  logic [MAP_WB_DEPTH-1:0] flush_q;
  logic send_valid;
  wb_index_t send_index;
  logic send_blocked;
  logic send_cancel;
  logic send_go;
  logic [MAP_WB_DEPTH-1:0] write_done;

  // Send order
  rga_fifo #(
      .DEPTH (MAP_WB_DEPTH),
      .data_t(wb_index_t)
  ) send_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (map_wb_fill),
      .in_ready  (),
      .in_data   (map_wb_fill_index),
      .out_valid (send_valid),
      .out_ready (send_cancel || send_go),
      .out_data  (send_index),
      .fifo_count()
  );

  // A line taken back from the buffer and evicted again must not overtake
  // its older write at the subchannel
  always_comb begin
    send_blocked = 1'b0;
    for (int entry = 0; entry < MAP_WB_DEPTH; entry++) begin
      if (wb_map_valid[entry] && sent_q[entry] && (wb_map_line[entry] == wb_map_line[send_index])) begin
        send_blocked = 1'b1;
      end
    end
  end

  // An entry taken back before it was sent is dropped at the head. A flush
  // still writes an entry it has marked, because the copy taken back may be
  // installed in a set the flush has already passed.
  assign send_cancel = send_valid && wb_map_ghost[send_index] && !flush_q[send_index];
  assign send_go = send_valid && !send_cancel && !send_blocked && walk_wb_write_ready;

  assign wb_walk_write_valid = send_valid && !send_cancel && !send_blocked;
  assign wb_walk_write_line = wb_map_line[send_index];
  assign wb_walk_write_data = wb_map_data[send_index];

  // Writes accepted by the stripe port
  always_comb begin
    write_done = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      for (int entry = 0; entry < MAP_WB_DEPTH; entry++) begin
        if (chan_write_done_valid[sub] && (chan_write_done[sub].kind == JOB_MAP_WRITE) &&
            wb_map_valid[entry] && sent_q[entry] &&
            (wb_map_line[entry][SUB_BITS-1:0] == SUB_BITS'(sub)) &&
            ((stripe_addr_t'(wb_map_line[entry]) >> SUB_BITS) == chan_write_done[sub].addr)) begin
          write_done[entry] = 1'b1;
        end
      end
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_map_valid <= '0;
      wb_map_full  <= '0;
      wb_map_ghost <= '0;
      sent_q       <= '0;
      flush_q      <= '0;
      wb_map_line  <= '0;
    end else begin
      flush_q <= (map_wb_flush_start ? wb_map_valid : flush_q) & wb_map_valid & ~write_done;
      wb_map_valid <= wb_map_valid & ~write_done;
      if (map_wb_reserve) begin
        wb_map_valid[map_wb_reserve_index] <= 1'b1;
        wb_map_full[map_wb_reserve_index]  <= 1'b0;
        wb_map_ghost[map_wb_reserve_index] <= 1'b0;
        sent_q[map_wb_reserve_index]       <= 1'b0;
        wb_map_line[map_wb_reserve_index]  <= map_wb_reserve_line;
        flush_q[map_wb_reserve_index]      <= map_wb_flush_mark;
      end
      if (map_wb_fill) begin
        wb_map_full[map_wb_fill_index] <= 1'b1;
      end
      if (map_wb_ghost) begin
        wb_map_ghost[map_wb_ghost_index] <= 1'b1;
      end
      if (send_go) begin
        sent_q[send_index] <= 1'b1;
      end
      if (send_cancel) begin
        wb_map_valid[send_index] <= 1'b0;
      end
    end
  end

  assign wb_map_flush_pending = (flush_q != '0);

  always_ff @(posedge clk) begin
    if (map_wb_fill) begin
      wb_map_data[map_wb_fill_index] <= map_wb_fill_data;
    end
  end

endmodule
