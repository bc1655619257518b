// LZ4 decoder sequence parser
//
// The parse stage takes up to four marked tokens per cycle, each with its
// header summary and class, and turns every complete one into a sequence
// header. A sequence with a long literal run whose tail has not arrived is
// queued open, so its literals are executed while the parser waits for the
// offset, and multi-byte length extensions are summed sixteen bytes per
// cycle. The headers go on to the fetch stage (rga_lzd_fetch), which reads
// their offsets from the stream RAM copies that this stage addresses.
module rga_lzd_parse
  import rga_lzd_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        job_parse_clear,
    input  logic                                                        job_parse_stop,
    input  length_t                                                     job_parse_chunk_len,
    input  byte_t         [   STREAM_BYTES-1:0]                         stream_data,
    input  byte_t         [          SLOTS-1:0][      WINDOW_BYTES-1:0] stream_fetch_window,
    input  pos_t                                                        stream_write_pos,
    input  logic                                                        stream_total_known,
    input  pos_t                                                        stream_total_pos,
    input  logic          [       SEGMENTS-1:0]                         stream_seg_end_valid,
    input  pos_t          [       SEGMENTS-1:0]                         stream_seg_end_pos,
    input  lzd_pick_t     [          SLOTS-1:0]                         pick_parse_token,
    input  logic                                                        pick_parse_waiting,
    input  pos_t                                                        pick_parse_cursor,
    output slot_count_t                                                 parse_pick_take,
    output logic                                                        parse_pick_enable,
    output logic                                                        parse_stream_read,
    output logic          [          SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] parse_stream_read_start,
    output logic                                                        parse_mark_flush,
    output logic                                                        parse_mark_resume,
    output pos_t                                                        parse_mark_resume_pos,
    input  logic          [SEQ_COUNT_WIDTH-1:0]                         queue_parse_count,
    output logic          [          SLOTS-1:0]                         parse_queue_push_f,
    output lzd_seq_t      [          SLOTS-1:0]                         parse_queue_entry_f,
    output logic                                                        parse_queue_close_f,
    output lzd_close_t                                                  parse_queue_close_data_f,
    input  logic                                                        restart_parse_load,
    input  lzd_rewind_t                                                 restart_parse_rewind,
    output lzd_seq_span_t [          SLOTS-1:0]                         parse_restart_span_f
);

  typedef enum logic [2:0] {
    PARSE_FAST,
    PARSE_LONG_LITERALS,
    PARSE_TAIL,
    PARSE_MATCH_EXT,
    PARSE_DONE
  } parse_state_e;

  parse_state_e state_p;
  pos_t slow_pos_p;
  length_t slow_len_p;
  pos_t slow_literal_pos_p;
  pos_t slow_offset_pos_p;
  logic slow_match_ext_p;
  logic [3:0] slow_match_nibble_p;
  logic slow_resume_p;
  pos_t slow_token_pos_p;

  lzd_header_t [SLOTS-1:0] header_f;
  logic [SLOTS-1:0] header_valid_f;

  // Fetch-stage feedback
  logic fetch_redirect;
  pos_t fetch_redirect_pos;
  length_t fetch_redirect_len;
  pos_t fetch_redirect_offset_pos;
  logic fetch_error;

  // ---------------------------------------------------------------------------
  // Parse stage

  pos_t total_pos;
  logic total_known_hd;
  logic queue_room;
  logic tokens_exhausted;
  pos_t tail_end;

  assign total_pos = stream_total_pos;
  assign total_known_hd = stream_total_known;

  // The chain has ended without a final sequence
  assign tokens_exhausted = total_known_hd && !pick_parse_waiting && (pick_parse_cursor >= total_pos);

  // Room for four entries beyond those in the fetch stage
  always_comb begin
    int unsigned pending;
    pending = 32'(queue_parse_count);
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending = pending + 32'(header_valid_f[slot]);
    end
    queue_room = (pending + SLOTS) <= SEQ_QUEUE_DEPTH;
  end

  // Tokens on offer, classed against the bytes written so far
  logic [SLOTS-1:0] token_valid;
  pos_t [SLOTS-1:0] token_pos;
  lzd_head_t [SLOTS-1:0] token_head;
  pos_t [SLOTS-1:0] literal_end;
  pos_t [SLOTS-1:0] seq_end;
  logic [SLOTS-1:0] token_final;
  logic [SLOTS-1:0] token_full;
  logic [SLOTS-1:0] token_open;
  logic [SLOTS-1:0] token_multi;
  logic [SLOTS-1:0] token_error;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      token_valid[slot] = pick_parse_token[slot].valid;
      token_pos[slot] = pick_parse_token[slot].pos;
      token_head[slot] = pick_parse_token[slot].head;
      literal_end[slot] = token_pos[slot] + pos_t'(token_head[slot].literal_len) +
          pos_t'(token_head[slot].literal_ext) + 1'b1;
      seq_end[slot] = token_pos[slot] + pos_t'(token_head[slot].hop);
      token_final[slot] = pick_parse_token[slot].class_bits.final_seq;
      token_full[slot] = pick_parse_token[slot].class_bits.full;
      token_open[slot] = pick_parse_token[slot].class_bits.open;
      token_multi[slot] = pick_parse_token[slot].class_bits.multi;
      token_error[slot] = pick_parse_token[slot].class_bits.error;
    end
  end

  // Length extension scan, sixteen bytes per cycle from the live buffer: the
  // run of 255 bytes adds 255 each, and the first other byte ends the length
  byte_t [LANES-1:0] scan_window;
  pos_t scan_available;
  logic scan_found;
  logic [EXT_SCAN_WIDTH-1:0] scan_index;
  logic scan_full;
  logic scan_truncated;
  logic scan_too_long;
  logic [LENGTH_WIDTH+EXT_SCAN_WIDTH:0] scan_len;
  pos_t scan_end;

  assign scan_window = stream_window(stream_data, slow_pos_p[STREAM_INDEX_WIDTH-1:0]);
  assign scan_available = stream_write_pos - slow_pos_p;

  always_comb begin
    scan_found = 1'b0;
    scan_index = '0;
    for (int index = EXT_SCAN_BYTES - 1; index >= 0; index--) begin
      if ((pos_t'(index) < scan_available) && (scan_window[index] != 8'hff)) begin
        scan_found = 1'b1;
        scan_index = EXT_SCAN_WIDTH'(index);
      end
    end
  end

  assign scan_full = !scan_found && (scan_available >= pos_t'(EXT_SCAN_BYTES));
  assign scan_truncated = !scan_found && total_known_hd && (scan_available < pos_t'(EXT_SCAN_BYTES));
  assign scan_len = (LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(slow_len_p) +
      (scan_found ? ((LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(scan_index) << 8) -
                    (LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(scan_index) +
                    (LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(scan_window[scan_index]) :
                    (LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(255 * EXT_SCAN_BYTES));
  assign scan_too_long = (scan_found || scan_full) &&
      (scan_len > (LENGTH_WIDTH + EXT_SCAN_WIDTH + 1)'(job_parse_chunk_len));
  assign scan_end = slow_pos_p + pos_t'(scan_index) + 1'b1;

  assign tail_end = slow_literal_pos_p + pos_t'(slow_len_p) + pos_t'(slow_match_ext_p) + pos_t'(2);

  lzd_header_t [SLOTS-1:0] header_next;
  logic [SLOTS-1:0] header_valid_next;
  parse_state_e state_next;
  slot_count_t pop_next;
  pos_t slow_pos_next;
  length_t slow_len_next_value;
  pos_t slow_literal_pos_next;
  pos_t slow_offset_pos_next;
  logic slow_match_ext_next;
  logic [3:0] slow_match_nibble_next;
  logic slow_resume_next;
  pos_t slow_token_pos_next;
  logic resume_next;
  pos_t resume_pos_next;
  logic flush_next;
  logic header_load;
  logic resume_load;

  always_comb begin
    logic go;
    go = 1'b0;
    header_next = '0;
    header_valid_next = '0;
    state_next = state_p;
    pop_next = '0;
    slow_pos_next = slow_pos_p;
    slow_len_next_value = slow_len_p;
    slow_literal_pos_next = slow_literal_pos_p;
    slow_offset_pos_next = slow_offset_pos_p;
    slow_match_ext_next = slow_match_ext_p;
    slow_match_nibble_next = slow_match_nibble_p;
    slow_resume_next = slow_resume_p;
    slow_token_pos_next = slow_token_pos_p;
    resume_next = 1'b0;
    resume_pos_next = '0;
    flush_next = 1'b0;

    case (state_p)
      PARSE_FAST: begin
        go = queue_room;
        if (go && !token_valid[0] && tokens_exhausted) begin
          header_next[0].kind = HEADER_ERROR;
          header_next[0].token_pos = pick_parse_cursor;
          header_valid_next[0] = 1'b1;
          state_next = PARSE_DONE;
          go = 1'b0;
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (go && token_valid[slot]) begin
            if (token_error[slot]) begin
              header_next[slot] = full_header(
                token_pos[slot],
                token_pos[slot] + 1'b1 + pos_t'(token_head[slot].literal_ext),
                token_head[slot].literal_len,
                token_head[slot].match_ext,
                token_head[slot].match_nibble,
                1'b0,
                literal_end[slot],
                seq_end[slot]
              );
              header_next[slot].kind = HEADER_ERROR;
              header_valid_next[slot] = 1'b1;
              pop_next = slot_count_t'(slot + 1);
              state_next = PARSE_DONE;
              go = 1'b0;
            end else if (token_final[slot] || token_full[slot]) begin
              header_next[slot] = full_header(
                token_pos[slot],
                token_pos[slot] + 1'b1 + pos_t'(token_head[slot].literal_ext),
                token_head[slot].literal_len,
                token_head[slot].match_ext,
                token_head[slot].match_nibble,
                token_final[slot],
                literal_end[slot],
                seq_end[slot]
              );
              header_valid_next[slot] = 1'b1;
              pop_next = slot_count_t'(slot + 1);
              if (token_final[slot]) begin
                state_next = PARSE_DONE;
                go = 1'b0;
              end
            end else if (token_open[slot]) begin
              header_next[slot] = open_header(
                token_pos[slot],
                token_head[slot].literal_len,
                token_head[slot].match_ext,
                token_head[slot].match_nibble
              );
              header_valid_next[slot] = 1'b1;
              pop_next = slot_count_t'(slot + 1);
              state_next = PARSE_TAIL;
              slow_len_next_value = length_t'(token_head[slot].literal_len);
              slow_literal_pos_next = token_pos[slot] + pos_t'(2);
              slow_match_ext_next = token_head[slot].match_ext;
              slow_match_nibble_next = token_head[slot].match_nibble;
              slow_resume_next = 1'b0;
              go = 1'b0;
            end else if (token_multi[slot] && (slot == 0)) begin
              pop_next = slot_count_t'(1);
              state_next = PARSE_LONG_LITERALS;
              slow_pos_next = token_pos[slot] + 1'b1;
              slow_token_pos_next = token_pos[slot];
              slow_len_next_value = length_t'(15);
              slow_match_ext_next = token_head[slot].match_ext;
              slow_match_nibble_next = token_head[slot].match_nibble;
              slow_resume_next = 1'b1;
              go = 1'b0;
            end else begin
              go = 1'b0;
            end
          end else begin
            go = 1'b0;
          end
        end
      end

      // Multi-byte literal length
      PARSE_LONG_LITERALS: begin
        if (queue_room) begin
          header_next[0].token_pos = slow_token_pos_p;
          header_next[0].match_ext = slow_match_ext_p;
          header_next[0].match_nibble = slow_match_nibble_p;
          if (scan_too_long || scan_truncated) begin
            header_next[0].kind = HEADER_ERROR;
            header_next[0].literal_pos = slow_pos_p;
            header_valid_next[0] = 1'b1;
            state_next = PARSE_DONE;
          end else if (scan_found) begin
            header_next[0].kind = HEADER_OPEN;
            header_next[0].literal_len = length_t'(scan_len);
            header_next[0].literal_pos = scan_end;
            header_valid_next[0] = 1'b1;
            slow_len_next_value = length_t'(scan_len);
            slow_literal_pos_next = scan_end;
            state_next = PARSE_TAIL;
          end else if (scan_full) begin
            slow_pos_next = slow_pos_p + pos_t'(EXT_SCAN_BYTES);
            slow_len_next_value = length_t'(scan_len);
          end
        end
      end

      // Offset and match extension after a long literal run
      PARSE_TAIL: begin
        if (total_known_hd && (slow_literal_pos_p + pos_t'(slow_len_p) == total_pos)) begin
          header_next[0].kind = HEADER_CLOSE;
          header_next[0].final_seq = 1'b1;
          header_next[0].end_pos = total_pos;
          header_valid_next[0] = 1'b1;
          state_next = PARSE_DONE;
        end else if (tail_end <= stream_write_pos) begin
          header_next[0].kind = HEADER_CLOSE;
          header_next[0].match_ext = slow_match_ext_p;
          header_next[0].match_len = match_base(slow_match_nibble_p);
          header_next[0].offset_pos = slow_literal_pos_p + pos_t'(slow_len_p);
          header_next[0].end_pos = tail_end;
          header_valid_next[0] = 1'b1;
          state_next = PARSE_FAST;
          resume_next = slow_resume_p;
          resume_pos_next = tail_end;
        end else if (total_known_hd) begin
          header_next[0].kind = HEADER_CLOSE;
          header_next[0].close_error = 1'b1;
          header_valid_next[0] = 1'b1;
          state_next = PARSE_DONE;
        end
      end

      // Match length extension past the first 255
      PARSE_MATCH_EXT: begin
        if (queue_room) begin
          if (scan_too_long || scan_truncated) begin
            header_next[0].kind = HEADER_CLOSE;
            header_next[0].close_error = 1'b1;
            header_valid_next[0] = 1'b1;
            state_next = PARSE_DONE;
          end else if (scan_found) begin
            header_next[0].kind = HEADER_CLOSE;
            header_next[0].match_len_known = 1'b1;
            header_next[0].match_len = length_t'(scan_len);
            header_next[0].offset_pos = slow_offset_pos_p;
            header_next[0].end_pos = scan_end;
            header_valid_next[0] = 1'b1;
            state_next = PARSE_FAST;
            resume_next = 1'b1;
            resume_pos_next = scan_end;
          end else if (scan_full) begin
            slow_pos_next = slow_pos_p + pos_t'(EXT_SCAN_BYTES);
            slow_len_next_value = length_t'(scan_len);
          end
        end
      end

      default: begin
      end
    endcase

    header_load = (header_valid_next != '0);
    resume_load = resume_next;

    // The fetch stage overrides this cycle's work. A match extension of 255
    // means the marks beyond it are wrong, so the token chain is flushed.
    if (fetch_error || job_parse_stop) begin
      header_valid_next = '0;
      state_next = PARSE_DONE;
      resume_next = 1'b0;
    end else if (fetch_redirect) begin
      header_valid_next = '0;
      state_next = PARSE_MATCH_EXT;
      slow_pos_next = fetch_redirect_pos;
      slow_len_next_value = fetch_redirect_len;
      slow_offset_pos_next = fetch_redirect_offset_pos;
      resume_next = 1'b0;
      flush_next = 1'b1;
    end

    // A restart replaces all of it. A token restart names the token to the
    // marker, and an open restart waits for the tail like an open run.
    if (restart_parse_load) begin
      header_valid_next = '0;
      state_next = restart_parse_rewind.open ? PARSE_TAIL : PARSE_FAST;
      slow_literal_pos_next = restart_parse_rewind.resume_pos;
      slow_len_next_value = restart_parse_rewind.open_len;
      slow_match_ext_next = restart_parse_rewind.check.match_ext;
      slow_match_nibble_next = restart_parse_rewind.check.match_nibble;
      slow_resume_next = 1'b1;
      resume_next = !restart_parse_rewind.open;
      resume_pos_next = restart_parse_rewind.resume_pos;
      resume_load = 1'b1;
      flush_next = 1'b0;
    end
  end

  // The take is not held back by the fetch stage, because a redirect or an
  // error discards the cursor anyway. The pick works out the same take from
  // the same classes, beside the picks, and moves the cursor with its copy.
  assign parse_pick_take   = pop_next;
  assign parse_pick_enable = (state_p == PARSE_FAST) && queue_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_p <= PARSE_FAST;
      slow_pos_p <= '0;
      slow_len_p <= '0;
      slow_literal_pos_p <= '0;
      slow_offset_pos_p <= '0;
      slow_match_ext_p <= 1'b0;
      slow_match_nibble_p <= '0;
      slow_resume_p <= 1'b0;
      slow_token_pos_p <= '0;
      header_valid_f <= '0;
      parse_mark_flush <= 1'b0;
      parse_mark_resume <= 1'b0;
    end else if (job_parse_clear) begin
      state_p <= PARSE_FAST;
      slow_pos_p <= '0;
      slow_len_p <= '0;
      slow_literal_pos_p <= '0;
      slow_offset_pos_p <= '0;
      slow_match_ext_p <= 1'b0;
      slow_match_nibble_p <= '0;
      slow_resume_p <= 1'b0;
      slow_token_pos_p <= '0;
      header_valid_f <= '0;
      parse_mark_flush <= 1'b0;
      parse_mark_resume <= 1'b0;
    end else begin
      state_p <= state_next;
      slow_pos_p <= slow_pos_next;
      slow_len_p <= slow_len_next_value;
      slow_literal_pos_p <= slow_literal_pos_next;
      slow_offset_pos_p <= slow_offset_pos_next;
      slow_match_ext_p <= slow_match_ext_next;
      slow_match_nibble_p <= slow_match_nibble_next;
      slow_resume_p <= slow_resume_next;
      slow_token_pos_p <= slow_token_pos_next;
      header_valid_f <= header_valid_next;
      parse_mark_flush <= flush_next;
      parse_mark_resume <= resume_next;
    end
  end

  // The data registers load on this stage's own decision, not on the late
  // fetch override, which only clears the valid bits
  // Offset bytes of the headers, read with the header register's load
  assign parse_stream_read = header_load;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      parse_stream_read_start[slot] = header_next[slot].offset_pos[STREAM_INDEX_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (header_load) begin
      header_f <= header_next;
    end
    if (resume_load) begin
      parse_mark_resume_pos <= resume_pos_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch stage

  rga_lzd_fetch fetch (
      .clk(clk),
      .rst_n(rst_n),
      .job_fetch_clear(job_parse_clear),
      .job_fetch_stop(job_parse_stop),
      .job_fetch_chunk_len(job_parse_chunk_len),
      .stream_fetch_window(stream_fetch_window),
      .stream_seg_end_valid(stream_seg_end_valid),
      .stream_seg_end_pos(stream_seg_end_pos),
      .parse_fetch_header_f(header_f),
      .parse_fetch_valid_f(header_valid_f),
      .restart_fetch_load(restart_parse_load),
      .restart_fetch_out_len(restart_parse_rewind.out_len),
      .restart_fetch_open_len(restart_parse_rewind.open_len),
      .restart_fetch_check(restart_parse_rewind.check),
      .fetch_parse_redirect(fetch_redirect),
      .fetch_parse_redirect_pos(fetch_redirect_pos),
      .fetch_parse_redirect_len(fetch_redirect_len),
      .fetch_parse_redirect_offset_pos(fetch_redirect_offset_pos),
      .fetch_parse_error(fetch_error),
      .fetch_queue_push_f(parse_queue_push_f),
      .fetch_queue_entry_f(parse_queue_entry_f),
      .fetch_queue_close_f(parse_queue_close_f),
      .fetch_queue_close_data_f(parse_queue_close_data_f),
      .fetch_restart_span_f(parse_restart_span_f)
  );

  function automatic length_t match_base(input logic [3:0] nibble);
    return length_t'(nibble) + length_t'(rga_pkg::MATCH_MIN);
  endfunction

  function automatic lzd_header_t open_header(input pos_t start, input logic [8:0] literal_len,
                                              input logic match_ext,
                                              input logic [3:0] match_nibble);
    lzd_header_t header;
    header = '0;
    header.kind = HEADER_OPEN;
    header.match_ext = match_ext;
    header.match_nibble = match_nibble;
    header.literal_len = length_t'(literal_len);
    header.token_pos = start;
    header.literal_pos = start + pos_t'(2);
    return header;
  endfunction

  function automatic lzd_header_t full_header(input pos_t start, input pos_t literal_pos,
                                              input logic [8:0] literal_len, input logic match_ext,
                                              input logic [3:0] match_nibble, input logic final_seq,
                                              input pos_t literals_end, input pos_t sequence_end);
    lzd_header_t header;
    header = '0;
    header.kind = HEADER_FULL;
    header.final_seq = final_seq;
    header.match_ext = match_ext;
    header.match_nibble = match_nibble;
    header.literal_len = length_t'(literal_len);
    header.match_len = match_base(match_nibble);
    header.token_pos = start;
    header.literal_pos = literal_pos;
    header.offset_pos = literals_end;
    header.end_pos = final_seq ? literals_end : sequence_end;
    return header;
  endfunction

endmodule
