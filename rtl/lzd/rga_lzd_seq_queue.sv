// LZ4 decoder sequence queue: four pushes, four pops and a close of the newest entry per cycle
//
// The scheduler reads its four head entries from registers. Next cycle's head
// is picked among the eight entries from the read index on, with this cycle's
// pushes and close merged in, so the pop only drives a five-way select.
module rga_lzd_seq_queue
  import rga_lzd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              job_queue_clear,
    input  logic        [          SLOTS-1:0] parse_queue_push_f,
    input  lzd_seq_t    [          SLOTS-1:0] parse_queue_entry_f,
    input  logic                              parse_queue_close_f,
    input  lzd_close_t                        parse_queue_close_data_f,
    input  slot_count_t                       sched_queue_pop,
    input  logic                              restart_queue_load,
    input  logic                              restart_queue_open,
    input  lzd_seq_t                          restart_queue_entry,
    output logic        [SEQ_COUNT_WIDTH-1:0] queue_count,
    output lzd_seq_t    [          SLOTS-1:0] queue_sched_head
);

  localparam int unsigned WINDOW_ENTRIES = 2 * SLOTS;

  lzd_seq_t entries[SEQ_QUEUE_DEPTH];
  logic [SEQ_INDEX_WIDTH-1:0] read_index;
  logic [SEQ_INDEX_WIDTH-1:0] write_index;
  logic [SEQ_INDEX_WIDTH-1:0] newest_index;
  slot_count_t push_count;
  lzd_seq_t [SLOTS-1:0] head_q;

  // Pushes always fill the lowest slots
  always_comb begin
    push_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      push_count = push_count + slot_count_t'(parse_queue_push_f[slot]);
    end
  end

  assign newest_index = write_index - 1'b1;

  function automatic lzd_seq_t close_entry(input lzd_seq_t entry, input lzd_close_t close_data);
    lzd_seq_t closed;
    closed = entry;
    closed.open = 1'b0;
    closed.error = close_data.error;
    closed.final_seq = close_data.final_seq;
    closed.seg = close_data.seg;
    closed.total_len = close_data.total_len;
    closed.offset = close_data.offset;
    return closed;
  endfunction

  // Entries
  always_ff @(posedge clk) begin
    if (restart_queue_load) begin
      entries[0] <= restart_queue_entry;
    end else if (parse_queue_close_f) begin
      entries[newest_index] <= close_entry(entries[newest_index], parse_queue_close_data_f);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (parse_queue_push_f[slot] && !restart_queue_load) begin
        entries[write_index+SEQ_INDEX_WIDTH'(slot)] <= parse_queue_entry_f[slot];
      end
    end
  end

  // Window of the eight entries from the read index as they will be after
  // this cycle's close and pushes. The first four are the head registers,
  // which are kept current for every entry held.
  lzd_seq_t [WINDOW_ENTRIES-1:0] window;

  always_comb begin
    for (int place = 0; place < WINDOW_ENTRIES; place++) begin
      if (place < SLOTS) begin
        window[place] = head_q[place];
      end else begin
        window[place] = entries[read_index+SEQ_INDEX_WIDTH'(place)];
      end
      if (parse_queue_close_f && (SEQ_COUNT_WIDTH'(place + 1) == queue_count)) begin
        window[place] = close_entry(window[place], parse_queue_close_data_f);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (parse_queue_push_f[slot] && (32'(queue_count) + slot == place)) begin
          window[place] = parse_queue_entry_f[slot];
        end
      end
    end
  end

  // Head registers
  always_ff @(posedge clk) begin
    if (restart_queue_load) begin
      head_q[0] <= restart_queue_entry;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        head_q[slot] <= window[32'(sched_queue_pop)+slot];
      end
    end
  end

  assign queue_sched_head = head_q;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index  <= '0;
      write_index <= '0;
      queue_count <= '0;
    end else if (job_queue_clear) begin
      read_index  <= '0;
      write_index <= '0;
      queue_count <= '0;
    end else if (restart_queue_load) begin
      read_index  <= '0;
      write_index <= SEQ_INDEX_WIDTH'(restart_queue_open);
      queue_count <= SEQ_COUNT_WIDTH'(restart_queue_open);
    end else begin
      write_index <= write_index + SEQ_INDEX_WIDTH'(push_count);
      read_index <= read_index + SEQ_INDEX_WIDTH'(sched_queue_pop);
      queue_count <= queue_count + SEQ_COUNT_WIDTH'(push_count) - SEQ_COUNT_WIDTH'(sched_queue_pop);
    end
  end

endmodule
