// Deflate block header: parses the dynamic header and holds the decode tables
//
// We read the block type and counts, then the code-length code, then up to
// three code-length symbols per cycle, whose runs write the code lengths. A
// rank pass gives every symbol its rank among the symbols of its length, and
// the canonical walk (15 cycles) then gives the first code and limit of every
// length and sets up the end of block, length and distance codes by value.
module rga_infl_header
  import rga_infl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    job_header_clear,
    input  window_t                                 bits_window,
    input  bit_pos_t                                bits_avail,
    input  logic                                    bits_ended,
    output logic          [                    6:0] header_bits_consume,
    output logic                                    header_decode_ready,
    output code_slot_t    [       DIST_SYMBOLS-1:0] header_decode_dist,
    output code_sum_t                               header_decode_litlen_sum,
    output code_match_t   [       DIST_SYMBOLS-1:0] header_decode_dist_match,
    output code_match_t   [           SPECIALS-1:0] header_decode_special,
    output code_len_t     [           SPECIALS-1:0] header_decode_special_len,
    output logic                                    header_literal_write,
    output logic          [LITERAL_GROUP_WIDTH-1:0] header_literal_group,
    output code_len_t     [    RANK_GROUP_SIZE-1:0] header_literal_lengths,
    output count_t        [        MAX_CODE_BITS:1] header_literal_counts,
    output logic                                    header_decode_error,
    output fmt_error_e                              header_decode_error_kind,
    input  logic                                    restart_header_lengths,
    input  length_index_t                           restart_header_length_index,
    input  code_len_t                               restart_header_previous_len,
    output logic                                    header_restart_step,
    output logic                                    header_restart_prefix,
    output logic                                    header_restart_error,
    output length_index_t                           header_restart_length_index,
    output code_len_t                               header_restart_previous_len
);

  typedef enum logic [2:0] {
    HEADER_BLOCK   = 3'd0,
    HEADER_CL      = 3'd1,
    HEADER_CL_CODE = 3'd2,
    HEADER_LENGTHS = 3'd3,
    HEADER_RANKS   = 3'd4,
    HEADER_TABLES  = 3'd5,
    HEADER_DONE    = 3'd6
  } header_state_e;

  typedef length_index_t index_t;

  header_state_e state;
  code_slot_t [LITLEN_SYMBOLS-1:0] litlen_slot;
  logic [2:0] cl_len[CL_SYMBOLS];
  code_slot_t [CL_SYMBOLS-1:0] cl_slot;
  index_t litlen_total;
  index_t dist_total;
  index_t length_index;
  code_len_t previous_len;
  logic [3:0] cl_count_field;
  count_t [MAX_CODE_BITS:1] litlen_count;
  count_t [MAX_CODE_BITS:1] dist_count;
  count_t [MAX_CODE_BITS:1] cl_count;
  logic bits_ready;
  logic canon_start;
  logic tables_start;
  logic run_write_d1;

  assign bits_ready = bits_ended || (bits_avail >= bit_pos_t'(WINDOW_BITS));
  assign header_decode_ready = (state == HEADER_DONE);

  // Code-length code summary, counted as the lengths are read so that the
  // code-length symbol search starts from flops
  count_t [MAX_CODE_BITS:1] cl_count_next;

  always_comb begin
    cl_count_next = '0;
    for (int unsigned length = 1; length <= CL_MAX_BITS; length++) begin
      for (int unsigned position = 0; position < CL_SYMBOLS; position++) begin
        if ((5'(position) < (5'(cl_count_field) + 5'd4)) &&
            (bits_window[3*position+:3] == 3'(length))) begin
          cl_count_next[length] = cl_count_next[length] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_count <= '0;
    end else if (job_header_clear) begin
      cl_count <= '0;
    end else if ((state == HEADER_CL) && bits_ready) begin
      cl_count <= cl_count_next;
    end
  end

  // Canonical walks: code-length code, then literal/length beside distance
  count_t [MAX_CODE_BITS:1] canon_count;
  logic canon_done;
  logic canon_step;
  code_len_t canon_length;
  first_t canon_code;
  first_t [MAX_CODE_BITS:1] canon_first;
  first_t [MAX_CODE_BITS:1] canon_limit;
  logic canon_over;
  logic canon_incomplete;
  code_len_t canon_max_len;
  logic dist_done;
  logic dist_step;
  code_len_t dist_length;
  first_t dist_code;
  logic dist_over;
  logic dist_incomplete;
  code_len_t dist_max_len;

  assign canon_count = (state == HEADER_CL_CODE) ? cl_count : litlen_count;

  rga_infl_canon canon (
      .clk(clk),
      .rst_n(rst_n),
      .job_canon_clear(job_header_clear),
      .header_canon_start(canon_start || tables_start || restart_header_lengths),
      .header_canon_count(canon_count),
      .canon_header_done(canon_done),
      .canon_header_step(canon_step),
      .canon_header_length(canon_length),
      .canon_header_code(canon_code),
      .canon_header_over(canon_over),
      .canon_header_incomplete(canon_incomplete),
      .canon_header_max_len(canon_max_len)
  );

  rga_infl_canon dist_canon (
      .clk(clk),
      .rst_n(rst_n),
      .job_canon_clear(job_header_clear),
      .header_canon_start(tables_start),
      .header_canon_count(dist_count),
      .canon_header_done(dist_done),
      .canon_header_step(dist_step),
      .canon_header_length(dist_length),
      .canon_header_code(dist_code),
      .canon_header_over(dist_over),
      .canon_header_incomplete(dist_incomplete),
      .canon_header_max_len(dist_max_len)
  );

  // First code and limit of every length, for the code-length code and then
  // the literal/length code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canon_first <= '0;
      canon_limit <= '0;
    end else if (job_header_clear) begin
      canon_first <= '0;
      canon_limit <= '0;
    end else if (canon_step) begin
      canon_first[canon_length] <= canon_code;
      canon_limit[canon_length] <= canon_code + first_t'(canon_count[canon_length]);
    end
  end

  assign header_decode_litlen_sum.first = canon_first;

  always_comb begin
    for (int unsigned entry = 0; entry < SPECIALS; entry++) begin
      header_decode_special_len[entry] = litlen_slot[END_OF_BLOCK+entry].len;
    end
  end
  assign header_decode_litlen_sum.limit = canon_limit;

  // A symbol's code left-aligned in MAX_CODE_BITS, with the mask of its length
  function automatic code_match_t code_match(input first_t first_code, input rank_t rank,
                                             input code_len_t length);
    code_match_t match;
    match.code = MAX_CODE_BITS'((first_code + first_t'(rank)) << (MAX_CODE_BITS - 32'(length)));
    match.mask = MAX_CODE_BITS'({MAX_CODE_BITS{1'b1}} << (MAX_CODE_BITS - 32'(length)));
    return match;
  endfunction

  // End of block and length codes by value, set the same way during the
  // literal/length walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_decode_special <= '0;
    end else if (job_header_clear || tables_start) begin
      header_decode_special <= '0;
    end else if (canon_step && (state == HEADER_TABLES)) begin
      for (int unsigned entry = 0; entry < SPECIALS; entry++) begin
        if (litlen_slot[END_OF_BLOCK+entry].len == canon_length) begin
          header_decode_special[entry] <=
              code_match(canon_code, litlen_slot[END_OF_BLOCK+entry].rank, canon_length);
        end
      end
    end
  end

  // Distance codes by value, each set as the walk passes its length. The
  // decode then needs no rank or slot match for a distance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_decode_dist_match <= '0;
    end else if (job_header_clear || tables_start) begin
      header_decode_dist_match <= '0;
    end else if (dist_step) begin
      for (int unsigned symbol = 0; symbol < DIST_SYMBOLS; symbol++) begin
        if (header_decode_dist[symbol].len == dist_length) begin
          header_decode_dist_match[symbol] <=
              code_match(dist_code, header_decode_dist[symbol].rank, dist_length);
        end
      end
    end
  end

  // Code-length codes in stream order, first bit at bit 0, set up as the
  // code-length code's walk ends
  localparam int unsigned CL_STEP_BITS = 2 * CL_MAX_BITS;
  localparam int unsigned CL_STEP_WIDTH = $clog2(CL_STEP_BITS + 1);

  typedef struct packed {
    logic [CL_MAX_BITS-1:0] pattern;
    logic [CL_MAX_BITS-1:0] mask;
  } cl_code_t;

  cl_code_t [CL_SYMBOLS-1:0] cl_code;

  always_ff @(posedge clk) begin
    if ((state == HEADER_CL_CODE) && canon_done) begin
      for (int unsigned symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        first_t code;
        code = '0;
        cl_code[symbol] <= '0;
        if (cl_slot[symbol].len != '0) begin
          code = canon_first[cl_slot[symbol].len] + first_t'(cl_slot[symbol].rank);
          for (int unsigned bit_index = 0; bit_index < CL_MAX_BITS; bit_index++) begin
            if (code_len_t'(bit_index) < cl_slot[symbol].len) begin
              cl_code[symbol].pattern[bit_index] <= code[32'(cl_slot[symbol].len)-1-bit_index];
              cl_code[symbol].mask[bit_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // One code-length symbol decoded at a given bit offset
  typedef struct packed {
    logic hit;
    logic [CL_SYMBOL_WIDTH-1:0] symbol;
    logic [CL_STEP_WIDTH-1:0] bits;
    index_t count;
  } cl_step_t;

  function automatic cl_step_t cl_decode(input logic [CL_STEP_BITS-1:0] code_bits,
                                         input cl_code_t [CL_SYMBOLS-1:0] codes);
    cl_step_t step;
    code_len_t code_len;
    logic [CL_MAX_BITS-1:0] after_code;
    logic [2:0] extra_bits;
    step = '0;
    code_len = '0;
    for (int unsigned symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
      if ((codes[symbol].mask != '0) &&
          (((code_bits[CL_MAX_BITS-1:0] ^ codes[symbol].pattern) & codes[symbol].mask) == '0)) begin
        step.hit = 1'b1;
        step.symbol = step.symbol | CL_SYMBOL_WIDTH'(symbol);
        code_len = code_len | code_len_t'($countones(codes[symbol].mask));
      end
    end
    after_code = CL_MAX_BITS'(code_bits >> code_len);
    case (step.symbol)
      5'd16: begin
        extra_bits = 3'd2;
        step.count = index_t'(after_code[1:0]) + index_t'(3);
      end
      5'd17: begin
        extra_bits = 3'd3;
        step.count = index_t'(after_code[2:0]) + index_t'(3);
      end
      5'd18: begin
        extra_bits = 3'd7;
        step.count = index_t'(after_code[6:0]) + index_t'(11);
      end
      default: begin
        extra_bits = 3'd0;
        step.count = index_t'(1);
      end
    endcase
    step.bits = CL_STEP_WIDTH'(code_len) + CL_STEP_WIDTH'(extra_bits);
    return step;
  endfunction

  // Up to three code-length symbols per cycle. Every offset the second and
  // third symbol can start at is decoded at once, and the symbols before
  // only select among them. The run checks compare the counts so far with
  // the lengths left, so they do not wait for the length index adds.
  localparam int unsigned CL_PER_CYCLE = 3;
  localparam int unsigned CL_OFFSETS = (CL_PER_CYCLE - 1) * CL_STEP_BITS + 1;
  localparam int unsigned CL_OFFSET_WIDTH = $clog2(CL_OFFSETS);

  cl_step_t cl_at[CL_OFFSETS];
  logic [CL_OFFSET_WIDTH-1:0] cl_offset[CL_PER_CYCLE];
  logic [CL_PER_CYCLE-1:0] cl_take;
  logic [CL_PER_CYCLE-1:0] cl_bad;
  logic [CL_PER_CYCLE-1:0] cl_repeat_bad;
  code_len_t [CL_PER_CYCLE-1:0] run_len;
  index_t lengths_left;
  index_t run_done[CL_PER_CYCLE+1];
  index_t run_start[CL_PER_CYCLE+1];
  logic [6:0] run_bit[CL_PER_CYCLE+1];
  code_len_t run_previous[CL_PER_CYCLE+1];
  logic slot_open[CL_PER_CYCLE+1];
  code_len_t previous_next;
  index_t run_end;
  logic run_error;
  logic [6:0] lengths_consume;

  for (genvar offset = 0; offset < CL_OFFSETS; offset++) begin : g_cl_offset
    assign cl_at[offset] = cl_decode(bits_window[offset+:CL_STEP_BITS], cl_code);
  end

  assign lengths_left = (litlen_total + dist_total) - length_index;
  assign cl_offset[0] = '0;
  assign run_done[0] = '0;
  assign run_start[0] = length_index;
  assign run_bit[0] = '0;
  assign run_previous[0] = previous_len;
  assign slot_open[0] = 1'b1;

  for (genvar slot = 0; slot < CL_PER_CYCLE; slot++) begin : g_cl_slot
    cl_step_t step;

    assign step = cl_at[cl_offset[slot]];

    if (slot + 1 < CL_PER_CYCLE) begin : g_next_offset
      assign cl_offset[slot+1] = cl_offset[slot] + CL_OFFSET_WIDTH'(step.bits);
    end

    always_comb begin
      case (step.symbol)
        5'd16:   run_len[slot] = run_previous[slot];
        5'd17:   run_len[slot] = '0;
        5'd18:   run_len[slot] = '0;
        default: run_len[slot] = code_len_t'(step.symbol);
      endcase
      cl_take[slot] = slot_open[slot] && (run_done[slot] < lengths_left);
      cl_bad[slot] = !step.hit || (run_done[slot+1] > lengths_left) ||
          ((step.symbol == 5'd16) && (run_done[slot] == '0) && (length_index == '0));
      cl_repeat_bad[slot] = step.hit && cl_bad[slot];
    end

    assign run_done[slot+1] = run_done[slot] + step.count;
    assign slot_open[slot+1] = cl_take[slot] && !cl_bad[slot];
    assign run_start[slot+1] = cl_take[slot] ? length_index + run_done[slot+1] : run_start[slot];
    assign run_bit[slot+1] = cl_take[slot] ? 7'(cl_offset[slot]) + 7'(step.bits) : run_bit[slot];
    assign run_previous[slot+1] = cl_take[slot] ? run_len[slot] : run_previous[slot];
  end

  assign previous_next = run_previous[CL_PER_CYCLE];
  assign run_end = run_start[CL_PER_CYCLE];
  assign run_error = (cl_take & cl_bad) != '0;
  assign lengths_consume = run_bit[CL_PER_CYCLE];

  // Rank pass: 16 symbols of each table per cycle in two stages. The first
  // selects a group's lengths, the second ranks them against the counts and
  // the earlier symbols of the group, so no count passes through 16 adders.
  localparam int unsigned RANK_GROUP = RANK_GROUP_SIZE;
  localparam int unsigned RANK_GROUPS = (LITLEN_SYMBOLS + RANK_GROUP - 1) / RANK_GROUP;
  localparam int unsigned RANK_GROUP_WIDTH = $clog2(RANK_GROUPS + 1);
  localparam int unsigned GROUP_COUNT_WIDTH = $clog2(RANK_GROUP + 1);

  typedef logic [GROUP_COUNT_WIDTH-1:0] group_count_t;

  logic rank_select;
  logic rank_step;
  logic [RANK_GROUP_WIDTH-1:0] rank_group;
  logic [RANK_GROUP_WIDTH-1:0] rank_write_group;
  code_len_t [RANK_GROUP-1:0] litlen_group_len_d1;
  code_len_t [RANK_GROUP-1:0] dist_group_len_d1;
  rank_t [RANK_GROUP-1:0] litlen_group_rank;
  rank_t [RANK_GROUP-1:0] dist_group_rank;
  count_t [MAX_CODE_BITS:1] litlen_count_next;
  count_t [MAX_CODE_BITS:1] dist_count_next;

  assign rank_select = (state == HEADER_RANKS) && !run_write_d1 &&
      (rank_group < RANK_GROUP_WIDTH'(RANK_GROUPS));
  assign rank_step = (state == HEADER_RANKS) && (rank_group != '0);
  assign rank_write_group = rank_group - 1'b1;

  function automatic code_len_t litlen_len_at(input int unsigned group, input int unsigned slot,
                                              input code_slot_t [LITLEN_SYMBOLS-1:0] slots);
    int unsigned entry;
    entry = group * RANK_GROUP + slot;
    return (entry < LITLEN_SYMBOLS) ? slots[entry].len : '0;
  endfunction

  // Group select
  always_ff @(posedge clk) begin
    if (rank_select) begin
      for (int unsigned slot = 0; slot < RANK_GROUP; slot++) begin
        litlen_group_len_d1[slot] <= '0;
        dist_group_len_d1[slot]   <= '0;
        for (int unsigned group = 0; group < RANK_GROUPS; group++) begin
          if (rank_group == RANK_GROUP_WIDTH'(group)) begin
            litlen_group_len_d1[slot] <= litlen_len_at(group, slot, litlen_slot);
            if (group * RANK_GROUP + slot < DIST_SYMBOLS) begin
              dist_group_len_d1[slot] <= header_decode_dist[group*RANK_GROUP+slot].len;
            end
          end
        end
      end
    end
  end

  // Ranks and counts
  always_comb begin
    for (int unsigned slot = 0; slot < RANK_GROUP; slot++) begin
      group_count_t litlen_before;
      group_count_t dist_before;
      litlen_before = '0;
      dist_before   = '0;
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        litlen_before = litlen_before +
            group_count_t'(litlen_group_len_d1[earlier] == litlen_group_len_d1[slot]);
        dist_before = dist_before +
            group_count_t'(dist_group_len_d1[earlier] == dist_group_len_d1[slot]);
      end
      litlen_group_rank[slot] = '0;
      dist_group_rank[slot]   = '0;
      if (litlen_group_len_d1[slot] != '0) begin
        litlen_group_rank[slot] = rank_t'(litlen_count[litlen_group_len_d1[slot]]) +
            rank_t'(litlen_before);
      end
      if (dist_group_len_d1[slot] != '0) begin
        dist_group_rank[slot] = rank_t'(dist_count[dist_group_len_d1[slot]]) + rank_t'(dist_before);
      end
    end
    for (int unsigned length = 1; length <= MAX_CODE_BITS; length++) begin
      group_count_t litlen_added;
      group_count_t dist_added;
      litlen_added = '0;
      dist_added   = '0;
      for (int unsigned slot = 0; slot < RANK_GROUP; slot++) begin
        litlen_added = litlen_added +
            group_count_t'(litlen_group_len_d1[slot] == code_len_t'(length));
        dist_added = dist_added + group_count_t'(dist_group_len_d1[slot] == code_len_t'(length));
      end
      litlen_count_next[length] = litlen_count[length] + count_t'(litlen_added);
      dist_count_next[length]   = dist_count[length] + count_t'(dist_added);
    end
  end

  // Literal lookup tables: the counts before each literal group and the
  // group's lengths
  assign header_literal_write = rank_step && (rank_write_group < RANK_GROUP_WIDTH'(LITERAL_GROUPS));
  assign header_literal_group = LITERAL_GROUP_WIDTH'(rank_write_group);
  assign header_literal_lengths = litlen_group_len_d1;
  assign header_literal_counts = litlen_count;

  // Lengths only, a cycle after their step, and the ranks follow in their
  // own pass. The write over every slot would otherwise sit behind the
  // code-length decode.
  logic run_write;
  index_t run_bound_d1[CL_PER_CYCLE+1];
  code_len_t [CL_PER_CYCLE-1:0] run_len_d1;

  assign run_write = (state == HEADER_LENGTHS) && bits_ready && !run_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_write_d1 <= 1'b0;
    end else if (job_header_clear || restart_header_lengths) begin
      run_write_d1 <= 1'b0;
    end else begin
      run_write_d1 <= run_write;
    end
  end

  always_ff @(posedge clk) begin
    if (run_write) begin
      for (int unsigned bound = 0; bound <= CL_PER_CYCLE; bound++) begin
        run_bound_d1[bound] <= run_start[bound];
      end
      run_len_d1 <= run_len;
    end
  end

  // Table entries at or past a position, split into groups of 16 so that
  // the group compares are shared and each entry costs two gates instead of
  // a full index compare
  localparam int unsigned BOUND_GROUP_BITS = 4;

  function automatic logic [LITLEN_SYMBOLS-1:0] at_or_past(input index_t bound);
    logic [LITLEN_SYMBOLS-1:0] past;
    index_t bound_group;
    index_t bound_offset;
    bound_group  = bound >> BOUND_GROUP_BITS;
    bound_offset = bound & index_t'((1 << BOUND_GROUP_BITS) - 1);
    for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
      index_t entry_group;
      index_t entry_offset;
      entry_group = index_t'(entry >> BOUND_GROUP_BITS);
      entry_offset = index_t'(entry % (1 << BOUND_GROUP_BITS));
      past[entry] = (entry_group > bound_group) ||
          ((entry_group == bound_group) && (entry_offset >= bound_offset));
    end
    return past;
  endfunction

  // A distance entry's position is litlen_total on from the bound
  function automatic index_t dist_bound(input index_t bound, input index_t base);
    return (bound > base) ? bound - base : '0;
  endfunction

  // The runs are contiguous, so a position takes the last run starting at or
  // before it
  logic [LITLEN_SYMBOLS-1:0] litlen_reached[CL_PER_CYCLE+1];
  logic [LITLEN_SYMBOLS-1:0] dist_reached[CL_PER_CYCLE+1];
  logic [LITLEN_SYMBOLS-1:0] litlen_in_table;
  logic [LITLEN_SYMBOLS-1:0] dist_in_table;
  logic [LITLEN_SYMBOLS-1:0] litlen_cleared;
  logic [LITLEN_SYMBOLS-1:0] dist_cleared;
  logic [CL_PER_CYCLE-1:0] run_nonzero;

  always_comb begin
    for (int unsigned bound = 0; bound <= CL_PER_CYCLE; bound++) begin
      litlen_reached[bound] = at_or_past(run_bound_d1[bound]);
      dist_reached[bound]   = at_or_past(dist_bound(run_bound_d1[bound], litlen_total));
    end
    litlen_in_table = ~at_or_past(litlen_total);
    dist_in_table = ~at_or_past(dist_total);
    litlen_cleared = at_or_past(restart_header_length_index);
    dist_cleared = at_or_past(dist_bound(restart_header_length_index, litlen_total));
    for (int unsigned slot = 0; slot < CL_PER_CYCLE; slot++) begin
      run_nonzero[slot] = run_len_d1[slot] != '0;
    end
  end

  function automatic logic [CODE_LEN_WIDTH:0] run_select(input logic [CL_PER_CYCLE:0] reached,
                                                         input code_len_t [CL_PER_CYCLE-1:0] lens,
                                                         input logic [CL_PER_CYCLE-1:0] nonzero);
    logic write;
    code_len_t len;
    write = 1'b0;
    len   = lens[0];
    for (int unsigned slot = 0; slot < CL_PER_CYCLE; slot++) begin
      if (reached[slot]) begin
        write = nonzero[slot];
        len   = lens[slot];
      end
    end
    return {write && !reached[CL_PER_CYCLE], len};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      litlen_slot <= '0;
      header_decode_dist <= '0;
    end else if (job_header_clear) begin
      litlen_slot <= '0;
      header_decode_dist <= '0;
    end else begin
      if (run_write_d1) begin
        for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
          logic write;
          code_len_t len;
          logic [CL_PER_CYCLE:0] reached;
          for (int unsigned bound = 0; bound <= CL_PER_CYCLE; bound++) begin
            reached[bound] = litlen_reached[bound][entry];
          end
          {write, len} = run_select(reached, run_len_d1, run_nonzero);
          if (write && litlen_in_table[entry]) begin
            litlen_slot[entry].len <= len;
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          logic write;
          code_len_t len;
          logic [CL_PER_CYCLE:0] reached;
          for (int unsigned bound = 0; bound <= CL_PER_CYCLE; bound++) begin
            reached[bound] = dist_reached[bound][entry];
          end
          {write, len} = run_select(reached, run_len_d1, run_nonzero);
          if (write && dist_in_table[entry]) begin
            header_decode_dist[entry].len <= len;
          end
        end
      end
      // Lengths from the checkpoint on are written again
      if (restart_header_lengths) begin
        for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
          if (litlen_cleared[entry]) begin
            litlen_slot[entry].len <= '0;
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          if (dist_cleared[entry]) begin
            header_decode_dist[entry].len <= '0;
          end
        end
      end
      // Literals keep no rank, because their lookup searches the counts
      if (rank_step) begin
        for (int unsigned entry = END_OF_BLOCK; entry < LITLEN_SYMBOLS; entry++) begin
          if (rank_write_group == RANK_GROUP_WIDTH'(entry / RANK_GROUP)) begin
            litlen_slot[entry].rank <= litlen_group_rank[entry%RANK_GROUP];
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          if (rank_write_group == RANK_GROUP_WIDTH'(entry / RANK_GROUP)) begin
            header_decode_dist[entry].rank <= dist_group_rank[entry%RANK_GROUP];
          end
        end
      end
    end
  end

  // Header steps
  logic [6:0] cl_bits;
  logic step_error;
  fmt_error_e step_error_kind;
  logic litlen_bad;
  logic dist_bad;

  assign cl_bits = 7'(cl_count_field) * 7'd3 + 7'd12;
  assign litlen_bad = canon_over || (canon_incomplete && (canon_max_len > code_len_t'(1)));
  assign dist_bad = dist_over || (dist_incomplete && (dist_max_len > code_len_t'(1)));
  assign canon_start = (state == HEADER_CL) && bits_ready;
  assign tables_start = (state == HEADER_RANKS) && (rank_group == RANK_GROUP_WIDTH'(RANK_GROUPS));

  always_comb begin
    header_bits_consume = '0;
    step_error = 1'b0;
    step_error_kind = FMT_NONE;
    if (bits_ready) begin
      case (state)
        HEADER_BLOCK: begin
          header_bits_consume = 7'd17;
          if (!bits_window[0] || (bits_window[2:1] != 2'b10)) begin
            step_error = 1'b1;
            step_error_kind = FMT_BLOCK_TYPE;
          end else if ((bits_window[7:3] > 5'd29) || (bits_window[12:8] > 5'd29)) begin
            step_error = 1'b1;
            step_error_kind = FMT_TOO_MANY;
          end
        end
        HEADER_CL: header_bits_consume = cl_bits;
        HEADER_LENGTHS: begin
          header_bits_consume = lengths_consume;
          if (run_error) begin
            step_error = 1'b1;
            step_error_kind = ((cl_take & cl_repeat_bad) != '0) ? FMT_REPEAT : FMT_CL_CODE;
          end
        end
        default:   header_bits_consume = '0;
      endcase
    end
    if (bits_ended && (bit_pos_t'(header_bits_consume) > bits_avail)) begin
      step_error = 1'b1;
      step_error_kind = FMT_TRUNCATED;
    end
    if ((state == HEADER_CL_CODE) && canon_done && (canon_over || canon_incomplete)) begin
      step_error = 1'b1;
      step_error_kind = FMT_CL_CODE;
    end
    if ((state == HEADER_TABLES) && canon_done && dist_done) begin
      if (litlen_slot[END_OF_BLOCK].len == '0) begin
        step_error = 1'b1;
        step_error_kind = FMT_NO_EOB_CODE;
      end else if (litlen_bad) begin
        step_error = 1'b1;
        step_error_kind = FMT_LITLEN_CODE;
      end else if (dist_bad) begin
        step_error = 1'b1;
        step_error_kind = FMT_DIST_CODE;
      end
    end
    if (step_error) begin
      header_bits_consume = '0;
    end
  end

  // The decode takes a header fault a cycle later, which keeps the
  // code-length checks off its registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_decode_error <= 1'b0;
      header_decode_error_kind <= FMT_NONE;
    end else if (job_header_clear || restart_header_lengths) begin
      header_decode_error <= 1'b0;
      header_decode_error_kind <= FMT_NONE;
    end else begin
      header_decode_error <= step_error && (state != HEADER_DONE);
      header_decode_error_kind <= step_error_kind;
    end
  end

  // Steps that read bits, for the restart checkpoints
  assign header_restart_prefix = (state == HEADER_BLOCK) || (state == HEADER_CL);
  assign header_restart_step = bits_ready && (header_restart_prefix || (state == HEADER_LENGTHS));
  assign header_restart_error = header_restart_step && step_error;
  assign header_restart_length_index = length_index;
  assign header_restart_previous_len = previous_len;

  // Header state. Only the state waits for the step's checks. The fields,
  // the length index and the counts are loaded in their own states whether
  // or not the step fails, because a failed header is never used, and this
  // keeps the code-length checks off their enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= HEADER_BLOCK;
    end else if (job_header_clear) begin
      state <= HEADER_BLOCK;
    end else if (restart_header_lengths) begin
      state <= HEADER_CL_CODE;
    end else if (step_error) begin
      state <= HEADER_DONE;
    end else begin
      case (state)
        HEADER_BLOCK: begin
          if (bits_ready) begin
            state <= HEADER_CL;
          end
        end
        HEADER_CL: begin
          if (bits_ready) begin
            state <= HEADER_CL_CODE;
          end
        end
        HEADER_CL_CODE: begin
          if (canon_done) begin
            state <= HEADER_LENGTHS;
          end
        end
        HEADER_LENGTHS: begin
          if (bits_ready && (run_end == (litlen_total + dist_total))) begin
            state <= HEADER_RANKS;
          end
        end
        HEADER_RANKS: begin
          if (rank_group == RANK_GROUP_WIDTH'(RANK_GROUPS)) begin
            state <= HEADER_TABLES;
          end
        end
        HEADER_TABLES: begin
          if (canon_done && dist_done) begin
            state <= HEADER_DONE;
          end
        end
        default: state <= HEADER_DONE;
      endcase
    end
  end

  // Block fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      litlen_total <= '0;
      dist_total <= '0;
      cl_count_field <= '0;
    end else if (job_header_clear) begin
      litlen_total <= '0;
      dist_total <= '0;
      cl_count_field <= '0;
    end else if ((state == HEADER_BLOCK) && bits_ready) begin
      litlen_total <= index_t'(bits_window[7:3]) + index_t'(257);
      dist_total <= index_t'(bits_window[12:8]) + index_t'(1);
      cl_count_field <= bits_window[16:13];
    end
  end

  // Length index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_index <= '0;
      previous_len <= '0;
    end else if (job_header_clear) begin
      length_index <= '0;
      previous_len <= '0;
    end else if (restart_header_lengths) begin
      length_index <= restart_header_length_index;
      previous_len <= restart_header_previous_len;
    end else if ((state == HEADER_LENGTHS) && bits_ready) begin
      length_index <= run_end;
      previous_len <= previous_next;
    end
  end

  // Rank pass group and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_group   <= '0;
      litlen_count <= '0;
      dist_count   <= '0;
    end else if (job_header_clear || restart_header_lengths) begin
      rank_group   <= '0;
      litlen_count <= '0;
      dist_count   <= '0;
    end else if (state == HEADER_RANKS) begin
      if (rank_step) begin
        litlen_count <= litlen_count_next;
        dist_count   <= dist_count_next;
      end
      if ((rank_group != RANK_GROUP_WIDTH'(RANK_GROUPS)) && !run_write_d1) begin
        rank_group <= rank_group + 1'b1;
      end
    end
  end

  // Code-length code lengths in header order, and their ranks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        cl_len[symbol] <= '0;
      end
      cl_slot <= '0;
    end else if (job_header_clear) begin
      for (int unsigned symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        cl_len[symbol] <= '0;
      end
      cl_slot <= '0;
    end else begin
      if ((state == HEADER_CL) && bits_ready) begin
        for (int unsigned position = 0; position < CL_SYMBOLS; position++) begin
          if (5'(position) < (5'(cl_count_field) + 5'd4)) begin
            cl_len[cl_order(position)] <= bits_window[3*position+:3];
          end
        end
      end
      if ((state == HEADER_CL_CODE) && !canon_done) begin
        for (int unsigned symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
          rank_t rank;
          rank = '0;
          for (int unsigned earlier = 0; earlier < symbol; earlier++) begin
            if (cl_len[earlier] == cl_len[symbol]) begin
              rank = rank + 1'b1;
            end
          end
          cl_slot[symbol].len  <= code_len_t'(cl_len[symbol]);
          cl_slot[symbol].rank <= rank;
        end
      end
    end
  end

endmodule
