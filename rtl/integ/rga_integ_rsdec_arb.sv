// Round-robin pass arbiter of the shared RS decoder. The owner keeps the
// grant while its slot holds a codeword, for at most PASS_CODEWORDS grants in
// a row, and then the grant moves to the next requester with a codeword.
// A waiting requester is therefore granted within (REQUESTERS - 1) *
// PASS_CODEWORDS cycles.
module rga_integ_rsdec_arb #(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned PASS_CODEWORDS = 16,
    localparam int unsigned USER_WIDTH = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] slot_arb_valid,
    output logic [REQUESTERS-1:0] arb_slot_grant,
    output logic                  arb_issue_valid,
    output logic [USER_WIDTH-1:0] arb_issue_user
);

  localparam int unsigned COUNT_WIDTH = $clog2(PASS_CODEWORDS + 1);

  typedef logic [USER_WIDTH-1:0] user_t;

  user_t owner_q;
  logic [COUNT_WIDTH-1:0] pass_count_q;
  logic hold;
  logic found;
  user_t pick;
  user_t winner;
  int unsigned candidate;

  assign hold = slot_arb_valid[owner_q] && (pass_count_q != COUNT_WIDTH'(PASS_CODEWORDS));

  // Next requester after the owner, the owner itself last
  always_comb begin
    found = 1'b0;
    pick  = owner_q;
    for (int step = REQUESTERS; step >= 1; step--) begin
      candidate = 32'(owner_q) + 32'(step);
      if (candidate >= REQUESTERS) begin
        candidate = candidate - REQUESTERS;
      end
      if (slot_arb_valid[candidate]) begin
        found = 1'b1;
        pick  = user_t'(candidate);
      end
    end
  end

  assign winner = hold ? owner_q : pick;
  assign arb_issue_valid = hold || found;
  assign arb_issue_user = winner;

  always_comb begin
    arb_slot_grant = '0;
    if (arb_issue_valid) begin
      arb_slot_grant[winner] = 1'b1;
    end
  end

  // Pass bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q      <= '0;
      pass_count_q <= '0;
    end else if (hold) begin
      pass_count_q <= pass_count_q + 1'b1;
    end else if (found) begin
      owner_q      <= pick;
      pass_count_q <= COUNT_WIDTH'(1);
    end
  end

endmodule
