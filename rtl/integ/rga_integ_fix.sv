// Correction of one failing segment on the RS decoder. The segment's
// codewords are decoded blind as they arrive. Codewords that fail blind are
// decoded again with one device erased: first the named device (the CSR's, or
// else the one a blind correction pointed at), then each check-byte device of
// the first failing codeword in turn. Every candidate result must pass the
// segment's CRC before its codewords leave, and a segment that never passes
// leaves as one beat marked uncorrected.
module rga_integ_fix
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         path_fix_req_valid,
    output logic                         path_fix_req_ready,
    input  fix_req_t                     path_fix_req,
    input  logic                         path_fix_codeword_valid,
    output logic                         path_fix_codeword_ready,
    input  logic      [RS_SYMBOLS*8-1:0] path_fix_codeword,
    output logic                         fix_path_beat_valid,
    input  logic                         fix_path_beat_ready,
    output fix_beat_t                    fix_path_beat
);

  typedef enum logic [2:0] {
    FIX_IDLE,
    FIX_LOAD,
    FIX_WAIT,
    FIX_ERASE,
    FIX_CHECK,
    FIX_CHECK_WAIT,
    FIX_SEND,
    FIX_FAIL
  } fix_phase_e;

  typedef enum logic [1:0] {
    TRY_NAMED,
    TRY_CHECK_LOW,
    TRY_CHECK_HIGH
  } fix_try_e;

  typedef struct packed {
    fix_index_t index;
    logic [RS_GROUP_WIDTH-1:0] group;
    logic erase;
  } fix_side_t;

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INFLIGHT_WIDTH = 5;
  localparam int unsigned LANE_WIDTH = CODEWORD_LANE_WIDTH + 1;
  localparam int unsigned BLOCK_LANE = STRIPE_BYTES - CODEWORD_DATA_BYTES;

  // Control
  fix_phase_e phase_q;
  fix_try_e try_q;
  logic [CODEWORD_LANE_WIDTH-1:0] seg_lane_q;
  logic [RS_GROUP_WIDTH-1:0] first_group_q;
  logic erase_valid_q;
  logic [DEVICE_WIDTH-1:0] erase_device_q;
  fix_index_t last_index_q;
  logic [LANE_WIDTH-1:0] end_lane_q;
  fix_index_t index_q;
  logic [RS_GROUP_WIDTH-1:0] group_q;
  logic [INFLIGHT_WIDTH-1:0] inflight_q;
  logic [FIX_MAX_CODEWORDS-1:0] fail_q;
  logic [FIX_MAX_CODEWORDS-1:0] blind_fail_q;
  logic [DEVICE_WIDTH-1:0] device_q;
  logic erased_q;
  logic first_fail_seen_q;
  logic [RS_GROUP_WIDTH-1:0] first_fail_group_q;
  logic blind_device_valid_q;
  logic blind_spread_q;
  logic [DEVICE_WIDTH-1:0] blind_device_q;
  fix_index_t fixed_count_q;
  fix_index_t blind_fixed_q;

  // RAM reads, one cycle ahead of their use
  logic issue_valid_q;
  fix_index_t issue_index_q;
  logic [RS_GROUP_WIDTH-1:0] issue_group_q;
  logic issue_first_q;
  logic issue_last_q;
  fix_phase_e issue_phase_q;
  logic [CODEWORD_LANE_WIDTH-1:0] end_offset;
  logic [LANE_WIDTH-1:0] end_lane;
  logic index_last;
  logic [RS_GROUP_WIDTH-1:0] group_next;
  logic step;
  logic issue;

  // Storage
  logic [RS_SYMBOLS*8-1:0] raw_rdata;
  logic [CODEWORD_BITS-1:0] fixed_rdata;
  logic load_fire;

  // Decoder
  logic dec_in_valid;
  logic [RS_SYMBOLS*8-1:0] dec_in_codeword;
  logic [RS_GROUP_WIDTH-1:0] dec_in_group;
  fix_side_t dec_in_side;
  logic dec_out_valid;
  logic [CODEWORD_BITS-1:0] dec_out_data;
  rs_status_e dec_out_status;
  logic [RS_COUNT_WIDTH-1:0] dec_out_count;
  logic dec_out_device_valid;
  logic [DEVICE_WIDTH-1:0] dec_out_device;
  fix_side_t dec_out_side;
  logic dec_out_fail;

  // CRC recheck
  logic check_in_valid;
  stripe_lane_t check_lo;
  stripe_lane_t check_hi;
  logic check_out_valid;
  logic check_out_pass;
  logic [0:0] check_out_meta;

  // Result
  logic any_fail;
  logic named_valid;
  logic [DEVICE_WIDTH-1:0] named_device;
  logic out_push;
  fix_beat_t out_beat;
  logic out_ready;
  logic [OUT_COUNT_WIDTH-1:0] out_count;

  // Lane after the segment's last byte in its last codeword, 1 to 64
  assign end_offset = path_fix_req.seg_lane + CODEWORD_LANE_WIDTH'(path_fix_req.seg_bytes) - 1'b1;
  assign end_lane   = LANE_WIDTH'(end_offset) + 1'b1;

  // Iteration over the segment's codewords
  assign index_last = (index_q == last_index_q);
  assign group_next = (group_q == RS_GROUP_WIDTH'(4)) ? '0 : group_q + 1'b1;
  assign load_fire  = path_fix_codeword_valid && path_fix_codeword_ready;

  always_comb begin
    unique case (phase_q)
      FIX_LOAD: step = load_fire;
      FIX_ERASE, FIX_CHECK: step = 1'b1;
      FIX_SEND: step = (32'(out_count) + 32'(issue_valid_q)) < OUT_DEPTH;
      default: step = 1'b0;
    endcase
  end

  assign issue = step && ((phase_q != FIX_ERASE) || blind_fail_q[index_q]) && (phase_q != FIX_LOAD);
  assign path_fix_req_ready = (phase_q == FIX_IDLE);
  assign path_fix_codeword_ready = (phase_q == FIX_LOAD);

  // Device for the next erasure pass
  assign named_valid = erase_valid_q || blind_device_valid_q;
  assign named_device = erase_valid_q ? erase_device_q : blind_device_q;
  assign any_fail = |fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= FIX_IDLE;
      try_q          <= TRY_NAMED;
      seg_lane_q     <= '0;
      first_group_q  <= '0;
      erase_valid_q  <= 1'b0;
      erase_device_q <= '0;
      last_index_q   <= '0;
      end_lane_q     <= '0;
      index_q        <= '0;
      group_q        <= '0;
      device_q       <= '0;
      erased_q       <= 1'b0;
      issue_valid_q  <= 1'b0;
      issue_phase_q  <= FIX_IDLE;
      issue_index_q  <= '0;
      issue_group_q  <= '0;
      issue_first_q  <= 1'b0;
      issue_last_q   <= 1'b0;
    end else begin
      issue_valid_q <= issue;
      if (issue) begin
        issue_phase_q <= phase_q;
        issue_index_q <= index_q;
        issue_group_q <= group_q;
        issue_first_q <= (index_q == '0);
        issue_last_q  <= index_last;
      end
      if (step) begin
        index_q <= index_q + 1'b1;
        group_q <= group_next;
      end
      unique case (phase_q)
        FIX_IDLE: begin
          if (path_fix_req_valid) begin
            seg_lane_q     <= path_fix_req.seg_lane;
            first_group_q  <= path_fix_req.group;
            erase_valid_q  <= path_fix_req.erase_valid;
            erase_device_q <= path_fix_req.erase_device;
            last_index_q   <= path_fix_req.codewords - 1'b1;
            end_lane_q     <= end_lane;
            index_q        <= '0;
            group_q        <= path_fix_req.group;
            erased_q       <= 1'b0;
            try_q          <= TRY_NAMED;
            phase_q        <= FIX_LOAD;
          end
        end
        FIX_LOAD: begin
          if (load_fire && index_last) begin
            phase_q <= FIX_WAIT;
          end
        end
        FIX_WAIT: begin
          if ((inflight_q == '0) && !issue_valid_q && !dec_out_valid) begin
            index_q <= '0;
            group_q <= first_group_q;
            if (!any_fail) begin
              phase_q <= FIX_CHECK;
            end else if (!erased_q) begin
              erased_q <= 1'b1;
              phase_q  <= FIX_ERASE;
              if (named_valid) begin
                try_q    <= TRY_NAMED;
                device_q <= named_device;
              end else begin
                try_q    <= TRY_CHECK_LOW;
                device_q <= {first_fail_group_q, 1'b0};
              end
            end else if (try_q != TRY_CHECK_HIGH) begin
              try_q    <= (try_q == TRY_NAMED) ? TRY_CHECK_LOW : TRY_CHECK_HIGH;
              device_q <= {first_fail_group_q, (try_q == TRY_CHECK_LOW)};
              phase_q  <= FIX_ERASE;
            end else begin
              phase_q <= FIX_FAIL;
            end
          end
        end
        FIX_ERASE: begin
          if (index_last) begin
            phase_q <= FIX_WAIT;
          end
        end
        FIX_CHECK: begin
          if (index_last) begin
            phase_q <= FIX_CHECK_WAIT;
          end
        end
        FIX_CHECK_WAIT: begin
          if (check_out_valid) begin
            index_q <= '0;
            group_q <= first_group_q;
            if (check_out_pass) begin
              phase_q <= FIX_SEND;
            end else if (erased_q && (try_q != TRY_CHECK_HIGH)) begin
              try_q    <= (try_q == TRY_NAMED) ? TRY_CHECK_LOW : TRY_CHECK_HIGH;
              device_q <= {first_fail_group_q, (try_q == TRY_CHECK_LOW)};
              phase_q  <= FIX_ERASE;
            end else begin
              phase_q <= FIX_FAIL;
            end
          end
        end
        FIX_SEND: begin
          if (step && index_last) begin
            phase_q <= FIX_IDLE;
          end
        end
        FIX_FAIL: begin
          if (out_ready) begin
            phase_q <= FIX_IDLE;
          end
        end
        default: phase_q <= FIX_IDLE;
      endcase
    end
  end

  // Codewords as read, for the erasure passes
  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(RS_SYMBOLS * 8)
  ) raw_ram (
      .clk(clk),
      .ram_read(issue && (phase_q == FIX_ERASE)),
      .ram_read_addr(index_q),
      .ram_rdata(raw_rdata),
      .ram_write(load_fire),
      .ram_write_addr(index_q),
      .ram_wdata(path_fix_codeword)
  );

  // Decoder, blind while loading and with one device erased after that
  assign dec_in_valid = load_fire || (issue_valid_q && (issue_phase_q == FIX_ERASE));
  assign dec_in_codeword = load_fire ? path_fix_codeword : raw_rdata;
  assign dec_in_group = load_fire ? group_q : issue_group_q;
  assign dec_in_side.index = load_fire ? index_q : issue_index_q;
  assign dec_in_side.group = dec_in_group;
  assign dec_in_side.erase = !load_fire;

  rga_integ_rsdec #(
      .side_t(fix_side_t)
  ) decoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_in_valid),
      .in_codeword(dec_in_codeword),
      .in_group(dec_in_group),
      .in_erase(!load_fire),
      .in_device(device_q),
      .in_side(dec_in_side),
      .out_valid(dec_out_valid),
      .out_data(dec_out_data),
      .out_status(dec_out_status),
      .out_count(dec_out_count),
      .out_device_valid(dec_out_device_valid),
      .out_device(dec_out_device),
      .out_side(dec_out_side)
  );

  assign dec_out_fail = (dec_out_status == RS_UNCORRECTABLE);

  // Decoder results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q           <= '0;
      fail_q               <= '0;
      blind_fail_q         <= '0;
      first_fail_seen_q    <= 1'b0;
      first_fail_group_q   <= '0;
      blind_device_valid_q <= 1'b0;
      blind_spread_q       <= 1'b0;
      blind_device_q       <= '0;
      blind_fixed_q        <= '0;
      fixed_count_q        <= '0;
    end else if (path_fix_req_valid && path_fix_req_ready) begin
      inflight_q           <= '0;
      fail_q               <= '0;
      blind_fail_q         <= '0;
      first_fail_seen_q    <= 1'b0;
      blind_device_valid_q <= 1'b0;
      blind_spread_q       <= 1'b0;
      blind_fixed_q        <= '0;
      fixed_count_q        <= '0;
    end else begin
      if (dec_in_valid != dec_out_valid) begin
        inflight_q <= dec_in_valid ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if (dec_out_valid) begin
        fail_q[dec_out_side.index] <= dec_out_fail;
      end
      if (dec_out_valid && !dec_out_side.erase) begin
        blind_fail_q[dec_out_side.index] <= dec_out_fail;
        if (dec_out_fail && !first_fail_seen_q) begin
          first_fail_seen_q  <= 1'b1;
          first_fail_group_q <= dec_out_side.group;
        end
        if (dec_out_status == RS_CORRECTED) begin
          blind_fixed_q <= blind_fixed_q + 1'b1;
          if (dec_out_device_valid && !blind_device_valid_q) begin
            blind_device_valid_q <= 1'b1;
            blind_device_q       <= dec_out_device;
          end
          if (!dec_out_device_valid ||
              (blind_device_valid_q && (dec_out_device != blind_device_q))) begin
            blind_spread_q <= 1'b1;
          end
        end
      end
      if (dec_out_valid && dec_out_side.erase && !dec_out_fail) begin
        fixed_count_q <= fixed_count_q + 1'b1;
      end
      if (phase_q == FIX_ERASE && index_q == '0) begin
        fixed_count_q <= '0;
      end
    end
  end

  // Decoded data, rewritten by every pass
  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(CODEWORD_BITS)
  ) fixed_ram (
      .clk(clk),
      .ram_read(issue && (phase_q == FIX_CHECK || phase_q == FIX_SEND)),
      .ram_read_addr(index_q),
      .ram_rdata(fixed_rdata),
      .ram_write(dec_out_valid),
      .ram_write_addr(dec_out_side.index),
      .ram_wdata(dec_out_data)
  );

  // CRC recheck over the segment's bytes, with each codeword in the top 64
  // lanes of a stripe-wide check
  assign check_in_valid = issue_valid_q && (issue_phase_q == FIX_CHECK);
  assign check_lo = STRIPE_LANE_WIDTH'(BLOCK_LANE) +
      (issue_first_q ? STRIPE_LANE_WIDTH'(seg_lane_q) : '0);
  assign check_hi = STRIPE_LANE_WIDTH'(BLOCK_LANE) +
      (issue_last_q ? STRIPE_LANE_WIDTH'(end_lane_q) : STRIPE_LANE_WIDTH'(CODEWORD_DATA_BYTES));

  rga_integ_crc_check #(
      .meta_t(logic [0:0]),
      .BLOCK_BYTES(CODEWORD_DATA_BYTES)
  ) check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_in_valid),
      .in_data({fixed_rdata, (BLOCK_LANE * 8)'(0)}),
      .in_lo(check_lo),
      .in_hi(check_hi),
      .in_first(issue_first_q),
      .in_last(issue_last_q),
      .in_meta(1'b0),
      .out_valid(check_out_valid),
      .out_pass(check_out_pass),
      .out_meta(check_out_meta)
  );

  // Result beats
  assign out_push = (issue_valid_q && (issue_phase_q == FIX_SEND)) ||
      ((phase_q == FIX_FAIL) && out_ready);
  assign out_beat.corrected = (phase_q != FIX_FAIL);
  assign out_beat.device = erased_q ? device_q :
      ((blind_device_valid_q && !blind_spread_q) ? blind_device_q : DEVICE_SPREAD);
  assign out_beat.fixed_codewords = blind_fixed_q + fixed_count_q;
  assign out_beat.data = fixed_rdata;
  assign out_beat.last = (phase_q == FIX_FAIL) || issue_last_q;

  rga_fifo #(
      .DEPTH (OUT_DEPTH),
      .data_t(fix_beat_t)
  ) out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(out_ready),
      .in_data(out_beat),
      .out_valid(fix_path_beat_valid),
      .out_ready(fix_path_beat_ready),
      .out_data(fix_path_beat),
      .fifo_count(out_count)
  );

endmodule
