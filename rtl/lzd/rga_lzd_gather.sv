// LZ4 decoder gather stage and history
//
// Builds the cycle's output bytes in two passes: the first fills the literal
// lanes and the current sequence's match, the second the next sequence's
// match, which may copy lanes the first pass produced. The bytes land in four
// recent lines held in flops. A completed line is copied to the history RAM
// one cycle later and handed to the line release.
module rga_lzd_gather
  import rga_lzd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   job_gather_clear,
    input  logic          [             BANKS-1:0] lanes_history_read,
    input  logic          [ HISTORY_ROW_WIDTH-1:0] lanes_history_row_a         [BANKS],
    input  logic          [ HISTORY_ROW_WIDTH-1:0] lanes_history_row_b         [BANKS],
    input  logic                                   lanes_gather_valid_ln,
    input  logic                                   lanes_gather_error_ln,
    input  logic                                   lanes_gather_last_ln,
    input  pos_t                                   lanes_gather_out_pos_ln,
    input  lane_count_t                            lanes_gather_count_ln,
    input  seg_t                                   lanes_gather_line_seg_ln,
    input  byte_t         [             LANES-1:0] lanes_gather_literal_ln,
    input  lzd_lane_sel_t [             LANES-1:0] lanes_gather_first_sel_ln,
    input  lzd_lane_sel_t [             LANES-1:0] lanes_gather_second_sel_ln,
    input  logic          [RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_a_ln,
    input  logic          [RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_b_ln,
    input  logic          [             LANES-1:0] lanes_gather_far_recent_a_ln,
    input  logic          [             LANES-1:0] lanes_gather_far_recent_b_ln,
    output logic                                   gather_out_line_valid_wb,
    output lzd_out_line_t                          gather_out_line_wb,
    output logic                                   gather_out_abort_wb,
    output logic          [                   6:0] gather_out_abort_line_wb,
    output logic                                   gather_out_final_wb
);

  localparam int unsigned LINE_BYTES = rga_pkg::LINE_BYTES;

  logic [RECENT_BYTES*8-1:0] recent_ga;
  logic [BANKS-1:0][BANK_BYTES*8-1:0] history_data_a;
  logic [BANKS-1:0][BANK_BYTES*8-1:0] history_data_b;

  logic line_done_wb;
  logic [5:0] line_index_wb;
  seg_t line_seg_wb;

  // ---------------------------------------------------------------------------
  // History RAM, written a whole line at a time

  logic [BANK_BYTES*8-1:0] history_write_word[BANKS];
  rga_pkg::line_data_t line_data_wb;

  assign line_data_wb = recent_ga[line_index_wb[1:0]*LINE_BYTES*8+:LINE_BYTES*8];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_history
    assign history_write_word[bank] = line_data_wb[bank*BANK_BYTES*8+:BANK_BYTES*8];

    rga_ram_1r1w #(
        .DEPTH(HISTORY_LINES),
        .WIDTH(BANK_BYTES * 8)
    ) history_a (
        .clk(clk),
        .ram_read(lanes_history_read[bank]),
        .ram_read_addr(lanes_history_row_a[bank]),
        .ram_rdata(history_data_a[bank]),
        .ram_write(line_done_wb),
        .ram_write_addr(line_index_wb),
        .ram_wdata(history_write_word[bank])
    );

    rga_ram_1r1w #(
        .DEPTH(HISTORY_LINES),
        .WIDTH(BANK_BYTES * 8)
    ) history_b (
        .clk(clk),
        .ram_read(lanes_history_read[bank]),
        .ram_read_addr(lanes_history_row_b[bank]),
        .ram_rdata(history_data_b[bank]),
        .ram_write(line_done_wb),
        .ram_write_addr(line_index_wb),
        .ram_wdata(history_write_word[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Gather

  pos_t out_pos;
  byte_t [LANES-1:0] near;
  byte_t [LANES-1:0] recent_a;
  byte_t [LANES-1:0] recent_b;
  byte_t [LANES-1:0] history_a;
  byte_t [LANES-1:0] history_b;
  byte_t [LANES-1:0] far_a;
  byte_t [LANES-1:0] far_b;
  byte_t [LANES-1:0] first_pass;
  byte_t [LANES-1:0] second_pass;
  byte_t [LANES-1:0] write_rotated;
  logic [4*LANES*8-1:0] history_span_a;
  logic [4*LANES*8-1:0] history_span_b;
  logic [RECENT_INDEX_WIDTH-1:0] write_start;
  logic line_done;

  assign out_pos = lanes_gather_out_pos_ln;
  assign near = recent_window(recent_ga, RECENT_INDEX_WIDTH'(out_pos - pos_t'(LANES)));
  assign recent_a = recent_window(recent_ga, lanes_gather_far_base_a_ln);
  assign recent_b = recent_window(recent_ga, lanes_gather_far_base_b_ln);

  // The RAM returns the 64-byte span holding the range, rotated by its start
  assign history_span_a = {history_data_a, history_data_a} >> {lanes_gather_far_base_a_ln[5:0], 3'b000};
  assign history_span_b = {history_data_b, history_data_b} >> {lanes_gather_far_base_b_ln[5:0], 3'b000};
  assign history_a = history_span_a[LANES*8-1:0];
  assign history_b = history_span_b[LANES*8-1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      far_a[lane] = lanes_gather_far_recent_a_ln[lane] ? recent_a[lane] : history_a[lane];
      far_b[lane] = lanes_gather_far_recent_b_ln[lane] ? recent_b[lane] : history_b[lane];
    end
  end

  // First pass: literals and the current sequence's match
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      case (lanes_gather_first_sel_ln[lane].source)
        SOURCE_INDEX:
        first_pass[lane] =
            pick(near, lanes_gather_literal_ln, lanes_gather_first_sel_ln[lane].index);
        SOURCE_FAR: first_pass[lane] = far_a[lane];
        default: first_pass[lane] = lanes_gather_literal_ln[lane];
      endcase
    end
  end

  // Second pass: the next sequence's match
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      case (lanes_gather_second_sel_ln[lane].source)
        SOURCE_INDEX:
        second_pass[lane] = pick(near, first_pass, lanes_gather_second_sel_ln[lane].index);
        SOURCE_FAR: second_pass[lane] = far_b[lane];
        default: second_pass[lane] = first_pass[lane];
      endcase
    end
  end

  // Recent lines
  assign write_start = out_pos[RECENT_INDEX_WIDTH-1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_rotated[lane] = second_pass[LANE_WIDTH'(lane-int'(out_pos[LANE_WIDTH-1:0]))];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < RECENT_BYTES; slot++) begin
      if (lanes_gather_valid_ln &&
          ((RECENT_INDEX_WIDTH'(slot - int'(write_start))) < RECENT_INDEX_WIDTH'(lanes_gather_count_ln))) begin
        recent_ga[slot*8+:8] <= write_rotated[slot%LANES];
      end
    end
  end

  // Line completion
  assign line_done = lanes_gather_valid_ln && !lanes_gather_error_ln &&
      ((7'(out_pos[5:0]) + 7'(lanes_gather_count_ln)) >= 7'(LINE_BYTES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_done_wb <= 1'b0;
      gather_out_abort_wb <= 1'b0;
      gather_out_final_wb <= 1'b0;
    end else if (job_gather_clear) begin
      line_done_wb <= 1'b0;
      gather_out_abort_wb <= 1'b0;
      gather_out_final_wb <= 1'b0;
    end else begin
      line_done_wb <= line_done;
      gather_out_abort_wb <= lanes_gather_valid_ln && lanes_gather_error_ln;
      gather_out_final_wb <= lanes_gather_valid_ln && lanes_gather_last_ln;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_gather_valid_ln) begin
      line_index_wb <= out_pos[11:6];
      line_seg_wb <= lanes_gather_line_seg_ln;
      gather_out_abort_line_wb <= out_pos[12:6];
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back to the line release

  assign gather_out_line_valid_wb = line_done_wb;
  always_comb begin
    gather_out_line_wb = '0;
    gather_out_line_wb.line = line_index_wb;
    gather_out_line_wb.seg = line_seg_wb;
    gather_out_line_wb.data = line_data_wb;
  end

  // Byte from {earlier lanes, last 32 bytes} by gather index
  function automatic byte_t pick(input byte_t [LANES-1:0] low, input byte_t [LANES-1:0] high,
                                 input logic [LANE_WIDTH:0] index);
    logic [2*LANES*8-1:0] both;
    both = {high, low};
    return both[index*8+:8];
  endfunction

endmodule
