// Single-port RAM wrapper, one-cycle read latency, whole-word writes
module rga_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  ram_enable,
    input  logic                  ram_write,
    input  logic [ADDR_WIDTH-1:0] ram_addr,
    input  logic [     WIDTH-1:0] ram_wdata,
    output logic [     WIDTH-1:0] ram_rdata
);

  // Behavioural model; the layout flow maps arrays over 4096 bits to macros
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ram_enable) begin
      if (ram_write) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
