// LZ4 decoder sequence queue: two pushes, two pops and a close of the newest entry per cycle
module rga_lzd_seq_queue
  import rga_lzd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             job_queue_clear,
    input  logic       [                1:0] parse_queue_push_f,
    input  lzd_seq_t   [                1:0] parse_queue_entry_f,
    input  logic                             parse_queue_close_f,
    input  lzd_close_t                       parse_queue_close_data_f,
    input  logic       [                1:0] sched_queue_pop,
    output logic       [SEQ_COUNT_WIDTH-1:0] queue_count,
    output lzd_seq_t   [                1:0] queue_sched_head
);

  lzd_seq_t entries[SEQ_QUEUE_DEPTH];
  logic [SEQ_INDEX_WIDTH-1:0] read_index;
  logic [SEQ_INDEX_WIDTH-1:0] write_index;
  logic [SEQ_INDEX_WIDTH-1:0] newest_index;
  logic [SEQ_INDEX_WIDTH-1:0] second_write_index;
  logic [1:0] push_count;
  logic [1:0] pop_count;

  assign push_count = 2'(parse_queue_push_f[0]) + 2'(parse_queue_push_f[1]);
  assign pop_count = 2'(sched_queue_pop[0]) + 2'(sched_queue_pop[1]);
  assign newest_index = write_index - 1'b1;
  assign second_write_index = parse_queue_push_f[0] ? write_index + 1'b1 : write_index;

  assign queue_sched_head[0] = entries[read_index];
  assign queue_sched_head[1] = entries[read_index+1'b1];

  // Entries
  always_ff @(posedge clk) begin
    if (parse_queue_close_f) begin
      entries[newest_index].open <= 1'b0;
      entries[newest_index].error <= parse_queue_close_data_f.error;
      entries[newest_index].final_seq <= parse_queue_close_data_f.final_seq;
      entries[newest_index].seg <= parse_queue_close_data_f.seg;
      entries[newest_index].total_len <= parse_queue_close_data_f.total_len;
      entries[newest_index].offset <= parse_queue_close_data_f.offset;
    end
    if (parse_queue_push_f[0]) begin
      entries[write_index] <= parse_queue_entry_f[0];
    end
    if (parse_queue_push_f[1]) begin
      entries[second_write_index] <= parse_queue_entry_f[1];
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
    end else begin
      write_index <= write_index + SEQ_INDEX_WIDTH'(push_count);
      read_index  <= read_index + SEQ_INDEX_WIDTH'(pop_count);
      queue_count <= queue_count + SEQ_COUNT_WIDTH'(push_count) - SEQ_COUNT_WIDTH'(pop_count);
    end
  end

endmodule
