// Inline-ECC check of free-list node stripes. One encoder over the node
// register gives the check bytes of a spilled node and the expected check
// bytes of a refilled one. A refilled node whose check bytes differ takes
// one blind pass through the shared RS decoder.
module rga_alloc_node
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_alloc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  alloc_node_t                    alloc_node,
    output logic        [  CHECK_BITS-1:0] node_alloc_check,
    input  logic                           alloc_node_verify,
    output logic                           node_alloc_bad,
    output logic                           node_alloc_fixed,
    output logic                           node_alloc_failed,
    output alloc_node_t                    node_alloc_fix,
    output logic                           node_alloc_device_valid,
    output logic        [DEVICE_WIDTH-1:0] node_alloc_device,
    output logic                           node_rsdec_valid,
    input  logic                           rsdec_node_ready,
    output rs_request_t                    node_rsdec_request,
    input  logic                           rsdec_node_valid,
    input  rs_result_t                     rsdec_node_result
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
  localparam int unsigned DATA_DEVICES = CODEWORD_DATA_BYTES / DEVICE_BYTES;
  localparam int unsigned DEVICE_BITS = DEVICE_BYTES * 8;

  logic decode_out;
  logic [CODEWORD_BITS-1:0] decode_data;
  rs_status_e decode_status;
  logic [DEVICE_WIDTH-1:0] decode_device;
  logic low_device_changed;
  logic request_q;

  // The allocator holds the node register until the result is back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else if (alloc_node_verify && node_alloc_bad) begin
      request_q <= 1'b1;
    end else if (rsdec_node_ready) begin
      request_q <= 1'b0;
    end
  end

  assign node_rsdec_valid = request_q;
  assign node_rsdec_request.codeword = {alloc_node.check, message};
  assign node_rsdec_request.group = '0;
  assign node_rsdec_request.erase = 1'b0;
  assign node_rsdec_request.device = '0;
  assign node_rsdec_request.tag = '0;

  assign decode_out = rsdec_node_valid;
  assign decode_data = rsdec_node_result.data;
  assign decode_status = rsdec_node_result.status;
  assign decode_device = rsdec_node_result.device;
  assign node_alloc_device_valid = rsdec_node_result.device_valid;

  assign node_alloc_fixed = decode_out && (decode_status != RS_UNCORRECTABLE);
  assign node_alloc_failed = decode_out && (decode_status == RS_UNCORRECTABLE);

  always_comb begin
    node_alloc_fix = alloc_node;
    node_alloc_fix[CODEWORD_BITS-1:0] = decode_data;
  end

  // Device of a correction
  // The decoder numbers devices as in the first codeword group of the
  // disaggregated layout, which puts check bytes on devices 0 and 1. A node
  // keeps them on devices 8 and 9, so a device 0 or 1 whose data bytes came
  // out unchanged is moved up by eight.
  assign low_device_changed = decode_device[0] ?
      (decode_data[DEVICE_BITS+:DEVICE_BITS] != message[DEVICE_BITS+:DEVICE_BITS]) :
      (decode_data[0+:DEVICE_BITS] != message[0+:DEVICE_BITS]);

  assign node_alloc_device = ((decode_device < DEVICE_WIDTH'(2)) && !low_device_changed) ?
      decode_device + DEVICE_WIDTH'(DATA_DEVICES) : decode_device;

endmodule
