// Pages the hazard table placed in the last cycles, still at stages A to C
module rga_host_hazard_window
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  lane_window_read_place_h,
    input  page_t lane_window_read_page_h,
    input  logic  lane_window_op_issue_h,
    input  page_t lane_window_op_page_h,
    input  page_t lane_window_candidate_page_h,
    input  page_t engine_window_zero_page,
    output logic  window_lane_recent_h,
    output logic  window_engine_zero_recent_h
);

  logic [PIPE_STAGES-1:0] recent_read_q;
  logic [PIPE_STAGES-1:0] recent_op_q;
  page_t recent_read_page_q[PIPE_STAGES];
  page_t recent_op_page_q[PIPE_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_read_q <= '0;
      recent_op_q   <= '0;
    end else begin
      recent_read_q <= {recent_read_q[PIPE_STAGES-2:0], lane_window_read_place_h};
      recent_op_q   <= {recent_op_q[PIPE_STAGES-2:0], lane_window_op_issue_h};
    end
  end

  always_ff @(posedge clk) begin
    recent_read_page_q[0] <= lane_window_read_page_h;
    recent_op_page_q[0]   <= lane_window_op_page_h;
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      recent_read_page_q[stage] <= recent_read_page_q[stage-1];
      recent_op_page_q[stage]   <= recent_op_page_q[stage-1];
    end
  end

  // Drop check
  // A clean frame is dropped only when nothing of its page is in flight
  // behind stage H, including a read placed in this cycle, because those
  // requests may still look at the frame.
  always_comb begin
    window_lane_recent_h = lane_window_read_place_h &&
        (lane_window_read_page_h == lane_window_candidate_page_h);
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if ((recent_read_q[stage] && (recent_read_page_q[stage] == lane_window_candidate_page_h)) ||
          (recent_op_q[stage] && (recent_op_page_q[stage] == lane_window_candidate_page_h))) begin
        window_lane_recent_h = 1'b1;
      end
    end
  end

  // Zero-range check
  // A zero-range step drops the frame at stage A, which the page buffer can
  // only take once no write of the page is left in its B and C stages. We
  // wait for the recent ops of the page here, from registers only, so the
  // page buffer never has to refuse the drop.
  always_comb begin
    window_engine_zero_recent_h = 1'b0;
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if (recent_op_q[stage] && (recent_op_page_q[stage] == engine_window_zero_page)) begin
        window_engine_zero_recent_h = 1'b1;
      end
    end
  end

endmodule
