// One copy of the LZ4 decoder stream buffer in RAM
//
// The 512 bytes sit in eight banks of eight byte columns. Every column is a
// RAM of its own, so a beat can write any run of up to 64 bytes in one cycle
// without a byte mask. A read returns, a cycle later, the 64 bytes that
// follow its start position, each in the column of its position modulo 64.
module rga_lzd_stream_ram
  import rga_lzd_pkg::*;
(
    input  logic                                                  clk,
    input  logic  [      WINDOW_BYTES-1:0]                        stream_ram_write,
    input  logic  [      WINDOW_BYTES-1:0][WINDOW_SLOT_WIDTH-1:0] stream_ram_write_row,
    input  byte_t [      WINDOW_BYTES-1:0]                        stream_ram_wdata,
    input  logic                                                  ram_read,
    input  logic  [STREAM_INDEX_WIDTH-1:0]                        ram_read_start,
    output byte_t [      WINDOW_BYTES-1:0]                        ram_rdata
);

  // Columns before the start's column read the next row
  logic [  WINDOW_SLOT_WIDTH-1:0] start_row;
  logic [WINDOW_OFFSET_WIDTH-1:0] start_column;

  assign start_row = ram_read_start[STREAM_INDEX_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign start_column = ram_read_start[WINDOW_OFFSET_WIDTH-1:0];

  for (genvar column = 0; column < WINDOW_BYTES; column++) begin : g_column
    logic [WINDOW_SLOT_WIDTH-1:0] read_row;

    if (column == WINDOW_BYTES - 1) begin : g_last
      assign read_row = start_row;
    end else begin : g_wrap
      assign read_row = (WINDOW_OFFSET_WIDTH'(column) < start_column) ? start_row + 1'b1 : start_row;
    end

    rga_ram_1r1w #(
        .DEPTH(WINDOWS),
        .WIDTH(8)
    ) column_ram (
        .clk(clk),
        .ram_read(ram_read),
        .ram_read_addr(read_row),
        .ram_rdata(ram_rdata[column]),
        .ram_write(stream_ram_write[column]),
        .ram_write_addr(stream_ram_write_row[column]),
        .ram_wdata(stream_ram_wdata[column])
    );
  end

endmodule
