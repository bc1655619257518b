// LZ4 decoder gather stage and history
//
// Builds the cycle's output bytes: literal lanes and far copies first, then
// the short-distance matches, whose links to earlier lanes of the same cycle
// are followed on the indices before one byte select per lane. The bytes land
// in four recent lines held in flops. A completed line is copied to the
// history RAM one cycle later and handed to the line release.
module rga_lzd_gather
  import rga_lzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_gather_clear,
    input logic [BANKS-1:0] lanes_history_read,
    input logic [SLOTS-1:0][BANKS-1:0][HISTORY_ROW_WIDTH-1:0] lanes_history_row,
    input logic restart_gather_restore,
    input logic [RECENT_LINES-1:0] restart_gather_restore_enable,
    input logic [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_gather_restore_row,
    input logic lanes_gather_valid_ln,
    input logic lanes_gather_error_ln,
    input logic lanes_gather_last_ln,
    input pos_t lanes_gather_out_pos_ln,
    input lane_count_t lanes_gather_count_ln,
    input seg_t lanes_gather_line_seg_ln,
    input byte_t [LANES-1:0] lanes_gather_literal_ln,
    input lzd_lane_sel_t [LANES-1:0] lanes_gather_sel_ln,
    input logic [SLOTS-1:0][RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_ln,
    input logic [SLOTS-1:0][LANES-1:0] lanes_gather_far_recent_ln,
    output logic gather_out_line_valid_wb,
    output lzd_out_line_t gather_out_line_wb,
    output logic gather_out_abort_wb,
    output logic [6:0] gather_out_abort_line_wb,
    output logic gather_out_final_wb,
    output logic gather_out_early_valid_ga,
    output lzd_out_line_t gather_out_early_line_ga,
    output logic gather_out_early_final_ga
);

  localparam int unsigned LINE_BYTES = rga_pkg::LINE_BYTES;

  logic [RECENT_BYTES*8-1:0] recent_ga;
  logic [SLOTS-1:0][BANKS-1:0][BANK_BYTES*8-1:0] history_data;

  logic line_done_wb;
  logic [5:0] line_index_wb;
  seg_t line_seg_wb;

  // ---------------------------------------------------------------------------
  // History RAM, written a whole line at a time, one copy per sequence slot

  logic [BANK_BYTES*8-1:0] history_write_word[BANKS];
  rga_pkg::line_data_t line_data_wb;

  assign line_data_wb = recent_ga[line_index_wb[1:0]*LINE_BYTES*8+:LINE_BYTES*8];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign history_write_word[bank] = line_data_wb[bank*BANK_BYTES*8+:BANK_BYTES*8];
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_copy
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_history
      rga_ram_1r1w #(
          .DEPTH(HISTORY_LINES),
          .WIDTH(BANK_BYTES * 8)
      ) history (
          .clk(clk),
          .ram_read(lanes_history_read[bank]),
          .ram_read_addr(lanes_history_row[slot][bank]),
          .ram_rdata(history_data[slot][bank]),
          .ram_write(line_done_wb),
          .ram_write_addr(line_index_wb),
          .ram_wdata(history_write_word[bank])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Gather

  pos_t out_pos;
  byte_t [LANES-1:0] near;
  byte_t [SLOTS-1:0][LANES-1:0] far;
  byte_t [LANES-1:0] direct;
  byte_t [LANES-1:0] write_rotated;
  logic [RECENT_INDEX_WIDTH-1:0] write_start;
  logic line_done;

  assign out_pos = lanes_gather_out_pos_ln;
  assign near = recent_window(recent_ga, RECENT_INDEX_WIDTH'(out_pos - pos_t'(LANES)));

  // The RAM returns the 64-byte span holding the range, rotated by its start
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_far
    byte_t [LANES-1:0] recent_range;
    logic [4*LANES*8-1:0] history_span;

    assign recent_range = recent_window(recent_ga, lanes_gather_far_base_ln[slot]);
    assign history_span = {history_data[slot], history_data[slot]} >>
        {lanes_gather_far_base_ln[slot][5:0], 3'b000};

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign far[slot][lane] = lanes_gather_far_recent_ln[slot][lane] ? recent_range[lane] :
          history_span[lane*8+:8];
    end
  end

  // Literals and far copies, which never depend on this cycle's lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes_gather_sel_ln[lane].source == SOURCE_FAR) begin
        direct[lane] = far[lanes_gather_sel_ln[lane].slot][lane];
      end else begin
        direct[lane] = lanes_gather_literal_ln[lane];
      end
    end
  end

  // Short-distance matches. A lane of slot s copies a lane in front of the
  // match, so from the last 32 bytes or from a lane of an earlier slot. We
  // follow those links on the indices first, two jumps of doubling reach
  // for the four slots, and then select each lane's byte once.
  localparam int unsigned INDEX_WIDTH = LANE_WIDTH + 1;
  localparam int unsigned LINK_ROUNDS = SLOT_WIDTH;

  typedef logic [LANES-1:0][INDEX_WIDTH-1:0] link_t;

  link_t first_link;
  link_t final_link;
  byte_t [LANES-1:0] gathered;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      first_link[lane] = (lanes_gather_sel_ln[lane].source == SOURCE_INDEX) ?
          lanes_gather_sel_ln[lane].index : INDEX_WIDTH'(LANES + lane);
    end
  end

  for (genvar round = 0; round < LINK_ROUNDS; round++) begin : g_round
    link_t link_in;
    link_t link_out;

    if (round == 0) begin : g_first
      assign link_in = first_link;
    end else begin : g_later
      assign link_in = g_round[round-1].link_out;
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign link_out[lane] = link_in[lane][LANE_WIDTH] ? link_in[link_in[lane][LANE_WIDTH-1:0]] :
          link_in[lane];
    end
  end

  assign final_link = g_round[LINK_ROUNDS-1].link_out;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      gathered[lane] = select_byte(near, direct, final_link[lane]);
    end
  end

  // Recent lines
  assign write_start = out_pos[RECENT_INDEX_WIDTH-1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_rotated[lane] = gathered[LANE_WIDTH'(lane-int'(out_pos[LANE_WIDTH-1:0]))];
    end
  end

  // Recent-line refill after a restart, one line from each history copy
  logic [RECENT_LINES-1:0][RECENT_LINES-1:0] restore_hit;

  always_comb begin
    for (int line = 0; line < RECENT_LINES; line++) begin
      for (int copy = 0; copy < RECENT_LINES; copy++) begin
        restore_hit[line][copy] = restart_gather_restore && restart_gather_restore_enable[copy] &&
            (restart_gather_restore_row[copy][1:0] == 2'(line));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < RECENT_LINES; line++) begin
      for (int copy = 0; copy < RECENT_LINES; copy++) begin
        if (restore_hit[line][copy]) begin
          recent_ga[line*LINE_BYTES*8+:LINE_BYTES*8] <= history_data[copy];
        end
      end
    end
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

  // The completed line as the recent lines will hold it, so that the
  // release can take it in this cycle instead of after the write-back
  rga_pkg::line_data_t early_data;
  logic [1:0] early_slot;

  assign early_slot = out_pos[7:6];

  always_comb begin
    for (int index = 0; index < LINE_BYTES; index++) begin
      early_data[index*8+:8] = (6'(index) >= out_pos[5:0]) ? write_rotated[index%LANES] :
          recent_ga[(int'(early_slot)*LINE_BYTES+index)*8+:8];
    end
  end

  assign gather_out_early_valid_ga = line_done;
  assign gather_out_early_final_ga = lanes_gather_valid_ln && lanes_gather_last_ln;

  always_comb begin
    gather_out_early_line_ga = '0;
    gather_out_early_line_ga.line = out_pos[11:6];
    gather_out_early_line_ga.seg = lanes_gather_line_seg_ln;
    gather_out_early_line_ga.data = early_data;
  end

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
  function automatic byte_t select_byte(input byte_t [LANES-1:0] low, input byte_t [LANES-1:0] high,
                                        input logic [LANE_WIDTH:0] index);
    logic [2*LANES*8-1:0] both;
    both = {high, low};
    return both[index*8+:8];
  endfunction

endmodule
