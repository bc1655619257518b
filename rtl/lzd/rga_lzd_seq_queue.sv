// LZ4 decoder sequence queue: four pushes, four pops and a close of the newest entry per cycle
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

  lzd_seq_t entries[SEQ_QUEUE_DEPTH];
  logic [SEQ_INDEX_WIDTH-1:0] read_index;
  logic [SEQ_INDEX_WIDTH-1:0] write_index;
  logic [SEQ_INDEX_WIDTH-1:0] newest_index;
  slot_count_t push_count;

  // Pushes always fill the lowest slots
  always_comb begin
    push_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      push_count = push_count + slot_count_t'(parse_queue_push_f[slot]);
    end
  end

  assign newest_index = write_index - 1'b1;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      queue_sched_head[slot] = entries[read_index+SEQ_INDEX_WIDTH'(slot)];
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (restart_queue_load) begin
      entries[0] <= restart_queue_entry;
    end else if (parse_queue_close_f) begin
      entries[newest_index].open <= 1'b0;
      entries[newest_index].error <= parse_queue_close_data_f.error;
      entries[newest_index].final_seq <= parse_queue_close_data_f.final_seq;
      entries[newest_index].seg <= parse_queue_close_data_f.seg;
      entries[newest_index].total_len <= parse_queue_close_data_f.total_len;
      entries[newest_index].offset <= parse_queue_close_data_f.offset;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (parse_queue_push_f[slot] && !restart_queue_load) begin
        entries[write_index+SEQ_INDEX_WIDTH'(slot)] <= parse_queue_entry_f[slot];
      end
    end
  end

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
