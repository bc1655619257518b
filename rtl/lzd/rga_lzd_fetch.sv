// LZ4 decoder fetch stage
//
// The fetch stage reads each registered header's offset and match extension
// from its slot's stream window, checks the sequence against the bytes
// produced so far and the chunk length, and pushes it to the sequence queue.
// A match extension of 255 sends the parser back to scan the rest, and the
// restart checkpoints are taken from the sequences it finishes.
module rga_lzd_fetch
  import rga_lzd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           job_fetch_clear,
    input  logic                                           job_fetch_stop,
    input  length_t                                        job_fetch_chunk_len,
    input  byte_t         [   SLOTS-1:0][WINDOW_BYTES-1:0] stream_fetch_window,
    input  logic          [SEGMENTS-1:0]                   stream_seg_end_valid,
    input  pos_t          [SEGMENTS-1:0]                   stream_seg_end_pos,
    input  lzd_header_t   [   SLOTS-1:0]                   parse_fetch_header_f,
    input  logic          [   SLOTS-1:0]                   parse_fetch_valid_f,
    input  logic                                           restart_fetch_load,
    input  length_t                                        restart_fetch_out_len,
    input  length_t                                        restart_fetch_open_len,
    input  lzd_check_t                                     restart_fetch_check,
    output logic                                           fetch_parse_redirect,
    output pos_t                                           fetch_parse_redirect_pos,
    output length_t                                        fetch_parse_redirect_len,
    output pos_t                                           fetch_parse_redirect_offset_pos,
    output logic                                           fetch_parse_error,
    output logic          [   SLOTS-1:0]                   fetch_queue_push_f,
    output lzd_seq_t      [   SLOTS-1:0]                   fetch_queue_entry_f,
    output logic                                           fetch_queue_close_f,
    output lzd_close_t                                     fetch_queue_close_data_f,
    output lzd_seq_span_t [   SLOTS-1:0]                   fetch_restart_span_f
);

  lzd_check_t open_check_f;
  length_t out_len_f;
  length_t open_literal_len_f;

  logic [SLOTS-1:0][15:0] offset_raw;
  byte_t [SLOTS-1:0] match_ext_byte;
  length_t [SLOTS-1:0] match_base_len;
  length_t [SLOTS-1:0] match_ext_len;
  length_t [SLOTS-1:0] match_len;
  logic [SLOTS-1:0] continues;
  seg_t [SLOTS-1:0] seg;
  logic [SLOTS-1:0][LENGTH_WIDTH:0] start_out;
  logic [SLOTS-1:0][LENGTH_WIDTH:0] literal_out;
  logic [SLOTS-1:0][LENGTH_WIDTH:0] seq_out;
  logic [SLOTS-1:0] check_error;
  logic [LENGTH_WIDTH:0] chunk_len_wide;

  assign chunk_len_wide = {1'b0, job_fetch_chunk_len};

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      offset_raw[slot] = {
        stream_fetch_window[slot][WINDOW_OFFSET_WIDTH'(parse_fetch_header_f[slot].offset_pos+1'b1)],
        stream_fetch_window[slot][parse_fetch_header_f[slot].offset_pos[WINDOW_OFFSET_WIDTH-1:0]]
      };
      match_ext_byte[slot] =
          stream_fetch_window[slot][WINDOW_OFFSET_WIDTH'(parse_fetch_header_f[slot].offset_pos+pos_t'(2))];
      continues[slot] = !parse_fetch_header_f[slot].final_seq && !parse_fetch_header_f[slot].match_len_known &&
          parse_fetch_header_f[slot].match_ext && (match_ext_byte[slot] == 8'hff) &&
          (parse_fetch_header_f[slot].kind != HEADER_OPEN) && (parse_fetch_header_f[slot].kind != HEADER_ERROR);
      // An open header keeps its match fields for a restart, but its match
      // length only counts once the close arrives
      match_base_len[slot] = (parse_fetch_header_f[slot].final_seq || (parse_fetch_header_f[slot].kind == HEADER_OPEN)) ?
          '0 : parse_fetch_header_f[slot].match_len;
      match_ext_len[slot] = (parse_fetch_header_f[slot].final_seq || (parse_fetch_header_f[slot].kind == HEADER_OPEN) ||
                             !parse_fetch_header_f[slot].match_ext || parse_fetch_header_f[slot].match_len_known) ?
          '0 : length_t'(match_ext_byte[slot]);
      match_len[slot] = match_base_len[slot] + match_ext_len[slot];
      seg[slot] = seg_of(parse_fetch_header_f[slot].end_pos - 1'b1, stream_seg_end_valid,
                         stream_seg_end_pos);
    end
  end

  // Output count start_sum and after each header. Every count is written as its
  // own sum of the parts in front of it, latest part first, so that
  // synthesis builds one carry-save tree per count and shares no partial
  // sums. A running count would chain eight adders through the four slots.
  typedef logic [LENGTH_WIDTH:0] count_t;

  count_t [SLOTS-1:0] literal_part;
  count_t [SLOTS-1:0] base_part;
  count_t [SLOTS-1:0] extension_part;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic match_counted;
      match_counted = !parse_fetch_header_f[slot].final_seq && (parse_fetch_header_f[slot].kind != HEADER_OPEN) &&
          !continues[slot];
      literal_part[slot] = (parse_fetch_header_f[slot].kind == HEADER_CLOSE) ? '0 :
          count_t'(parse_fetch_header_f[slot].literal_len);
      base_part[slot] = match_counted ? count_t'(parse_fetch_header_f[slot].match_len) : '0;
      extension_part[slot] =
          (match_counted && parse_fetch_header_f[slot].match_ext && !parse_fetch_header_f[slot].match_len_known) ?
          count_t'(match_ext_byte[slot]) : '0;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      count_t start_sum;
      count_t literal_sum;
      count_t sequence_sum;
      start_sum = '0;
      for (int earlier = slot - 1; earlier >= 0; earlier--) begin
        start_sum = start_sum + extension_part[earlier] + base_part[earlier] + literal_part[earlier];
      end
      start_out[slot] = start_sum + count_t'(out_len_f);
      literal_sum = literal_part[slot];
      for (int earlier = slot - 1; earlier >= 0; earlier--) begin
        literal_sum = literal_sum + extension_part[earlier] + base_part[earlier] +
            literal_part[earlier];
      end
      literal_out[slot] = literal_sum + count_t'(out_len_f);
      sequence_sum = extension_part[slot] + base_part[slot] + literal_part[slot];
      for (int earlier = slot - 1; earlier >= 0; earlier--) begin
        sequence_sum = sequence_sum + extension_part[earlier] + base_part[earlier] +
            literal_part[earlier];
      end
      seq_out[slot] = sequence_sum + count_t'(out_len_f);
    end
  end

  // Format checks
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (parse_fetch_header_f[slot].kind)
        HEADER_OPEN:  check_error[slot] = literal_out[slot] > chunk_len_wide;
        HEADER_ERROR: check_error[slot] = 1'b1;
        default: begin
          if (parse_fetch_header_f[slot].close_error) begin
            check_error[slot] = 1'b1;
          end else if (parse_fetch_header_f[slot].final_seq) begin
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

  // A slot goes ahead only while every slot start_sum it is clean
  logic [SLOTS-1:0] slot_done;

  always_comb begin
    logic clean;
    clean = !job_fetch_stop;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_done[slot] = parse_fetch_valid_f[slot] && clean;
      clean = clean && !check_error[slot] && !continues[slot];
    end
  end

  // Pushes, close and redirect
  always_comb begin
    fetch_queue_push_f = '0;
    fetch_queue_entry_f = '0;
    fetch_queue_close_f = 1'b0;
    fetch_queue_close_data_f = '0;
    fetch_parse_redirect = 1'b0;
    fetch_parse_redirect_pos = '0;
    fetch_parse_redirect_len = '0;
    fetch_parse_redirect_offset_pos = '0;
    fetch_parse_error = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_done[slot]) begin
        if (check_error[slot]) begin
          fetch_parse_error = 1'b1;
        end
        if (continues[slot] && !check_error[slot]) begin
          fetch_parse_redirect = 1'b1;
          fetch_parse_redirect_pos = parse_fetch_header_f[slot].offset_pos + pos_t'(3);
          fetch_parse_redirect_len = match_len[slot];
          fetch_parse_redirect_offset_pos = parse_fetch_header_f[slot].offset_pos;
        end
        if (parse_fetch_header_f[slot].kind == HEADER_CLOSE) begin
          fetch_queue_close_f = 1'b1;
          fetch_queue_close_data_f.error = check_error[slot];
          fetch_queue_close_data_f.final_seq = parse_fetch_header_f[slot].final_seq;
          fetch_queue_close_data_f.seg = seg[slot];
          fetch_queue_close_data_f.total_len = open_literal_len_f + match_base_len[slot] +
              match_ext_len[slot];
          fetch_queue_close_data_f.offset = length_t'(offset_raw[slot]);
          // A close that needs more extension bytes leaves the entry open
          if (continues[slot] && !check_error[slot]) begin
            fetch_queue_close_f = 1'b0;
          end
        end else begin
          fetch_queue_push_f[slot] = 1'b1;
          if (check_error[slot]) begin
            fetch_queue_entry_f[slot].error = 1'b1;
          end else begin
            fetch_queue_entry_f[slot].final_seq = parse_fetch_header_f[slot].final_seq;
            fetch_queue_entry_f[slot].open = (parse_fetch_header_f[slot].kind == HEADER_OPEN) || continues[slot];
            fetch_queue_entry_f[slot].seg = seg[slot];
            fetch_queue_entry_f[slot].literal_pos = parse_fetch_header_f[slot].literal_pos;
            fetch_queue_entry_f[slot].literal_len = parse_fetch_header_f[slot].literal_len;
            fetch_queue_entry_f[slot].total_len = parse_fetch_header_f[slot].literal_len +
                match_base_len[slot] + match_ext_len[slot];
            fetch_queue_entry_f[slot].offset = length_t'(offset_raw[slot]);
          end
        end
      end
    end
  end

  // Sequences finished this cycle, for the restart checkpoints. A sequence
  // whose end is not known yet is kept as the open one until its close.
  lzd_check_t [SLOTS-1:0] slot_check;
  logic [SLOTS-1:0] slot_pending;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_check[slot].token_pos = parse_fetch_header_f[slot].token_pos;
      slot_check[slot].literal_pos = parse_fetch_header_f[slot].literal_pos;
      slot_check[slot].literal_len = parse_fetch_header_f[slot].literal_len;
      slot_check[slot].match_ext = parse_fetch_header_f[slot].match_ext;
      slot_check[slot].match_nibble = parse_fetch_header_f[slot].match_nibble;
      slot_check[slot].out_len = length_t'(start_out[slot]);
      slot_pending[slot] = !check_error[slot] && (parse_fetch_header_f[slot].kind != HEADER_ERROR) &&
          ((parse_fetch_header_f[slot].kind == HEADER_OPEN) || continues[slot]);
      fetch_restart_span_f[slot].valid = slot_done[slot] && !slot_pending[slot];
      fetch_restart_span_f[slot].unbounded = (parse_fetch_header_f[slot].kind == HEADER_ERROR) ||
          (parse_fetch_header_f[slot].kind == HEADER_OPEN) || parse_fetch_header_f[slot].close_error;
      fetch_restart_span_f[slot].end_pos = parse_fetch_header_f[slot].end_pos;
      fetch_restart_span_f[slot].check = (parse_fetch_header_f[slot].kind == HEADER_CLOSE) ? open_check_f :
          slot_check[slot];
    end
  end

  // Output count and the literal length of the open entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_len_f <= '0;
      open_literal_len_f <= '0;
      open_check_f <= '0;
    end else if (job_fetch_clear) begin
      out_len_f <= '0;
      open_literal_len_f <= '0;
      open_check_f <= '0;
    end else if (restart_fetch_load) begin
      out_len_f <= restart_fetch_out_len + restart_fetch_open_len;
      open_literal_len_f <= restart_fetch_open_len;
      open_check_f <= restart_fetch_check;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_done[slot]) begin
          out_len_f <= length_t'(seq_out[slot]);
        end
        if (slot_done[slot] && ((parse_fetch_header_f[slot].kind == HEADER_OPEN) || continues[slot]) &&
            (parse_fetch_header_f[slot].kind != HEADER_CLOSE)) begin
          open_literal_len_f <= parse_fetch_header_f[slot].literal_len;
          open_check_f <= slot_check[slot];
        end
      end
    end
  end

endmodule
