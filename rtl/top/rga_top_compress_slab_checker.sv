// Slab arbiter: grants only to open requests, one encoder at a time
module rga_top_compress_slab_checker #(
    parameter int unsigned COMPRESSORS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [COMPRESSORS-1:0] enc_slab_request_valid,
    input logic [COMPRESSORS-1:0] slab_enc_request_ready,
    input logic [COMPRESSORS-1:0] slab_enc_grant_valid,
    input logic                   mem_comp_grant_valid,
    input logic                   comp_mem_grant_ready
);

  localparam int unsigned OPEN_WIDTH = $clog2(COMPRESSORS + 2);

  logic [OPEN_WIDTH-1:0] open_q;
  logic request_take;
  logic grant_take;

  assign request_take = (enc_slab_request_valid & slab_enc_request_ready) != '0;
  assign grant_take   = mem_comp_grant_valid && comp_mem_grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (request_take != grant_take) begin
      open_q <= request_take ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  one_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      enc_slab_request_valid & slab_enc_request_ready
  ));

  open_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= OPEN_WIDTH'(COMPRESSORS));

  grant_needs_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_comp_grant_valid |-> open_q != '0);

  grant_one_encoder_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slab_enc_grant_valid));

endmodule
