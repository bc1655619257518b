// RS decoder latency and result checks
module rga_integ_rsdec_checker
  import rga_integ_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            out_valid,
    input rs_status_e                      out_status,
    input logic       [RS_COUNT_WIDTH-1:0] out_count,
    input logic                            out_device_valid,
    input logic       [  DEVICE_WIDTH-1:0] out_device
);

  localparam int unsigned LATENCY = RS_BM_STAGES + 4;

  logic [LATENCY-1:0] issued_q;

  // Track issues through reset, since the pipeline valids clear with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[LATENCY-2:0], in_valid};
    end
  end

  fixed_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == issued_q[LATENCY-1]);

  status_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_status != 2'd3);

  clean_means_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status != RS_CORRECTED |-> out_count == '0 && !out_device_valid);

  count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_count <= RS_COUNT_WIDTH'(RS_ROOTS));

  device_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_device_valid |-> out_device < DEVICE_WIDTH'(rga_pkg::DEVICES));

endmodule
