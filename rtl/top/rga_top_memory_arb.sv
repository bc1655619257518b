// Round-robin pick of one requester, starting after the last one granted
module rga_top_memory_arb #(
    parameter int unsigned REQUESTERS = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] arb_request,
    input  logic                  arb_advance,
    output logic [REQUESTERS-1:0] arb_grant
);

  logic [REQUESTERS-1:0] mask_q;
  logic [REQUESTERS-1:0] masked_request;
  logic [REQUESTERS-1:0] masked_grant;
  logic [REQUESTERS-1:0] plain_grant;

  // Requesters above the last grant first, then from the bottom
  assign masked_request = arb_request & mask_q;

  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int index = REQUESTERS - 1; index >= 0; index--) begin
      if (masked_request[index]) begin
        masked_grant = REQUESTERS'(1) << index;
      end
      if (arb_request[index]) begin
        plain_grant = REQUESTERS'(1) << index;
      end
    end
  end

  assign arb_grant = (masked_request != '0) ? masked_grant : plain_grant;

  // Mask keeps every requester above the one just granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (arb_advance && (arb_request != '0)) begin
      for (int index = 0; index < REQUESTERS; index++) begin
        mask_q[index] <= 1'b0;
        for (int lower = 0; lower < index; lower++) begin
          if (arb_grant[lower]) begin
            mask_q[index] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
