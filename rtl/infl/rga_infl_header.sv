// Deflate block header: parses the dynamic header and holds the decode tables
//
// We read the block type and counts, then the code-length code, then one
// code-length symbol per cycle. Each symbol writes its length and its rank among
// the symbols of that length into the literal/length or distance table, so the
// tables are finished once the canonical first codes have been walked (15
// cycles). Decoding then matches a code's length and rank against the tables.
module rga_infl_header
  import rga_infl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               job_header_clear,
    input  window_t                            bits_window,
    input  bit_pos_t                           bits_avail,
    input  logic                               bits_ended,
    output logic          [               6:0] header_bits_consume,
    output logic                               header_decode_ready,
    output code_slot_t    [LITLEN_SYMBOLS-1:0] header_decode_litlen,
    output code_slot_t    [  DIST_SYMBOLS-1:0] header_decode_dist,
    output code_sum_t                          header_decode_litlen_sum,
    output code_sum_t                          header_decode_dist_sum,
    output logic                               header_decode_error,
    output fmt_error_e                         header_decode_error_kind,
    input  logic                               restart_header_lengths,
    input  length_index_t                      restart_header_length_index,
    input  code_len_t                          restart_header_previous_len,
    output logic                               header_restart_step,
    output logic                               header_restart_prefix,
    output logic                               header_restart_error,
    output length_index_t                      header_restart_length_index,
    output code_len_t                          header_restart_previous_len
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
  first_t [MAX_CODE_BITS:1] canon_first;
  logic canon_over;
  logic canon_incomplete;
  code_len_t canon_max_len;
  logic dist_done;
  first_t [MAX_CODE_BITS:1] dist_first;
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
      .canon_header_first(canon_first),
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
      .canon_header_first(dist_first),
      .canon_header_over(dist_over),
      .canon_header_incomplete(dist_incomplete),
      .canon_header_max_len(dist_max_len)
  );

  code_sum_t cl_sum;

  assign cl_sum.count = cl_count;
  assign cl_sum.first = canon_first;
  assign header_decode_litlen_sum.count = litlen_count;
  assign header_decode_litlen_sum.first = canon_first;
  assign header_decode_dist_sum.count = dist_count;
  assign header_decode_dist_sum.first = dist_first;

  // Up to three code-length symbols per cycle, each at the bits the one
  // before it left
  localparam int unsigned CL_PER_CYCLE = 3;

  logic [CL_PER_CYCLE-1:0] cl_take;
  logic [CL_PER_CYCLE-1:0] cl_bad;
  logic [CL_PER_CYCLE-1:0] cl_repeat_bad;
  code_len_t [CL_PER_CYCLE-1:0] run_len;
  index_t run_start[CL_PER_CYCLE+1];
  logic [6:0] run_bit[CL_PER_CYCLE+1];
  code_len_t run_previous[CL_PER_CYCLE+1];
  logic slot_open[CL_PER_CYCLE+1];
  code_len_t previous_next;
  index_t run_end;
  logic run_error;
  logic [6:0] lengths_consume;

  assign run_start[0] = length_index;
  assign run_bit[0] = '0;
  assign run_previous[0] = previous_len;
  assign slot_open[0] = 1'b1;

  for (genvar slot = 0; slot < CL_PER_CYCLE; slot++) begin : g_cl_slot
    logic found;
    code_len_t code_len;
    rank_t rank;
    logic hit;
    logic [CL_SYMBOL_WIDTH-1:0] symbol;
    window_t shifted;
    logic [CL_MAX_BITS-1:0] after_code;
    logic [2:0] extra_bits;
    index_t count;

    always_comb begin
      shifted = bits_window >> run_bit[slot];
      {found, code_len, rank} = find_code(shifted[MAX_CODE_BITS-1:0], cl_sum);
      hit = 1'b0;
      symbol = '0;
      for (int unsigned entry = 0; entry < CL_SYMBOLS; entry++) begin
        if (found && (cl_slot[entry].len == code_len) && (cl_slot[entry].rank == rank)) begin
          hit = 1'b1;
          symbol = symbol | CL_SYMBOL_WIDTH'(entry);
        end
      end
      after_code = CL_MAX_BITS'(shifted >> code_len);
      case (symbol)
        5'd16: begin
          extra_bits = 3'd2;
          count = index_t'(after_code[1:0]) + index_t'(3);
          run_len[slot] = run_previous[slot];
        end
        5'd17: begin
          extra_bits = 3'd3;
          count = index_t'(after_code[2:0]) + index_t'(3);
          run_len[slot] = '0;
        end
        5'd18: begin
          extra_bits = 3'd7;
          count = index_t'(after_code[6:0]) + index_t'(11);
          run_len[slot] = '0;
        end
        default: begin
          extra_bits = 3'd0;
          count = index_t'(1);
          run_len[slot] = code_len_t'(symbol);
        end
      endcase
      cl_take[slot] = slot_open[slot] && (run_start[slot] < (litlen_total + dist_total));
      cl_bad[slot] = !hit || ((run_start[slot] + count) > (litlen_total + dist_total)) ||
          ((symbol == 5'd16) && (run_start[slot] == '0));
      cl_repeat_bad[slot] = hit && cl_bad[slot];
    end

    assign slot_open[slot+1] = cl_take[slot] && !cl_bad[slot];
    assign run_start[slot+1] = cl_take[slot] ? run_start[slot] + count : run_start[slot];
    assign run_bit[slot+1] = cl_take[slot] ? run_bit[slot] + 7'(code_len) + 7'(extra_bits) : run_bit[slot];
    assign run_previous[slot+1] = cl_take[slot] ? run_len[slot] : run_previous[slot];
  end

  assign previous_next = run_previous[CL_PER_CYCLE];
  assign run_end = run_start[CL_PER_CYCLE];
  assign run_error = (cl_take & cl_bad) != '0;
  assign lengths_consume = run_bit[CL_PER_CYCLE];

  // Rank pass: 16 symbols of each table per cycle, counting lengths as it goes
  localparam int unsigned RANK_GROUP = 16;
  localparam int unsigned RANK_GROUPS = (LITLEN_SYMBOLS + RANK_GROUP - 1) / RANK_GROUP;
  localparam int unsigned RANK_GROUP_WIDTH = $clog2(RANK_GROUPS + 1);

  logic rank_step;
  logic [RANK_GROUP_WIDTH-1:0] rank_group;
  rank_t [RANK_GROUP-1:0] litlen_group_rank;
  rank_t [RANK_GROUP-1:0] dist_group_rank;
  count_t [MAX_CODE_BITS:1] litlen_count_next;
  count_t [MAX_CODE_BITS:1] dist_count_next;

  assign rank_step = (state == HEADER_RANKS);

  function automatic code_len_t litlen_len_at(input int unsigned group, input int unsigned slot,
                                              input code_slot_t [LITLEN_SYMBOLS-1:0] slots);
    int unsigned entry;
    entry = group * RANK_GROUP + slot;
    return (entry < LITLEN_SYMBOLS) ? slots[entry].len : '0;
  endfunction

  always_comb begin
    code_len_t [RANK_GROUP-1:0] litlen_group_len;
    code_len_t [RANK_GROUP-1:0] dist_group_len;
    for (int unsigned slot = 0; slot < RANK_GROUP; slot++) begin
      litlen_group_len[slot] = '0;
      dist_group_len[slot]   = '0;
      for (int unsigned group = 0; group < RANK_GROUPS; group++) begin
        if (rank_group == RANK_GROUP_WIDTH'(group)) begin
          litlen_group_len[slot] = litlen_len_at(group, slot, header_decode_litlen);
          if (group * RANK_GROUP + slot < DIST_SYMBOLS) begin
            dist_group_len[slot] = header_decode_dist[group*RANK_GROUP+slot].len;
          end
        end
      end
    end
    litlen_count_next = litlen_count;
    dist_count_next   = dist_count;
    for (int unsigned slot = 0; slot < RANK_GROUP; slot++) begin
      litlen_group_rank[slot] = '0;
      dist_group_rank[slot]   = '0;
      if (litlen_group_len[slot] != '0) begin
        litlen_group_rank[slot] = rank_t'(litlen_count_next[litlen_group_len[slot]]);
        litlen_count_next[litlen_group_len[slot]] = litlen_count_next[litlen_group_len[slot]] + 1'b1;
      end
      if (dist_group_len[slot] != '0) begin
        dist_group_rank[slot] = rank_t'(dist_count_next[dist_group_len[slot]]);
        dist_count_next[dist_group_len[slot]] = dist_count_next[dist_group_len[slot]] + 1'b1;
      end
    end
  end

  // Lengths only; the ranks follow in their own pass
  logic run_write;

  assign run_write = (state == HEADER_LENGTHS) && bits_ready && !run_error;

  function automatic code_len_t run_select(input index_t position);
    code_len_t len;
    len = '0;
    for (int unsigned slot = 0; slot < CL_PER_CYCLE; slot++) begin
      if ((position >= run_start[slot]) && (position < run_start[slot+1])) begin
        len = run_len[slot];
      end
    end
    return len;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_decode_litlen <= '0;
      header_decode_dist   <= '0;
    end else if (job_header_clear) begin
      header_decode_litlen <= '0;
      header_decode_dist   <= '0;
    end else begin
      if (run_write) begin
        for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
          code_len_t len;
          len = run_select(index_t'(entry));
          if ((len != '0) && (index_t'(entry) < litlen_total)) begin
            header_decode_litlen[entry].len <= len;
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          code_len_t len;
          len = run_select(litlen_total + index_t'(entry));
          if ((len != '0) && (index_t'(entry) < dist_total)) begin
            header_decode_dist[entry].len <= len;
          end
        end
      end
      // Lengths from the checkpoint on are written again
      if (restart_header_lengths) begin
        for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
          if (index_t'(entry) >= restart_header_length_index) begin
            header_decode_litlen[entry].len <= '0;
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          if ((litlen_total + index_t'(entry)) >= restart_header_length_index) begin
            header_decode_dist[entry].len <= '0;
          end
        end
      end
      if (rank_step) begin
        for (int unsigned entry = 0; entry < LITLEN_SYMBOLS; entry++) begin
          if (rank_group == RANK_GROUP_WIDTH'(entry / RANK_GROUP)) begin
            header_decode_litlen[entry].rank <= litlen_group_rank[entry%RANK_GROUP];
          end
        end
        for (int unsigned entry = 0; entry < DIST_SYMBOLS; entry++) begin
          if (rank_group == RANK_GROUP_WIDTH'(entry / RANK_GROUP)) begin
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
  assign tables_start = (state == HEADER_RANKS) && (rank_group == RANK_GROUP_WIDTH'(RANK_GROUPS - 1));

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
      if (header_decode_litlen[END_OF_BLOCK].len == '0) begin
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

  assign header_decode_error = step_error && (state != HEADER_DONE);
  assign header_decode_error_kind = step_error_kind;

  // Steps that read bits, for the restart checkpoints
  assign header_restart_prefix = (state == HEADER_BLOCK) || (state == HEADER_CL);
  assign header_restart_step = bits_ready && (header_restart_prefix || (state == HEADER_LENGTHS));
  assign header_restart_error = header_restart_step && step_error;
  assign header_restart_length_index = length_index;
  assign header_restart_previous_len = previous_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= HEADER_BLOCK;
      litlen_total <= '0;
      dist_total <= '0;
      cl_count_field <= '0;
      length_index <= '0;
      previous_len <= '0;
      rank_group <= '0;
      litlen_count <= '0;
      dist_count <= '0;
    end else if (job_header_clear) begin
      state <= HEADER_BLOCK;
      litlen_total <= '0;
      dist_total <= '0;
      cl_count_field <= '0;
      length_index <= '0;
      previous_len <= '0;
      rank_group <= '0;
      litlen_count <= '0;
      dist_count <= '0;
    end else if (restart_header_lengths) begin
      state <= HEADER_CL_CODE;
      length_index <= restart_header_length_index;
      previous_len <= restart_header_previous_len;
      rank_group <= '0;
      litlen_count <= '0;
      dist_count <= '0;
    end else if (step_error) begin
      state <= HEADER_DONE;
    end else begin
      case (state)
        HEADER_BLOCK: begin
          if (bits_ready) begin
            litlen_total <= index_t'(bits_window[7:3]) + index_t'(257);
            dist_total <= index_t'(bits_window[12:8]) + index_t'(1);
            cl_count_field <= bits_window[16:13];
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
          if (bits_ready) begin
            length_index <= run_end;
            previous_len <= previous_next;
            if (run_end == (litlen_total + dist_total)) begin
              state <= HEADER_RANKS;
            end
          end
        end
        HEADER_RANKS: begin
          litlen_count <= litlen_count_next;
          dist_count   <= dist_count_next;
          if (rank_group == RANK_GROUP_WIDTH'(RANK_GROUPS - 1)) begin
            state <= HEADER_TABLES;
          end else begin
            rank_group <= rank_group + 1'b1;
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
