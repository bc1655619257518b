// Page-buffer types: lane requests, results, victim offers and stream beats
package rga_pbuf_pkg;

  import rga_pkg::*;

  // Line RAM banking: bank = line[2:0], word = {frame, line[5:3]}
  localparam int unsigned LINE_BANKS = 8;
  localparam int unsigned BANK_WIDTH = 3;
  localparam int unsigned BANK_LINES = LINES_PER_PAGE / LINE_BANKS;

  // Least-recently-written order
  localparam int unsigned AGE_WIDTH = 16;
  localparam int unsigned AGE_CLAMP_BIT = 14;
  localparam int unsigned SWEEP_GROUP = 16;

  // Frame picks: find-first over groups of sixteen frames
  localparam int unsigned PICK_GROUP = 16;
  localparam int unsigned PICK_INDEX_WIDTH = $clog2(PICK_GROUP);

  // Per-stream output FIFO depth in lines
  localparam int unsigned STREAM_DEPTH = 1;

  localparam int unsigned LINE_COUNT_WIDTH = LINE_INDEX_WIDTH + 1;
  localparam int unsigned FREE_LOW_WIDTH = 16;

  typedef logic [BANK_WIDTH-1:0] bank_t;
  typedef logic [AGE_WIDTH-1:0] age_t;
  typedef logic [LINE_COUNT_WIDTH-1:0] line_count_t;
  typedef logic [PICK_GROUP-1:0] pick_group_t;
  typedef logic [PICK_INDEX_WIDTH-1:0] pick_index_t;

  // One line RAM word
  typedef struct packed {
    logic poison;
    line_mask_t mask;
    line_data_t data;
  } pbuf_word_t;

  // Eviction phase of a frame
  typedef enum logic [2:0] {
    EVICT_NONE   = 3'd0,
    EVICT_FILL   = 3'd1,
    EVICT_QUEUED = 3'd2,
    EVICT_STREAM = 3'd3,
    EVICT_ENCODE = 3'd4
  } evict_phase_e;

  // Hazard table to page buffer, stage A
  typedef struct packed {
    page_t page;
    line_t line;
    read_tag_t tag;
  } pbuf_read_req_t;

  typedef struct packed {
    page_t page;
    line_t line;
    write_tag_t tag;
    line_mask_t strb;
  } pbuf_write_req_t;

  typedef struct packed {
    write_tag_t tag;
    axi_resp_e  resp;
  } pbuf_write_done_t;

  // Decoded fill line; with poison set the data is ignored
  typedef struct packed {
    frame_t frame;
    line_t line;
    line_data_t data;
    logic poison;
  } pbuf_fill_req_t;

  typedef enum logic [2:0] {
    PBUF_OP_FILL_DONE  = 3'd0,
    PBUF_OP_COMMIT     = 3'd1,
    PBUF_OP_WITHDRAW   = 3'd2,
    PBUF_OP_DROP       = 3'd3,
    PBUF_OP_DROP_CLEAN = 3'd4
  } pbuf_op_e;

  // Commit, withdraw and fill completion name the frame, drops name the page
  typedef struct packed {
    pbuf_op_e op;
    page_t page;
    frame_t frame;
  } pbuf_op_req_t;

  // Read result, two cycles after stage A
  typedef struct packed {
    read_tag_t tag;
    logic present;
    logic hit;
    logic poison;
    frame_t frame;
    line_mask_t mask;
    line_data_t data;
  } pbuf_read_rsp_t;

  // Victim offer to the hazard table
  typedef enum logic {
    VICTIM_DROP  = 1'b0,
    VICTIM_EVICT = 1'b1
  } victim_kind_e;

  typedef struct packed {
    victim_kind_e kind;
    page_t page;
    frame_t frame;
    logic full;
  } pbuf_victim_t;

  // Eviction stream beat, lines 0 to 63 of one frame; unfilled bytes are zero
  typedef struct packed {
    page_t page;
    frame_t frame;
    line_t line;
    line_data_t data;
    logic poison;
    logic last;
  } pbuf_stream_line_t;

  function automatic bank_t line_bank(input line_t line);
    return line[BANK_WIDTH-1:0];
  endfunction

  // Merge of strobed bytes into a word
  function automatic line_data_t merge_bytes(input line_data_t old_data, input line_data_t new_data,
                                             input line_mask_t take);
    line_data_t merged;
    for (int b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = take[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return merged;
  endfunction

  function automatic line_data_t mask_bytes(input line_data_t data, input line_mask_t keep);
    line_data_t masked;
    for (int b = 0; b < LINE_BYTES; b++) begin
      masked[8*b+:8] = keep[b] ? data[8*b+:8] : 8'h00;
    end
    return masked;
  endfunction

  // Lowest set bit of four, and of sixteen as a tree of fours. The top bit
  // of four is never tested, because the index is 3 whether or not it is set.
  function automatic logic [1:0] first_of_four(input logic [2:0] lower);
    if (lower[0]) begin
      return 2'd0;
    end
    if (lower[1]) begin
      return 2'd1;
    end
    if (lower[2]) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  function automatic pick_index_t first_of_group(input pick_group_t bits);
    logic [2:0]      quad_any;
    logic [3:0][1:0] quad_first;
    logic [1:0]      top;
    for (int q = 0; q < 4; q++) begin
      quad_first[q] = first_of_four(bits[4*q+:3]);
    end
    for (int q = 0; q < 3; q++) begin
      quad_any[q] = |bits[4*q+:4];
    end
    top = first_of_four(quad_any);
    return {top, quad_first[top]};
  endfunction

  // True when age a was written before age b (modular, ages kept within half the range)
  function automatic logic age_older(input age_t a, input age_t b);
    age_t difference;
    difference = a - b;
    return difference[AGE_WIDTH-1];
  endfunction

endpackage
