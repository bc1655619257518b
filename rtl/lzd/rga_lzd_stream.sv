// LZ4 decoder stream buffer
//
// Compressed bytes are written into a 512-byte circular buffer at their stream
// position. The marker's table and the pick read header summaries of a few
// windows only, so we summarize just those: one window for the marker and a
// block of four for the pick, each as if a token started at every position.
// Both name their windows a cycle ahead, and the summaries are built from the
// buffer's next state, so they describe the same bytes as the buffer.
module rga_lzd_stream
  import rga_lzd_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       job_stream_clear,
    input  logic                                                       in_stream_write,
    input  logic       [     BEAT_BYTES*8-1:0]                         in_stream_data,
    input  logic       [                  6:0]                         in_stream_count,
    input  seg_t                                                       in_stream_seg,
    input  logic                                                       in_stream_seg_last,
    input  logic                                                       in_stream_chunk_last,
    input  logic                                                       restart_stream_load,
    input  seg_t                                                       restart_stream_seg,
    input  logic       [WINDOW_SLOT_WIDTH-1:0]                         mark_stream_slot,
    input  logic       [WINDOW_SLOT_WIDTH-1:0]                         pick_stream_slot,
    input  logic                                                       sched_stream_read,
    input  logic       [            SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] sched_stream_read_start,
    output byte_t      [            SLOTS-1:0][      WINDOW_BYTES-1:0] stream_lanes_window,
    input  logic                                                       parse_stream_read,
    input  logic       [            SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] parse_stream_read_start,
    output byte_t      [            SLOTS-1:0][      WINDOW_BYTES-1:0] stream_fetch_window,
    output byte_t      [     STREAM_BYTES-1:0]                         stream_data,
    output lzd_head_t  [     WINDOW_BYTES-1:0]                         stream_mark_head,
    output lzd_head_t  [      BLOCK_BYTES-1:0]                         stream_pick_head,
    output lzd_class_t [      BLOCK_BYTES-1:0]                         stream_pick_class,
    output pos_t                                                       stream_write_pos,
    output logic                                                       stream_total_known,
    output pos_t                                                       stream_total_pos,
    output logic       [         SEGMENTS-1:0]                         stream_seg_end_valid,
    output pos_t       [         SEGMENTS-1:0]                         stream_seg_end_pos
);

  byte_t [BEAT_BYTES-1:0] beat_bytes;
  byte_t [BEAT_BYTES-1:0] beat_rotated;
  pos_t beat_end_pos;

  assign beat_bytes   = in_stream_data;
  assign beat_end_pos = stream_write_pos + pos_t'(in_stream_count);

  // Rotate the beat to its place modulo the beat width
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat_rotated[lane] = beat_bytes[BEAT_INDEX_WIDTH'(lane - int'(stream_write_pos[BEAT_INDEX_WIDTH-1:0]))];
    end
  end

  // Bytes saved before each segment boundary, written back at a restart
  // because their slots may hold later bytes by then
  byte_t [SEGMENTS-1:0][LANES-1:0] saved_bytes;
  logic saved_capture;
  seg_t saved_seg;
  logic [STREAM_INDEX_WIDTH-1:0] saved_start;
  logic [STREAM_INDEX_WIDTH-1:0] restore_start;
  byte_t [LANES-1:0] restore_rotated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_capture <= 1'b0;
      saved_seg <= '0;
    end else begin
      saved_capture <= in_stream_write && in_stream_seg_last && !job_stream_clear &&
          (in_stream_seg != seg_t'(SEGMENTS - 1));
      saved_seg <= in_stream_seg + 1'b1;
    end
  end

  assign saved_start = STREAM_INDEX_WIDTH'(stream_write_pos - pos_t'(LANES));



  assign restore_start = STREAM_INDEX_WIDTH'(stream_seg_end_pos[restart_stream_seg-1'b1] - pos_t'(LANES));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      restore_rotated[lane] =
          saved_bytes[restart_stream_seg][LANE_WIDTH'(lane - int'(restore_start[LANE_WIDTH-1:0]))];
    end
  end

  // Buffer bytes
  logic restore;
  logic [STREAM_BYTES-1:0] slot_write;
  logic [STREAM_BYTES-1:0] slot_restore;
  byte_t [STREAM_BYTES-1:0] data_next;

  assign restore = restart_stream_load && (restart_stream_seg != '0);

  always_comb begin
    for (int slot = 0; slot < STREAM_BYTES; slot++) begin
      slot_write[slot] = in_stream_write &&
          (STREAM_INDEX_WIDTH'(slot - int'(stream_write_pos[STREAM_INDEX_WIDTH-1:0])) <
           STREAM_INDEX_WIDTH'(in_stream_count)) && (in_stream_count != '0);
      slot_restore[slot] = restore &&
          (STREAM_INDEX_WIDTH'(slot - int'(restore_start)) <
           STREAM_INDEX_WIDTH'(LANES));
      if (slot_write[slot]) begin
        data_next[slot] = beat_rotated[slot%BEAT_BYTES];
      end else if (slot_restore[slot]) begin
        data_next[slot] = restore_rotated[slot%LANES];
      end else begin
        data_next[slot] = stream_data[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < STREAM_BYTES; slot++) begin
      if (slot_write[slot] || slot_restore[slot]) begin
        stream_data[slot] <= data_next[slot];
      end
    end
  end

  // Column writes of the RAM copies, the same bytes as the buffer's. A write
  // of at most 64 consecutive bytes touches every column at most once.
  logic [WINDOW_BYTES-1:0] column_write;
  logic [WINDOW_BYTES-1:0][WINDOW_SLOT_WIDTH-1:0] column_row;
  byte_t [WINDOW_BYTES-1:0] column_data;
  logic [WINDOW_SLOT_WIDTH-1:0] write_row;
  logic [WINDOW_OFFSET_WIDTH-1:0] write_column;
  logic [WINDOW_SLOT_WIDTH-1:0] restore_row;
  logic [WINDOW_OFFSET_WIDTH-1:0] restore_column;

  assign write_row = stream_write_pos[STREAM_INDEX_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign write_column = stream_write_pos[WINDOW_OFFSET_WIDTH-1:0];
  assign restore_row = restore_start[STREAM_INDEX_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign restore_column = restore_start[WINDOW_OFFSET_WIDTH-1:0];

  always_comb begin
    for (int column = 0; column < WINDOW_BYTES; column++) begin
      logic [WINDOW_OFFSET_WIDTH-1:0] beat_offset;
      logic [WINDOW_OFFSET_WIDTH-1:0] restore_offset;
      logic beat_hit;
      logic restore_hit;
      beat_offset = WINDOW_OFFSET_WIDTH'(column - int'(write_column));
      restore_offset = WINDOW_OFFSET_WIDTH'(column - int'(restore_column));
      beat_hit = in_stream_write && (in_stream_count != '0) && ({1'b0, beat_offset} < in_stream_count);
      restore_hit = restore && (restore_offset < WINDOW_OFFSET_WIDTH'(LANES));
      column_write[column] = beat_hit || restore_hit;
      if (beat_hit) begin
        column_row[column] = (WINDOW_OFFSET_WIDTH'(column) < write_column) ? write_row + 1'b1 :
            write_row;
        column_data[column] = beat_rotated[column];
      end else begin
        column_row[column] = (WINDOW_OFFSET_WIDTH'(column) < restore_column) ?
            restore_row + 1'b1 : restore_row;
        column_data[column] = restore_rotated[column%LANES];
      end
    end
  end

  // The boundary bytes are read from a copy of their own in the cycle after
  // the segment's last beat and stored a cycle later
  logic saved_store;
  seg_t saved_store_seg;
  logic [WINDOW_OFFSET_WIDTH-1:0] saved_store_column;
  byte_t [WINDOW_BYTES-1:0] saved_window;

  rga_lzd_stream_ram saved_copy (
      .clk(clk),
      .stream_ram_write(column_write),
      .stream_ram_write_row(column_row),
      .stream_ram_wdata(column_data),
      .ram_read(saved_capture),
      .ram_read_start(saved_start),
      .ram_rdata(saved_window)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_store <= 1'b0;
      saved_store_seg <= '0;
    end else begin
      saved_store <= saved_capture;
      saved_store_seg <= saved_seg;
    end
  end

  always_ff @(posedge clk) begin
    saved_store_column <= saved_start[WINDOW_OFFSET_WIDTH-1:0];
    if (saved_store) begin
      saved_bytes[saved_store_seg] <= window_rotate(saved_window, saved_store_column);
    end
  end

  // One copy per sequence slot for the literal lanes and one for the fetch
  // stage's offset bytes
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_lanes_copy
    rga_lzd_stream_ram lanes_copy (
        .clk(clk),
        .stream_ram_write(column_write),
        .stream_ram_write_row(column_row),
        .stream_ram_wdata(column_data),
        .ram_read(sched_stream_read),
        .ram_read_start(sched_stream_read_start[slot]),
        .ram_rdata(stream_lanes_window[slot])
    );

    rga_lzd_stream_ram fetch_copy (
        .clk(clk),
        .stream_ram_write(column_write),
        .stream_ram_write_row(column_row),
        .stream_ram_wdata(column_data),
        .ram_read(parse_stream_read),
        .ram_read_start(parse_stream_read_start[slot]),
        .ram_rdata(stream_fetch_window[slot])
    );
  end

  // Write pointer, stream end and segment ends
  pos_t write_pos_next;
  logic total_known_next;
  pos_t total_pos_next;

  always_comb begin
    write_pos_next   = stream_write_pos;
    total_known_next = stream_total_known;
    total_pos_next   = stream_total_pos;
    if (job_stream_clear) begin
      write_pos_next   = '0;
      total_known_next = 1'b0;
      total_pos_next   = '0;
    end else if (restart_stream_load) begin
      write_pos_next   = (restart_stream_seg == '0) ? '0 : stream_seg_end_pos[restart_stream_seg-1'b1];
      total_known_next = 1'b0;
      total_pos_next = '0;
    end else if (in_stream_write) begin
      write_pos_next = beat_end_pos;
      if (in_stream_chunk_last) begin
        total_known_next = 1'b1;
        total_pos_next   = beat_end_pos;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_write_pos <= '0;
      stream_total_known <= 1'b0;
      stream_total_pos <= '0;
      stream_seg_end_valid <= '0;
      stream_seg_end_pos <= '0;
    end else begin
      stream_write_pos   <= write_pos_next;
      stream_total_known <= total_known_next;
      stream_total_pos   <= total_pos_next;
      if (job_stream_clear) begin
        stream_seg_end_valid <= '0;
        stream_seg_end_pos   <= '0;
      end else if (restart_stream_load) begin
        for (int seg = 0; seg < SEGMENTS; seg++) begin
          if (seg_t'(seg) >= restart_stream_seg) begin
            stream_seg_end_valid[seg] <= 1'b0;
          end
        end
      end else if (in_stream_write && in_stream_seg_last) begin
        stream_seg_end_valid[in_stream_seg] <= 1'b1;
        stream_seg_end_pos[in_stream_seg]   <= beat_end_pos;
      end
    end
  end

  // Window summaries of the next buffer state
  byte_t [WINDOWS-1:0][WINDOW_BYTES-1:0] window_next;
  byte_t [WINDOW_BYTES:0] mark_bytes;
  byte_t [BLOCK_BYTES:0] pick_bytes;
  lzd_head_t [WINDOW_BYTES-1:0] mark_head_next;
  lzd_head_t [BLOCK_BYTES-1:0] pick_head_next;
  lzd_class_t [BLOCK_BYTES-1:0] pick_class_next;

  assign window_next = data_next;
  assign mark_bytes = {
    window_next[WINDOW_SLOT_WIDTH'(mark_stream_slot+1'b1)][0], window_next[mark_stream_slot]
  };

  always_comb begin
    for (int window = 0; window < BLOCK_WINDOWS; window++) begin
      pick_bytes[window*WINDOW_BYTES+:WINDOW_BYTES] =
          window_next[WINDOW_SLOT_WIDTH'(pick_stream_slot+WINDOW_SLOT_WIDTH'(window))];
    end
    pick_bytes[BLOCK_BYTES] =
        window_next[WINDOW_SLOT_WIDTH'(pick_stream_slot+WINDOW_SLOT_WIDTH'(BLOCK_WINDOWS))][0];
  end

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      mark_head_next[offset] = summarize(mark_bytes[offset], mark_bytes[offset+1]);
    end
    for (int offset = 0; offset < BLOCK_BYTES; offset++) begin
      pick_head_next[offset] = summarize(pick_bytes[offset], pick_bytes[offset+1]);
      pick_class_next[offset] = classify(
        pick_head_next[offset],
        STREAM_INDEX_WIDTH'({pick_stream_slot, WINDOW_OFFSET_WIDTH'(0)} + offset),
        write_pos_next[STREAM_INDEX_WIDTH-1:0],
        total_known_next,
        total_pos_next[STREAM_INDEX_WIDTH-1:0]
      );
    end
  end

  always_ff @(posedge clk) begin
    stream_mark_head  <= mark_head_next;
    stream_pick_head  <= pick_head_next;
    stream_pick_class <= pick_class_next;
  end

  function automatic lzd_head_t summarize(input byte_t token, input byte_t extension);
    lzd_head_t head;
    logic [8:0] literal_len;
    head.literal_ext = (token[7:4] == 4'hf);
    head.match_ext = (token[3:0] == 4'hf);
    head.match_nibble = token[3:0];
    literal_len = head.literal_ext ? 9'd15 + {1'b0, extension} : {5'd0, token[7:4]};
    head.literal_len = literal_len;
    head.long_literals = head.literal_ext && (literal_len >= 9'(LONG_LITERALS));
    head.open_literals = head.literal_ext && (literal_len >= 9'(OPEN_LITERALS));
    head.multi_ext = head.literal_ext && (extension == 8'hff);
    head.hop = hop_t'(literal_len) + hop_t'(3) + hop_t'(head.literal_ext) + hop_t'(head.match_ext);
    return head;
  endfunction

  // A token's distance to the write position and to the stream end. Every
  // written position lies less than 512 bytes behind the write position, so
  // the distance is taken modulo 512 in the range 1 to 512.
  function automatic lzd_class_t classify(
      input lzd_head_t head, input logic [STREAM_INDEX_WIDTH-1:0] slot,
      input logic [STREAM_INDEX_WIDTH-1:0] write_index, input logic total_known,
      input logic [STREAM_INDEX_WIDTH-1:0] total_index);
    lzd_class_t token_class;
    logic [STREAM_INDEX_WIDTH:0] written;
    logic [STREAM_INDEX_WIDTH:0] to_end;
    logic [STREAM_INDEX_WIDTH:0] literal_span;
    written = {1'b0, STREAM_INDEX_WIDTH'(write_index - slot - 1'b1)} + 1'b1;
    to_end = {1'b0, STREAM_INDEX_WIDTH'(total_index - slot - 1'b1)} + 1'b1;
    literal_span = (STREAM_INDEX_WIDTH + 1)'(head.literal_len) +
        (STREAM_INDEX_WIDTH + 1)'(head.literal_ext) + 1'b1;
    token_class.final_seq = total_known && !head.long_literals && (literal_span == to_end);
    token_class.full = !head.long_literals && ((STREAM_INDEX_WIDTH + 1)'(head.hop) <= written) &&
        !token_class.final_seq;
    token_class.open = !token_class.full && !token_class.final_seq && head.open_literals &&
        !head.multi_ext && (written >= (STREAM_INDEX_WIDTH + 1)'(2));
    token_class.multi = head.multi_ext && (written >= (STREAM_INDEX_WIDTH + 1)'(2));
    token_class.error = total_known && !token_class.final_seq &&
        (head.long_literals ? (to_end < (STREAM_INDEX_WIDTH + 1)'(2)) :
                              ((STREAM_INDEX_WIDTH + 1)'(head.hop) > to_end));
    return token_class;
  endfunction

endmodule
