// Deep FIFO with its entries in a RAM and the two oldest in flops
//
// It behaves like rga_fifo, including a push into an empty queue showing at
// the output in the next cycle. Entries go straight to the two output
// registers while the RAM holds nothing older, and otherwise into the RAM,
// which is read one entry ahead as the output registers drain.
module rga_fifo_ram #(
    parameter int unsigned DEPTH = 128,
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

  localparam int unsigned HEADS = 2;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  data_t        head_q         [HEADS];
  logic   [1:0] head_count_q;
  count_t       ram_count_q;
  index_t       read_index_q;
  index_t       write_index_q;
  logic         read_pending_q;
  data_t        ram_rdata;

  logic         push;
  logic         pop;
  logic   [2:0] head_room;
  logic         direct;
  logic         ram_write;
  logic         ram_read;

  assign fifo_count = ram_count_q + count_t'(head_count_q) + count_t'(read_pending_q);
  assign in_ready = (fifo_count != count_t'(DEPTH));
  assign out_valid = (head_count_q != '0);
  assign out_data = head_q[0];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Head slots left once the pending RAM word has landed and the pop is done
  assign head_room = 3'(HEADS) - 3'(head_count_q) - 3'(read_pending_q) + 3'(pop);

  // A push bypasses the RAM when the RAM holds nothing older. It lands
  // behind a RAM word arriving in the same cycle. While the RAM holds
  // entries, the head slots and the word on its way always add up to two,
  // so the output never shows a gap that rga_fifo would not.
  assign direct = push && (ram_count_q == '0) && (head_room != '0);
  assign ram_write = push && !direct;
  assign ram_read = (ram_count_q != '0) && ((head_room - 3'(direct)) != '0);

  rga_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(data_t))
  ) storage (
      .clk(clk),
      .ram_read(ram_read),
      .ram_read_addr(read_index_q),
      .ram_rdata(ram_rdata),
      .ram_write(ram_write),
      .ram_write_addr(write_index_q),
      .ram_wdata(in_data)
  );

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q    <= '0;
      read_index_q   <= '0;
      write_index_q  <= '0;
      read_pending_q <= 1'b0;
      head_count_q   <= '0;
    end else begin
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_index_q <= (write_index_q == index_t'(DEPTH - 1)) ? '0 : write_index_q + 1'b1;
      end
      if (ram_read) begin
        read_index_q <= (read_index_q == index_t'(DEPTH - 1)) ? '0 : read_index_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      head_count_q <= head_count_q - 2'(pop) + 2'(direct) + 2'(read_pending_q);
    end
  end

  // Output registers: the pop shifts, the RAM word lands behind the entries
  // left after the pop, and a direct push behind that
  logic ram_slot;
  logic direct_slot;

  assign ram_slot = (head_count_q - 2'(pop)) != '0;
  assign direct_slot = ram_slot || read_pending_q;

  always_ff @(posedge clk) begin
    if (pop) begin
      head_q[0] <= head_q[1];
    end
    if (read_pending_q) begin
      head_q[ram_slot] <= ram_rdata;
    end
    if (direct) begin
      head_q[direct_slot] <= in_data;
    end
  end

endmodule
