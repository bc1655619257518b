// Inline-ECC check of free-list node stripes. One encoder over the node
// register gives the check bytes of a spilled node and the expected check
// bytes of a refilled one. A refilled node whose check bytes differ takes
// one blind pass through an RS decoder of our own, twelve cycles long.
module rga_alloc_node
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_alloc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  alloc_node_t                  alloc_node,
    output logic        [CHECK_BITS-1:0] node_alloc_check,
    input  logic                         alloc_node_verify,
    output logic                         node_alloc_bad,
    output logic                         node_alloc_fixed,
    output logic                         node_alloc_failed,
    output alloc_node_t                  node_alloc_fix,
    output logic                         node_alloc_corrected
);

  logic [CODEWORD_BITS-1:0] message;

  assign message = alloc_node[CODEWORD_BITS-1:0];

  // Check bytes
  always_comb begin
    for (int check_bit = 0; check_bit < CHECK_BITS; check_bit++) begin
      node_alloc_check[check_bit] = ^(message & rga_integ_table_pkg::RS_CHECK_MASK[check_bit]);
    end
  end

  assign node_alloc_bad = (node_alloc_check != alloc_node.check);

  // Blind decode
  logic decode_out;
  logic [CODEWORD_BITS-1:0] decode_data;
  rs_status_e decode_status;

  rga_integ_rsdec decoder (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (alloc_node_verify && node_alloc_bad),
      .in_codeword     ({alloc_node.check, message}),
      .in_group        ('0),
      .in_erase        (1'b0),
      .in_device       ('0),
      .in_side         (1'b0),
      .out_valid       (decode_out),
      .out_data        (decode_data),
      .out_status      (decode_status),
      .out_count       (),
      .out_device_valid(),
      .out_device      (),
      .out_side        ()
  );

  assign node_alloc_fixed = decode_out && (decode_status != RS_UNCORRECTABLE);
  assign node_alloc_failed = decode_out && (decode_status == RS_UNCORRECTABLE);
  assign node_alloc_corrected = node_alloc_fixed;

  always_comb begin
    node_alloc_fix = alloc_node;
    node_alloc_fix[CODEWORD_BITS-1:0] = decode_data;
  end

endmodule
