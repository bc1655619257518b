// Two-port RAM wrapper, one read and one write port, one-cycle read latency
module rga_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  ram_read,
    input  logic [ADDR_WIDTH-1:0] ram_read_addr,
    output logic [     WIDTH-1:0] ram_rdata,
    input  logic                  ram_write,
    input  logic [ADDR_WIDTH-1:0] ram_write_addr,
    input  logic [     WIDTH-1:0] ram_wdata
);

  // A read of the address written in the same cycle returns the old word
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ram_write) begin
      mem[ram_write_addr] <= ram_wdata;
    end
    if (ram_read) begin
      ram_rdata <= mem[ram_read_addr];
    end
  end

endmodule
