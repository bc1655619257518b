// rga_enc_code testbench: plays the compressor's histogram RAM and records
// code lengths and sizes for code_check.py
module tb_enc_code;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;

  localparam int unsigned MAX_SETS = 256;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned SET_ORDER[5] = '{1, 2, 3, 4, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic done_valid;
  hist_done_t done;
  logic hist_read;
  hist_addr_t hist_addr;
  hist_counts_t hist_counts;
  logic hist_release;
  logic lengths_valid;
  code_word_t lengths;
  logic sizes_valid;
  code_sizes_t sizes;

  rga_enc_code dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lzc_code_done_valid   (done_valid),
      .lzc_code_done         (done),
      .code_lzc_hist_read    (hist_read),
      .code_lzc_hist_addr    (hist_addr),
      .lzc_code_hist_counts  (hist_counts),
      .code_lzc_hist_release (hist_release),
      .code_top_lengths_valid(lengths_valid),
      .code_top_lengths      (lengths),
      .code_top_sizes_valid  (sizes_valid),
      .code_top_sizes        (sizes)
  );

  // Header size of every set, joined with its body size
  logic head_valid;
  deflate_set_size_t head_size;

  logic cl_valid;
  cl_code_t cl_code;

  rga_enc_head head (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .code_head_lengths_valid(lengths_valid),
      .code_head_lengths      (lengths),
      .code_head_sizes_valid  (sizes_valid),
      .code_head_sizes        (sizes),
      .head_top_valid         (head_valid),
      .head_top_size          (head_size),
      .head_write_cl_valid    (cl_valid),
      .head_write_cl          (cl_code)
  );

  // Codes and headers of every set
  logic code_write_valid;
  code_addr_t code_write_addr;
  code_entries_t code_write;
  logic head_write_valid;
  head_addr_t head_write_addr;
  logic [HEAD_WORD_BITS-1:0] head_write;
  logic bits_write_valid;
  logic [RING_WIDTH-1:0] bits_write_ring;
  logic [2:0] bits_write_set;
  logic [HEAD_BITS_WIDTH-1:0] bits_write;

  rga_enc_hwrite hwrite (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .code_write_lengths_valid(lengths_valid),
      .code_write_lengths      (lengths),
      .head_write_cl_valid     (cl_valid),
      .head_write_cl           (cl_code),
      .write_store_code_valid  (code_write_valid),
      .write_store_code_addr   (code_write_addr),
      .write_store_code        (code_write),
      .write_store_head_valid  (head_write_valid),
      .write_store_head_addr   (head_write_addr),
      .write_store_head        (head_write),
      .write_store_bits_valid  (bits_write_valid),
      .write_store_bits_ring   (bits_write_ring),
      .write_store_bits_set    (bits_write_set),
      .write_store_bits        (bits_write)
  );

  int written_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_seen <= 0;
    end else begin
      if (code_write_valid) begin
        $fwrite(dump, "CW %0d %0d %0d %0d", phase, code_write_addr.ring, code_write_addr.set,
                code_write_addr.word);
        for (int lane = 0; lane < 4; lane++) begin
          $fwrite(dump, " %0d %0d", code_write[lane].code, code_write[lane].length);
        end
        $fwrite(dump, "\n");
      end
      if (head_write_valid) begin
        $fwrite(dump, "HW %0d %0d %0d %0d %032x\n", phase, head_write_addr.ring,
                head_write_addr.set, head_write_addr.word, head_write);
      end
      if (bits_write_valid) begin
        $fwrite(dump, "HB %0d %0d %0d %0d\n", phase, bits_write_ring, bits_write_set, bits_write);
        written_seen <= written_seen + 1;
      end
    end
  end

  // Histogram sets, 79 words each, and their totals
  hist_counts_t set_words[MAX_SETS*HIST_WORDS];
  logic [15:0] set_totals[MAX_SETS*2];
  int set_total;
  int dump;
  int phase;
  int gap_percent;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Page slots of the histogram RAM: page p may be announced once page p - 2
  // has been released
  int issued;
  int released;
  int slot_set [2][5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      issued <= 0;
      released <= 0;
    end else begin
      done_valid <= 1'b0;
      if (hist_release) released <= released + 1;
      if (issued < set_total && (issued / 5) < released + 2 && $urandom_range(
              99
          ) >= gap_percent) begin
        done_valid <= 1'b1;
        done.page_select <= 1'((issued / 5) % 2);
        done.set <= HIST_SET_WIDTH'(SET_ORDER[issued%5]);
        done.totals.litlen <= HIST_COUNT_WIDTH'(set_totals[2*issued]);
        done.totals.distance <= HIST_COUNT_WIDTH'(set_totals[2*issued+1]);
        slot_set[(issued/5)%2][SET_ORDER[issued%5]] <= issued;
        issued <= issued + 1;
      end
    end
  end

  // Reads answer one cycle later
  always @(posedge clk) begin
    if (hist_read) begin
      hist_counts <= set_words[slot_set[hist_addr.page_select][hist_addr.set]*HIST_WORDS+
          int'(hist_addr.word)];
    end
  end

  // Outputs arrive in set order
  int lengths_seen;
  int sizes_seen;
  int heads_seen;
  longint first_done_cycle;
  longint last_sizes_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      lengths_seen <= 0;
      sizes_seen   <= 0;
      heads_seen   <= 0;
    end else begin
      if (head_valid) begin
        $fwrite(dump, "Z %0d %0d %0d %0d\n", phase, heads_seen, head_size.set, head_size.bytes);
        heads_seen <= heads_seen + 1;
      end
      if (done_valid && issued == 1) first_done_cycle = cycle;
      if (lengths_valid) begin
        $fwrite(dump, "L %0d %0d %0d %0d %0d %0d %0d %0d\n", phase, sizes_seen, lengths.set,
                lengths.word, lengths.lengths[0], lengths.lengths[1], lengths.lengths[2],
                lengths.lengths[3]);
        lengths_seen <= lengths_seen + 1;
      end
      if (sizes_valid) begin
        $fwrite(dump, "S %0d %0d %0d %0d\n", phase, sizes_seen, sizes.set, sizes.body_bits);
        sizes_seen <= sizes_seen + 1;
        last_sizes_cycle = cycle;
      end
    end
  end

  task automatic run_phase(input int next_phase, input int gaps, input string name);
    longint start;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    phase = next_phase;
    gap_percent = gaps;
    rst_n = 1'b1;
    start = cycle;
    while (sizes_seen < set_total || heads_seen < set_total || written_seen < set_total) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) $fatal(1, "tb_enc_code: watchdog in phase %s", name);
    end
    repeat (4) @(posedge clk);
    if (released != set_total / 5) begin
      $fatal(1, "tb_enc_code: %0d releases for %0d pages", released, set_total / 5);
    end
    $fwrite(dump, "T %0d %0d %0d %0d\n", phase, set_total, first_done_cycle, last_sizes_cycle);
    $display("tb_enc_code: phase %s: %0d sets in %0d cycles", name, set_total,
             last_sizes_cycle - first_done_cycle + 1);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_enc_code: needs +dir=");
    void'($fscanf($fopen({dir, "/code_count"}, "r"), "%d", set_total));
    if (set_total > MAX_SETS || set_total % 5 != 0) $fatal(1, "tb_enc_code: bad set count");
    $readmemh({dir, "/code_sets.hex"}, set_words, 0, set_total * HIST_WORDS - 1);
    $readmemh({dir, "/code_totals.hex"}, set_totals, 0, set_total * 2 - 1);
    dump = $fopen({dir, "/code_out.log"}, "w");
    cycle = 0;
    gap_percent = 0;

    // Reset in the middle of a run, with sets queued and in every stage
    phase = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (700) @(posedge clk);

    // Back to back for the rate, then with random gaps
    run_phase(1, 0, "back-to-back");
    run_phase(2, 60, "gaps");

    $fwrite(dump, "E\n");
    $fclose(dump);
    $display("tb_enc_code: simulation finished");
    $finish;
  end

endmodule
