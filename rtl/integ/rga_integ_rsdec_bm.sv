// Two steps of inversionless Berlekamp-Massey per stage. The discrepancy is
// the low term of the running product, so each step is one multiply deep.
// In erasure mode the locator is already known and the stage only delays it.
module rga_integ_rsdec_bm
  import rga_integ_pkg::*;
#(
    parameter int unsigned FIRST_STEP = 0,
    parameter int unsigned STEPS = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  rs_bm_state_t in_state,
    input  rs_carry_t    in_carry,
    output logic         out_valid,
    output rs_bm_state_t out_state,
    output rs_carry_t    out_carry
);

  rs_bm_state_t state_next;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int unsigned STEP_INDEX = FIRST_STEP + step;

    rs_bm_state_t step_in;
    rs_bm_state_t step_out;
    gf_t discrepancy;
    logic grow;

    if (step == 0) begin : g_first
      assign step_in = in_state;
    end else begin : g_next
      assign step_in = g_step[step-1].step_out;
    end

    assign discrepancy = step_in.delta[0];
    assign grow = (discrepancy != '0) && ({step_in.length, 1'b0} <= 6'(STEP_INDEX));

    // Step r leaves the locator at degree r + 1 or less and needs the
    // product only up to term 15 - r, so the terms beyond are not computed.
    always_comb begin
      step_out = step_in;

      // Locator and discrepancy product
      for (int index = 0; index <= STEP_INDEX + 1 && index < RS_LOCATOR_TERMS; index++) begin
        step_out.locator[index] = gf_mul(step_in.gamma, step_in.locator[index]) ^
            ((index == 0) ? '0 : gf_mul(discrepancy, step_in.previous[index-1]));
      end
      for (int index = 0; index < RS_ROOTS - STEP_INDEX; index++) begin
        step_out.delta[index] = gf_mul(step_in.theta[index], discrepancy) ^
            ((index == RS_ROOTS - 1) ? '0 : gf_mul(step_in.gamma, step_in.delta[index+1]));
      end

      // Previous locator, either this one or shifted by one step
      if (grow) begin
        step_out.previous = step_in.locator;
        for (int index = 0; index < RS_ROOTS - STEP_INDEX; index++) begin
          step_out.theta[index] = (index == RS_ROOTS - 1) ? '0 : step_in.delta[index+1];
        end
        step_out.gamma  = discrepancy;
        step_out.length = RS_COUNT_WIDTH'(STEP_INDEX + 1) - step_in.length;
      end else begin
        step_out.previous = {step_in.previous[RS_LOCATOR_TERMS-2:0], 8'h00};
      end
    end
  end

  assign state_next = in_carry.erase ? in_state : g_step[STEPS-1].step_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_state <= state_next;
      out_carry <= in_carry;
    end
  end

endmodule
