// Competing requester on the shared RS decoder for unit testbenches
module tb_rsdec_rival
  import rga_integ_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    output logic        rival_rsdec_valid,
    input  logic        rsdec_rival_ready,
    output rs_request_t rival_rsdec_request,
    input  logic        rsdec_rival_valid,
    input  rs_result_t  rsdec_rival_result,
    output int unsigned rival_sent,
    output int unsigned rival_received
);

  // Bursts of 1 to 40 random codewords with 0 to 40 idle cycles between,
  // so the other requester meets both a busy and an idle decoder
  int unsigned burst_left;
  int unsigned idle_left;

  function automatic rs_request_t random_request(int unsigned number);
    rs_request_t request;
    for (int word = 0; word < RS_SYMBOLS * 8 / 32; word++) begin
      request.codeword[word*32+:32] = $urandom;
    end
    request.group  = RS_GROUP_WIDTH'($urandom_range(4));
    request.erase  = $urandom_range(1) != 0;
    request.device = DEVICE_WIDTH'($urandom_range(9));
    request.tag    = rs_tag_t'(number);
    return request;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rival_rsdec_valid <= 1'b0;
      rival_sent = 0;
      burst_left = 0;
      idle_left  = 0;
    end else begin
      if (rival_rsdec_valid && rsdec_rival_ready) begin
        rival_sent++;
      end
      if (!rival_rsdec_valid || rsdec_rival_ready) begin
        if (burst_left == 0 && idle_left == 0) begin
          burst_left = $urandom_range(1, 40);
          idle_left  = $urandom_range(0, 40);
        end
        if (enable && burst_left != 0) begin
          rival_rsdec_valid   <= 1'b1;
          rival_rsdec_request <= random_request(rival_sent);
          burst_left--;
        end else begin
          rival_rsdec_valid <= 1'b0;
          if (idle_left != 0) begin
            idle_left--;
          end else begin
            burst_left = 0;
          end
        end
      end
    end
  end

  // Results come back in order, each with its own tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rival_received <= 0;
    end else if (rsdec_rival_valid) begin
      if (rsdec_rival_result.tag != rs_tag_t'(rival_received)) begin
        $fatal(1, "tb_rsdec_rival: result tag %0d, expected %0d", rsdec_rival_result.tag,
               rs_tag_t'(rival_received));
      end
      rival_received <= rival_received + 1;
    end
  end

endmodule
