// Deflate pool testbench: two lanes offer lines while the pool's outputs wait
module rga_top_memory_deflate_tb;
  import rga_pkg::*;
  import rga_top_memory_pkg::*;

  function automatic rga_cfg_t pool_cfg();
    rga_cfg_t cfg;
    cfg = CFG_REDUCED;
    cfg.deflate_lanes = 2;
    return cfg;
  endfunction

  localparam rga_cfg_t CFG = pool_cfg();
  localparam int unsigned SLOTS = CFG.deflate_decoders * CFG.deflate_lanes;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_LINES = 16;
  localparam int unsigned STREAM_SLOT = 2048;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned WAIT_CYCLES = 40;

  logic clk;
  logic rst_n;

  logic jobs_deflate_valid;
  decoder_t jobs_deflate_slot;
  ticket_t jobs_deflate_ticket;
  ticket_entry_t jobs_deflate_entry;
  logic [SLOTS-1:0] deflate_xbar_open;
  ticket_t deflate_xbar_ticket[SLOTS];
  logic xbar_infl_beat_valid[SLOTS];
  logic infl_xbar_beat_ready[SLOTS];
  dec_beat_t xbar_infl_beat[SLOTS];
  logic xbar_infl_verdict_valid[SLOTS];
  seg_verdict_t xbar_infl_verdict[SLOTS];
  logic ecc_deflate_failing_valid[CFG.subchannels];
  ticket_t ecc_deflate_failing_ticket[CFG.subchannels];
  rga_integ_pkg::seg_index_t ecc_deflate_failing_seg[CFG.subchannels];
  logic [SLOTS-1:0] deflate_disp_done;
  logic deflate_jobs_release;
  ticket_t deflate_jobs_ticket;
  logic deflate_host_line_valid;
  logic host_deflate_line_ready;
  dec_line_t deflate_host_line;
  logic deflate_fill_line_valid;
  logic fill_deflate_line_ready;
  rga_lzd_pkg::lzd_fill_line_t deflate_fill_line;
  rga_csr_pkg::csr_incr_t deflate_csr_format_incr;

  rga_top_memory_deflate #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .jobs_deflate_valid(jobs_deflate_valid),
      .jobs_deflate_slot(jobs_deflate_slot),
      .jobs_deflate_ticket(jobs_deflate_ticket),
      .jobs_deflate_entry(jobs_deflate_entry),
      .deflate_xbar_open(deflate_xbar_open),
      .deflate_xbar_ticket(deflate_xbar_ticket),
      .xbar_infl_beat_valid(xbar_infl_beat_valid),
      .infl_xbar_beat_ready(infl_xbar_beat_ready),
      .xbar_infl_beat(xbar_infl_beat),
      .xbar_infl_verdict_valid(xbar_infl_verdict_valid),
      .xbar_infl_verdict(xbar_infl_verdict),
      .ecc_deflate_failing_valid(ecc_deflate_failing_valid),
      .ecc_deflate_failing_ticket(ecc_deflate_failing_ticket),
      .ecc_deflate_failing_seg(ecc_deflate_failing_seg),
      .deflate_disp_done(deflate_disp_done),
      .deflate_jobs_release(deflate_jobs_release),
      .deflate_jobs_ticket(deflate_jobs_ticket),
      .deflate_host_line_valid(deflate_host_line_valid),
      .host_deflate_line_ready(host_deflate_line_ready),
      .deflate_host_line(deflate_host_line),
      .deflate_fill_line_valid(deflate_fill_line_valid),
      .fill_deflate_line_ready(fill_deflate_line_ready),
      .deflate_fill_line(deflate_fill_line),
      .deflate_csr_format_incr(deflate_csr_format_incr)
  );

  // Chunks from the generator, checked against zlib there
  logic [7:0] stream_mem[CHUNKS*STREAM_SLOT];
  logic [15:0] length_mem[CHUNKS];
  line_data_t line_mem[CHUNKS*CHUNK_LINES];

  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned fill_lines;
  int unsigned host_lines;
  int unsigned releases;
  int unsigned host_waits_seen;
  int unsigned fill_waits_seen;
  int unsigned next_fill_line[CHUNKS];
  int host_chunk[int unsigned];
  int unsigned host_line_of[int unsigned];
  int unsigned ready_percent;
  bit host_ready_on;
  bit fill_ready_on;
  string dir;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("FAIL rga_top_memory_deflate_tb");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Readies, random once the scenario lets them go
  always @(negedge clk) begin
    host_deflate_line_ready <= host_ready_on && ($urandom_range(99) < ready_percent);
    fill_deflate_line_ready <= fill_ready_on && ($urandom_range(99) < ready_percent);
  end

  // An offered line holds until it is taken
  logic host_wait_d1;
  dec_line_t host_line_d1;
  logic fill_wait_d1;
  rga_lzd_pkg::lzd_fill_line_t fill_line_d1;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_wait_d1 <= 1'b0;
      fill_wait_d1 <= 1'b0;
    end else begin
      if (host_wait_d1 && (!deflate_host_line_valid || (deflate_host_line != host_line_d1))) begin
        fail("host line changed while it waited");
      end
      if (fill_wait_d1 && (!deflate_fill_line_valid || (deflate_fill_line != fill_line_d1))) begin
        fail($sformatf(
             "fill line changed while it waited: frame %0d line %0d, then %0d line %0d",
             fill_line_d1.frame,
             fill_line_d1.line,
             deflate_fill_line.frame,
             deflate_fill_line.line
             ));
      end
      host_wait_d1 <= deflate_host_line_valid && !host_deflate_line_ready;
      host_line_d1 <= deflate_host_line;
      fill_wait_d1 <= deflate_fill_line_valid && !fill_deflate_line_ready;
      fill_line_d1 <= deflate_fill_line;
    end
  end

  // Lines taken: the fill's frame is its chunk, the host line's tag names it
  always @(posedge clk) begin
    if (rst_n && deflate_fill_line_valid && fill_deflate_line_ready) begin
      int unsigned chunk;
      int unsigned line;
      last_progress <= cycle;
      fill_lines++;
      chunk = int'(deflate_fill_line.frame);
      line  = int'(deflate_fill_line.line) - CHUNK_LINES * chunk;
      if (chunk >= CHUNKS || line != next_fill_line[chunk]) begin
        fail($sformatf("fill frame %0d line %0d out of order", chunk, deflate_fill_line.line));
      end else if (deflate_fill_line.error ||
                   (deflate_fill_line.data != line_mem[chunk*CHUNK_LINES+line])) begin
        fail($sformatf("fill frame %0d line %0d differs", chunk, line));
      end
      if (chunk < CHUNKS) next_fill_line[chunk]++;
    end
    if (rst_n && deflate_host_line_valid && host_deflate_line_ready) begin
      int unsigned tag;
      last_progress <= cycle;
      host_lines++;
      tag = int'(deflate_host_line.tag);
      if (!host_chunk.exists(tag)) begin
        fail($sformatf("host line for tag %0d with no job", tag));
      end else if (deflate_host_line.error || (deflate_host_line.data !=
                   line_mem[host_chunk[tag]*CHUNK_LINES+host_line_of[tag]])) begin
        fail($sformatf("host line of tag %0d differs", tag));
      end else begin
        host_chunk.delete(tag);
      end
    end
    if (rst_n && deflate_jobs_release) releases++;
    if (rst_n && deflate_host_line_valid && !host_deflate_line_ready &&
        (dut.slot_host_valid[0] && dut.slot_host_valid[1])) begin
      host_waits_seen++;
    end
    if (rst_n && deflate_fill_line_valid && !fill_deflate_line_ready &&
        (dut.slot_fill_valid[0] && dut.slot_fill_valid[1])) begin
      fill_waits_seen++;
    end
  end

  task automatic assign_job(int unsigned slot, int unsigned chunk, bit fill, int unsigned line);
    @(negedge clk);
    jobs_deflate_valid <= 1'b1;
    jobs_deflate_slot <= decoder_t'(slot);
    jobs_deflate_ticket <= ticket_t'(chunk);
    jobs_deflate_entry <= '0;
    jobs_deflate_entry.decode.tag <= read_tag_t'(chunk);
    jobs_deflate_entry.decode.kind <= fill ? rga_lzd_pkg::LZD_FILL : rga_lzd_pkg::LZD_HOST_READ;
    jobs_deflate_entry.decode.first_line <= line_t'(CHUNK_LINES * chunk);
    jobs_deflate_entry.decode.req_line <= line_t'(CHUNK_LINES * chunk + line);
    jobs_deflate_entry.decode.chunk_len <= chunk_len_t'(CHUNK_LINES * 64);
    jobs_deflate_entry.decode.frame <= frame_t'(chunk);
    if (!fill) begin
      host_chunk[chunk]   = int'(chunk);
      host_line_of[chunk] = line;
    end
    @(negedge clk);
    jobs_deflate_valid <= 1'b0;
  endtask

  // One segment, full beats, the verdict in the cycle after the last one
  task automatic send_chunk(int unsigned slot, int unsigned chunk);
    int unsigned length;
    int unsigned sent;
    length = int'(length_mem[chunk]);
    sent   = 0;
    while (sent < length) begin
      dec_beat_t   beat;
      int unsigned count;
      count = (length - sent > 64) ? 64 : length - sent;
      beat  = '0;
      for (int unsigned index = 0; index < count; index++) begin
        beat.data[8*index+:8] = stream_mem[chunk*STREAM_SLOT+sent+index];
      end
      beat.count = 7'(count);
      beat.seg_last = (sent + count == length);
      beat.chunk_last = (sent + count == length);
      @(negedge clk);
      xbar_infl_beat[slot] <= beat;
      xbar_infl_beat_valid[slot] <= 1'b1;
      @(posedge clk);
      while (!infl_xbar_beat_ready[slot]) @(posedge clk);
      sent += count;
    end
    @(negedge clk);
    xbar_infl_beat_valid[slot] <= 1'b0;
    xbar_infl_verdict_valid[slot] <= 1'b1;
    xbar_infl_verdict[slot] <= '{seg: '0, pass: 1'b1, correcting: 1'b0};
    @(negedge clk);
    xbar_infl_verdict_valid[slot] <= 1'b0;
  endtask

  // Slot 1 offers a line while the output waits, then slot 0 offers one too,
  // and the output is let go only some cycles later
  task automatic run_pair(bit fill, int unsigned first_chunk, int unsigned second_chunk);
    int unsigned released_before;
    released_before = releases;
    host_ready_on   = 1'b0;
    fill_ready_on   = 1'b0;
    assign_job(1, first_chunk, fill, 9);
    fork
      send_chunk(1, first_chunk);
    join_none
    while (!(fill ? dut.slot_fill_valid[1] : dut.slot_host_valid[1])) @(posedge clk);
    assign_job(0, second_chunk, fill, 3);
    fork
      send_chunk(0, second_chunk);
    join_none
    while (!(fill ? dut.slot_fill_valid[0] : dut.slot_host_valid[0])) @(posedge clk);
    repeat (WAIT_CYCLES) @(posedge clk);
    host_ready_on = 1'b1;
    fill_ready_on = 1'b1;
    while (releases < released_before + 2) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  initial begin
    cycle = 0;
    last_progress = 0;
    errors = 0;
    fill_lines = 0;
    host_lines = 0;
    releases = 0;
    host_waits_seen = 0;
    fill_waits_seen = 0;
    ready_percent = 50;
    host_ready_on = 1'b0;
    fill_ready_on = 1'b0;
    foreach (next_fill_line[chunk]) next_fill_line[chunk] = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    $readmemh({dir, "/streams.hex"}, stream_mem);
    $readmemh({dir, "/lengths.hex"}, length_mem);
    $readmemh({dir, "/lines.hex"}, line_mem);
    rst_n = 1'b0;
    jobs_deflate_valid = 1'b0;
    jobs_deflate_slot = '0;
    jobs_deflate_ticket = '0;
    jobs_deflate_entry = '0;
    for (int sub = 0; sub < int'(CFG.subchannels); sub++) begin
      ecc_deflate_failing_valid[sub] = 1'b0;
      ecc_deflate_failing_ticket[sub] = '0;
      ecc_deflate_failing_seg[sub] = '0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      xbar_infl_beat_valid[slot] = 1'b0;
      xbar_infl_beat[slot] = '0;
      xbar_infl_verdict_valid[slot] = 1'b0;
      xbar_infl_verdict[slot] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_pair(1'b1, 0, 1);
    run_pair(1'b0, 2, 3);

    if (fill_lines != 2 * CHUNK_LINES) begin
      fail($sformatf("%0d fill lines, expected %0d", fill_lines, 2 * CHUNK_LINES));
    end
    if (host_lines != 2) fail($sformatf("%0d host lines, expected 2", host_lines));
    if (fill_waits_seen == 0) fail("never two fill lines offered while the output waited");
    if (host_waits_seen == 0) fail("never two host lines offered while the output waited");
    $display(
        "deflate pool: %0d fill and %0d host lines, %0d and %0d cycles with both lanes waiting",
        fill_lines, host_lines, fill_waits_seen, host_waits_seen);
    if (errors == 0) begin
      $display("PASS rga_top_memory_deflate_tb: %0d cycles", cycle);
    end else begin
      $display("FAIL rga_top_memory_deflate_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
