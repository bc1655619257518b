// Synchronous FIFO in flops with valid/ready on both sides
module rga_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [31:0],
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  data_t                   in_data,
    output logic                    out_valid,
    input  logic                    out_ready,
    output data_t                   out_data,
    output logic  [COUNT_WIDTH-1:0] fifo_count
);

  data_t slots[DEPTH];
  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] write_index;
  logic push;
  logic pop;

  assign in_ready  = (fifo_count != COUNT_WIDTH'(DEPTH));
  assign out_valid = (fifo_count != '0);
  assign out_data  = slots[read_index];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      slots[write_index] <= in_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index  <= '0;
      write_index <= '0;
      fifo_count  <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == INDEX_WIDTH'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == INDEX_WIDTH'(DEPTH - 1)) ? '0 : read_index + 1'b1;
      end
      if (push != pop) begin
        fifo_count <= push ? fifo_count + 1'b1 : fifo_count - 1'b1;
      end
    end
  end

endmodule
