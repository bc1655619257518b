// Deflate copy stage: literals and matches into lines, up to 8 bytes per cycle
//
// The plan stage takes one queue entry, or an 8-byte piece of a match, per
// cycle and reads the two history lines its source may touch. The write stage
// builds the bytes from the history RAM, the two newest lines held in flops,
// or for distances below 8 from its own repeating pattern, and completes
// lines. The chunk's last line waits for the end of block.
module rga_infl_exec
  import rga_infl_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_exec_clear,
    input  logic        job_exec_drop,
    input  chunk_line_t job_exec_last_line,
    input  logic        queue_exec_valid,
    input  infl_entry_t queue_exec_entry,
    output logic        exec_queue_pop,
    output logic        exec_out_valid_wr,
    input  logic        out_exec_ready,
    output infl_line_t  exec_out_line_wr,
    input  logic        restart_exec_rewind,
    input  out_pos_t    restart_exec_out_pos,
    output logic        exec_restart_idle
);

  localparam int unsigned BANK_ADDR_WIDTH = $clog2(HISTORY_BANK_LINES);

  typedef logic [OUT_POS_WIDTH-7:0] line_pos_t;
  typedef logic [2:0] step_t;

  // Lane i of a copy with distance d below 8 repeats source lane i mod d
  function automatic step_t repeat_step(input int unsigned lane, input int unsigned distance);
    return step_t'((distance == 0) ? lane : lane % distance);
  endfunction

  typedef struct packed {
    out_pos_t out_pos;
    logic [COPY_COUNT_WIDTH-1:0] count;
    logic match;
    byte_t [1:0] literal;
    dist_t distance;
    logic last;
    logic error;
    seg_t seg;
  } piece_t;

  // Rewind: the checkpoint's line and the one before it come back from the
  // history RAM, and the current line only if it had been completed
  line_pos_t rewind_line;
  logic reload;
  logic reload_current;
  logic reload_odd;

  assign rewind_line = restart_exec_out_pos[OUT_POS_WIDTH-1:6];

  // Plan stage
  out_pos_t out_pos;
  match_len_t match_done;
  match_len_t match_left;
  piece_t plan;
  logic plan_take;
  logic advance;
  line_pos_t source_line;
  logic [BANK_ADDR_WIDTH-1:0] even_addr;
  logic [BANK_ADDR_WIDTH-1:0] odd_addr;

  always_comb begin
    match_left = queue_exec_entry.match_len - match_done;
    plan = '0;
    plan.out_pos = out_pos;
    plan.match = queue_exec_entry.match && !queue_exec_entry.error;
    plan.literal = queue_exec_entry.literal;
    plan.distance = queue_exec_entry.distance;
    plan.error = queue_exec_entry.error;
    plan.seg = queue_exec_entry.seg;
    if (queue_exec_entry.error) begin
      plan.count = '0;
      plan.last = 1'b1;
      exec_queue_pop = 1'b1;
    end else if (queue_exec_entry.match) begin
      if (match_left <= match_len_t'(COPY_BYTES)) begin
        plan.count = COPY_COUNT_WIDTH'(match_left);
        plan.last = queue_exec_entry.last;
        exec_queue_pop = 1'b1;
      end else begin
        plan.count = COPY_COUNT_WIDTH'(COPY_BYTES);
        exec_queue_pop = 1'b0;
      end
    end else begin
      plan.count = COPY_COUNT_WIDTH'(queue_exec_entry.literals);
      plan.last = queue_exec_entry.last;
      exec_queue_pop = 1'b1;
    end
    plan_take = queue_exec_valid && advance && !job_exec_drop;
    exec_queue_pop = (exec_queue_pop && plan_take) || (queue_exec_valid && job_exec_drop);

    source_line = line_pos_t'((out_pos - out_pos_t'(queue_exec_entry.distance)) >> 6);
    if (restart_exec_rewind) begin
      source_line = rewind_line - 1'b1;
    end
    even_addr = BANK_ADDR_WIDTH'((source_line + line_pos_t'(source_line[0])) >> 1);
    odd_addr  = BANK_ADDR_WIDTH'((source_line + line_pos_t'(!source_line[0])) >> 1);
  end

  // History RAM, even and odd lines
  logic history_read;
  rga_pkg::line_data_t [HISTORY_BANKS-1:0] history_data;
  logic [HISTORY_BANKS-1:0] history_write;
  logic [BANK_ADDR_WIDTH-1:0] history_write_addr;
  rga_pkg::line_data_t history_write_data;

  assign history_read = (plan_take && plan.match) || restart_exec_rewind;

  rga_ram_1r1w #(
      .DEPTH(HISTORY_BANK_LINES),
      .WIDTH(rga_pkg::LINE_BITS)
  ) history_even (
      .clk(clk),
      .ram_read(history_read),
      .ram_read_addr(even_addr),
      .ram_rdata(history_data[0]),
      .ram_write(history_write[0]),
      .ram_write_addr(history_write_addr),
      .ram_wdata(history_write_data)
  );

  rga_ram_1r1w #(
      .DEPTH(HISTORY_BANK_LINES),
      .WIDTH(rga_pkg::LINE_BITS)
  ) history_odd (
      .clk(clk),
      .ram_read(history_read),
      .ram_read_addr(odd_addr),
      .ram_rdata(history_data[1]),
      .ram_write(history_write[1]),
      .ram_write_addr(history_write_addr),
      .ram_wdata(history_write_data)
  );

  // Write stage
  logic piece_valid;
  piece_t piece;
  byte_t [rga_pkg::LINE_BYTES-1:0] current_line;
  byte_t [rga_pkg::LINE_BYTES-1:0] previous_line;
  logic final_valid;
  byte_t [rga_pkg::LINE_BYTES-1:0] final_line;
  logic flushing;
  chunk_line_t flush_line;

  byte_t [COPY_BYTES-1:0] piece_bytes;
  byte_t [rga_pkg::LINE_BYTES-1:0] filled_line;
  byte_t [rga_pkg::LINE_BYTES-1:0] next_line;
  line_pos_t current_index;
  logic completes;
  logic [6:0] fill_end;

  assign current_index = piece.out_pos[OUT_POS_WIDTH-1:6];

  // Source bytes come from a pair of 8-byte words, one pair from the line
  // flops and one from the history lines, starting at the word of the first
  // source byte. A lane reads its byte from the flops when its line is the
  // current or the previous one.
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned PAIR_WORDS = 2 * rga_pkg::LINE_BYTES / WORD_BYTES;
  localparam int unsigned PAIR_WORD_WIDTH = $clog2(PAIR_WORDS);
  localparam int unsigned WINDOW_WIDTH = PAIR_WORD_WIDTH;

  typedef logic [WORD_BYTES*8-1:0] word_t;
  typedef logic [PAIR_WORD_WIDTH-1:0] pair_word_t;
  typedef logic [WINDOW_WIDTH-1:0] window_index_t;

  out_pos_t source_first;
  line_pos_t first_line;
  word_t [PAIR_WORDS-1:0] flop_words;
  word_t [PAIR_WORDS-1:0] history_words;
  pair_word_t flop_word;
  pair_word_t history_word;
  byte_t [2*WORD_BYTES-1:0] flop_window;
  byte_t [2*WORD_BYTES-1:0] history_window;
  logic first_in_flops;
  logic second_in_flops;

  always_comb begin
    source_first = piece.out_pos - out_pos_t'(piece.distance);
    first_line = source_first[OUT_POS_WIDTH-1:6];
    flop_words = {current_line, previous_line};
    history_words = {history_data[1], history_data[0]};
    flop_word = {first_line[0] == current_index[0], source_first[5:3]};
    history_word = source_first[6:3];
    flop_window = {flop_words[flop_word+1'b1], flop_words[flop_word]};
    history_window = {history_words[history_word+1'b1], history_words[history_word]};
    first_in_flops = (first_line == current_index) || (first_line == current_index - 1'b1);
    second_in_flops = (first_line == current_index - 1'b1) ||
        (first_line == current_index - line_pos_t'(2));

    for (int unsigned lane = 0; lane < COPY_BYTES; lane++) begin
      step_t step;
      window_index_t offset;
      logic in_flops;
      step = step_t'(lane);
      for (int unsigned distance = 1; distance < COPY_BYTES; distance++) begin
        if (piece.distance == dist_t'(distance)) begin
          step = repeat_step(lane, distance);
        end
      end
      offset   = window_index_t'(source_first[2:0]) + window_index_t'(step);
      in_flops = ((source_first[5:3] == 3'd7) && offset[3]) ? second_in_flops : first_in_flops;
      if (!piece.match) begin
        piece_bytes[lane] = piece.literal[lane&1];
      end else if (in_flops) begin
        piece_bytes[lane] = flop_window[offset];
      end else begin
        piece_bytes[lane] = history_window[offset];
      end
    end
  end

  // The piece's bytes are rotated into a word pair at the output position,
  // whose second word is word 0 of the next line when the first is the last
  byte_t [2*WORD_BYTES-1:0] placed;
  logic [2*WORD_BYTES-1:0] placed_valid;
  logic [2:0] out_word;

  always_comb begin
    placed = (2 * WORD_BYTES * 8)'({{WORD_BYTES{8'h00}}, piece_bytes}) << (8 * piece.out_pos[2:0]);
    placed_valid = (2 * WORD_BYTES)'((2 * WORD_BYTES)'((1 << piece.count) - 1) << piece.out_pos[2:0]);
    out_word = piece.out_pos[5:3];

    fill_end = {1'b0, piece.out_pos[5:0]} + 7'(piece.count);
    completes = piece_valid && (fill_end >= 7'd64);
    filled_line = current_line;
    next_line = '0;
    for (int unsigned index = 0; index < rga_pkg::LINE_BYTES; index++) begin
      int unsigned word;
      int unsigned place;
      word  = index / WORD_BYTES;
      place = index % WORD_BYTES;
      if ((out_word == 3'(word)) && placed_valid[place]) begin
        filled_line[index] = placed[place];
      end
      if ((out_word == 3'(word - 1)) && (word != 0) && placed_valid[WORD_BYTES+place]) begin
        filled_line[index] = placed[WORD_BYTES+place];
      end
    end
    for (int unsigned place = 0; place < WORD_BYTES; place++) begin
      if ((out_word == 3'd7) && placed_valid[WORD_BYTES+place]) begin
        next_line[place] = placed[WORD_BYTES+place];
      end
    end
  end

  // Line out: a completed line, the held last line at the end of block, or
  // error lines after a format error
  logic is_last_line;
  logic emit;

  assign is_last_line = chunk_line_t'(current_index) == job_exec_last_line;

  always_comb begin
    emit = 1'b0;
    exec_out_line_wr = '0;
    exec_out_line_wr.seg = piece.seg;
    if (flushing) begin
      emit = 1'b1;
      exec_out_line_wr.index = flush_line;
      exec_out_line_wr.error = 1'b1;
    end else if (piece_valid && piece.error) begin
      emit = 1'b0;
    end else if (completes && (!is_last_line || piece.last)) begin
      emit = 1'b1;
      exec_out_line_wr.index = chunk_line_t'(current_index);
      exec_out_line_wr.data = filled_line;
    end else if (piece_valid && piece.last && final_valid) begin
      emit = 1'b1;
      exec_out_line_wr.index = job_exec_last_line;
      exec_out_line_wr.data = final_line;
    end
  end

  assign exec_out_valid_wr = emit;
  assign exec_restart_idle = !piece_valid && !flushing && !reload;
  assign advance = !flushing && !(emit && !out_exec_ready);

  assign history_write = (completes && advance) ? HISTORY_BANKS'(1) << current_index[0] : '0;
  assign history_write_addr = current_index[BANK_ADDR_WIDTH:1];
  assign history_write_data = filled_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos <= '0;
      match_done <= '0;
      piece_valid <= 1'b0;
      final_valid <= 1'b0;
      flushing <= 1'b0;
      flush_line <= '0;
      reload <= 1'b0;
      reload_current <= 1'b0;
      reload_odd <= 1'b0;
    end else if (job_exec_clear) begin
      out_pos <= '0;
      match_done <= '0;
      piece_valid <= 1'b0;
      final_valid <= 1'b0;
      flushing <= 1'b0;
      flush_line <= '0;
      reload <= 1'b0;
      reload_current <= 1'b0;
      reload_odd <= 1'b0;
    end else if (restart_exec_rewind) begin
      out_pos <= restart_exec_out_pos;
      match_done <= '0;
      piece_valid <= 1'b0;
      final_valid <= final_valid && (rewind_line > line_pos_t'(job_exec_last_line));
      flushing <= 1'b0;
      reload <= 1'b1;
      reload_current <= out_pos[OUT_POS_WIDTH-1:6] > rewind_line;
      reload_odd <= rewind_line[0];
    end else begin
      reload <= 1'b0;
      if (plan_take) begin
        out_pos <= out_pos + out_pos_t'(plan.count);
        match_done <= exec_queue_pop ? '0 : match_done + match_len_t'(COPY_BYTES);
      end
      if (advance || job_exec_drop) begin
        piece_valid <= plan_take;
      end
      if (advance && completes && is_last_line && !piece.last) begin
        final_valid <= 1'b1;
      end
      if (advance && piece_valid && piece.error) begin
        flushing   <= 1'b1;
        flush_line <= final_valid ? job_exec_last_line : chunk_line_t'(current_index);
      end
      if (flushing && out_exec_ready) begin
        if (flush_line == job_exec_last_line) begin
          flushing <= 1'b0;
        end else begin
          flush_line <= flush_line + 1'b1;
        end
      end
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    if (plan_take) begin
      piece <= plan;
    end
    if (reload) begin
      previous_line <= history_data[!reload_odd];
      if (reload_current) begin
        current_line <= history_data[reload_odd];
      end
    end
    if (advance && piece_valid && !piece.error) begin
      if (completes) begin
        previous_line <= filled_line;
        current_line  <= next_line;
      end else begin
        current_line <= filled_line;
      end
    end
    if (advance && completes && is_last_line) begin
      final_line <= filled_line;
    end
  end

endmodule
