// Deep FIFO with its storage in a RAM wrapper and a two-entry flop head. An
// entry that finds the queue empty is offered at the output in the same
// cycle and kept in the head only if it is not taken, so an idle queue adds
// no cycle. The RAM is read ahead whenever the head will have room for the
// word, which keeps one pop per cycle going.
module rga_top_front_ramq #(
    parameter int unsigned DEPTH = 256,
    parameter type data_t = logic [31:0],
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  data_t                   in_data,
    output logic                    out_valid,
    input  logic                    out_ready,
    output data_t                   out_data,
    output logic  [COUNT_WIDTH-1:0] queue_count
);

  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned HEAD_COUNT_WIDTH = $clog2(HEAD_DEPTH + 1);

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [HEAD_COUNT_WIDTH-1:0] head_count_t;

  logic [COUNT_WIDTH-1:0] ram_count_q;
  addr_t write_addr_q;
  addr_t read_addr_q;
  logic read_pending_q;
  head_count_t head_count;
  logic head_in_valid;
  logic head_in_ready;
  data_t head_in_data;
  data_t ram_rdata;
  logic push;
  logic pop;
  logic through;
  logic pass;
  logic head_valid;
  data_t head_data;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [HEAD_COUNT_WIDTH:0] head_after_pop;

  assign push = in_valid && in_ready;
  assign pop = head_valid && out_ready;
  assign in_ready = (queue_count != COUNT_WIDTH'(DEPTH));

  // Fall-through of an entry that finds the queue empty
  assign through = (queue_count == '0);
  assign pass = through && push && out_ready;
  assign out_valid = head_valid || (through && in_valid);
  assign out_data = head_valid ? head_data : in_data;

  // Head fill: the RAM word read last cycle, or a new entry past an empty RAM
  assign head_after_pop = (HEAD_COUNT_WIDTH + 1)'(head_count) - (HEAD_COUNT_WIDTH + 1)'(pop);
  assign bypass = push && !pass && (ram_count_q == '0) && !read_pending_q &&
      (head_count != head_count_t'(HEAD_DEPTH));
  assign ram_write = push && !pass && !bypass;
  assign ram_read = (ram_count_q != '0) &&
      ((head_after_pop + (HEAD_COUNT_WIDTH + 1)'(read_pending_q)) <
       (HEAD_COUNT_WIDTH + 1)'(HEAD_DEPTH));

  assign head_in_valid = read_pending_q || bypass;
  assign head_in_data = read_pending_q ? ram_rdata : in_data;

  rga_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(data_t))
  ) store (
      .clk           (clk),
      .ram_read      (ram_read),
      .ram_read_addr (read_addr_q),
      .ram_rdata     (ram_rdata),
      .ram_write     (ram_write),
      .ram_write_addr(write_addr_q),
      .ram_wdata     (in_data)
  );

  rga_fifo #(
      .DEPTH (HEAD_DEPTH),
      .data_t(data_t)
  ) head (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (head_in_valid),
      .in_ready  (head_in_ready),
      .in_data   (head_in_data),
      .out_valid (head_valid),
      .out_ready (out_ready),
      .out_data  (head_data),
      .fifo_count(head_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q    <= '0;
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      read_pending_q <= 1'b0;
      queue_count    <= '0;
    end else begin
      if (ram_write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (ram_read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
      if ((push && !pass) != pop) begin
        queue_count <= pop ? queue_count - 1'b1 : queue_count + 1'b1;
      end
    end
  end

endmodule
