// LZ4 decoder sequence parser
//
// The parse stage walks the token chain two sequences per cycle, reading each
// token's header summary and adding its length to find the next token. A
// sequence with a long literal run whose tail has not arrived is queued open,
// so its literals are executed while the parser waits for the offset, and
// multi-byte length extensions are summed sixteen bytes per cycle. The fetch
// stage reads offsets and match extensions, checks each sequence against the
// bytes produced so far and the chunk length, and pushes it to the queue.
module rga_lzd_parse
  import rga_lzd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             job_parse_clear,
    input  logic                             job_parse_stop,
    input  length_t                          job_parse_chunk_len,
    input  byte_t      [   STREAM_BYTES-1:0] stream_data,
    input  lzd_head_t  [   STREAM_BYTES-1:0] stream_parse_head_hd,
    input  pos_t                             stream_write_pos,
    input  pos_t                             stream_parse_write_pos_hd,
    input  logic                             stream_parse_total_known_hd,
    input  pos_t                             stream_total_pos,
    input  logic       [       SEGMENTS-1:0] stream_seg_end_valid,
    input  pos_t       [       SEGMENTS-1:0] stream_seg_end_pos,
    input  logic       [SEQ_COUNT_WIDTH-1:0] queue_parse_count,
    output logic       [                1:0] parse_queue_push_f,
    output lzd_seq_t   [                1:0] parse_queue_entry_f,
    output logic                             parse_queue_close_f,
    output lzd_close_t                       parse_queue_close_data_f
);

  typedef enum logic [2:0] {
    PARSE_FAST,
    PARSE_LONG_LITERALS,
    PARSE_TAIL,
    PARSE_MATCH_EXT,
    PARSE_DONE
  } parse_state_e;

  parse_state_e state_p;
  pos_t parse_pos_p;
  pos_t slow_pos_p;
  length_t slow_len_p;
  pos_t slow_literal_pos_p;
  pos_t slow_offset_pos_p;
  logic slow_match_ext_p;
  logic [3:0] slow_match_nibble_p;

  lzd_header_t [1:0] header_f;
  logic [1:0] header_valid_f;
  length_t out_len_f;
  length_t open_literal_len_f;

  // Fetch-stage feedback
  logic fetch_redirect;
  pos_t fetch_redirect_pos;
  length_t fetch_redirect_len;
  pos_t fetch_redirect_offset_pos;
  logic fetch_error;

  // ---------------------------------------------------------------------------
  // Parse stage

  pos_t write_pos_hd;
  pos_t total_pos;
  logic total_known_hd;
  lzd_head_t head_first;
  lzd_head_t head_second;
  pos_t literal_end_first;
  pos_t literal_end_second;
  pos_t seq_end_first;
  pos_t seq_end_second;
  logic full_first;
  logic full_second;
  logic final_first;
  logic final_second;
  logic error_first;
  logic error_second;
  logic queue_room;
  pos_t tail_end;

  lzd_header_t [1:0] header_next;
  logic [1:0] header_valid_next;
  parse_state_e state_next;
  pos_t parse_pos_next;
  pos_t slow_pos_next;
  length_t slow_len_next_value;
  pos_t slow_literal_pos_next;
  pos_t slow_offset_pos_next;
  logic slow_match_ext_next;
  logic [3:0] slow_match_nibble_next;
  logic open_first;
  logic open_second;
  logic multi_first;

  assign write_pos_hd = stream_parse_write_pos_hd;
  assign total_pos = stream_total_pos;
  assign total_known_hd = stream_parse_total_known_hd;

  // Two tokens per cycle
  assign head_first = stream_parse_head_hd[parse_pos_p[STREAM_INDEX_WIDTH-1:0]];
  assign literal_end_first = parse_pos_p + pos_t'(head_first.literal_len) + pos_t'(head_first.literal_ext) + 1'b1;
  assign seq_end_first = parse_pos_p + pos_t'(head_first.seq_len);
  assign final_first = total_known_hd && !head_first.long_literals && (literal_end_first == total_pos);
  assign full_first = !head_first.long_literals && (seq_end_first <= write_pos_hd) && !final_first;
  assign open_first = !full_first && !final_first && head_first.open_literals && !head_first.multi_ext &&
      (parse_pos_p + pos_t'(2) <= write_pos_hd);
  assign multi_first = head_first.multi_ext && (parse_pos_p + pos_t'(2) <= write_pos_hd);
  assign error_first = total_known_hd && !final_first &&
      (head_first.long_literals ? (parse_pos_p + pos_t'(2) > total_pos) : (seq_end_first > total_pos));

  assign head_second = stream_parse_head_hd[seq_end_first[STREAM_INDEX_WIDTH-1:0]];
  assign literal_end_second = seq_end_first + pos_t'(head_second.literal_len) + pos_t'(head_second.literal_ext) + 1'b1;
  assign seq_end_second = seq_end_first + pos_t'(head_second.seq_len);
  assign final_second = total_known_hd && !head_second.long_literals && (literal_end_second == total_pos);
  assign full_second = !head_second.long_literals && (seq_end_second <= write_pos_hd) && !final_second;
  assign open_second = !full_second && !final_second && head_second.open_literals &&
      !head_second.multi_ext && (seq_end_first + pos_t'(2) <= write_pos_hd);
  assign error_second = total_known_hd && !final_second &&
      (head_second.long_literals ? (seq_end_first + pos_t'(2) > total_pos) : (seq_end_second > total_pos));

  // Room for two entries beyond those in the fetch stage
  assign queue_room = (32'(queue_parse_count) + 32'(header_valid_f[0]) + 32'(header_valid_f[1]) + 2)
      <= SEQ_QUEUE_DEPTH;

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

  always_comb begin
    header_next = '0;
    header_valid_next = '0;
    state_next = state_p;
    parse_pos_next = parse_pos_p;
    slow_pos_next = slow_pos_p;
    slow_len_next_value = slow_len_p;
    slow_literal_pos_next = slow_literal_pos_p;
    slow_offset_pos_next = slow_offset_pos_p;
    slow_match_ext_next = slow_match_ext_p;
    slow_match_nibble_next = slow_match_nibble_p;

    case (state_p)
      PARSE_FAST: begin
        if (queue_room) begin
          if (error_first) begin
            header_next[0].kind = HEADER_ERROR;
            header_valid_next[0] = 1'b1;
            state_next = PARSE_DONE;
          end else if (final_first || full_first) begin
            header_next[0] = full_header(
              parse_pos_p + 1'b1 + pos_t'(head_first.literal_ext),
              head_first.literal_len,
              head_first.match_ext,
              head_first.match_nibble,
              final_first,
              literal_end_first,
              seq_end_first
            );
            header_valid_next[0] = 1'b1;
            parse_pos_next = final_first ? literal_end_first : seq_end_first;
            if (final_first) begin
              state_next = PARSE_DONE;
            end else if (error_second) begin
              header_next[1].kind = HEADER_ERROR;
              header_valid_next[1] = 1'b1;
              state_next = PARSE_DONE;
            end else if (final_second || full_second) begin
              header_next[1] = full_header(
                seq_end_first + 1'b1 + pos_t'(head_second.literal_ext),
                head_second.literal_len,
                head_second.match_ext,
                head_second.match_nibble,
                final_second,
                literal_end_second,
                seq_end_second
              );
              header_valid_next[1] = 1'b1;
              parse_pos_next = final_second ? literal_end_second : seq_end_second;
              if (final_second) begin
                state_next = PARSE_DONE;
              end
            end else if (open_second) begin
              header_next[1] = open_header(seq_end_first, head_second.literal_len);
              header_valid_next[1] = 1'b1;
              state_next = PARSE_TAIL;
              slow_len_next_value = length_t'(head_second.literal_len);
              slow_literal_pos_next = seq_end_first + pos_t'(2);
              slow_match_ext_next = head_second.match_ext;
              slow_match_nibble_next = head_second.match_nibble;
            end
          end else if (open_first) begin
            header_next[0] = open_header(parse_pos_p, head_first.literal_len);
            header_valid_next[0] = 1'b1;
            state_next = PARSE_TAIL;
            slow_len_next_value = length_t'(head_first.literal_len);
            slow_literal_pos_next = parse_pos_p + pos_t'(2);
            slow_match_ext_next = head_first.match_ext;
            slow_match_nibble_next = head_first.match_nibble;
          end else if (multi_first) begin
            state_next = PARSE_LONG_LITERALS;
            slow_pos_next = parse_pos_p + 1'b1;
            slow_len_next_value = length_t'(15);
            slow_match_ext_next = head_first.match_ext;
            slow_match_nibble_next = head_first.match_nibble;
          end
        end
      end

      // Multi-byte literal length
      PARSE_LONG_LITERALS: begin
        if (queue_room) begin
          if (scan_too_long || scan_truncated) begin
            header_next[0].kind = HEADER_ERROR;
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
          parse_pos_next = tail_end;
          state_next = PARSE_FAST;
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
            parse_pos_next = scan_end;
            state_next = PARSE_FAST;
          end else if (scan_full) begin
            slow_pos_next = slow_pos_p + pos_t'(EXT_SCAN_BYTES);
            slow_len_next_value = length_t'(scan_len);
          end
        end
      end

      default: begin
      end
    endcase

    // The fetch stage overrides this cycle's work
    if (fetch_error || job_parse_stop) begin
      header_valid_next = '0;
      state_next = PARSE_DONE;
    end else if (fetch_redirect) begin
      header_valid_next = '0;
      state_next = PARSE_MATCH_EXT;
      slow_pos_next = fetch_redirect_pos;
      slow_len_next_value = fetch_redirect_len;
      slow_offset_pos_next = fetch_redirect_offset_pos;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_p <= PARSE_FAST;
      parse_pos_p <= '0;
      slow_pos_p <= '0;
      slow_len_p <= '0;
      slow_literal_pos_p <= '0;
      slow_offset_pos_p <= '0;
      slow_match_ext_p <= 1'b0;
      slow_match_nibble_p <= '0;
      header_valid_f <= '0;
    end else if (job_parse_clear) begin
      state_p <= PARSE_FAST;
      parse_pos_p <= '0;
      slow_pos_p <= '0;
      slow_len_p <= '0;
      slow_literal_pos_p <= '0;
      slow_offset_pos_p <= '0;
      slow_match_ext_p <= 1'b0;
      slow_match_nibble_p <= '0;
      header_valid_f <= '0;
    end else begin
      state_p <= state_next;
      parse_pos_p <= parse_pos_next;
      slow_pos_p <= slow_pos_next;
      slow_len_p <= slow_len_next_value;
      slow_literal_pos_p <= slow_literal_pos_next;
      slow_offset_pos_p <= slow_offset_pos_next;
      slow_match_ext_p <= slow_match_ext_next;
      slow_match_nibble_p <= slow_match_nibble_next;
      header_valid_f <= header_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (header_valid_next != '0) begin
      header_f <= header_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch stage

  logic [1:0][15:0] offset_raw;
  byte_t [1:0] match_ext_byte;
  length_t [1:0] match_len;
  logic [1:0] continues;
  seg_t [1:0] seg;
  logic [1:0][LENGTH_WIDTH:0] literal_out;
  logic [1:0][LENGTH_WIDTH:0] seq_out;
  logic [1:0] check_error;
  logic [LENGTH_WIDTH:0] chunk_len_wide;

  assign chunk_len_wide = {1'b0, job_parse_chunk_len};

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      offset_raw[slot] = {
        stream_data[STREAM_INDEX_WIDTH'(header_f[slot].offset_pos+1'b1)],
        stream_data[header_f[slot].offset_pos[STREAM_INDEX_WIDTH-1:0]]
      };
      match_ext_byte[slot] = stream_data[STREAM_INDEX_WIDTH'(header_f[slot].offset_pos+pos_t'(2))];
      continues[slot] = !header_f[slot].final_seq && !header_f[slot].match_len_known &&
          header_f[slot].match_ext && (match_ext_byte[slot] == 8'hff) &&
          (header_f[slot].kind != HEADER_OPEN) && (header_f[slot].kind != HEADER_ERROR);
      match_len[slot] = header_f[slot].final_seq ? '0 :
          (header_f[slot].match_len + ((header_f[slot].match_ext && !header_f[slot].match_len_known) ?
                                       length_t'(match_ext_byte[slot]) : '0));
      seg[slot] = seg_of(header_f[slot].end_pos - 1'b1, stream_seg_end_valid, stream_seg_end_pos);
    end
  end

  // Output count before and after each header, in order
  logic [LENGTH_WIDTH:0] out_second_before;

  assign out_second_before = seq_out[0];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      literal_out[slot] = ((slot == 0) ? {1'b0, out_len_f} : out_second_before) +
          ((header_f[slot].kind == HEADER_CLOSE) ? '0 : (LENGTH_WIDTH + 1)'(header_f[slot].literal_len));
      seq_out[slot] = literal_out[slot] + (continues[slot] ? '0 : (LENGTH_WIDTH + 1)'(match_len[slot]));
      case (header_f[slot].kind)
        HEADER_OPEN:  check_error[slot] = literal_out[slot] > chunk_len_wide;
        HEADER_ERROR: check_error[slot] = 1'b1;
        default: begin
          if (header_f[slot].close_error) begin
            check_error[slot] = 1'b1;
          end else if (header_f[slot].final_seq) begin
            check_error[slot] = literal_out[slot] != chunk_len_wide;
          end else begin
            check_error[slot] = (offset_raw[slot] == '0) ||
                ({1'b0, offset_raw[slot]} > 17'(literal_out[slot])) ||
                (literal_out[slot] > chunk_len_wide) || (seq_out[slot] > chunk_len_wide);
          end
        end
      endcase
    end
  end

  // Pushes, close and redirect
  logic first_live;
  logic second_live;
  logic [1:0] slot_done;

  assign first_live  = header_valid_f[0] && !job_parse_stop;
  assign second_live = header_valid_f[1] && !job_parse_stop && !check_error[0] && !continues[0];
  assign slot_done   = {second_live, first_live};

  always_comb begin
    parse_queue_push_f = '0;
    parse_queue_entry_f = '0;
    parse_queue_close_f = 1'b0;
    parse_queue_close_data_f = '0;
    fetch_redirect = 1'b0;
    fetch_redirect_pos = '0;
    fetch_redirect_len = '0;
    fetch_redirect_offset_pos = '0;
    fetch_error = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot_done[slot]) begin
        if (check_error[slot]) begin
          fetch_error = 1'b1;
        end
        if (continues[slot] && !check_error[slot]) begin
          fetch_redirect = 1'b1;
          fetch_redirect_pos = header_f[slot].offset_pos + pos_t'(3);
          fetch_redirect_len = match_len[slot];
          fetch_redirect_offset_pos = header_f[slot].offset_pos;
        end
        if (header_f[slot].kind == HEADER_CLOSE) begin
          parse_queue_close_f = 1'b1;
          parse_queue_close_data_f.error = check_error[slot];
          parse_queue_close_data_f.final_seq = header_f[slot].final_seq;
          parse_queue_close_data_f.seg = seg[slot];
          parse_queue_close_data_f.total_len = open_literal_len_f + match_len[slot];
          parse_queue_close_data_f.offset = length_t'(offset_raw[slot]);
          // A close that needs more extension bytes leaves the entry open
          if (continues[slot] && !check_error[slot]) begin
            parse_queue_close_f = 1'b0;
          end
        end else begin
          parse_queue_push_f[slot] = 1'b1;
          if (check_error[slot]) begin
            parse_queue_entry_f[slot].error = 1'b1;
          end else begin
            parse_queue_entry_f[slot].final_seq = header_f[slot].final_seq;
            parse_queue_entry_f[slot].open = (header_f[slot].kind == HEADER_OPEN) || continues[slot];
            parse_queue_entry_f[slot].seg = seg[slot];
            parse_queue_entry_f[slot].literal_pos = header_f[slot].literal_pos;
            parse_queue_entry_f[slot].literal_len = header_f[slot].literal_len;
            parse_queue_entry_f[slot].total_len = header_f[slot].literal_len + match_len[slot];
            parse_queue_entry_f[slot].offset = length_t'(offset_raw[slot]);
          end
        end
      end
    end
  end

  // Output count and the literal length of the open entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_len_f <= '0;
      open_literal_len_f <= '0;
    end else if (job_parse_clear) begin
      out_len_f <= '0;
      open_literal_len_f <= '0;
    end else begin
      if (slot_done[1]) begin
        out_len_f <= length_t'(seq_out[1]);
      end else if (slot_done[0]) begin
        out_len_f <= length_t'(seq_out[0]);
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_done[slot] && ((header_f[slot].kind == HEADER_OPEN) || continues[slot]) &&
            (header_f[slot].kind != HEADER_CLOSE)) begin
          open_literal_len_f <= header_f[slot].literal_len;
        end
      end
    end
  end

  function automatic length_t match_base(input logic [3:0] nibble);
    return length_t'(nibble) + length_t'(rga_pkg::MATCH_MIN);
  endfunction

  function automatic lzd_header_t open_header(input pos_t token_pos, input logic [8:0] literal_len);
    lzd_header_t header;
    header = '0;
    header.kind = HEADER_OPEN;
    header.literal_len = length_t'(literal_len);
    header.literal_pos = token_pos + pos_t'(2);
    return header;
  endfunction

  function automatic lzd_header_t full_header(input pos_t literal_pos,
                                              input logic [8:0] literal_len, input logic match_ext,
                                              input logic [3:0] match_nibble, input logic final_seq,
                                              input pos_t literal_end, input pos_t seq_end);
    lzd_header_t header;
    header = '0;
    header.kind = HEADER_FULL;
    header.final_seq = final_seq;
    header.match_ext = match_ext;
    header.literal_len = length_t'(literal_len);
    header.match_len = match_base(match_nibble);
    header.literal_pos = literal_pos;
    header.offset_pos = literal_end;
    header.end_pos = final_seq ? literal_end : seq_end;
    return header;
  endfunction

endmodule
