// Slab requests of every encoder onto the single allocator port. Requests are
// merged round-robin into a request register, and the encoder of each request
// is queued as the request is taken. The allocator answers in request order,
// so every grant goes to the encoder at the head of that queue. An encoder
// has at most one request open, so the queue never holds more than one entry
// per encoder.
module rga_top_compress_slab
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
#(
    parameter  int unsigned COMPRESSORS = 4,
    localparam int unsigned INDEX_WIDTH = index_width(COMPRESSORS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [COMPRESSORS-1:0] enc_slab_request_valid,
    output logic        [COMPRESSORS-1:0] slab_enc_request_ready,
    input  slab_req_t   [COMPRESSORS-1:0] enc_slab_request,
    output logic        [COMPRESSORS-1:0] slab_enc_grant_valid,
    input  logic        [COMPRESSORS-1:0] enc_slab_grant_ready,
    output slab_grant_t                   slab_enc_grant,
    output logic                          comp_mem_slab_valid,
    input  logic                          mem_comp_slab_ready,
    output slab_req_t                     comp_mem_slab,
    input  logic                          mem_comp_grant_valid,
    output logic                          comp_mem_grant_ready,
    input  slab_grant_t                   mem_comp_grant
);

  logic [COMPRESSORS-1:0] request_take;
  logic [INDEX_WIDTH-1:0] request_source;
  logic order_push;
  logic order_valid;
  logic [INDEX_WIDTH-1:0] order_head;

  rga_top_compress_merge #(
      .INPUTS(COMPRESSORS),
      .data_t(slab_req_t)
  ) request_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_slab_request_valid),
      .in_ready (slab_enc_request_ready),
      .in_data  (enc_slab_request),
      .out_valid(comp_mem_slab_valid),
      .out_ready(mem_comp_slab_ready),
      .out_data (comp_mem_slab)
  );

  // Requester order
  assign request_take = enc_slab_request_valid & slab_enc_request_ready;
  assign order_push   = (request_take != '0);

  always_comb begin
    request_source = '0;
    for (int source = 0; source < COMPRESSORS; source++) begin
      if (request_take[source]) begin
        request_source = INDEX_WIDTH'(source);
      end
    end
  end

  rga_fifo #(
      .DEPTH (COMPRESSORS),
      .data_t(logic [INDEX_WIDTH-1:0])
  ) order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (order_push),
      .in_ready  (),
      .in_data   (request_source),
      .out_valid (order_valid),
      .out_ready (mem_comp_grant_valid && comp_mem_grant_ready),
      .out_data  (order_head),
      .fifo_count()
  );

  // Grant to the oldest requester
  always_comb begin
    for (int source = 0; source < COMPRESSORS; source++) begin
      slab_enc_grant_valid[source] = mem_comp_grant_valid && order_valid &&
          (order_head == INDEX_WIDTH'(source));
    end
  end

  assign slab_enc_grant = mem_comp_grant;
  assign comp_mem_grant_ready = order_valid && enc_slab_grant_ready[order_head];

endmodule
