// Behavioural DDR5 subchannel behind one stripe port
//
// Reads and writes take effect in the order the port accepts them: a write
// updates the array at acceptance and a read takes its data at acceptance,
// so the answer never depends on when the beat comes back. The beat is then
// scheduled per bank (latency, row conflicts, jitter) and leaves on a shared
// data bus that carries at most 8 beats in any 9 cycles, writes included.
module rga_ddr5_model
  import rga_pkg::*;
#(
    parameter int unsigned LATENCY = 40,
    parameter int unsigned BANKS = 32,
    parameter int unsigned COLUMN_BITS = 0,
    parameter int unsigned CONFLICT_PENALTY = 16,
    parameter int unsigned BANK_BUSY = 4,
    parameter int unsigned JITTER = 0,
    parameter int unsigned READY_PERCENT = 100,
    parameter int unsigned WRITE_QUEUE_DEPTH = 32,
    parameter bit UNWRITTEN_ZERO = 1'b0,
    parameter int unsigned SUB = 0,
    parameter int unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,

    input logic stripe_cmd_valid,
    output logic stripe_cmd_ready,
    input stripe_cmd_t stripe_cmd,
    input stripe_data_t stripe_cmd_wdata,

    output logic stripe_rsp_valid,
    output stripe_rsp_t stripe_rsp
);

  localparam int unsigned BANK_WIDTH = $clog2(BANKS);
  localparam int unsigned BUS_WINDOW = 9;
  localparam int unsigned BUS_BEATS_PER_WINDOW = 8;

  typedef struct {
    stripe_tag_t  tag;
    stripe_addr_t addr;
    stripe_data_t data;
    longint       ready_cycle;
    longint       accept_cycle;
    longint       accept_index;
  } pending_read_t;

  typedef struct {
    stripe_data_t mask;
    bit           sticky;
  } stripe_fault_t;

  typedef struct {
    stripe_addr_t first;
    longint       count;
  } region_t;

  // Knobs, settable at run time
  int unsigned latency_cycles = LATENCY;
  int unsigned conflict_cycles = CONFLICT_PENALTY;
  int unsigned jitter_cycles = JITTER;
  int unsigned ready_percent = READY_PERCENT;

  // Storage and error injection
  stripe_data_t memory[stripe_addr_t];
  stripe_fault_t stripe_faults[stripe_addr_t];
  int device_fault_reads[DEVICES];
  region_t ecc_regions[$];

  // Counters
  longint unsigned cycle_count;
  longint unsigned reads_total;
  longint unsigned writes_total;
  longint unsigned ecc_reads_total;
  longint unsigned unwritten_reads_total;
  longint unsigned faulted_reads_total;
  longint unsigned out_of_order_total;
  longint unsigned bus_beats_total;

  // Scheduler state
  pending_read_t pending_reads[$];
  longint bank_free_cycle[BANKS];
  longint bank_open_row[BANKS];
  int unsigned write_queue_count;
  logic [BUS_WINDOW-2:0] bus_history;
  longint next_accept_index;
  longint last_sent_index;
  logic [31:0] random_state;

  integer trace_fd = 0;

  // Port outputs are held low through reset even before the first edge
  logic cmd_ready_q;
  logic rsp_valid_q;

  assign stripe_cmd_ready = cmd_ready_q && rst_n;
  assign stripe_rsp_valid = rsp_valid_q && rst_n;

  // Pseudo-random source, private to this port so seeds stay reproducible
  function automatic logic [31:0] next_random();
    logic [31:0] value;
    value = random_state;
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    random_state = value;
    return value;
  endfunction

  function automatic int unsigned bank_of(stripe_addr_t addr);
    return int'((addr >> COLUMN_BITS) & stripe_addr_t'(BANKS - 1));
  endfunction

  function automatic longint row_of(stripe_addr_t addr);
    return longint'(addr) >>> (COLUMN_BITS + BANK_WIDTH);
  endfunction

  // Never-written stripes read as zero or as an address-dependent pattern
  function automatic stripe_data_t unwritten_data(stripe_addr_t addr);
    stripe_data_t data;
    logic [31:0] word;
    word = addr ^ 32'h9e37_79b9 ^ SEED;
    for (int i = 0; i < STRIPE_BITS / 32; i++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      data[32*i+:32] = word;
    end
    return UNWRITTEN_ZERO ? '0 : data;
  endfunction

  function automatic bit in_ecc_region(stripe_addr_t addr);
    foreach (ecc_regions[i]) begin
      if (longint'(addr) >= longint'(ecc_regions[i].first) &&
          longint'(addr) < longint'(ecc_regions[i].first) + ecc_regions[i].count) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Backdoor access
  function automatic stripe_data_t backdoor_read(stripe_addr_t addr);
    if (memory.exists(addr)) return memory[addr];
    return unwritten_data(addr);
  endfunction

  function automatic bit backdoor_written(stripe_addr_t addr);
    return memory.exists(addr);
  endfunction

  function automatic void backdoor_write(stripe_addr_t addr, stripe_data_t data);
    memory[addr] = data;
  endfunction

  function automatic void backdoor_clear();
    memory.delete();
  endfunction

  // Knobs
  function automatic void set_latency(int unsigned cycles);
    latency_cycles = cycles;
  endfunction

  function automatic void set_ready_percent(int unsigned percent);
    ready_percent = percent;
  endfunction

  function automatic void set_jitter(int unsigned cycles);
    jitter_cycles = cycles;
  endfunction

  function automatic void set_conflict_penalty(int unsigned cycles);
    conflict_cycles = cycles;
  endfunction

  // Error injection. A transient fault hits the next read of its target,
  // a sticky one every read until cleared. Stored data is never changed.
  function automatic void flip_bits(stripe_addr_t addr, stripe_data_t mask, bit sticky);
    stripe_fault_t fault;
    fault.mask = mask;
    fault.sticky = sticky;
    stripe_faults[addr] = fault;
  endfunction

  function automatic void corrupt_symbol(stripe_addr_t addr, int unsigned byte_index,
                                         logic [7:0] pattern, bit sticky);
    stripe_data_t mask;
    mask = stripe_faults.exists(addr) ? stripe_faults[addr].mask : '0;
    mask[8*byte_index+:8] = mask[8*byte_index+:8] ^ pattern;
    flip_bits(addr, mask, sticky);
  endfunction

  // A failed device returns wrong values in all eight of its bytes. Reads
  // below zero make the fault sticky, otherwise it covers that many reads.
  function automatic void fail_device(int unsigned device, int reads);
    device_fault_reads[device] = reads;
  endfunction

  function automatic void clear_faults();
    stripe_faults.delete();
    foreach (device_fault_reads[d]) device_fault_reads[d] = 0;
  endfunction

  // ECC regions, so that reads of check-byte stripes can be counted
  function automatic void add_ecc_region(stripe_addr_t first, longint count);
    region_t region;
    region.first = first;
    region.count = count;
    ecc_regions.push_back(region);
  endfunction

  function automatic void remove_ecc_region(stripe_addr_t first);
    for (int i = ecc_regions.size() - 1; i >= 0; i--) begin
      if (ecc_regions[i].first == first) ecc_regions.delete(i);
    end
  endfunction

  function automatic void clear_ecc_regions();
    ecc_regions.delete();
  endfunction

  function automatic void clear_counters();
    reads_total = 0;
    writes_total = 0;
    ecc_reads_total = 0;
    unwritten_reads_total = 0;
    faulted_reads_total = 0;
    out_of_order_total = 0;
    bus_beats_total = 0;
  endfunction

  // Dumps in the reference checker's text format
  task automatic open_trace(string path);
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) $fatal(1, "ddr5[%0d]: cannot open %s", SUB, path);
  endtask

  task automatic close_trace();
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
  endtask

  task automatic dump_memory(integer fd);
    foreach (memory[addr]) begin
      $fwrite(fd, "S %0d %08h %0160h\n", SUB, addr, memory[addr]);
    end
  endtask

  // Faults applied to one read at acceptance
  function automatic stripe_data_t faulted(stripe_addr_t addr, stripe_data_t data);
    stripe_data_t result;
    bit hit;
    logic [7:0] pattern;
    result = data;
    hit = 1'b0;
    if (stripe_faults.exists(addr)) begin
      result = result ^ stripe_faults[addr].mask;
      hit = 1'b1;
      if (!stripe_faults[addr].sticky) stripe_faults.delete(addr);
    end
    for (int d = 0; d < DEVICES; d++) begin
      if (device_fault_reads[d] != 0) begin
        for (int b = 0; b < DEVICE_BYTES; b++) begin
          pattern = 8'(next_random() >> 8);
          if (pattern == 8'h00) pattern = 8'h5a;
          result[8*(DEVICE_BYTES*d+b)+:8] = result[8*(DEVICE_BYTES*d+b)+:8] ^ pattern;
        end
        hit = 1'b1;
        if (device_fault_reads[d] > 0) device_fault_reads[d] = device_fault_reads[d] - 1;
      end
    end
    if (hit) faulted_reads_total++;
    return result;
  endfunction

  // Accepted read: take the data now, book the bank
  function automatic void accept_read(stripe_tag_t tag, stripe_addr_t addr);
    pending_read_t entry;
    int unsigned bank;
    longint earliest;
    bank = bank_of(addr);
    entry.tag = tag;
    entry.addr = addr;
    entry.accept_cycle = longint'(cycle_count);
    if (!memory.exists(addr)) unwritten_reads_total++;
    entry.data = faulted(addr, backdoor_read(addr));
    earliest   = bank_free_cycle[bank];
    if (bank_open_row[bank] != row_of(addr)) earliest += longint'(conflict_cycles);
    entry.ready_cycle = longint'(cycle_count) + longint'(latency_cycles);
    if (jitter_cycles != 0) begin
      entry.ready_cycle += longint'(next_random() % 32'(jitter_cycles + 1));
    end
    if (earliest > entry.ready_cycle) entry.ready_cycle = earliest;
    bank_free_cycle[bank] = entry.ready_cycle + longint'(BANK_BUSY);
    bank_open_row[bank] = row_of(addr);
    entry.accept_index = next_accept_index;
    next_accept_index++;
    pending_reads.push_back(entry);
    reads_total++;
    if (in_ecc_region(addr)) ecc_reads_total++;
    if (trace_fd != 0) $fwrite(trace_fd, "R %0d %0d %08h\n", cycle_count, SUB, addr);
  endfunction

  // Accepted write: the array changes now, the bus beat drains later
  function automatic void accept_write(stripe_addr_t addr, stripe_data_t data);
    int unsigned bank;
    longint start;
    bank = bank_of(addr);
    memory[addr] = data;
    start = longint'(cycle_count);
    if (bank_free_cycle[bank] > start) start = bank_free_cycle[bank];
    if (bank_open_row[bank] != row_of(addr)) start += longint'(conflict_cycles);
    bank_free_cycle[bank] = start + longint'(BANK_BUSY);
    bank_open_row[bank]   = row_of(addr);
    write_queue_count++;
    writes_total++;
    if (trace_fd != 0) $fwrite(trace_fd, "W %0d %0d %08h\n", cycle_count, SUB, addr);
  endfunction

  // Oldest read whose beat is due at the next sampling edge, or -1
  function automatic int due_read();
    int best;
    best = -1;
    foreach (pending_reads[i]) begin
      if (pending_reads[i].ready_cycle <= longint'(cycle_count) + 1) begin
        if (best < 0 || pending_reads[i].ready_cycle < pending_reads[best].ready_cycle ||
            (pending_reads[i].ready_cycle == pending_reads[best].ready_cycle &&
             pending_reads[i].accept_index < pending_reads[best].accept_index)) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  // Reset state
  task automatic reset_state();
    pending_reads.delete();
    foreach (bank_free_cycle[b]) bank_free_cycle[b] = 0;
    foreach (bank_open_row[b]) bank_open_row[b] = -1;
    write_queue_count = 0;
    bus_history = '0;
    next_accept_index = 0;
    last_sent_index = -1;
    random_state = (SEED == 0) ? 32'h1234_5678 : SEED ^ (SUB << 24);
  endtask

  initial begin
    foreach (device_fault_reads[d]) device_fault_reads[d] = 0;
    cycle_count = 0;
    clear_counters();
    reset_state();
  end

  // Port process: acceptance at this edge, then the beat and the ready
  // that the next edge samples
  always @(posedge clk or negedge rst_n) begin
    int   index;
    logic bus_free;
    logic send_write;
    if (!rst_n) begin
      reset_state();
      cmd_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      stripe_rsp  <= '0;
    end else begin
      cycle_count++;

      // Acceptance
      if (stripe_cmd_valid && stripe_cmd_ready) begin
        if (stripe_cmd.op == STRIPE_READ) accept_read(stripe_cmd.tag, stripe_cmd.addr);
        else accept_write(stripe_cmd.addr, stripe_cmd_wdata);
      end

      // Data bus slot for the next edge: reads first unless the write
      // queue is half full, so writes cannot starve
      bus_free = $countones(bus_history) < BUS_BEATS_PER_WINDOW;
      index = due_read();
      send_write = bus_free && write_queue_count != 0 &&
          (index < 0 || write_queue_count >= WRITE_QUEUE_DEPTH / 2);
      if (bus_free && index >= 0 && !send_write) begin
        rsp_valid_q <= 1'b1;
        stripe_rsp.tag <= pending_reads[index].tag;
        stripe_rsp.data <= pending_reads[index].data;
        if (pending_reads[index].accept_index < last_sent_index) out_of_order_total++;
        else last_sent_index = pending_reads[index].accept_index;
        pending_reads.delete(index);
        bus_beats_total++;
      end else begin
        rsp_valid_q <= 1'b0;
        stripe_rsp  <= '0;
      end
      if (send_write) begin
        write_queue_count--;
        bus_beats_total++;
      end
      bus_history = {bus_history[BUS_WINDOW-3:0], bus_free && (index >= 0 || send_write)};

      // Command ready, random and limited by write-queue room
      cmd_ready_q <= (next_random() % 100 < ready_percent) && write_queue_count < WRITE_QUEUE_DEPTH;
    end
  end

endmodule
