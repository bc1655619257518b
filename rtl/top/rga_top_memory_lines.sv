// Line merge onto the two front-end outputs. Host lines from the LZ4
// decoders, the raw builders and the Deflate stand-in share mem_front_line,
// which has no ready, so the sources are arbitrated and registered. Fill
// lines share mem_front_fill through a register that holds until taken.
module rga_top_memory_lines
  import rga_pkg::*;
#(
    parameter  rga_cfg_t    CFG       = CFG_DEFAULT,
    localparam int unsigned SUBS      = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders,
    localparam int unsigned SOURCES   = LZ4_SLOTS + SUBS + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Sources: LZ4 decoders, then raw builders, then Deflate
    input  logic                        source_host_valid   [SOURCES],
    output logic                        host_source_ready   [SOURCES],
    input  dec_line_t                   source_host_line    [SOURCES],
    input  logic                        source_fill_valid   [SOURCES],
    output logic                        fill_source_ready   [SOURCES],
    input  rga_lzd_pkg::lzd_fill_line_t source_fill_line    [SOURCES],
    // Front end
    output logic                        mem_front_line_valid,
    output dec_line_t                   mem_front_line,
    output logic                        mem_front_fill_valid,
    input  logic                        front_mem_fill_ready,
    output rga_lzd_pkg::lzd_fill_line_t mem_front_fill,
    output logic                        lines_top_idle
);

  logic [SOURCES-1:0] host_request;
  logic [SOURCES-1:0] host_grant;
  logic [SOURCES-1:0] fill_request;
  logic [SOURCES-1:0] fill_grant;
  logic fill_load;
  dec_line_t host_pick;
  rga_lzd_pkg::lzd_fill_line_t fill_pick;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      host_request[source] = source_host_valid[source];
      fill_request[source] = source_fill_valid[source];
    end
  end

  // Host lines
  rga_top_memory_arb #(
      .REQUESTERS(SOURCES)
  ) host_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_request(host_request),
      .arb_advance(1'b1),
      .arb_grant(host_grant)
  );

  always_comb begin
    host_pick = '0;
    for (int source = 0; source < SOURCES; source++) begin
      host_source_ready[source] = host_grant[source];
      if (host_grant[source]) begin
        host_pick = host_pick | source_host_line[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_front_line_valid <= 1'b0;
    end else begin
      mem_front_line_valid <= (host_request != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (host_request != '0) begin
      mem_front_line <= host_pick;
    end
  end

  // Fill lines
  assign fill_load = !mem_front_fill_valid || front_mem_fill_ready;

  rga_top_memory_arb #(
      .REQUESTERS(SOURCES)
  ) fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_request(fill_request),
      .arb_advance(fill_load),
      .arb_grant(fill_grant)
  );

  always_comb begin
    fill_pick = '0;
    for (int source = 0; source < SOURCES; source++) begin
      fill_source_ready[source] = fill_grant[source] && fill_load;
      if (fill_grant[source]) begin
        fill_pick = fill_pick | source_fill_line[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_front_fill_valid <= 1'b0;
    end else if (fill_load) begin
      mem_front_fill_valid <= (fill_request != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load && (fill_request != '0)) begin
      mem_front_fill <= fill_pick;
    end
  end

  assign lines_top_idle = !mem_front_line_valid && !mem_front_fill_valid;

endmodule
