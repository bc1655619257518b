// The one RS decoder of the block, shared by every subchannel's segment
// correction, the map-table check, the free-list node check and scrub. Each
// requester hands a codeword to a one-entry slot of its own, the pass
// arbiter picks one slot a cycle into an issue register, and the result
// comes back with the requester's tag 14 cycles after the handshake when
// nobody else is waiting.
module rga_integ_rsdec_share
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter int unsigned REQUESTERS = CFG_DEFAULT.subchannels + RS_USERS_EXTRA,
    parameter int unsigned PASS_CODEWORDS = RS_PASS_CODEWORDS,
    localparam int unsigned USER_WIDTH = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [REQUESTERS-1:0] user_rsdec_valid,
    output logic        [REQUESTERS-1:0] rsdec_user_ready,
    input  rs_request_t [REQUESTERS-1:0] user_rsdec_request,
    output logic        [REQUESTERS-1:0] rsdec_user_valid,
    output rs_result_t                   rsdec_user_result
);

  typedef logic [USER_WIDTH-1:0] user_t;

  typedef struct packed {
    user_t   user;
    rs_tag_t tag;
  } share_side_t;

  // Requester slots
  logic [REQUESTERS-1:0] slot_valid_q;
  rs_request_t [REQUESTERS-1:0] slot_q;
  logic [REQUESTERS-1:0] slot_grant;

  logic live_q;

  // Slots take nothing during reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign rsdec_user_ready = {REQUESTERS{live_q}} & (~slot_valid_q | slot_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int user = 0; user < REQUESTERS; user++) begin
        if (rsdec_user_ready[user]) begin
          slot_valid_q[user] <= user_rsdec_valid[user];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int user = 0; user < REQUESTERS; user++) begin
      if (user_rsdec_valid[user] && rsdec_user_ready[user]) begin
        slot_q[user] <= user_rsdec_request[user];
      end
    end
  end

  // Pass arbitration
  logic  arb_issue_valid;
  user_t arb_issue_user;

  rga_integ_rsdec_arb #(
      .REQUESTERS(REQUESTERS),
      .PASS_CODEWORDS(PASS_CODEWORDS)
  ) arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .slot_arb_valid(slot_valid_q),
      .arb_slot_grant(slot_grant),
      .arb_issue_valid(arb_issue_valid),
      .arb_issue_user(arb_issue_user)
  );

  // Issue register
  // The slot mux is registered ahead of the decoder because its first stage
  // is the 640-bit syndrome tree.
  logic issue_valid_q;
  rs_request_t issue_request_q;
  user_t issue_user_q;
  share_side_t issue_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= arb_issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_issue_valid) begin
      issue_request_q <= slot_q[arb_issue_user];
      issue_user_q    <= arb_issue_user;
    end
  end

  assign issue_side.user = issue_user_q;
  assign issue_side.tag  = issue_request_q.tag;

  // Decoder
  logic decode_out_valid;
  share_side_t decode_out_side;

  rga_integ_rsdec #(
      .side_t(share_side_t)
  ) decoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid_q),
      .in_codeword(issue_request_q.codeword),
      .in_group(issue_request_q.group),
      .in_erase(issue_request_q.erase),
      .in_device(issue_request_q.device),
      .in_side(issue_side),
      .out_valid(decode_out_valid),
      .out_data(rsdec_user_result.data),
      .out_status(rsdec_user_result.status),
      .out_count(rsdec_user_result.count),
      .out_device_valid(rsdec_user_result.device_valid),
      .out_device(rsdec_user_result.device),
      .out_side(decode_out_side)
  );

  assign rsdec_user_result.tag = decode_out_side.tag;

  always_comb begin
    rsdec_user_valid = '0;
    if (decode_out_valid) begin
      rsdec_user_valid[decode_out_side.user] = 1'b1;
    end
  end

endmodule
