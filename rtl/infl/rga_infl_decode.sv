// Deflate symbol decoder, a literal pair or one match per cycle
//
// Each cycle we decode the code at the read position against the literal/length
// table. A literal is followed in the same cycle by the next code, which is
// taken too when it is a literal or the end of block, and a length code is
// followed by its distance code. Output length and distance are checked here,
// and the work goes to the copy stage through a register and a queue.
module rga_infl_decode
  import rga_infl_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        job_decode_clear,
    input  logic                                        job_decode_stop,
    input  rga_pkg::chunk_len_t                         job_decode_chunk_len,
    input  window_t                                     bits_window,
    input  bit_pos_t                                    bits_avail,
    input  logic                                        bits_ended,
    input  bit_pos_t                                    bits_read_pos,
    input  logic                [         SEGMENTS-1:0] bits_seg_end_valid,
    input  bit_pos_t            [         SEGMENTS-1:0] bits_seg_end_pos,
    input  logic                                        header_decode_ready,
    input  code_slot_t          [   LITLEN_SYMBOLS-1:0] header_decode_litlen,
    input  code_slot_t          [     DIST_SYMBOLS-1:0] header_decode_dist,
    input  code_sum_t                                   header_decode_litlen_sum,
    input  code_match_t         [     DIST_SYMBOLS-1:0] header_decode_dist_match,
    input  logic                                        header_decode_error,
    input  fmt_error_e                                  header_decode_error_kind,
    input  logic                [ENTRY_COUNT_WIDTH-1:0] queue_decode_count,
    output logic                [                  6:0] decode_bits_consume,
    output logic                                        decode_finished,
    output logic                                        decode_queue_push_d1,
    output infl_entry_t                                 decode_queue_entry_d1,
    output logic                                        decode_error_d1,
    output fmt_error_e                                  decode_error_kind_d1,
    input  logic                                        restart_decode_rewind,
    input  out_pos_t                                    restart_decode_out_pos,
    output logic                                        decode_restart_step,
    output logic                                        decode_restart_error,
    output out_pos_t                                    decode_restart_out_total
);

  // Literal/length lookup over the first symbols: code length, symbol and
  // whether any code matched
  function automatic logic [CODE_LEN_WIDTH+SYMBOL_WIDTH:0] litlen_lookup(
      input logic [MAX_CODE_BITS-1:0] bits, input code_sum_t sum,
      input code_slot_t [LITLEN_SYMBOLS-1:0] slots, input int unsigned symbols);
    logic found;
    code_len_t len;
    rank_t rank;
    logic hit;
    symbol_t symbol;
    {found, len, rank} = find_code(bits, sum);
    hit = 1'b0;
    symbol = '0;
    for (int unsigned entry = 0; entry < symbols; entry++) begin
      if ((slots[entry].len == len) && (slots[entry].rank == rank)) begin
        hit = 1'b1;
        symbol = symbol | symbol_t'(entry);
      end
    end
    return {found && hit, len, symbol};
  endfunction

  // Extra bit count of the length symbol at the same bits, gathered from the
  // slot hits directly because it steers the distance code's position
  function automatic logic [2:0] length_extra_lookup(input logic [MAX_CODE_BITS-1:0] bits,
                                                     input code_sum_t sum,
                                                     input code_slot_t [LITLEN_SYMBOLS-1:0] slots);
    logic found;
    code_len_t len;
    rank_t rank;
    logic [2:0] extra_bits;
    {found, len, rank} = find_code(bits, sum);
    extra_bits = '0;
    for (int unsigned entry = FIRST_LENGTH_SYMBOL; entry < LITLEN_SYMBOLS; entry++) begin
      if (found && (slots[entry].len == len) && (slots[entry].rank == rank)) begin
        extra_bits = extra_bits | length_extra(symbol_t'(entry));
      end
    end
    return extra_bits;
  endfunction

  // Distance lookup by value, with the code length and extra bit count
  // taken from the hits
  function automatic logic [CODE_LEN_WIDTH+DIST_SYMBOL_WIDTH+4:0] dist_lookup(
      input logic [MAX_CODE_BITS-1:0] bits, input code_match_t [DIST_SYMBOLS-1:0] codes,
      input code_slot_t [DIST_SYMBOLS-1:0] slots);
    logic [MAX_CODE_BITS-1:0] value;
    logic hit;
    code_len_t len;
    logic [DIST_SYMBOL_WIDTH-1:0] symbol;
    logic [3:0] extra_bits;
    for (int unsigned index = 0; index < MAX_CODE_BITS; index++) begin
      value[MAX_CODE_BITS-1-index] = bits[index];
    end
    hit = 1'b0;
    len = '0;
    symbol = '0;
    extra_bits = '0;
    for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
      if (codes[entry].mask[MAX_CODE_BITS-1] &&
          (((value ^ codes[entry].code) & codes[entry].mask) == '0)) begin
        hit = 1'b1;
        len = len | slots[entry].len;
        symbol = symbol | DIST_SYMBOL_WIDTH'(entry);
        extra_bits = extra_bits | dist_extra(DIST_SYMBOL_WIDTH'(entry));
      end
    end
    return {hit, len, symbol, extra_bits};
  endfunction

  logic running;
  logic stopped;
  out_pos_t out_total;
  logic room;
  logic bits_ready;

  assign room = queue_decode_count <= ENTRY_COUNT_WIDTH'(ENTRY_QUEUE_DEPTH - 2);
  assign bits_ready = bits_ended || (bits_avail >= bit_pos_t'(WINDOW_BITS));

  // First code
  logic first_ok;
  code_len_t first_len;
  symbol_t first_symbol;
  logic first_literal;
  logic first_end;
  window_t after_first;

  // Second code when the first is a literal
  logic second_ok;
  code_len_t second_len;
  symbol_t second_symbol;

  // Match: length extra bits, distance code and its extra bits
  logic [2:0] length_extra_bits;
  match_len_t match_len;
  window_t after_length;
  logic dist_ok;
  code_len_t dist_len;
  logic [DIST_SYMBOL_WIDTH-1:0] dist_symbol;
  logic [3:0] dist_extra_bits;
  logic [15:0] after_dist;
  dist_t distance;

  logic take_pair;
  logic take_end;
  logic [6:0] consume;
  infl_entry_t entry;
  logic step_error;
  fmt_error_e step_error_kind;
  out_pos_t out_count;
  logic [OUT_POS_WIDTH:0] out_next;
  logic step;

  always_comb begin
    {first_ok, first_len, first_symbol} =
        litlen_lookup(bits_window[MAX_CODE_BITS-1:0], header_decode_litlen_sum,
                      header_decode_litlen, LITLEN_SYMBOLS);
    length_extra_bits = length_extra_lookup(bits_window[MAX_CODE_BITS-1:0],
                                            header_decode_litlen_sum, header_decode_litlen);
    first_literal = first_symbol < symbol_t'(END_OF_BLOCK);
    first_end = first_symbol == symbol_t'(END_OF_BLOCK);
    after_first = bits_window >> first_len;

    // Only a literal or the end of block joins a literal, so the second
    // lookup leaves out the length symbols
    {second_ok, second_len, second_symbol} = litlen_lookup(
      after_first[MAX_CODE_BITS-1:0],
      header_decode_litlen_sum,
      header_decode_litlen,
      END_OF_BLOCK + 1
    );

    match_len = length_base(first_symbol) +
        match_len_t'(after_first[15:0] & low_mask(4'(length_extra_bits)));
    after_length = after_first >> length_extra_bits;
    {dist_ok, dist_len, dist_symbol, dist_extra_bits} =
        dist_lookup(after_length[MAX_CODE_BITS-1:0], header_decode_dist_match, header_decode_dist);
    after_dist = 16'(after_length >> dist_len);
    distance = dist_base(dist_symbol) + (dist_t'(after_dist) & dist_t'(low_mask(dist_extra_bits)));
  end

  // Work of this cycle and its checks
  logic step_bad_bits;

  always_comb begin
    take_pair = first_ok && first_literal && second_ok &&
        (second_symbol <= symbol_t'(END_OF_BLOCK));
    take_end = (first_ok && first_end) || (take_pair && (second_symbol == symbol_t'(END_OF_BLOCK)));

    entry = '0;
    entry.literal[0] = byte_t'(first_symbol);
    entry.literal[1] = byte_t'(second_symbol);
    entry.last = take_end;
    consume = 7'(first_len);
    out_count = '0;
    if (first_literal) begin
      if (take_pair && !take_end) begin
        entry.literals = 2'd2;
        consume = 7'(first_len) + 7'(second_len);
        out_count = out_pos_t'(2);
      end else begin
        entry.literals = 2'd1;
        out_count = out_pos_t'(1);
        if (take_end) begin
          consume = 7'(first_len) + 7'(second_len);
        end
      end
    end else if (!first_end) begin
      entry.match = 1'b1;
      entry.match_len = match_len;
      entry.distance = distance;
      consume = 7'(first_len) + 7'(length_extra_bits) + 7'(dist_len) + 7'(dist_extra_bits);
      out_count = out_pos_t'(match_len);
    end
    out_next = {1'b0, out_total} + {1'b0, out_count};

    step_bad_bits = !first_ok || (first_symbol >= symbol_t'(LITLEN_SYMBOLS)) ||
        (entry.match && !dist_ok) || (bits_ended && (bit_pos_t'(consume) > bits_avail));

    step_error = 1'b0;
    step_error_kind = FMT_NONE;
    if (!first_ok || (first_symbol >= symbol_t'(LITLEN_SYMBOLS))) begin
      step_error = 1'b1;
      step_error_kind = FMT_BAD_SYMBOL;
    end else if (entry.match && !dist_ok) begin
      step_error = 1'b1;
      step_error_kind = FMT_BAD_SYMBOL;
    end else if (bits_ended && (bit_pos_t'(consume) > bits_avail)) begin
      step_error = 1'b1;
      step_error_kind = FMT_TRUNCATED;
    end else if (entry.match && (distance > dist_t'(out_total))) begin
      step_error = 1'b1;
      step_error_kind = FMT_DIST_FAR;
    end else if (out_next > (OUT_POS_WIDTH + 1)'(job_decode_chunk_len)) begin
      step_error = 1'b1;
      step_error_kind = FMT_OVERRUN;
    end else if (take_end && (out_next != (OUT_POS_WIDTH + 1)'(job_decode_chunk_len))) begin
      step_error = 1'b1;
      step_error_kind = FMT_SHORT;
    end
  end

  assign decode_finished = stopped;
  assign step = running && bits_ready && room && !job_decode_stop;
  // A step that decodes but fails the distance or length checks still moves
  // the read position. The decode stops there anyway, and this keeps those
  // compares out of the read position's loop.
  assign decode_bits_consume = (step && !step_bad_bits) ? consume : '0;
  assign decode_restart_step = step;
  assign decode_restart_error = step && step_error;
  assign decode_restart_out_total = out_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      stopped   <= 1'b0;
      out_total <= '0;
    end else if (job_decode_clear) begin
      running   <= 1'b0;
      stopped   <= 1'b0;
      out_total <= '0;
    end else if (restart_decode_rewind) begin
      running   <= 1'b1;
      stopped   <= 1'b0;
      out_total <= restart_decode_out_pos;
    end else begin
      if (header_decode_ready && !running && !stopped && !header_decode_error) begin
        running <= 1'b1;
      end
      if ((step && (step_error || take_end)) || header_decode_error) begin
        running <= 1'b0;
        stopped <= 1'b1;
      end
      if (step && !step_error) begin
        out_total <= out_next[OUT_POS_WIDTH-1:0];
      end
    end
  end

  // Entry register: the segment of the entry's last bit is known here, from
  // the read position it moved to
  seg_t end_seg;

  always_comb begin
    end_seg = '0;
    for (int unsigned seg = 0; seg < SEGMENTS - 1; seg++) begin
      if (bits_seg_end_valid[seg] && (bits_seg_end_pos[seg] < bits_read_pos)) begin
        end_seg = seg_t'(seg + 1);
      end
    end
  end

  logic header_error_push;

  assign header_error_push = header_decode_error && !job_decode_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_queue_push_d1 <= 1'b0;
      decode_error_d1 <= 1'b0;
      decode_error_kind_d1 <= FMT_NONE;
    end else if (job_decode_clear || restart_decode_rewind) begin
      decode_queue_push_d1 <= 1'b0;
      decode_error_d1 <= 1'b0;
      decode_error_kind_d1 <= FMT_NONE;
    end else begin
      decode_queue_push_d1 <= step || header_error_push;
      decode_error_d1 <= (step && step_error) || header_error_push;
      decode_error_kind_d1 <= header_error_push ? header_decode_error_kind : step_error_kind;
    end
  end

  infl_entry_t entry_q;

  always_ff @(posedge clk) begin
    if (step || header_error_push) begin
      entry_q <= entry;
      entry_q.error <= step_error || header_error_push;
      entry_q.last <= take_end || step_error || header_error_push;
    end
  end

  always_comb begin
    decode_queue_entry_d1 = entry_q;
    decode_queue_entry_d1.seg = end_seg;
  end

endmodule
