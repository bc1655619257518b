// Read-side job reports: one status per job, one ECC-fetch request and CRC
// log entry per failing segment, and the fail counter. The ECC slots count
// units from the splitter on, so the request queue can never overflow.
module rga_integ_rd_report
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter  sub_t        SUB                = '0,
    localparam int unsigned REPORT_COUNT_WIDTH = $clog2(RD_REPORT_DEPTH + 1),
    localparam int unsigned ECC_COUNT_WIDTH    = $clog2(RD_ECC_DEPTH + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                job_pop,
    input  logic                                ecc_take,
    input  logic                                check_valid,
    input  logic                                check_pass,
    input  unit_meta_t                          check_meta,
    output logic       [REPORT_COUNT_WIDTH-1:0] jobs_open_q,
    output logic       [   ECC_COUNT_WIDTH-1:0] ecc_room_q,
    output logic                                ecc_push,
    output logic                                ecc_fifo_in_ready,
    output logic       [   ECC_COUNT_WIDTH-1:0] ecc_fifo_count,
    output logic                                status_push,
    output logic                                status_fifo_in_ready,
    output logic                                integ_chan_ecc_valid,
    input  logic                                integ_chan_ecc_ready,
    output ecc_fetch_t                          integ_chan_ecc,
    output logic                                integ_dispatch_status_valid,
    input  logic                                integ_dispatch_status_ready,
    output rd_status_t                          integ_dispatch_status,
    output logic                                integ_csr_log_valid,
    output crc_log_t                            integ_csr_log,
    output logic       [                  15:0] integ_csr_crc_fail_count
);

  logic job_failed_q;
  ecc_fetch_t ecc_entry;
  rd_status_t status_entry;
  logic ecc_give;
  logic ecc_pop;
  logic [REPORT_COUNT_WIDTH-1:0] status_fifo_count;
  logic status_pop;
  logic [15:0] fail_count_q;

  // Job reports, one status per job and one ECC request per failing segment.
  // A resent job's failures are final and fetch nothing.
  assign ecc_push = check_valid && !check_pass && !check_meta.pass.resend;
  assign status_push = check_valid && check_meta.job_last;
  assign ecc_entry.kind = check_meta.kind;
  assign ecc_entry.tag = check_meta.tag;
  assign ecc_entry.seg = check_meta.seg;
  assign ecc_entry.seg_stripe = check_meta.seg_stripe;
  assign ecc_entry.seg_lane = check_meta.seg_lane;
  assign ecc_entry.seg_bytes = check_meta.seg_bytes;
  assign ecc_entry.first_stripe = check_meta.first_stripe;
  assign ecc_entry.slab = check_meta.slab;
  assign ecc_entry.correct = check_meta.pass.correct;
  assign ecc_entry.job = check_meta.job;
  assign status_entry.kind = check_meta.kind;
  assign status_entry.tag = check_meta.tag;
  assign status_entry.error = job_failed_q || !check_pass;
  assign status_entry.pass = check_meta.pass;
  assign status_entry.end_stripe = check_meta.seg_stripe;
  assign status_entry.end_lane = check_meta.seg_lane;
  assign status_entry.end_bytes = check_meta.seg_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_failed_q <= 1'b0;
      fail_count_q <= '0;
      jobs_open_q  <= '0;
    end else begin
      if (check_valid) begin
        job_failed_q <= !check_meta.job_last && (job_failed_q || !check_pass);
      end
      if (ecc_push && (fail_count_q != '1)) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
      if (job_pop != status_pop) begin
        jobs_open_q <= job_pop ? jobs_open_q + 1'b1 : jobs_open_q - 1'b1;
      end
    end
  end

  // A unit takes an ECC slot when it enters the check and gives it back
  // once it passes or its request has left, so a burst of failing
  // segments stalls the splitter instead of overflowing the queue.
  assign ecc_pop  = integ_chan_ecc_valid && integ_chan_ecc_ready;
  assign ecc_give = check_valid && (check_pass || check_meta.pass.resend);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_room_q <= ECC_COUNT_WIDTH'(RD_ECC_DEPTH);
    end else if (ecc_take || ecc_give || ecc_pop) begin
      ecc_room_q <= ecc_room_q - ECC_COUNT_WIDTH'(ecc_take) + ECC_COUNT_WIDTH'(ecc_give) +
          ECC_COUNT_WIDTH'(ecc_pop);
    end
  end

  rga_fifo #(
      .DEPTH (RD_ECC_DEPTH),
      .data_t(ecc_fetch_t)
  ) ecc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ecc_push),
      .in_ready(ecc_fifo_in_ready),
      .in_data(ecc_entry),
      .out_valid(integ_chan_ecc_valid),
      .out_ready(integ_chan_ecc_ready),
      .out_data(integ_chan_ecc),
      .fifo_count(ecc_fifo_count)
  );

  rga_fifo #(
      .DEPTH (RD_REPORT_DEPTH),
      .data_t(rd_status_t)
  ) status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(status_push),
      .in_ready(status_fifo_in_ready),
      .in_data(status_entry),
      .out_valid(integ_dispatch_status_valid),
      .out_ready(integ_dispatch_status_ready),
      .out_data(integ_dispatch_status),
      .fifo_count(status_fifo_count)
  );

  assign status_pop = integ_dispatch_status_valid && integ_dispatch_status_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_csr_log_valid <= 1'b0;
    end else begin
      integ_csr_log_valid <= ecc_push;
    end
  end

  always_ff @(posedge clk) begin
    if (ecc_push) begin
      integ_csr_log.kind       <= check_meta.kind;
      integ_csr_log.sub        <= SUB;
      integ_csr_log.stripe     <= check_meta.seg_stripe;
      integ_csr_log.seg        <= check_meta.seg;
      integ_csr_log.event_kind <= ERR_EVENT_CRC;
      integ_csr_log.device     <= ERR_DEVICE_NONE;
      integ_csr_log.codewords  <= '0;
    end
  end

  assign integ_csr_crc_fail_count = fail_count_q;

endmodule
