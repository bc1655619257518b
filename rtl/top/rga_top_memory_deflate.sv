// Deflate decoder pool: the rga_infl decoders and their lanes, one slot per
// lane. A lane can hold a current job and a next one. The slot reports itself
// free to the dispatcher whenever its lane could take a job and no job waits
// in the slot's register, so a busy lane gets its next job once the current
// one has all its beats and final verdicts. Tickets go back as the lane ends
// each job, and the slots' lines share one host output and one fill output,
// lowest slot first, where a line that waits keeps its output until taken.
module rga_top_memory_deflate
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG           = CFG_DEFAULT,
    localparam int unsigned LANES         = CFG.deflate_lanes,
    localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes
) (
    input logic clk,
    input logic rst_n,
    // Assignment with its table entry
    input logic jobs_deflate_valid,
    input decoder_t jobs_deflate_slot,
    input ticket_t jobs_deflate_ticket,
    input ticket_entry_t jobs_deflate_entry,
    // Slot state for the crossbar
    output logic [DEFLATE_SLOTS-1:0] deflate_xbar_open,
    output ticket_t deflate_xbar_ticket[DEFLATE_SLOTS],
    // Beats and verdicts from the crossbar
    input logic xbar_infl_beat_valid[DEFLATE_SLOTS],
    output logic infl_xbar_beat_ready[DEFLATE_SLOTS],
    input dec_beat_t xbar_infl_beat[DEFLATE_SLOTS],
    input logic xbar_infl_verdict_valid[DEFLATE_SLOTS],
    input seg_verdict_t xbar_infl_verdict[DEFLATE_SLOTS],
    // Failing segments from the error paths
    input logic ecc_deflate_failing_valid[CFG.subchannels],
    input ticket_t ecc_deflate_failing_ticket[CFG.subchannels],
    input rga_integ_pkg::seg_index_t ecc_deflate_failing_seg[CFG.subchannels],
    // Slot and ticket back
    output logic [DEFLATE_SLOTS-1:0] deflate_disp_done,
    output logic deflate_jobs_release,
    output ticket_t deflate_jobs_ticket,
    // Lines
    output logic deflate_host_line_valid,
    input logic host_deflate_line_ready,
    output dec_line_t deflate_host_line,
    output logic deflate_fill_line_valid,
    input logic fill_deflate_line_ready,
    output rga_lzd_pkg::lzd_fill_line_t deflate_fill_line,
    // Format errors
    output rga_csr_pkg::csr_incr_t deflate_csr_format_incr
);

  localparam int unsigned SLOT_WIDTH = (DEFLATE_SLOTS > 1) ? $clog2(DEFLATE_SLOTS) : 1;

  logic [DEFLATE_SLOTS-1:0] pending_q;
  logic [DEFLATE_SLOTS-1:0] claimed_q;
  logic [DEFLATE_SLOTS-1:0] current_q;
  logic [DEFLATE_SLOTS-1:0] next_q;
  logic [DEFLATE_SLOTS-1:0] ended_q;
  logic [DEFLATE_SLOTS-1:0] offer;
  ticket_t current_ticket_q[DEFLATE_SLOTS];
  ticket_t next_ticket_q[DEFLATE_SLOTS];
  ticket_t ended_ticket_q[DEFLATE_SLOTS];
  rga_lzd_pkg::lzd_job_t job_q[DEFLATE_SLOTS];
  logic release_found;
  logic [SLOT_WIDTH-1:0] release_slot;
  logic slot_host_valid[DEFLATE_SLOTS];
  logic slot_host_ready[DEFLATE_SLOTS];
  dec_line_t slot_host_line[DEFLATE_SLOTS];
  logic slot_fill_valid[DEFLATE_SLOTS];
  logic slot_fill_ready[DEFLATE_SLOTS];
  rga_lzd_pkg::lzd_fill_line_t slot_fill_line[DEFLATE_SLOTS];
  logic job_valid[DEFLATE_SLOTS];
  logic job_ready[DEFLATE_SLOTS];
  logic job_done[DEFLATE_SLOTS];
  logic failing_valid_q[DEFLATE_SLOTS];
  rga_integ_pkg::seg_index_t failing_seg_q[DEFLATE_SLOTS];
  rga_lzd_pkg::lzd_job_t job[DEFLATE_SLOTS];
  logic [rga_infl_pkg::FORMAT_INCR_WIDTH-1:0] decoder_format_incr[CFG.deflate_decoders];

  // Slots. The crossbar routes by the ticket of the job assigned last,
  // because the job before it has no beat or verdict still to come.
  for (genvar slot = 0; slot < DEFLATE_SLOTS; slot++) begin : g_slot
    logic assign_here;
    logic take;
    logic finish;

    assign assign_here = jobs_deflate_valid && (SLOT_WIDTH'(jobs_deflate_slot) == SLOT_WIDTH'(slot));
    assign take = pending_q[slot] && job_ready[slot];
    assign finish = deflate_jobs_release && (SLOT_WIDTH'(release_slot) == SLOT_WIDTH'(slot));
    assign offer[slot] = claimed_q[slot] && !pending_q[slot] && job_ready[slot];
    assign job_valid[slot] = pending_q[slot];
    assign job[slot] = job_q[slot];
    assign deflate_xbar_open[slot] = pending_q[slot] || current_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[slot] <= 1'b0;
        claimed_q[slot] <= 1'b0;
        current_q[slot] <= 1'b0;
        next_q[slot] <= 1'b0;
        ended_q[slot] <= 1'b0;
        deflate_xbar_ticket[slot] <= '0;
        current_ticket_q[slot] <= '0;
        next_ticket_q[slot] <= '0;
        ended_ticket_q[slot] <= '0;
      end else begin
        if (assign_here) begin
          pending_q[slot] <= 1'b1;
          claimed_q[slot] <= 1'b1;
          deflate_xbar_ticket[slot] <= jobs_deflate_ticket;
        end else begin
          if (take) begin
            pending_q[slot] <= 1'b0;
          end
          if (offer[slot]) begin
            claimed_q[slot] <= 1'b0;
          end
        end

        // The lane takes a job while idle or as its next one, and never in
        // the cycle it ends one
        if (take && !current_q[slot]) begin
          current_q[slot] <= 1'b1;
          current_ticket_q[slot] <= deflate_xbar_ticket[slot];
        end else if (take) begin
          next_q[slot] <= 1'b1;
          next_ticket_q[slot] <= deflate_xbar_ticket[slot];
        end else if (job_done[slot]) begin
          current_q[slot] <= next_q[slot];
          current_ticket_q[slot] <= next_ticket_q[slot];
          next_q[slot] <= 1'b0;
        end

        if (job_done[slot]) begin
          ended_q[slot] <= 1'b1;
          ended_ticket_q[slot] <= current_ticket_q[slot];
        end else if (finish) begin
          ended_q[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (assign_here) begin
        job_q[slot] <= jobs_deflate_entry.decode;
      end
    end

    // A failing segment goes to the slot only when it names the lane's
    // current job. One of a next job is left to its verdict.
    logic failing_found;
    rga_integ_pkg::seg_index_t failing_seg;

    always_comb begin
      failing_found = 1'b0;
      failing_seg   = '0;
      for (int sub = 0; sub < int'(CFG.subchannels); sub++) begin
        if (ecc_deflate_failing_valid[sub] &&
            (ecc_deflate_failing_ticket[sub] == current_ticket_q[slot])) begin
          failing_found = 1'b1;
          failing_seg   = ecc_deflate_failing_seg[sub];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        failing_valid_q[slot] <= 1'b0;
        failing_seg_q[slot]   <= '0;
      end else begin
        failing_valid_q[slot] <= failing_found && current_q[slot] && !job_done[slot];
        failing_seg_q[slot]   <= failing_seg;
      end
    end
  end

  // Decoders
  for (genvar decoder = 0; decoder < CFG.deflate_decoders; decoder++) begin : g_infl
    logic lane_job_valid[LANES];
    logic lane_job_ready[LANES];
    logic lane_job_done[LANES];
    rga_lzd_pkg::lzd_job_t lane_job[LANES];
    logic lane_beat_valid[LANES];
    logic lane_beat_ready[LANES];
    dec_beat_t lane_beat[LANES];
    logic lane_verdict_valid[LANES];
    seg_verdict_t lane_verdict[LANES];
    logic lane_failing_valid[LANES];
    rga_infl_pkg::seg_t lane_failing_seg[LANES];
    logic lane_host_valid[LANES];
    logic lane_host_ready[LANES];
    dec_line_t lane_host_line[LANES];
    logic lane_fill_valid[LANES];
    logic lane_fill_ready[LANES];
    rga_lzd_pkg::lzd_fill_line_t lane_fill_line[LANES];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned SLOT = decoder * LANES + lane;

      assign lane_job_valid[lane] = job_valid[SLOT];
      assign job_ready[SLOT] = lane_job_ready[lane];
      assign job_done[SLOT] = lane_job_done[lane];
      assign lane_job[lane] = job[SLOT];
      assign lane_beat_valid[lane] = xbar_infl_beat_valid[SLOT];
      assign infl_xbar_beat_ready[SLOT] = lane_beat_ready[lane];
      assign lane_beat[lane] = xbar_infl_beat[SLOT];
      assign lane_verdict_valid[lane] = xbar_infl_verdict_valid[SLOT];
      assign lane_verdict[lane] = xbar_infl_verdict[SLOT];
      assign lane_failing_valid[lane] = failing_valid_q[SLOT];
      assign lane_failing_seg[lane] = rga_infl_pkg::seg_t'(failing_seg_q[SLOT]);
      assign slot_host_valid[SLOT] = lane_host_valid[lane];
      assign lane_host_ready[lane] = slot_host_ready[SLOT];
      assign slot_host_line[SLOT] = lane_host_line[lane];
      assign slot_fill_valid[SLOT] = lane_fill_valid[lane];
      assign lane_fill_ready[lane] = slot_fill_ready[SLOT];
      assign slot_fill_line[SLOT] = lane_fill_line[lane];
    end

    rga_infl #(
        .CFG(CFG)
    ) infl (
        .clk(clk),
        .rst_n(rst_n),
        .disp_infl_job_valid(lane_job_valid),
        .infl_disp_job_ready(lane_job_ready),
        .disp_infl_job(lane_job),
        .integ_infl_beat_valid(lane_beat_valid),
        .infl_integ_beat_ready(lane_beat_ready),
        .integ_infl_beat(lane_beat),
        .integ_infl_verdict_valid(lane_verdict_valid),
        .integ_infl_verdict(lane_verdict),
        .ecc_infl_failing_valid(lane_failing_valid),
        .ecc_infl_failing_seg(lane_failing_seg),
        .infl_host_line_valid(lane_host_valid),
        .host_infl_line_ready(lane_host_ready),
        .infl_host_line(lane_host_line),
        .infl_pbuf_fill_valid(lane_fill_valid),
        .pbuf_infl_fill_ready(lane_fill_ready),
        .infl_pbuf_fill(lane_fill_line),
        .infl_disp_job_done(lane_job_done),
        .infl_csr_format_incr(decoder_format_incr[decoder]),
        .infl_csr_format_errors(),
        .infl_csr_format_kind()
    );
  end

  // Format errors of every decoder this cycle
  rga_csr_pkg::csr_incr_t format_sum;

  always_comb begin
    format_sum = '0;
    for (int decoder = 0; decoder < CFG.deflate_decoders; decoder++) begin
      format_sum = format_sum + rga_csr_pkg::csr_incr_t'(decoder_format_incr[decoder]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deflate_csr_format_incr <= '0;
    end else begin
      deflate_csr_format_incr <= format_sum;
    end
  end

  // Line outputs, lowest slot first. A line that waits at an output keeps
  // the output until it is taken, even when a lower slot offers a line
  // meanwhile, because every output holds its line until ready.
  logic host_found;
  logic [SLOT_WIDTH-1:0] host_pick;
  logic fill_found;
  logic [SLOT_WIDTH-1:0] fill_pick;
  logic host_wait_q;
  logic [SLOT_WIDTH-1:0] host_wait_slot_q;
  logic fill_wait_q;
  logic [SLOT_WIDTH-1:0] fill_wait_slot_q;

  always_comb begin
    host_found = 1'b0;
    host_pick  = '0;
    fill_found = 1'b0;
    fill_pick  = '0;
    for (int slot = DEFLATE_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_host_valid[slot]) begin
        host_found = 1'b1;
        host_pick  = SLOT_WIDTH'(slot);
      end
      if (slot_fill_valid[slot]) begin
        fill_found = 1'b1;
        fill_pick  = SLOT_WIDTH'(slot);
      end
    end
    if (host_wait_q) begin
      host_pick = host_wait_slot_q;
    end
    if (fill_wait_q) begin
      fill_pick = fill_wait_slot_q;
    end
    for (int slot = 0; slot < DEFLATE_SLOTS; slot++) begin
      slot_host_ready[slot] = host_deflate_line_ready && (host_pick == SLOT_WIDTH'(slot));
      slot_fill_ready[slot] = fill_deflate_line_ready && (fill_pick == SLOT_WIDTH'(slot));
    end
  end

  assign deflate_host_line_valid = host_found;
  assign deflate_host_line = slot_host_line[host_pick];
  assign deflate_fill_line_valid = fill_found;
  assign deflate_fill_line = slot_fill_line[fill_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q <= 1'b0;
      host_wait_slot_q <= '0;
      fill_wait_q <= 1'b0;
      fill_wait_slot_q <= '0;
    end else begin
      host_wait_q <= deflate_host_line_valid && !host_deflate_line_ready;
      host_wait_slot_q <= host_pick;
      fill_wait_q <= deflate_fill_line_valid && !fill_deflate_line_ready;
      fill_wait_slot_q <= fill_pick;
    end
  end

  // One ticket back per cycle

  always_comb begin
    release_found = 1'b0;
    release_slot  = '0;
    for (int slot = DEFLATE_SLOTS - 1; slot >= 0; slot--) begin
      if (ended_q[slot]) begin
        release_found = 1'b1;
        release_slot  = SLOT_WIDTH'(slot);
      end
    end
  end

  assign deflate_jobs_release = release_found;
  assign deflate_jobs_ticket  = ended_ticket_q[release_slot];

  // A slot is free again for the dispatcher once its lane can take a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deflate_disp_done <= '0;
    end else begin
      deflate_disp_done <= offer;
    end
  end

endmodule
