// Read-side integrity for one subchannel. Stripes of a job go through a small
// beat FIFO, and the splitter takes a whole stripe a cycle: the rest of the
// current unit (a segment and its stored CRC) and, when that ends, the start
// of the next one. Two CRC checks take units in turn, so a stripe that holds
// parts of two units costs no extra cycle. Verdicts wait until the decoder
// has all of their segment's bytes, and every failing segment raises one
// ECC-fetch request that names the segment's stored bytes and the job's slab.
module rga_integ_rd
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter sub_t SUB = '0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                chan_integ_job_valid,
    output logic                chan_integ_job_ready,
    input  read_job_t           chan_integ_job,
    input  rd_slab_t            chan_integ_slab,
    input  rd_pass_t            chan_integ_pass,
    input  logic                chan_integ_beat_valid,
    output logic                chan_integ_beat_ready,
    input  stripe_beat_t        chan_integ_beat,
    output logic                integ_chan_credit,
    output logic                integ_dec_beat_valid,
    input  logic                integ_dec_beat_ready,
    output dec_beat_t           integ_dec_beat,
    output rd_route_t           integ_dec_beat_route,
    output logic                integ_dec_verdict_valid,
    output seg_verdict_t        integ_dec_verdict,
    output rd_route_t           integ_dec_verdict_route,
    output logic                integ_chan_ecc_valid,
    input  logic                integ_chan_ecc_ready,
    output ecc_fetch_t          integ_chan_ecc,
    output logic                integ_dispatch_status_valid,
    input  logic                integ_dispatch_status_ready,
    output rd_status_t          integ_dispatch_status,
    output logic                integ_csr_log_valid,
    output crc_log_t            integ_csr_log,
    output logic         [15:0] integ_csr_crc_fail_count
);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SKIP,
    RD_UNIT,
    RD_DRAIN
  } rd_phase_e;

  localparam int unsigned REPORT_COUNT_WIDTH = $clog2(RD_REPORT_DEPTH + 1);
  localparam int unsigned VERDICT_COUNT_WIDTH = $clog2(RD_VERDICT_DEPTH + 1);
  localparam int unsigned BEAT_COUNT_WIDTH = $clog2(RD_BEAT_CREDITS + 1);
  localparam int unsigned ECC_COUNT_WIDTH = $clog2(RD_ECC_DEPTH + 1);
  localparam int unsigned RESTART_DEPTH = 8;

  // Beat and job queues
  logic active_q;
  logic beat_fifo_ready;
  logic job_fifo_ready;
  logic beat_valid;
  logic beat_pop;
  stripe_beat_t beat;
  logic [BEAT_COUNT_WIDTH-1:0] beat_fifo_count;
  logic job_valid;
  logic job_done;
  logic job_pop;
  rd_job_prep_t job_in;
  rd_job_prep_t job;
  chunk_len_t job_in_offset;
  logic [1:0] job_fifo_count;

  // First units of a popped job
  logic [CHUNK_LEN_WIDTH:0] job_seg_twice;
  logic job_over_one;
  logic job_over_two;
  chunk_len_t job_first_data;
  chunk_len_t job_next_data;
  chunk_len_t job_chunk_left;

  // Job state
  rd_phase_e phase_q;
  job_kind_e kind_q;
  rd_route_t route_q;
  stripe_addr_t first_stripe_q;
  rd_slab_t slab_q;
  rd_pass_t pass_q;
  read_job_t job_q;
  seg_index_t last_seg_q;
  seg_index_t seg_q;
  chunk_len_t seg_size_q;
  chunk_len_t unit_left_q;
  chunk_len_t unit_data_left_q;
  chunk_len_t next_data_q;
  chunk_len_t chunk_left_q;
  logic unit_open_q;
  logic engine_q;
  stripe_lane_t lane_q;
  chunk_len_t skip_left_q;
  stripe_addr_t beat_stripe_q;
  stripe_addr_t seg_stripe_q;
  stripe_lane_t seg_lane_q;
  chunk_len_t seg_bytes_q;
  chunk_len_t data_done_q;
  logic job_parity_q;
  logic next_parity_q;

  // Splitter decode
  stripe_lane_t lane_avail;
  logic piece_unit_end;
  stripe_lane_t first_count;
  stripe_lane_t first_data;
  stripe_lane_t first_end_lane;
  stripe_lane_t rest_lanes;
  logic first_seg_end;
  logic piece_job_end;
  chunk_len_t next_left;
  logic second_take;
  stripe_lane_t second_data;
  logic second_seg_end;
  logic next_over;
  chunk_len_t advance_next_data;
  chunk_len_t advance_chunk_left;
  stripe_lane_t skip_count;
  logic unit_room;
  logic piece_fire;
  unit_meta_t piece_meta;
  rd_split_t split;
  logic split_ready;

  // CRC checks, taking units in turn
  logic [1:0] check_in_valid;
  stripe_lane_t [1:0] check_in_lo;
  stripe_lane_t [1:0] check_in_hi;
  logic [1:0] check_in_first;
  logic [1:0] check_in_last;
  logic [1:0] check_out_valid;
  logic [1:0] check_out_pass;
  unit_meta_t [1:0] check_out_meta;

  // Reports
  logic [REPORT_COUNT_WIDTH-1:0] jobs_open_q;
  logic [VERDICT_COUNT_WIDTH-1:0] units_open_q;
  logic check_valid;
  logic check_pass;
  unit_meta_t check_meta;
  logic ecc_push;
  logic status_push;
  logic ecc_fifo_in_ready;
  logic status_fifo_in_ready;
  logic [ECC_COUNT_WIDTH-1:0] ecc_fifo_count;
  logic [ECC_COUNT_WIDTH-1:0] ecc_room_q;
  logic ecc_take;

  // Verdict release
  verdict_entry_t verdict_in;
  verdict_entry_t verdict_head;
  logic verdict_fifo_in_ready;
  logic verdict_head_valid;
  logic verdict_release;
  logic [VERDICT_COUNT_WIDTH-1:0] verdict_fifo_count;
  logic progress_valid;
  logic [6:0] progress_count;
  logic progress_chunk_last;
  chunk_len_t out_done_q;
  logic out_parity_q;

  // Restart mark on the first beat of a resent job
  dec_beat_t pack_beat;
  logic restart_fifo_ready;
  logic restart_head_valid;
  logic restart_head;
  logic restart_pop;
  logic [3:0] restart_fifo_count;
  logic out_started_q;

  // Neither queue takes a transfer in reset or in the cycle it ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign chan_integ_beat_ready = beat_fifo_ready && active_q;
  assign chan_integ_job_ready  = job_fifo_ready && active_q;

  rga_fifo #(
      .DEPTH (RD_BEAT_CREDITS),
      .data_t(stripe_beat_t)
  ) beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_integ_beat_valid && active_q),
      .in_ready(beat_fifo_ready),
      .in_data(chan_integ_beat),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data(beat),
      .fifo_count(beat_fifo_count)
  );

  // Segment size and the bytes from the first segment on, before queueing
  assign job_in.job = chan_integ_job;
  assign job_in.slab = chan_integ_slab;
  assign job_in.pass = chan_integ_pass;
  assign job_in.seg_size = (chan_integ_job.chunk_len +
                            ((CHUNK_LEN_WIDTH'(1) << chan_integ_job.seg_log2) - 1'b1)) >>
      chan_integ_job.seg_log2;
  assign job_in_offset = (chan_integ_job.seg_first[0] ? job_in.seg_size : '0) +
      (chan_integ_job.seg_first[1] ? job_in.seg_size << 1 : '0);
  assign job_in.chunk_rest = (job_in_offset < chan_integ_job.chunk_len) ?
      chan_integ_job.chunk_len - job_in_offset : '0;

  rga_fifo #(
      .DEPTH (2),
      .data_t(rd_job_prep_t)
  ) job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_integ_job_valid && active_q),
      .in_ready(job_fifo_ready),
      .in_data(job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job),
      .fifo_count(job_fifo_count)
  );

  // One credit returns for every beat taken from the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_chan_credit <= 1'b0;
    end else begin
      integ_chan_credit <= beat_pop;
    end
  end

  // Job start, straight after the previous job's last beat when one waits
  assign job_done = ((phase_q == RD_UNIT) && piece_fire && piece_job_end && beat.last) ||
      ((phase_q == RD_DRAIN) && beat_valid && beat.last);
  assign job_pop = ((phase_q == RD_IDLE) || job_done) && job_valid &&
      (jobs_open_q != REPORT_COUNT_WIDTH'(RD_REPORT_DEPTH)) && restart_fifo_ready;

  // The first two segments' data counts, from one compare each
  assign job_seg_twice = {job.seg_size, 1'b0};
  assign job_over_one = (job.chunk_rest > job.seg_size);
  assign job_over_two = ({1'b0, job.chunk_rest} > job_seg_twice);
  assign job_first_data = job_over_one ? job.seg_size : job.chunk_rest;
  assign job_next_data = job_over_two ? job.seg_size :
      (job_over_one ? job.chunk_rest - job.seg_size : '0);
  assign job_chunk_left = job_over_two ? CHUNK_LEN_WIDTH'({1'b0, job.chunk_rest} - job_seg_twice) :
      '0;

  // Rest of the current unit in the head beat
  assign lane_avail = STRIPE_LANE_WIDTH'(STRIPE_BYTES) - lane_q;
  assign piece_unit_end = (unit_left_q <= CHUNK_LEN_WIDTH'(lane_avail));
  assign first_count = piece_unit_end ? STRIPE_LANE_WIDTH'(unit_left_q) : lane_avail;
  assign first_data = (CHUNK_LEN_WIDTH'(first_count) < unit_data_left_q) ? first_count :
      STRIPE_LANE_WIDTH'(unit_data_left_q);
  assign first_end_lane = lane_q + first_count;
  assign rest_lanes = lane_avail - first_count;
  assign first_seg_end = (first_data != '0) && (CHUNK_LEN_WIDTH'(first_data) == unit_data_left_q);
  assign piece_job_end = piece_unit_end && (seg_q == last_seg_q);

  // Start of the next unit, taken only when it runs past this stripe, so
  // that at most one unit ends a cycle
  assign next_left = next_data_q + CHUNK_LEN_WIDTH'(CRC_BYTES);
  assign second_take = piece_unit_end && !piece_job_end && (rest_lanes != '0) &&
      (next_left > CHUNK_LEN_WIDTH'(rest_lanes));
  assign second_data = (CHUNK_LEN_WIDTH'(rest_lanes) < next_data_q) ? rest_lanes :
      STRIPE_LANE_WIDTH'(next_data_q);
  assign second_seg_end = (next_data_q != '0) && (next_data_q <= CHUNK_LEN_WIDTH'(rest_lanes));

  // Segment after the next one
  assign next_over = (chunk_left_q > seg_size_q);
  assign advance_next_data = next_over ? seg_size_q : chunk_left_q;
  assign advance_chunk_left = next_over ? chunk_left_q - seg_size_q : '0;

  assign skip_count = (CHUNK_LEN_WIDTH'(lane_avail) < skip_left_q) ? lane_avail :
      STRIPE_LANE_WIDTH'(skip_left_q);
  assign unit_room = !piece_unit_end ||
      ((units_open_q != VERDICT_COUNT_WIDTH'(RD_VERDICT_DEPTH)) && (ecc_room_q != '0));
  assign piece_fire = (phase_q == RD_UNIT) && beat_valid && split_ready && unit_room;

  always_comb begin
    unique case (phase_q)
      RD_SKIP: beat_pop = beat_valid && (lane_q + skip_count == STRIPE_LANE_WIDTH'(STRIPE_BYTES));
      RD_UNIT:
      beat_pop = piece_fire && (!piece_unit_end || second_take || piece_job_end ||
                                (rest_lanes == '0));
      RD_DRAIN: beat_pop = beat_valid;
      default: beat_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= RD_IDLE;
      last_seg_q       <= '0;
      seg_q            <= '0;
      seg_size_q       <= '0;
      unit_left_q      <= '0;
      unit_data_left_q <= '0;
      next_data_q      <= '0;
      chunk_left_q     <= '0;
      unit_open_q      <= 1'b0;
      engine_q         <= 1'b0;
      lane_q           <= '0;
      skip_left_q      <= '0;
      beat_stripe_q    <= '0;
      seg_stripe_q     <= '0;
      seg_lane_q       <= '0;
      seg_bytes_q      <= '0;
      data_done_q      <= '0;
      job_parity_q     <= 1'b0;
      next_parity_q    <= 1'b0;
    end else begin
      if (beat_pop) begin
        beat_stripe_q <= beat_stripe_q + 1'b1;
      end
      unique case (phase_q)
        RD_IDLE: ;
        RD_SKIP: begin
          if (beat_valid) begin
            skip_left_q <= skip_left_q - CHUNK_LEN_WIDTH'(skip_count);
            lane_q <= beat_pop ? '0 : lane_q + skip_count;
            if (CHUNK_LEN_WIDTH'(skip_count) == skip_left_q) begin
              phase_q <= RD_UNIT;
            end
          end
        end
        RD_UNIT: begin
          if (piece_fire) begin
            data_done_q <= data_done_q + CHUNK_LEN_WIDTH'(first_data) +
                (second_take ? CHUNK_LEN_WIDTH'(second_data) : '0);
            if (!piece_unit_end) begin
              unit_left_q      <= unit_left_q - CHUNK_LEN_WIDTH'(first_count);
              unit_data_left_q <= unit_data_left_q - CHUNK_LEN_WIDTH'(first_data);
              lane_q           <= '0;
              unit_open_q      <= 1'b1;
              if (!unit_open_q) begin
                seg_stripe_q <= beat_stripe_q;
                seg_lane_q   <= lane_q;
                seg_bytes_q  <= unit_left_q;
              end
            end else if (piece_job_end) begin
              unit_open_q <= 1'b0;
              phase_q     <= beat.last ? RD_IDLE : RD_DRAIN;
            end else begin
              seg_q        <= seg_q + 1'b1;
              engine_q     <= !engine_q;
              next_data_q  <= advance_next_data;
              chunk_left_q <= advance_chunk_left;
              if (second_take) begin
                unit_left_q      <= next_left - CHUNK_LEN_WIDTH'(rest_lanes);
                unit_data_left_q <= next_data_q - CHUNK_LEN_WIDTH'(second_data);
                lane_q           <= '0;
                unit_open_q      <= 1'b1;
                seg_stripe_q     <= beat_stripe_q;
                seg_lane_q       <= first_end_lane;
                seg_bytes_q      <= next_left;
              end else begin
                unit_left_q      <= next_left;
                unit_data_left_q <= next_data_q;
                lane_q           <= (rest_lanes == '0) ? '0 : first_end_lane;
                unit_open_q      <= 1'b0;
              end
            end
          end
        end
        RD_DRAIN: begin
          if (beat_valid && beat.last) begin
            phase_q <= RD_IDLE;
          end
        end
        default: phase_q <= RD_IDLE;
      endcase
      if (job_pop) begin
        last_seg_q       <= SEG_INDEX_WIDTH'((3'd1 << job.job.seg_log2) - 3'd1);
        seg_q            <= job.job.seg_first[SEG_INDEX_WIDTH-1:0];
        seg_size_q       <= job.seg_size;
        lane_q           <= job.job.first_offset;
        skip_left_q      <= job.job.skip_bytes;
        unit_left_q      <= job_first_data + CHUNK_LEN_WIDTH'(CRC_BYTES);
        unit_data_left_q <= job_first_data;
        next_data_q      <= job_next_data;
        chunk_left_q     <= job_chunk_left;
        unit_open_q      <= 1'b0;
        beat_stripe_q    <= job.job.first_stripe;
        data_done_q      <= '0;
        job_parity_q     <= next_parity_q;
        next_parity_q    <= !next_parity_q;
        phase_q          <= (job.job.skip_bytes == '0) ? RD_UNIT : RD_SKIP;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      kind_q          <= job.job.kind;
      route_q.decoder <= job.job.decoder;
      route_q.deflate <= job.job.decoder_deflate;
      route_q.tag     <= job.job.tag;
      first_stripe_q  <= job.job.first_stripe;
      slab_q          <= job.slab;
      pass_q          <= job.pass;
      job_q           <= job.job;
    end
  end

  // Unit bookkeeping, for the unit that may end this cycle
  assign piece_meta.kind = kind_q;
  assign piece_meta.tag = route_q.tag;
  assign piece_meta.seg = seg_q;
  assign piece_meta.seg_stripe = unit_open_q ? seg_stripe_q : beat_stripe_q;
  assign piece_meta.seg_lane = unit_open_q ? seg_lane_q : lane_q;
  assign piece_meta.seg_bytes = unit_open_q ? seg_bytes_q : unit_left_q;
  assign piece_meta.first_stripe = first_stripe_q;
  assign piece_meta.slab = slab_q;
  assign piece_meta.data_end = data_done_q + CHUNK_LEN_WIDTH'(first_data);
  assign piece_meta.job_parity = job_parity_q;
  assign piece_meta.job_last = piece_job_end;
  assign piece_meta.route = route_q;
  assign piece_meta.pass = pass_q;
  assign piece_meta.job = job_q;

  // The current unit goes to check engine_q and the next one to the other
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      if (engine_q == 1'(index)) begin
        check_in_valid[index] = piece_fire;
        check_in_lo[index]    = lane_q;
        check_in_hi[index]    = first_end_lane;
        check_in_first[index] = !unit_open_q;
        check_in_last[index]  = piece_unit_end;
      end else begin
        check_in_valid[index] = piece_fire && second_take;
        check_in_lo[index]    = first_end_lane;
        check_in_hi[index]    = STRIPE_LANE_WIDTH'(STRIPE_BYTES);
        check_in_first[index] = 1'b1;
        check_in_last[index]  = 1'b0;
      end
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_check
    rga_integ_crc_check #(
        .meta_t(unit_meta_t)
    ) check (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(check_in_valid[index]),
        .in_data(beat.data),
        .in_lo(check_in_lo[index]),
        .in_hi(check_in_hi[index]),
        .in_first(check_in_first[index]),
        .in_last(check_in_last[index]),
        .in_meta(piece_meta),
        .out_valid(check_out_valid[index]),
        .out_pass(check_out_pass[index]),
        .out_meta(check_out_meta[index])
    );
  end

  // Both checks have one latency and only one unit ends a cycle
  assign check_valid = check_out_valid[0] || check_out_valid[1];
  assign check_pass = check_out_valid[0] ? check_out_pass[0] : check_out_pass[1];
  assign check_meta = check_out_valid[0] ? check_out_meta[0] : check_out_meta[1];

  // Data parts for the decoder packer
  assign split.data = beat.data;
  assign split.first.lo = lane_q;
  assign split.first.count = first_data;
  assign split.first.seg = seg_q;
  assign split.first.seg_end = first_seg_end;
  assign split.first.chunk_end = first_seg_end && (next_data_q == '0);
  assign split.second.lo = first_end_lane;
  assign split.second.count = second_take ? second_data : '0;
  assign split.second.seg = seg_q + 1'b1;
  assign split.second.seg_end = second_seg_end;
  assign split.second.chunk_end = second_seg_end && (chunk_left_q == '0);
  assign split.route = route_q;

  rga_integ_rd_pack pack (
      .clk(clk),
      .rst_n(rst_n),
      .split_pack_valid(piece_fire && ((first_data != '0) || (second_take && (second_data != '0)))),
      .split_pack_ready(split_ready),
      .split_pack_split(split),
      .pack_dec_valid(integ_dec_beat_valid),
      .pack_dec_ready(integ_dec_beat_ready),
      .pack_dec_beat(pack_beat),
      .pack_dec_route(integ_dec_beat_route),
      .pack_progress_valid(progress_valid),
      .pack_progress_count(progress_count),
      .pack_progress_chunk_last(progress_chunk_last)
  );

  // Job reports and ECC-fetch requests
  assign ecc_take = piece_fire && piece_unit_end;

  rga_integ_rd_report #(
      .SUB(SUB)
  ) report (
      .clk(clk),
      .rst_n(rst_n),
      .job_pop(job_pop),
      .ecc_take(ecc_take),
      .check_valid(check_valid),
      .check_pass(check_pass),
      .check_meta(check_meta),
      .jobs_open_q(jobs_open_q),
      .ecc_room_q(ecc_room_q),
      .ecc_push(ecc_push),
      .ecc_fifo_in_ready(ecc_fifo_in_ready),
      .ecc_fifo_count(ecc_fifo_count),
      .status_push(status_push),
      .status_fifo_in_ready(status_fifo_in_ready),
      .integ_chan_ecc_valid(integ_chan_ecc_valid),
      .integ_chan_ecc_ready(integ_chan_ecc_ready),
      .integ_chan_ecc(integ_chan_ecc),
      .integ_dispatch_status_valid(integ_dispatch_status_valid),
      .integ_dispatch_status_ready(integ_dispatch_status_ready),
      .integ_dispatch_status(integ_dispatch_status),
      .integ_csr_log_valid(integ_csr_log_valid),
      .integ_csr_log(integ_csr_log),
      .integ_csr_crc_fail_count(integ_csr_crc_fail_count)
  );

  // Verdicts wait until the decoder holds every byte of their segment
  assign verdict_in.seg = check_meta.seg;
  assign verdict_in.pass = check_pass;
  assign verdict_in.correcting = !check_pass && check_meta.pass.correct;
  assign verdict_in.data_end = check_meta.data_end;
  assign verdict_in.job_parity = check_meta.job_parity;
  assign verdict_in.route = check_meta.route;

  rga_fifo #(
      .DEPTH (RD_VERDICT_DEPTH),
      .data_t(verdict_entry_t)
  ) verdict_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_valid),
      .in_ready(verdict_fifo_in_ready),
      .in_data(verdict_in),
      .out_valid(verdict_head_valid),
      .out_ready(verdict_release),
      .out_data(verdict_head),
      .fifo_count(verdict_fifo_count)
  );

  assign verdict_release = verdict_head_valid &&
      ((verdict_head.job_parity != out_parity_q) || (out_done_q >= verdict_head.data_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_q   <= '0;
      out_parity_q <= 1'b0;
      units_open_q <= '0;
    end else begin
      if (progress_valid) begin
        out_done_q   <= progress_chunk_last ? '0 : out_done_q + CHUNK_LEN_WIDTH'(progress_count);
        out_parity_q <= out_parity_q ^ progress_chunk_last;
      end
      if ((piece_fire && piece_unit_end) != verdict_release) begin
        units_open_q <= verdict_release ? units_open_q - 1'b1 : units_open_q + 1'b1;
      end
    end
  end

  assign integ_dec_verdict_valid = verdict_release;
  assign integ_dec_verdict.seg = verdict_head.seg;
  assign integ_dec_verdict.pass = verdict_head.pass;
  assign integ_dec_verdict.correcting = verdict_head.correcting;

  // Beats leave in job order, so one mark per popped job finds the first
  // beat of a resent job
  rga_fifo #(
      .DEPTH (RESTART_DEPTH),
      .data_t(logic)
  ) restart_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_pop),
      .in_ready(restart_fifo_ready),
      .in_data(job.pass.resend),
      .out_valid(restart_head_valid),
      .out_ready(restart_pop),
      .out_data(restart_head),
      .fifo_count(restart_fifo_count)
  );

  assign restart_pop = progress_valid && progress_chunk_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_started_q <= 1'b0;
    end else if (progress_valid) begin
      out_started_q <= !progress_chunk_last;
    end
  end

  always_comb begin
    integ_dec_beat = pack_beat;
    integ_dec_beat.restart = restart_head_valid && restart_head && !out_started_q;
  end
  assign integ_dec_verdict_route = verdict_head.route;

endmodule
