// Two-entry register slice on one valid/ready handshake. The output and the
// ready going back both come from flops, so neither side's logic meets the
// other's in one cycle.
module rga_top_skid #(
    parameter type data_t = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  logic  main_valid_q;
  data_t main_q;
  logic  skid_valid_q;
  data_t skid_q;
  logic  take;
  logic  main_load;

  assign in_ready  = !skid_valid_q;
  assign take      = in_valid && !skid_valid_q;
  assign main_load = !main_valid_q || out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= skid_valid_q || take;
      skid_valid_q <= 1'b0;
    end else if (take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load && (skid_valid_q || take)) begin
      main_q <= skid_valid_q ? skid_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!main_load && take) begin
      skid_q <= in_data;
    end
  end

  assign out_valid = main_valid_q;
  assign out_data  = main_q;

endmodule
