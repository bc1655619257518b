// DDR5 stripe-port model self-test
module rga_ddr5_tb;
  import rga_pkg::*;

  localparam int unsigned LATENCY = 30;
  localparam int unsigned LATENCY_LONG = 75;
  localparam int unsigned BANKS = 8;
  localparam int unsigned TAGS = 1 << STRIPE_TAG_WIDTH;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam real BUS_RATE_LIMIT = 8.0 / 9.0;
  localparam real BUS_RATE_FLOOR = 0.87;

  logic clk;
  logic rst_n;
  logic stripe_cmd_valid;
  logic stripe_cmd_ready;
  stripe_cmd_t stripe_cmd;
  stripe_data_t stripe_cmd_wdata;
  logic stripe_rsp_valid;
  stripe_rsp_t stripe_rsp;

  rga_ddr5_model #(
      .LATENCY(LATENCY),
      .BANKS(BANKS),
      .COLUMN_BITS(0),
      .CONFLICT_PENALTY(0),
      .BANK_BUSY(1),
      .JITTER(0),
      .READY_PERCENT(100),
      .WRITE_QUEUE_DEPTH(16),
      .UNWRITTEN_ZERO(1'b1),
      .SUB(0),
      .SEED(7)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp)
  );

  // Scoreboard state
  stripe_data_t shadow[stripe_addr_t];
  stripe_data_t expected[TAGS];
  stripe_data_t received[TAGS];
  longint unsigned accept_cycle[TAGS];
  longint unsigned latency_seen[TAGS];
  bit tag_busy[TAGS];
  bit tag_done[TAGS];
  stripe_tag_t response_order[$];
  bit check_data;
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;
  longint unsigned stall_cycles;
  longint unsigned responses;
  longint unsigned reads_accepted;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Monitor: the tb keeps its own copy of the array in acceptance order
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (stripe_cmd_valid && !stripe_cmd_ready) stall_cycles++;
      if (stripe_cmd_valid && stripe_cmd_ready) begin
        if (stripe_cmd.op == STRIPE_WRITE) begin
          shadow[stripe_cmd.addr] = stripe_cmd_wdata;
        end else begin
          expected[stripe_cmd.tag] = shadow.exists(stripe_cmd.addr) ? shadow[stripe_cmd.addr] : '0;
          accept_cycle[stripe_cmd.tag] = cycle;
          reads_accepted++;
        end
      end
      if (stripe_rsp_valid) begin
        if (!tag_busy[stripe_rsp.tag]) begin
          $display("FAIL: response for idle tag %0d", stripe_rsp.tag);
          errors++;
        end
        received[stripe_rsp.tag] = stripe_rsp.data;
        latency_seen[stripe_rsp.tag] = cycle - accept_cycle[stripe_rsp.tag];
        tag_done[stripe_rsp.tag] = 1'b1;
        tag_busy[stripe_rsp.tag] = 1'b0;
        response_order.push_back(stripe_rsp.tag);
        responses++;
        if (check_data) begin
          checks++;
          if (stripe_rsp.data !== expected[stripe_rsp.tag]) begin
            $display("FAIL: tag %0d data differs from the array at acceptance", stripe_rsp.tag);
            errors++;
          end
        end
      end
    end
  end

  function automatic stripe_data_t random_stripe();
    stripe_data_t data;
    for (int i = 0; i < STRIPE_BITS / 32; i++) data[32*i+:32] = $urandom();
    return data;
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      $display("FAIL: %s", message);
      errors++;
    end
  endfunction

  // Driver, called at a negative edge and returning at one
  task automatic wait_tag(output stripe_tag_t tag);
    int start;
    start = $urandom_range(TAGS - 1);
    forever begin
      for (int i = 0; i < TAGS; i++) begin
        if (!tag_busy[(start+i)%TAGS]) begin
          tag = stripe_tag_t'((start + i) % TAGS);
          tag_busy[tag] = 1'b1;
          tag_done[tag] = 1'b0;
          return;
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic send(stripe_op_e op, stripe_addr_t addr, stripe_data_t data, stripe_tag_t tag);
    stripe_cmd_valid = 1'b1;
    stripe_cmd.op = op;
    stripe_cmd.tag = tag;
    stripe_cmd.addr = addr;
    stripe_cmd_wdata = (op == STRIPE_WRITE) ? data : random_stripe();
    forever begin
      @(posedge clk);
      if (stripe_cmd_ready) break;
    end
    @(negedge clk);
    stripe_cmd_valid = 1'b0;
  endtask

  task automatic write_stripe(stripe_addr_t addr, stripe_data_t data);
    send(STRIPE_WRITE, addr, data, stripe_tag_t'($urandom()));
  endtask

  task automatic read_start(stripe_addr_t addr, output stripe_tag_t tag);
    wait_tag(tag);
    send(STRIPE_READ, addr, '0, tag);
  endtask

  task automatic read_wait(stripe_tag_t tag, output stripe_data_t data);
    while (!tag_done[tag]) @(negedge clk);
    data = received[tag];
  endtask

  task automatic read_stripe(stripe_addr_t addr, output stripe_data_t data,
                             output longint unsigned latency);
    stripe_tag_t tag;
    read_start(addr, tag);
    read_wait(tag, data);
    latency = latency_seen[tag];
  endtask

  task automatic drain();
    bit busy;
    do begin
      busy = 1'b0;
      foreach (tag_busy[t]) busy |= tag_busy[t];
      if (busy) @(negedge clk);
    end while (busy);
    repeat (20) @(negedge clk);
  endtask

  task automatic idle_gap(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Idle latency is exactly L
  task automatic test_latency(int unsigned latency);
    stripe_data_t data;
    stripe_data_t value;
    longint unsigned measured;
    u_model.set_latency(latency);
    value = random_stripe();
    write_stripe(32'h0000_0100, value);
    idle_gap(40);
    read_stripe(32'h0000_0100, data, measured);
    check(data == value, "idle read returns the written stripe");
    check(measured == latency, $sformatf("idle latency %0d, expected %0d", measured, latency));
    $display("latency: idle read %0d cycles (L = %0d)", measured, latency);
    idle_gap(20);
  endtask

  // Same-stripe order: read after write and write after read
  task automatic test_same_stripe_order();
    stripe_tag_t  first_tag;
    stripe_tag_t  second_tag;
    stripe_data_t old_value;
    stripe_data_t new_value;
    stripe_data_t data;
    old_value = random_stripe();
    new_value = random_stripe();
    write_stripe(32'h0000_0200, old_value);
    read_start(32'h0000_0200, first_tag);
    write_stripe(32'h0000_0200, new_value);
    read_start(32'h0000_0200, second_tag);
    read_wait(first_tag, data);
    check(data == old_value, "a write after a read leaves that read's data alone");
    read_wait(second_tag, data);
    check(data == new_value, "a read after a write returns the written data");
    drain();
  endtask

  // Reads to a busy bank wait for the conflict, others overtake them
  task automatic test_out_of_order();
    stripe_tag_t tags[3];
    int position[3];
    u_model.set_conflict_penalty(40);
    read_start(32'h0000_0000, tags[0]);
    read_start(32'h0000_0000 + BANKS, tags[1]);
    read_start(32'h0000_0001, tags[2]);
    response_order.delete();
    drain();
    foreach (tags[i]) begin
      position[i] = -1;
      foreach (response_order[k]) if (response_order[k] == tags[i]) position[i] = k;
    end
    check(position[2] >= 0 && position[2] < position[1],
          "a read to another bank overtakes a bank conflict");
    check(position[0] >= 0 && position[0] < position[1], "reads of one bank return in order");
    check(latency_seen[tags[1]] >= longint'(LATENCY + 40), "a row conflict adds its penalty");
    u_model.set_conflict_penalty(0);
  endtask

  // Random mix over a few stripes with backpressure and jitter
  task automatic test_random(int unsigned count, int unsigned ready_percent);
    stripe_tag_t tag;
    stripe_addr_t addr;
    longint unsigned stalls_before;
    longint unsigned reordered_before;
    stalls_before = stall_cycles;
    reordered_before = u_model.out_of_order_total;
    u_model.set_ready_percent(ready_percent);
    u_model.set_jitter(12);
    u_model.set_conflict_penalty(6);
    repeat (count) begin
      addr = stripe_addr_t'($urandom_range(23));
      if ($urandom_range(99) < 40) write_stripe(addr, random_stripe());
      else read_start(addr, tag);
      if ($urandom_range(99) < 20) idle_gap($urandom_range(3));
    end
    drain();
    check(stall_cycles > stalls_before || ready_percent == 100, "command backpressure was seen");
    check(u_model.out_of_order_total > reordered_before, "some reads returned out of order");
    $display("random: %0d commands, %0d stall cycles, %0d reads out of order", count,
             stall_cycles - stalls_before, u_model.out_of_order_total - reordered_before);
    u_model.set_ready_percent(100);
    u_model.set_jitter(0);
    u_model.set_conflict_penalty(0);
  endtask

  // Sustained rate on the data bus, reads alone and with writes
  task automatic test_throughput();
    stripe_tag_t tag;
    longint unsigned first_cycle;
    longint unsigned beats_before;
    longint unsigned responses_before;
    real rate;
    responses_before = responses;
    first_cycle = cycle;
    for (int i = 0; i < 1800; i++) read_start(stripe_addr_t'(i), tag);
    drain();
    rate = real'(responses - responses_before) / real'(cycle - first_cycle - 20 - LATENCY);
    $display("throughput: reads %.3f beats per cycle (target at most %.3f)", rate, BUS_RATE_LIMIT);
    check(rate <= BUS_RATE_LIMIT + 0.001 && rate >= BUS_RATE_FLOOR,
          "read-only traffic sustains 8 beats in 9 cycles");

    beats_before = u_model.bus_beats_total;
    first_cycle  = cycle;
    for (int i = 0; i < 1800; i++) begin
      if (i % 2 == 0) write_stripe(stripe_addr_t'(4096 + i), random_stripe());
      else read_start(stripe_addr_t'(i), tag);
    end
    drain();
    rate = real'(u_model.bus_beats_total - beats_before) / real'(cycle - first_cycle - 20);
    $display("throughput: mixed %.3f bus beats per cycle (target at most %.3f)", rate,
             BUS_RATE_LIMIT);
    check(rate <= BUS_RATE_LIMIT + 0.001 && rate >= BUS_RATE_FLOOR - 0.05,
          "mixed traffic shares the 8-in-9 data bus");
  endtask

  function automatic stripe_data_t device_difference(stripe_data_t a, stripe_data_t b,
                                                     output logic [DEVICES-1:0] devices_all,
                                                     output logic [DEVICES-1:0] devices_any);
    stripe_data_t diff;
    diff = a ^ b;
    for (int d = 0; d < DEVICES; d++) begin
      devices_all[d] = 1'b1;
      devices_any[d] = 1'b0;
      for (int k = 0; k < DEVICE_BYTES; k++) begin
        if (diff[8*(DEVICE_BYTES*d+k)+:8] == 8'h00) devices_all[d] = 1'b0;
        else devices_any[d] = 1'b1;
      end
    end
    return diff;
  endfunction

  // Error injection: bits, symbols, devices, transient and sticky
  task automatic test_injection();
    stripe_data_t value;
    stripe_data_t mask;
    stripe_data_t data;
    stripe_data_t diff;
    logic [DEVICES-1:0] devices_all;
    logic [DEVICES-1:0] devices_any;
    longint unsigned latency;
    longint unsigned faulted_before;
    check_data = 1'b0;
    faulted_before = u_model.faulted_reads_total;
    value = random_stripe();
    write_stripe(32'h0000_0300, value);

    mask = '0;
    mask[5] = 1'b1;
    mask[639] = 1'b1;
    u_model.flip_bits(32'h0000_0300, mask, 1'b0);
    read_stripe(32'h0000_0300, data, latency);
    check(data == (value ^ mask), "transient bit flip hits the next read");
    read_stripe(32'h0000_0300, data, latency);
    check(data == value, "transient bit flip is gone on the second read");

    u_model.corrupt_symbol(32'h0000_0300, 17, 8'h3c, 1'b1);
    repeat (2) begin
      read_stripe(32'h0000_0300, data, latency);
      diff = device_difference(data, value, devices_all, devices_any);
      check(diff[8*17+:8] == 8'h3c && (diff ^ (stripe_data_t'(8'h3c) << (8 * 17))) == '0,
            "sticky symbol corruption changes exactly one byte");
    end
    u_model.clear_faults();
    read_stripe(32'h0000_0300, data, latency);
    check(data == value, "cleared faults leave reads clean");

    u_model.fail_device(3, -1);
    for (int i = 0; i < 4; i++) begin
      read_stripe(32'h0000_0300, data, latency);
      diff = device_difference(data, value, devices_all, devices_any);
      check(devices_all == 10'b00_0000_1000 && devices_any == 10'b00_0000_1000,
            "a failed device corrupts all eight of its bytes and nothing else");
    end
    u_model.fail_device(7, -1);
    read_stripe(32'h0000_0300, data, latency);
    diff = device_difference(data, value, devices_all, devices_any);
    check(devices_all == 10'b00_1000_1000 && devices_any == 10'b00_1000_1000, "two failed devices");
    u_model.clear_faults();

    u_model.fail_device(9, 2);
    for (int i = 0; i < 3; i++) begin
      read_stripe(32'h0000_0300, data, latency);
      diff = device_difference(data, value, devices_all, devices_any);
      check(devices_any == (i < 2 ? 10'b10_0000_0000 : 10'b00_0000_0000), $sformatf(
            "transient device fault on read %0d", i));
    end
    check(u_model.faulted_reads_total - faulted_before == 10, "faulted reads are counted");
    u_model.clear_faults();
    check_data = 1'b1;
  endtask

  // Counters and ECC regions
  task automatic test_counters();
    stripe_data_t data;
    longint unsigned latency;
    u_model.clear_counters();
    u_model.add_ecc_region(32'h0000_0400, 4);
    for (int i = 0; i < 6; i++) read_stripe(stripe_addr_t'(32'h0000_03fe + i), data, latency);
    write_stripe(32'h0000_0401, random_stripe());
    drain();
    check(u_model.reads_total == 6, "read counter");
    check(u_model.writes_total == 1, "write counter");
    check(u_model.ecc_reads_total == 4, "ECC-region read counter");
    u_model.remove_ecc_region(32'h0000_0400);
    read_stripe(32'h0000_0400, data, latency);
    check(u_model.ecc_reads_total == 4, "a removed ECC region is no longer counted");
  endtask

  // Backdoor access
  task automatic test_backdoor();
    stripe_data_t value;
    stripe_data_t data;
    longint unsigned latency;
    value = random_stripe();
    u_model.backdoor_write(32'h0000_0500, value);
    shadow[32'h0000_0500] = value;
    read_stripe(32'h0000_0500, data, latency);
    check(data == value, "backdoor write is seen by a port read");
    value = random_stripe();
    write_stripe(32'h0000_0501, value);
    check(u_model.backdoor_read(32'h0000_0501) == value, "backdoor read sees a port write");
    check(!u_model.backdoor_written(32'h0000_0777), "an untouched stripe is not written");
  endtask

  // Dump in the reference checker's format, bytes 0 to 79 in stripe 0x700,
  // written only when +DUMP=<file> names a place for it
  task automatic test_dump();
    stripe_data_t value;
    integer fd;
    string path;
    for (int b = 0; b < STRIPE_BYTES; b++) value[8*b+:8] = 8'(b);
    u_model.backdoor_write(32'h0000_0700, value);
    if (!$value$plusargs("DUMP=%s", path)) return;
    fd = $fopen(path, "w");
    check(fd != 0, "dump file opens");
    if (fd != 0) begin
      u_model.dump_memory(fd);
      $fclose(fd);
    end
  endtask

  // Reset with reads in flight, then a command in the first cycle after it
  task automatic test_reset();
    stripe_tag_t tag;
    stripe_data_t value;
    stripe_data_t data;
    longint unsigned responses_before;
    longint unsigned latency;
    value = random_stripe();
    write_stripe(32'h0000_0600, value);
    for (int i = 0; i < 12; i++) read_start(stripe_addr_t'(32'h0000_0600 + i), tag);
    idle_gap(5);
    rst_n = 1'b0;
    responses_before = responses;
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    idle_gap(3);
    check(!stripe_cmd_ready && !stripe_rsp_valid, "port is quiet in reset");
    rst_n = 1'b1;
    stripe_cmd_valid = 1'b1;
    stripe_cmd.op = STRIPE_READ;
    wait_tag(tag);
    stripe_cmd.tag  = tag;
    stripe_cmd.addr = 32'h0000_0600;
    forever begin
      @(posedge clk);
      if (stripe_cmd_ready) break;
    end
    @(negedge clk);
    stripe_cmd_valid = 1'b0;
    read_wait(tag, data);
    check(responses == responses_before + 1, "no response crosses the reset");
    check(data == value, "a write accepted before reset is kept");
    read_stripe(32'h0000_0601, data, latency);
    check(latency == LATENCY_LONG, "latency after reset");
  endtask

  initial begin
    rst_n = 1'b0;
    stripe_cmd_valid = 1'b0;
    stripe_cmd = '0;
    stripe_cmd_wdata = '0;
    check_data = 1'b1;
    errors = 0;
    checks = 0;
    cycle = 0;
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_latency(LATENCY);
    test_latency(LATENCY_LONG);
    u_model.set_latency(LATENCY);
    test_same_stripe_order();
    test_out_of_order();
    test_random(1500, 100);
    test_random(1500, 35);
    test_throughput();
    test_injection();
    test_counters();
    test_backdoor();
    test_dump();
    u_model.set_latency(LATENCY_LONG);
    test_reset();

    $display("ddr5: %0d reads, %0d responses, %0d checks in %0d cycles", reads_accepted, responses,
             checks, cycle);
    if (errors != 0) begin
      $display("test-ddr5: FAIL (%0d errors)", errors);
      $fatal(1);
    end
    $display("test-ddr5: PASS");
    $finish;
  end

endmodule
