// Page-buffer line store: banked line RAM, forwarding overlay and merges at stages A to C
//
// Each lane reads its bank at A, overlays the word at B with the C-stage
// writes of this cycle and the previous one, merges, and writes the whole
// word back at C. Wipe writes of dropped frames take the write port of a
// bank that no merge uses at C.
module rga_pbuf_lines
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    parameter int unsigned STREAMS = 1,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned STREAM_BITS = (STREAMS > 1) ? $clog2(STREAMS) : 1,
    localparam int unsigned BANK_DEPTH = FRAMES * BANK_LINES,
    localparam int unsigned BANK_ADDR_WIDTH = $clog2(BANK_DEPTH),
    localparam int unsigned ROW_WIDTH = LINE_INDEX_WIDTH - BANK_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Stage A
    input logic                                             read_go_a,
    input pbuf_read_req_t                                   read_req_a,
    input logic                                             read_present_a,
    input logic            [ FRAME_BITS-1:0]                read_frame_a,
    input logic                                             write_go_a,
    input pbuf_write_req_t                                  write_req_a,
    input logic            [ FRAME_BITS-1:0]                write_frame_a,
    input logic                                             fill_go_a,
    input pbuf_fill_req_t                                   fill_req_a,
    input logic                                             stream_go_a,
    input logic            [STREAM_BITS-1:0]                stream_pick_a,
    input logic            [ FRAME_BITS-1:0]                stream_frame_a,
    input line_t                                            stream_line_a,
    input logic            [ LINE_BANKS-1:0]                wipe_go_a,
    input logic            [ FRAME_BITS-1:0]                wipe_frame_a,
    input logic            [ LINE_BANKS-1:0][ROW_WIDTH-1:0] wipe_row_a,

    // Stage B
    input  line_data_t                          host_pbuf_wbuf_data,
    input  page_t                               stream_page_b,
    output logic                                stream_b_valid,
    output logic              [STREAM_BITS-1:0] stream_b_stream,
    output logic              [ FRAME_BITS-1:0] stream_b_frame,
    output line_t                               stream_b_line,
    output pbuf_stream_line_t                   stream_beat_b,
    output logic                                write_b_valid,
    output logic              [ FRAME_BITS-1:0] write_b_frame,
    output line_t                               write_b_line,
    output logic                                fill_b_valid,
    output logic              [ FRAME_BITS-1:0] fill_b_frame,
    output line_t                               fill_b_line,

    // Stage C
    output logic                              write_c_valid,
    output logic             [FRAME_BITS-1:0] write_c_frame,
    output line_t                             write_c_line,
    output logic                              write_c_now_full,
    output logic                              fill_c_valid,
    output logic             [FRAME_BITS-1:0] fill_c_frame,
    output line_t                             fill_c_line,
    output logic                              fill_c_now_full,
    output logic                              pbuf_haz_rsp_valid_c_q,
    output pbuf_read_rsp_t                    pbuf_haz_rsp_c_q,
    output logic                              pbuf_host_done_valid_c_q,
    output pbuf_write_done_t                  pbuf_host_done_c_q
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;
  typedef logic [STREAM_BITS-1:0] stream_t;
  typedef logic [BANK_ADDR_WIDTH-1:0] bank_addr_t;

  // Lane state between stages
  typedef struct packed {
    logic valid;
    read_tag_t tag;
    logic present;
    frame_index_t frame;
    line_t line;
  } read_stage_t;

  typedef struct packed {
    logic valid;
    write_tag_t tag;
    frame_index_t frame;
    line_t line;
    line_mask_t strb;
  } write_stage_t;

  typedef struct packed {
    logic valid;
    frame_index_t frame;
    line_t line;
    line_data_t data;
    logic poison;
  } fill_stage_t;

  typedef struct packed {
    logic valid;
    stream_t stream;
    frame_index_t frame;
    line_t line;
  } stream_stage_t;

  // Whole-word write, to the RAM at B and kept at C for forwarding
  typedef struct packed {
    logic valid;
    frame_index_t frame;
    line_t line;
    logic now_full;
    pbuf_word_t word;
  } ram_write_t;

  function automatic bank_addr_t bank_addr_of(input frame_index_t frame, input line_t line);
    return {frame, line[LINE_INDEX_WIDTH-1:BANK_WIDTH]};
  endfunction

  read_stage_t   read_b_q;
  write_stage_t  write_b_q;
  fill_stage_t   fill_b_q;
  stream_stage_t stream_b_q;
  ram_write_t    write_c_q;
  ram_write_t    fill_c_q;
  frame_index_t  fill_frame_a;

  // Wipe writes, issued at A and written at B like the merges
  typedef struct packed {
    logic [LINE_BANKS-1:0] valid;
    frame_index_t frame;
    logic [LINE_BANKS-1:0][ROW_WIDTH-1:0] row;
  } wipe_stage_t;

  wipe_stage_t wipe_b_q;

  assign fill_frame_a = fill_req_a.frame[FRAME_BITS-1:0];

  // Line RAM banks
  logic       bank_read      [LINE_BANKS];
  bank_addr_t bank_read_addr [LINE_BANKS];
  pbuf_word_t bank_rdata     [LINE_BANKS];
  logic       bank_write     [LINE_BANKS];
  bank_addr_t bank_write_addr[LINE_BANKS];
  pbuf_word_t bank_wdata     [LINE_BANKS];

  always_comb begin
    for (int b = 0; b < LINE_BANKS; b++) begin
      bank_read[b]      = 1'b0;
      bank_read_addr[b] = '0;
      if (read_go_a && (int'(line_bank(read_req_a.line)) == b)) begin
        bank_read[b]      = 1'b1;
        bank_read_addr[b] = bank_addr_of(read_frame_a, read_req_a.line);
      end
      if (write_go_a && (int'(line_bank(write_req_a.line)) == b)) begin
        bank_read[b]      = 1'b1;
        bank_read_addr[b] = bank_addr_of(write_frame_a, write_req_a.line);
      end
      if (fill_go_a && (int'(line_bank(fill_req_a.line)) == b)) begin
        bank_read[b]      = 1'b1;
        bank_read_addr[b] = bank_addr_of(fill_frame_a, fill_req_a.line);
      end
      if (stream_go_a && (int'(line_bank(stream_line_a)) == b)) begin
        bank_read[b]      = 1'b1;
        bank_read_addr[b] = bank_addr_of(stream_frame_a, stream_line_a);
      end
    end
  end

  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    rga_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(pbuf_word_t))
    ) line_ram (
        .clk(clk),
        .ram_read(bank_read[b]),
        .ram_read_addr(bank_read_addr[b]),
        .ram_rdata(bank_rdata[b]),
        .ram_write(bank_write[b]),
        .ram_write_addr(bank_write_addr[b]),
        .ram_wdata(bank_wdata[b])
    );
  end

  // Stage B word: the RAM word, under the word written in the previous
  // cycle, which the RAM returns old on a same-cycle read. The write and
  // fill of one cycle are in different banks, so at most one of them matches
  // and the selection is a single AND-OR over the banks and the two words.
  function automatic pbuf_word_t overlay(input pbuf_word_t [LINE_BANKS-1:0] ram_words,
                                         input frame_index_t frame, input line_t line,
                                         input ram_write_t write_prev, input ram_write_t fill_prev);
    logic hit_write;
    logic hit_fill;
    pbuf_word_t word;
    hit_write = write_prev.valid && (write_prev.frame == frame) && (write_prev.line == line);
    hit_fill = fill_prev.valid && (fill_prev.frame == frame) && (fill_prev.line == line);
    word = '0;
    for (int b = 0; b < LINE_BANKS; b++) begin
      word |= ram_words[b] &
          {$bits(pbuf_word_t) {!hit_write && !hit_fill && (line_bank(line) == bank_t'(b))}};
    end
    word |= write_prev.word & {$bits(pbuf_word_t) {hit_write}};
    word |= fill_prev.word & {$bits(pbuf_word_t) {hit_fill}};
    return word;
  endfunction

  pbuf_word_t [LINE_BANKS-1:0] bank_words;
  pbuf_word_t read_word_b;
  pbuf_word_t write_word_b;
  pbuf_word_t fill_word_b;
  pbuf_word_t stream_word_b;

  always_comb begin
    for (int b = 0; b < LINE_BANKS; b++) begin
      bank_words[b] = bank_rdata[b];
    end
  end

  assign read_word_b  = overlay(bank_words, read_b_q.frame, read_b_q.line, write_c_q, fill_c_q);
  assign write_word_b = overlay(bank_words, write_b_q.frame, write_b_q.line, write_c_q, fill_c_q);
  assign fill_word_b  = overlay(bank_words, fill_b_q.frame, fill_b_q.line, write_c_q, fill_c_q);

  // A stream read waits while a merge of its line is at B or C, so it needs no overlay
  always_comb begin
    stream_word_b = '0;
    for (int b = 0; b < LINE_BANKS; b++) begin
      stream_word_b |= bank_words[b] &
          {$bits(pbuf_word_t) {line_bank(stream_b_q.line) == bank_t'(b)}};
    end
  end

  // Write merge
  ram_write_t write_merge_b;

  always_comb begin
    write_merge_b.valid = write_b_q.valid;
    write_merge_b.frame = write_b_q.frame;
    write_merge_b.line = write_b_q.line;
    write_merge_b.word.data = merge_bytes(write_word_b.data, host_pbuf_wbuf_data, write_b_q.strb);
    write_merge_b.word.mask = write_word_b.mask | write_b_q.strb;
    write_merge_b.word.poison = write_word_b.poison && !(&write_merge_b.word.mask);
    write_merge_b.now_full = !(&write_word_b.mask) && (&write_merge_b.word.mask);
  end

  // Fill merge, only into bytes nobody has written
  ram_write_t fill_merge_b;

  always_comb begin
    fill_merge_b.valid = fill_b_q.valid;
    fill_merge_b.frame = fill_b_q.frame;
    fill_merge_b.line  = fill_b_q.line;
    fill_merge_b.word  = fill_word_b;
    if (fill_b_q.poison) begin
      fill_merge_b.word.poison = !(&fill_word_b.mask);
      fill_merge_b.now_full    = 1'b0;
    end else begin
      fill_merge_b.word.data   = merge_bytes(fill_word_b.data, fill_b_q.data, ~fill_word_b.mask);
      fill_merge_b.word.mask   = '1;
      fill_merge_b.word.poison = 1'b0;
      fill_merge_b.now_full    = !(&fill_word_b.mask);
    end
  end

  // Merged words go to the RAM at B, wipes into banks no merge takes.
  // Bytes under a clear mask are never used, so a wipe clears only the
  // mask and poison.
  always_comb begin
    for (int b = 0; b < LINE_BANKS; b++) begin
      bank_write[b] = 1'b0;
      bank_write_addr[b] = '0;
      bank_wdata[b] = write_merge_b.word;
      if (write_merge_b.valid && (int'(line_bank(write_merge_b.line)) == b)) begin
        bank_write[b] = 1'b1;
        bank_write_addr[b] = bank_addr_of(write_merge_b.frame, write_merge_b.line);
      end
      if (fill_merge_b.valid && (int'(line_bank(fill_merge_b.line)) == b)) begin
        bank_write[b] = 1'b1;
        bank_write_addr[b] = bank_addr_of(fill_merge_b.frame, fill_merge_b.line);
        bank_wdata[b] = fill_merge_b.word;
      end
      if (wipe_b_q.valid[b]) begin
        bank_write[b] = 1'b1;
        bank_write_addr[b] = {wipe_b_q.frame, wipe_b_q.row[b]};
        bank_wdata[b].mask = '0;
        bank_wdata[b].poison = 1'b0;
      end
    end
  end

  // Read result
  pbuf_read_rsp_t read_rsp_b;

  always_comb begin
    read_rsp_b.tag = read_b_q.tag;
    read_rsp_b.present = read_b_q.present;
    read_rsp_b.frame = frame_t'(read_b_q.frame);
    read_rsp_b.mask = read_b_q.present ? read_word_b.mask : '0;
    read_rsp_b.data = mask_bytes(read_word_b.data, read_rsp_b.mask);
    read_rsp_b.poison = read_b_q.present && read_word_b.poison;
    read_rsp_b.hit = read_b_q.present && (&read_word_b.mask);
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_b_q   <= '0;
      write_b_q  <= '0;
      fill_b_q   <= '0;
      stream_b_q <= '0;
      write_c_q  <= '0;
      fill_c_q   <= '0;
    end else begin
      read_b_q.valid <= read_go_a;
      if (read_go_a) begin
        read_b_q.tag     <= read_req_a.tag;
        read_b_q.present <= read_present_a;
        read_b_q.frame   <= read_frame_a;
        read_b_q.line    <= read_req_a.line;
      end
      write_b_q.valid <= write_go_a;
      if (write_go_a) begin
        write_b_q.tag   <= write_req_a.tag;
        write_b_q.frame <= write_frame_a;
        write_b_q.line  <= write_req_a.line;
        write_b_q.strb  <= write_req_a.strb;
      end
      fill_b_q.valid <= fill_go_a;
      if (fill_go_a) begin
        fill_b_q.frame  <= fill_frame_a;
        fill_b_q.line   <= fill_req_a.line;
        fill_b_q.data   <= fill_req_a.data;
        fill_b_q.poison <= fill_req_a.poison;
      end
      stream_b_q.valid <= stream_go_a;
      if (stream_go_a) begin
        stream_b_q.stream <= stream_pick_a;
        stream_b_q.frame  <= stream_frame_a;
        stream_b_q.line   <= stream_line_a;
      end
      write_c_q.valid <= write_merge_b.valid;
      if (write_merge_b.valid) begin
        write_c_q <= write_merge_b;
      end
      fill_c_q.valid <= fill_merge_b.valid;
      if (fill_merge_b.valid) begin
        fill_c_q <= fill_merge_b;
      end
    end
  end

  // Results at C
  write_tag_t write_tag_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbuf_haz_rsp_valid_c_q   <= 1'b0;
      pbuf_haz_rsp_c_q         <= '0;
      pbuf_host_done_valid_c_q <= 1'b0;
      write_tag_c_q            <= '0;
    end else begin
      pbuf_haz_rsp_valid_c_q <= read_b_q.valid;
      if (read_b_q.valid) begin
        pbuf_haz_rsp_c_q <= read_rsp_b;
      end
      pbuf_host_done_valid_c_q <= write_b_q.valid;
      if (write_b_q.valid) begin
        write_tag_c_q <= write_b_q.tag;
      end
    end
  end

  assign pbuf_host_done_c_q.tag  = write_tag_c_q;
  assign pbuf_host_done_c_q.resp = RESP_OKAY;

  // Stream beat, bytes without data stream as zero
  always_comb begin
    stream_beat_b.page   = stream_page_b;
    stream_beat_b.frame  = frame_t'(stream_b_q.frame);
    stream_beat_b.line   = stream_b_q.line;
    stream_beat_b.data   = mask_bytes(stream_word_b.data, stream_word_b.mask);
    stream_beat_b.poison = stream_word_b.poison;
    stream_beat_b.last   = (stream_b_q.line == line_t'(LINES_PER_PAGE - 1));
  end

  assign stream_b_valid = stream_b_q.valid;
  assign stream_b_stream = stream_b_q.stream;
  assign stream_b_frame = stream_b_q.frame;
  assign stream_b_line = stream_b_q.line;
  assign write_b_valid = write_b_q.valid;
  assign write_b_frame = write_b_q.frame;
  assign write_b_line = write_b_q.line;
  assign fill_b_valid = fill_b_q.valid;
  assign fill_b_frame = fill_b_q.frame;
  assign fill_b_line = fill_b_q.line;
  assign write_c_valid = write_c_q.valid;
  assign write_c_frame = write_c_q.frame;
  assign write_c_line = write_c_q.line;
  assign write_c_now_full = write_c_q.now_full;
  assign fill_c_valid = fill_c_q.valid;
  assign fill_c_frame = fill_c_q.frame;
  assign fill_c_line = fill_c_q.line;
  assign fill_c_now_full = fill_c_q.now_full;

  // Wipe stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_b_q <= '0;
    end else begin
      wipe_b_q.valid <= wipe_go_a;
      if (wipe_go_a != '0) begin
        wipe_b_q.frame <= wipe_frame_a;
        wipe_b_q.row   <= wipe_row_a;
      end
    end
  end

endmodule
