// Shared decoder arbitration and slot checks
module rga_integ_rsdec_share_checker #(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned PASS_CODEWORDS = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] user_rsdec_valid,
    input logic [REQUESTERS-1:0] rsdec_user_ready,
    input logic [REQUESTERS-1:0] rsdec_user_valid,
    input logic [REQUESTERS-1:0] slot_valid_q,
    input logic [REQUESTERS-1:0] slot_grant
);

  localparam int unsigned WAIT_BOUND = (REQUESTERS - 1) * PASS_CODEWORDS;

  grant_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_grant));

  grant_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_grant & ~slot_valid_q) == '0);

  // Work conserving: some slot is granted whenever one holds a codeword
  grant_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid_q != '0) |-> (slot_grant != '0));

  for (genvar user = 0; user < REQUESTERS; user++) begin : gen_user
    int unsigned wait_q;
    int unsigned inflight_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 0;
      end else if (slot_valid_q[user] && !slot_grant[user]) begin
        wait_q <= wait_q + 1;
      end else begin
        wait_q <= 0;
      end
    end

    // Codewords accepted from this requester and not yet answered
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= 0;
      end else begin
        inflight_q <= inflight_q + 32'(user_rsdec_valid[user] && rsdec_user_ready[user]) -
            32'(rsdec_user_valid[user]);
      end
    end

    wait_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_BOUND);

    result_expected_a :
    assert property (@(posedge clk) disable iff (!rst_n) rsdec_user_valid[user] |-> inflight_q != 0);
  end

endmodule
