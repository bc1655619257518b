// Deflate decoder: one or more independent lanes, each decoding one chunk while
// it builds the next chunk's tables, and a format-error count over all of them
module rga_infl
  import rga_infl_pkg::*;
#(
    parameter  rga_pkg::rga_cfg_t CFG   = rga_pkg::CFG_DEFAULT,
    localparam int unsigned       LANES = CFG.deflate_lanes
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 disp_infl_job_valid     [LANES],
    output logic                                                 infl_disp_job_ready     [LANES],
    input  rga_lzd_pkg::lzd_job_t                                disp_infl_job           [LANES],
    input  logic                                                 integ_infl_beat_valid   [LANES],
    output logic                                                 infl_integ_beat_ready   [LANES],
    input  rga_pkg::dec_beat_t                                   integ_infl_beat         [LANES],
    input  logic                                                 integ_infl_verdict_valid[LANES],
    input  rga_pkg::seg_verdict_t                                integ_infl_verdict      [LANES],
    input  logic                                                 ecc_infl_failing_valid  [LANES],
    input  seg_t                                                 ecc_infl_failing_seg    [LANES],
    output logic                                                 infl_host_line_valid    [LANES],
    input  logic                                                 host_infl_line_ready    [LANES],
    output rga_pkg::dec_line_t                                   infl_host_line          [LANES],
    output logic                                                 infl_pbuf_fill_valid    [LANES],
    input  logic                                                 pbuf_infl_fill_ready    [LANES],
    output rga_lzd_pkg::lzd_fill_line_t                          infl_pbuf_fill          [LANES],
    output logic                                                 infl_disp_job_done      [LANES],
    output logic                        [ FORMAT_INCR_WIDTH-1:0] infl_csr_format_incr,
    output logic                        [FORMAT_COUNT_WIDTH-1:0] infl_csr_format_errors,
    output fmt_error_e                                           infl_csr_format_kind
);

  logic [LANES-1:0] lane_format_error;
  fmt_error_e lane_format_error_kind[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rga_infl_lane lane_decoder (
        .clk(clk),
        .rst_n(rst_n),
        .disp_lane_job_valid(disp_infl_job_valid[lane]),
        .lane_disp_job_ready(infl_disp_job_ready[lane]),
        .disp_lane_job(disp_infl_job[lane]),
        .integ_lane_beat_valid(integ_infl_beat_valid[lane]),
        .lane_integ_beat_ready(infl_integ_beat_ready[lane]),
        .integ_lane_beat(integ_infl_beat[lane]),
        .integ_lane_verdict_valid(integ_infl_verdict_valid[lane]),
        .integ_lane_verdict(integ_infl_verdict[lane]),
        .ecc_lane_failing_valid(ecc_infl_failing_valid[lane]),
        .ecc_lane_failing_seg(ecc_infl_failing_seg[lane]),
        .lane_host_line_valid(infl_host_line_valid[lane]),
        .host_lane_line_ready(host_infl_line_ready[lane]),
        .lane_host_line(infl_host_line[lane]),
        .lane_pbuf_fill_valid(infl_pbuf_fill_valid[lane]),
        .pbuf_lane_fill_ready(pbuf_infl_fill_ready[lane]),
        .lane_pbuf_fill(infl_pbuf_fill[lane]),
        .lane_disp_job_done(infl_disp_job_done[lane]),
        .lane_format_error(lane_format_error[lane]),
        .lane_format_error_kind(lane_format_error_kind[lane])
    );
  end

  // Format errors, saturating
  logic [FORMAT_COUNT_WIDTH-1:0] error_sum;

  always_comb begin
    error_sum = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      error_sum = error_sum + FORMAT_COUNT_WIDTH'(lane_format_error[lane]);
    end
  end

  // Kind of the latest format error, lowest lane first
  fmt_error_e error_kind;

  always_comb begin
    error_kind = FMT_NONE;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_format_error[lane]) begin
        error_kind = lane_format_error_kind[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      infl_csr_format_incr   <= '0;
      infl_csr_format_errors <= '0;
      infl_csr_format_kind   <= FMT_NONE;
    end else begin
      if (lane_format_error != '0) begin
        infl_csr_format_kind <= error_kind;
      end
      infl_csr_format_incr <= FORMAT_INCR_WIDTH'(error_sum);
      if ((lane_format_error != '0) && (infl_csr_format_errors != '1)) begin
        infl_csr_format_errors <= infl_csr_format_errors + error_sum;
      end
    end
  end

endmodule
