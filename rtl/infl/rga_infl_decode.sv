// Deflate symbol decoder, a literal pair or one match per cycle
//
// Each cycle we decode the code at the read position against the literal/length
// table. A literal is followed in the same cycle by the next code, which is
// taken too when it is a literal or the end of block, and a length code is
// followed by its distance code. Output length and distance are checked a
// cycle later. The work goes through a register to the literal lookup, which
// fills in the literal bytes from the codes' lengths and ranks.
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
    input  code_slot_t          [     DIST_SYMBOLS-1:0] header_decode_dist,
    input  code_sum_t                                   header_decode_litlen_sum,
    input  code_match_t         [         SPECIALS-1:0] header_decode_special,
    input  code_len_t           [         SPECIALS-1:0] header_decode_special_len,
    input  code_match_t         [     DIST_SYMBOLS-1:0] header_decode_dist_match,
    input  logic                                        header_decode_error,
    input  fmt_error_e                                  header_decode_error_kind,
    input  logic                [ENTRY_COUNT_WIDTH-1:0] queue_decode_count,
    output logic                [                  6:0] decode_bits_consume,
    output logic                                        decode_finished,
    output logic                                        decode_queue_push_d1,
    output infl_entry_t                                 decode_queue_entry_d1,
    output code_slot_t          [                  1:0] decode_literal_code_d1,
    output logic                                        decode_error_d1,
    output fmt_error_e                                  decode_error_kind_d1,
    input  logic                                        restart_decode_rewind,
    input  out_pos_t                                    restart_decode_out_pos,
    output logic                                        decode_restart_step,
    output logic                                        decode_restart_error,
    output out_pos_t                                    decode_restart_out_total
);

  // Rank of a code from its bits and length, formed a cycle after the step
  function automatic rank_t code_rank(input logic [MAX_CODE_BITS-1:0] code_bits,
                                      input code_len_t len, input first_t [MAX_CODE_BITS:1] first);
    first_t code;
    code = '0;
    for (int unsigned length = 1; length <= MAX_CODE_BITS; length++) begin
      if (code_len_t'(length) <= len) begin
        code = {code[FIRST_WIDTH-2:0], code_bits[length-1]};
      end
    end
    return rank_t'(code - first[len]);
  endfunction

  // End of block and length codes by value. They steer the step's bit count
  // without waiting for the slot match.
  function automatic logic [SPECIALS-1:0] special_hits(input logic [MAX_CODE_BITS-1:0] code_bits,
                                                       input code_match_t [SPECIALS-1:0] codes);
    logic [MAX_CODE_BITS-1:0] value;
    logic [SPECIALS-1:0] hits;
    for (int unsigned index = 0; index < MAX_CODE_BITS; index++) begin
      value[MAX_CODE_BITS-1-index] = code_bits[index];
    end
    for (int unsigned entry = 0; entry < SPECIALS; entry++) begin
      hits[entry] = codes[entry].mask[MAX_CODE_BITS-1] &&
          (((value ^ codes[entry].code) & codes[entry].mask) == '0);
    end
    return hits;
  endfunction

  function automatic logic [2:0] special_extra(input logic [SPECIALS-1:0] hits);
    logic [2:0] extra_bits;
    extra_bits = '0;
    for (int unsigned entry = 1; entry < SPECIALS; entry++) begin
      if (hits[entry]) begin
        extra_bits = extra_bits | length_extra(symbol_t'(END_OF_BLOCK + entry));
      end
    end
    return extra_bits;
  endfunction

  function automatic match_len_t special_base(input logic [SPECIALS-1:0] hits);
    match_len_t base;
    base = '0;
    for (int unsigned entry = 1; entry < SPECIALS; entry++) begin
      if (hits[entry]) begin
        base = base | length_base(symbol_t'(END_OF_BLOCK + entry));
      end
    end
    return base;
  endfunction

  // Bits of a length or distance code with its extra bits, one sum per
  // symbol from the table registers, so a step's bit count takes no add
  // after its value matches
  localparam int unsigned STEP_BITS_WIDTH = 5;

  typedef logic [STEP_BITS_WIDTH-1:0] step_bits_t;

  function automatic step_bits_t hit_bits(input logic [SPECIALS-1:0] hits,
                                          input step_bits_t [SPECIALS-1:0] bits_of);
    step_bits_t total;
    total = '0;
    for (int unsigned entry = 0; entry < SPECIALS; entry++) begin
      if (hits[entry]) begin
        total = total | bits_of[entry];
      end
    end
    return total;
  endfunction

  step_bits_t [SPECIALS-1:0] special_step_bits;
  step_bits_t [DIST_SYMBOLS-1:0] dist_step_bits;

  always_comb begin
    for (int unsigned entry = 0; entry < SPECIALS; entry++) begin
      special_step_bits[entry] = step_bits_t'(header_decode_special_len[entry]);
      if (entry != 0) begin
        special_step_bits[entry] = step_bits_t'(header_decode_special_len[entry]) +
            step_bits_t'(length_extra(symbol_t'(END_OF_BLOCK + entry)));
      end
    end
    for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
      dist_step_bits[entry] = step_bits_t'(header_decode_dist[entry].len) +
          step_bits_t'(dist_extra(DIST_SYMBOL_WIDTH'(entry)));
    end
  end

  // Distance symbol, code length and extra bit count from the value hits
  function automatic logic [CODE_LEN_WIDTH+DIST_SYMBOL_WIDTH+4:0] dist_lookup(
      input logic [DIST_SYMBOLS-1:0] hits, input code_slot_t [DIST_SYMBOLS-1:0] slots);
    code_len_t len;
    logic [DIST_SYMBOL_WIDTH-1:0] symbol;
    logic [3:0] extra_bits;
    len = '0;
    symbol = '0;
    extra_bits = '0;
    for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
      if (hits[entry]) begin
        len = len | slots[entry].len;
        symbol = symbol | DIST_SYMBOL_WIDTH'(entry);
        extra_bits = extra_bits | dist_extra(DIST_SYMBOL_WIDTH'(entry));
      end
    end
    return {hits != '0, len, symbol, extra_bits};
  endfunction

  logic running;
  logic stopped;
  out_pos_t out_total;
  logic room;
  logic bits_ready;

  // Room for this step, the entry register and the literal lookup stages
  assign room = queue_decode_count <= ENTRY_COUNT_WIDTH'(ENTRY_QUEUE_DEPTH - 2 - LITERAL_STAGES);
  assign bits_ready = bits_ended || (bits_avail >= bit_pos_t'(WINDOW_BITS));

  // First code
  logic first_ok;
  code_len_t first_len;
  logic [SPECIALS-1:0] first_special;
  logic first_literal;
  logic first_end;
  logic first_length;
  logic [MAX_CODE_BITS:0] after_first;

  // Second code when the first is a literal
  logic second_ok;
  code_len_t second_len;
  logic [SPECIALS-1:0] second_special;
  logic second_end;
  logic second_length;

  // Match: length extra bits, distance code and its extra bits
  logic [2:0] length_extra_bits;
  match_len_t match_len;
  window_t after_length;
  logic dist_ok;
  code_len_t dist_len;
  logic [DIST_SYMBOL_WIDTH-1:0] dist_symbol;
  logic [3:0] dist_extra_bits;
  logic [15:0] after_dist;
  step_bits_t length_step;
  logic [DIST_SYMBOLS-1:0] dist_hits;
  step_bits_t dist_step;
  logic avail_short;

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
    {first_ok, first_len} =
        find_code(bits_window[MAX_CODE_BITS-1:0], header_decode_litlen_sum.limit);
    first_special = special_hits(bits_window[MAX_CODE_BITS-1:0], header_decode_special);
    first_end = first_special[0];
    first_length = first_special[SPECIALS-1:1] != '0;
    length_extra_bits = special_extra(first_special);
    first_literal = first_ok && !first_end && !first_length;
    after_first = (MAX_CODE_BITS + 1)'(bits_window >> first_len);

    // Only a literal or the end of block joins a literal, and the end of
    // block is matched by value, so the second lookup covers the literals
    {second_ok, second_len} =
        find_code(after_first[MAX_CODE_BITS-1:0], header_decode_litlen_sum.limit);
    second_special = special_hits(after_first[MAX_CODE_BITS-1:0], header_decode_special);
    second_end = second_special[0];
    second_length = second_special[SPECIALS-1:1] != '0;

    match_len = special_base(first_special) +
        match_len_t'(after_first[15:0] & low_mask(4'(length_extra_bits)));
    length_step = hit_bits(first_special, special_step_bits);
    after_length = bits_window >> length_step;
    dist_hits = special_hits(after_length[MAX_CODE_BITS-1:0], header_decode_dist_match);
    dist_step = hit_bits(dist_hits, dist_step_bits);
    {dist_ok, dist_len, dist_symbol, dist_extra_bits} = dist_lookup(dist_hits, header_decode_dist);
    after_dist = 16'(after_length >> dist_len);
  end

  // A step never takes more than 127 bits, so the truncation check looks at
  // the low bits of the count only
  assign avail_short = (bits_avail >> 7) == '0;

  // Work of this cycle and its checks
  always_comb begin
    take_pair = first_literal && second_ok && !second_length;
    take_end = first_end || (take_pair && second_end);

    entry = '0;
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
    end else if (first_length) begin
      entry.match = 1'b1;
      entry.match_len = match_len;
      consume = 7'(length_step) + 7'(dist_step);
      out_count = out_pos_t'(match_len);
    end
    out_next = {1'b0, out_total} + {1'b0, out_count};

    step_error = 1'b0;
    step_error_kind = FMT_NONE;
    if (!first_ok) begin
      step_error = 1'b1;
      step_error_kind = FMT_BAD_SYMBOL;
    end else if (first_length && !dist_ok) begin
      step_error = 1'b1;
      step_error_kind = FMT_BAD_SYMBOL;
    end else if (bits_ended && avail_short && (consume > 7'(bits_avail))) begin
      step_error = 1'b1;
      step_error_kind = FMT_TRUNCATED;
    end
  end

  // Distance and length checks, a cycle after their step from registered
  // values. A step that fails them has moved the read position, and the
  // step behind it is held back, so the decode still stops at the fault.
  infl_entry_t entry_q;
  infl_entry_t entry_d1;
  code_len_t [1:0] literal_len_d1;
  logic [1:0][MAX_CODE_BITS-1:0] literal_bits_d1;
  logic [DIST_SYMBOL_WIDTH-1:0] dist_symbol_d1;
  dist_t dist_extra_d1;
  logic check_valid_d1;
  out_pos_t check_out_total_d1;
  logic [OUT_POS_WIDTH:0] check_out_next_d1;
  logic range_error;
  fmt_error_e range_error_kind;

  // The distance is added up a cycle after its step, off the decode loop
  always_comb begin
    entry_d1 = entry_q;
    entry_d1.distance = entry_q.match ? dist_base(dist_symbol_d1) + dist_extra_d1 : '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      decode_literal_code_d1[slot].len = literal_len_d1[slot];
      decode_literal_code_d1[slot].rank =
          code_rank(literal_bits_d1[slot], literal_len_d1[slot], header_decode_litlen_sum.first);
    end
  end

  always_comb begin
    range_error = 1'b0;
    range_error_kind = FMT_NONE;
    if (check_valid_d1) begin
      if (entry_d1.match && (entry_d1.distance > dist_t'(check_out_total_d1))) begin
        range_error = 1'b1;
        range_error_kind = FMT_DIST_FAR;
      end else if (check_out_next_d1 > (OUT_POS_WIDTH + 1)'(job_decode_chunk_len)) begin
        range_error = 1'b1;
        range_error_kind = FMT_OVERRUN;
      end else if (entry_d1.last &&
                   (check_out_next_d1 != (OUT_POS_WIDTH + 1)'(job_decode_chunk_len))) begin
        range_error = 1'b1;
        range_error_kind = FMT_SHORT;
      end
    end
  end

  assign decode_finished = stopped;
  assign step = running && bits_ready && room && !job_decode_stop && !range_error;
  assign decode_bits_consume = (step && !step_error) ? consume : '0;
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
      if ((step && (step_error || take_end)) || header_decode_error || range_error) begin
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
  logic error_d1;
  fmt_error_e error_kind_d1;

  assign header_error_push = header_decode_error && !job_decode_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_queue_push_d1 <= 1'b0;
      check_valid_d1 <= 1'b0;
      error_d1 <= 1'b0;
      error_kind_d1 <= FMT_NONE;
    end else if (job_decode_clear || restart_decode_rewind) begin
      decode_queue_push_d1 <= 1'b0;
      check_valid_d1 <= 1'b0;
      error_d1 <= 1'b0;
      error_kind_d1 <= FMT_NONE;
    end else begin
      decode_queue_push_d1 <= step || header_error_push;
      check_valid_d1 <= step && !step_error;
      error_d1 <= (step && step_error) || header_error_push;
      error_kind_d1 <= header_error_push ? header_decode_error_kind : step_error_kind;
    end
  end

  assign decode_error_d1 = error_d1 || range_error;
  assign decode_error_kind_d1 = range_error ? range_error_kind : error_kind_d1;

  // Entry data is taken every cycle and used only under its valid bits, so
  // the step's own checks do not reach these registers as an enable
  always_ff @(posedge clk) begin
    entry_q <= entry;
    literal_len_d1[0] <= first_len;
    literal_len_d1[1] <= second_len;
    literal_bits_d1[0] <= bits_window[MAX_CODE_BITS-1:0];
    literal_bits_d1[1] <= after_first[MAX_CODE_BITS-1:0];
    dist_symbol_d1 <= dist_symbol;
    dist_extra_d1 <= dist_t'(after_dist) & dist_t'(low_mask(dist_extra_bits));
    entry_q.error <= step_error || header_error_push;
    entry_q.last <= take_end || step_error || header_error_push;
    check_out_total_d1 <= out_total;
    check_out_next_d1 <= out_next;
  end

  always_comb begin
    decode_queue_entry_d1 = entry_d1;
    decode_queue_entry_d1.seg = end_seg;
    if (range_error) begin
      decode_queue_entry_d1.error = 1'b1;
      decode_queue_entry_d1.last  = 1'b1;
    end
  end

endmodule
