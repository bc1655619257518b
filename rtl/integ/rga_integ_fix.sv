// Correction of a run of up to four neighbouring failing segments on one RS
// decoder. Codewords are decoded blind as they arrive, and one that fails
// goes back in with a device erased, for each of up to two device
// hypotheses. Each hypothesis has its own CRC recheck, which walks the
// segments as their codewords become final, and every segment that one of
// them restores is sent. On request, the first hypothesis is also streamed
// out as the first recheck walks it, ahead of the verdicts, so a resend can
// start before the run is judged.
module rga_integ_fix
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           path_fix_req_valid,
    output logic                           path_fix_req_ready,
    input  fix_req_t                       path_fix_req,
    input  logic                           path_fix_codeword_valid,
    output logic                           path_fix_codeword_ready,
    input  logic        [RS_SYMBOLS*8-1:0] path_fix_codeword,
    output logic                           fix_path_beat_valid,
    input  logic                           fix_path_beat_ready,
    output fix_beat_t                      fix_path_beat,
    output logic                           fix_rsdec_valid,
    input  logic                           rsdec_fix_ready,
    output rs_request_t                    fix_rsdec_request,
    input  logic                           rsdec_fix_valid,
    input  rs_result_t                     rsdec_fix_result
);

  typedef enum logic [2:0] {
    FIX_IDLE,
    FIX_RUN,
    FIX_DECIDE,
    FIX_SEND,
    FIX_FAIL
  } fix_phase_e;

  // Decoder pass of a codeword
  typedef enum logic [1:0] {
    PASS_BLIND,
    PASS_ERASE_A,
    PASS_ERASE_B
  } fix_pass_e;

  typedef struct packed {
    fix_index_t index;
    logic [RS_GROUP_WIDTH-1:0] group;
    fix_pass_e pass;
  } fix_side_t;

  typedef logic [FIX_MAX_CODEWORDS-1:0] fix_mask_t;

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INFLIGHT_WIDTH = 5;
  localparam int unsigned LANE_WIDTH = CODEWORD_LANE_WIDTH + 1;
  localparam int unsigned BLOCK_LANE = STRIPE_BYTES - CODEWORD_DATA_BYTES;

  // Request
  fix_phase_e phase_q;
  logic [CODEWORD_LANE_WIDTH-1:0] seg_lane_q;
  logic erase_valid_q;
  logic [DEVICE_WIDTH-1:0] erase_device_q;
  fix_index_t last_index_q;
  fix_unit_t last_unit_q;
  chunk_len_t [FIX_UNITS-1:0] unit_bytes_q;
  logic preview_q;
  logic preview_walk;
  logic preview_kept;
  logic preview_b_q;
  logic preview_chosen_q;
  logic preview_pick_b;
  logic [FIX_UNITS-1:0] preview_pass;
  logic [FIX_UNITS-1:0] select_b;
  logic kept_q;
  logic req_fire;

  // Arrivals
  fix_index_t load_index_q;
  logic [RS_GROUP_WIDTH-1:0] load_group_q;
  logic loading_q;
  logic load_fire;
  logic [FIX_MAX_CODEWORDS-1:0][RS_GROUP_WIDTH-1:0] group_q;

  // Device hypotheses
  logic round_q;
  logic hyp_set_q;
  logic hyp_a_valid_q;
  logic hyp_b_valid_q;
  logic [DEVICE_WIDTH-1:0] hyp_a_device_q;
  logic [DEVICE_WIDTH-1:0] hyp_b_device_q;
  logic [RS_GROUP_WIDTH-1:0] first_fail_group_q;

  // Per-codeword pass state
  fix_mask_t blind_done_q;
  fix_mask_t blind_fail_q;
  fix_mask_t done_a_q;
  fix_mask_t done_b_q;
  fix_mask_t fail_a_q;
  fix_mask_t fail_b_q;
  fix_mask_t pending_a_q;
  fix_mask_t pending_b_q;
  fix_mask_t pending_a_next;
  fix_mask_t pending_b_next;
  fix_mask_t blind_fail_hit;
  fix_mask_t early_hit;
  logic pending_b_set;
  fix_mask_t early_a_q;
  logic early_load;
  logic blind_device_valid_q;
  logic blind_spread_q;
  logic [DEVICE_WIDTH-1:0] blind_device_q;
  fix_index_t blind_fixed_q;
  fix_index_t blind_failed_q;
  logic [INFLIGHT_WIDTH-1:0] inflight_q;

  // Erasure issue: raw RAM read, then the decoder one cycle later
  logic erase_found;
  logic erase_pass_b;
  logic erase_free_s1;
  logic erase_issue;
  fix_pass_e erase_pass;
  fix_mask_t erase_select_a;
  fix_mask_t erase_select_b;
  fix_index_t erase_index;
  logic [RS_GROUP_WIDTH-1:0] erase_group;
  logic erase_valid_s1_q;
  fix_pass_e erase_pass_s1_q;
  fix_index_t erase_index_s1_q;
  logic [RS_GROUP_WIDTH-1:0] erase_group_s1_q;
  logic [RS_SYMBOLS*8-1:0] raw_rdata;

  // Decoder
  logic dec_in_valid;
  logic dec_take;
  logic [RS_SYMBOLS*8-1:0] dec_in_codeword;
  logic dec_in_erase;
  logic [DEVICE_WIDTH-1:0] dec_in_device;
  fix_side_t dec_in_side;
  logic dec_out_valid;
  logic [CODEWORD_BITS-1:0] dec_out_data;
  rs_status_e dec_out_status;
  logic [RS_COUNT_WIDTH-1:0] dec_out_count;
  logic dec_out_device_valid;
  logic [DEVICE_WIDTH-1:0] dec_out_device;
  fix_side_t dec_out_side;
  logic dec_out_fail;
  logic blind_out;
  logic first_failure;

  // In-order walk for the recheck and the send, one piece of a segment a
  // cycle
  fix_index_t walk_index_q;
  logic [LANE_WIDTH-1:0] walk_lo_q;
  fix_unit_t walk_unit_q;
  chunk_len_t walk_left_q;
  logic walk_start_q;
  logic [LANE_WIDTH-1:0] walk_room;
  logic walk_ends;
  logic [LANE_WIDTH-1:0] walk_hi;
  logic walk_ready;
  logic walk_step;
  logic walk_last;
  logic walk_valid_q;
  logic walk_first_q;
  logic walk_end_q;
  logic walk_last_q;
  logic walk_word_end_q;
  logic [LANE_WIDTH-1:0] walk_piece_lo_q;
  logic [LANE_WIDTH-1:0] walk_piece_hi_q;
  fix_unit_t walk_piece_unit_q;
  logic walk_blind_fail_q;
  fix_phase_e walk_phase_q;
  logic walk_preview_q;
  logic checked_all_q;
  logic [CODEWORD_BITS-1:0] blind_rdata;
  logic [CODEWORD_BITS-1:0] a_rdata;
  logic [CODEWORD_BITS-1:0] b_rdata;
  fix_index_t raw_read_index;
  logic raw_read;

  // CRC rechecks, one per hypothesis, and what they found per segment
  logic check_in_valid;
  stripe_lane_t check_lo;
  stripe_lane_t check_hi;
  logic [CODEWORD_BITS-1:0] check_a_data;
  logic [CODEWORD_BITS-1:0] check_b_data;
  logic check_a_valid;
  logic check_a_pass;
  logic check_b_valid;
  logic check_b_pass;
  fix_unit_t check_a_unit;
  fix_unit_t check_b_unit;
  logic [FIX_UNITS-1:0] pass_a_q;
  logic [FIX_UNITS-1:0] pass_b_q;
  logic [FIX_UNITS-1:0] unit_blind_fail_q;
  logic [FIX_UNITS-1:0] unit_fail_a_q;
  logic [FIX_UNITS-1:0] unit_fail_b_q;
  logic [FIX_UNITS-1:0] unit_used;
  logic [FIX_UNITS-1:0] ok_a;
  logic [FIX_UNITS-1:0] ok_b;
  logic [FIX_UNITS-1:0] unit_ok;
  logic [FIX_UNITS-1:0] unit_ok_q;
  logic [FIX_UNITS-1:0] use_b_q;
  logic checks_done;
  logic decide_ready_q;

  // Lanes of each restored segment that an erasure pass changed
  logic [CODEWORD_DATA_BYTES-1:0] piece_lanes;
  logic [CODEWORD_DATA_BYTES-1:0] touch_lanes_a;
  logic [CODEWORD_DATA_BYTES-1:0] touch_lanes_b;
  logic touch_valid_q;
  fix_unit_t touch_unit_q;
  logic [CODEWORD_DATA_BYTES-1:0] touch_lanes_a_q;
  logic [CODEWORD_DATA_BYTES-1:0] touch_lanes_b_q;
  logic [FIX_UNITS-1:0] unit_touch_a_q;
  logic [FIX_UNITS-1:0] unit_touch_b_q;
  logic erase_a_used;
  logic erase_b_used;
  logic blind_used;
  logic report_spread;
  logic report_none;
  logic [DEVICE_WIDTH-1:0] report_restore;
  logic [DEVICE_WIDTH-1:0] report_device;
  logic [DEVICE_WIDTH-1:0] report_device_q;
  logic decide_round;
  logic any_blind_fail;

  // Result
  logic send_step;
  logic out_push;
  fix_beat_t out_beat;
  logic out_ready;
  logic [OUT_COUNT_WIDTH-1:0] out_count;
  logic [CODEWORD_BITS-1:0] piece_data;
  logic [CODEWORD_BITS-1:0] word_merged;
  logic [CODEWORD_BITS-1:0] word_q;

  assign req_fire = path_fix_req_valid && path_fix_req_ready;
  assign path_fix_req_ready = (phase_q == FIX_IDLE) && (inflight_q == '0);

  // Arrivals yield the decoder to an erasure issued the cycle before
  assign path_fix_codeword_ready = loading_q && !erase_valid_s1_q && rsdec_fix_ready;
  assign load_fire = path_fix_codeword_valid && path_fix_codeword_ready;

  always_ff @(posedge clk) begin
    if (load_fire) begin
      group_q[load_index_q] <= load_group_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q    <= 1'b0;
      load_index_q <= '0;
      load_group_q <= '0;
    end else if (req_fire) begin
      loading_q    <= 1'b1;
      load_index_q <= '0;
      load_group_q <= path_fix_req.group;
    end else if (load_fire) begin
      loading_q    <= (load_index_q != last_index_q);
      load_index_q <= load_index_q + 1'b1;
      load_group_q <= (load_group_q == RS_GROUP_WIDTH'(4)) ? '0 : load_group_q + 1'b1;
    end
  end

  // Codewords as read, for the erasure passes
  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(RS_SYMBOLS * 8)
  ) raw_ram (
      .clk(clk),
      .ram_read(raw_read),
      .ram_read_addr(raw_read_index),
      .ram_rdata(raw_rdata),
      .ram_write(load_fire),
      .ram_write_addr(load_index_q),
      .ram_wdata(path_fix_codeword)
  );

  // Lowest pending codeword, hypothesis A first
  rga_integ_fix_pick pick (
      .fix_pick_pending_a(pending_a_q),
      .fix_pick_pending_b(pending_b_q),
      .fix_pick_group(group_q),
      .pick_fix_found(erase_found),
      .pick_fix_pass_b(erase_pass_b),
      .pick_fix_select_a(erase_select_a),
      .pick_fix_select_b(erase_select_b),
      .pick_fix_index(erase_index),
      .pick_fix_group(erase_group)
  );

  assign erase_pass = erase_pass_b ? PASS_ERASE_B : PASS_ERASE_A;

  // A stalled erasure keeps its RAM word, so the next one waits for it
  assign erase_free_s1 = !erase_valid_s1_q || rsdec_fix_ready;
  assign erase_issue = erase_found && erase_free_s1;

  // The raw copy serves the erasure issue, and the send or the preview walk.
  // The preview walk waits while an erasure issues or holds its word.
  assign raw_read = erase_issue || (walk_step && ((phase_q == FIX_SEND) || preview_walk));
  assign raw_read_index = erase_issue ? erase_index : walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_valid_s1_q <= 1'b0;
      erase_pass_s1_q  <= PASS_ERASE_A;
      erase_index_s1_q <= '0;
      erase_group_s1_q <= '0;
    end else begin
      if (erase_free_s1) begin
        erase_valid_s1_q <= erase_issue;
      end
      if (erase_issue) begin
        erase_pass_s1_q  <= erase_pass;
        erase_index_s1_q <= erase_index;
        erase_group_s1_q <= erase_group;
      end
    end
  end

  // Decoder requests, the blind pass and both hypotheses
  assign dec_in_valid = erase_valid_s1_q || (loading_q && path_fix_codeword_valid);
  assign dec_take = dec_in_valid && rsdec_fix_ready;
  assign dec_in_erase = erase_valid_s1_q;
  assign dec_in_codeword = erase_valid_s1_q ? raw_rdata : path_fix_codeword;
  assign dec_in_device = (erase_pass_s1_q == PASS_ERASE_B) ? hyp_b_device_q : hyp_a_device_q;
  assign dec_in_side.index = erase_valid_s1_q ? erase_index_s1_q : load_index_q;
  assign dec_in_side.group = erase_valid_s1_q ? erase_group_s1_q : load_group_q;
  assign dec_in_side.pass = erase_valid_s1_q ? erase_pass_s1_q : PASS_BLIND;

  assign fix_rsdec_valid = dec_in_valid;
  assign fix_rsdec_request.codeword = dec_in_codeword;
  assign fix_rsdec_request.group = dec_in_side.group;
  assign fix_rsdec_request.erase = dec_in_erase;
  assign fix_rsdec_request.device = dec_in_device;
  assign fix_rsdec_request.tag = rs_tag_t'(dec_in_side);

  assign dec_out_valid = rsdec_fix_valid;
  assign dec_out_data = rsdec_fix_result.data;
  assign dec_out_status = rsdec_fix_result.status;
  assign dec_out_count = rsdec_fix_result.count;
  assign dec_out_device_valid = rsdec_fix_result.device_valid;
  assign dec_out_device = rsdec_fix_result.device;
  assign dec_out_side = fix_side_t'(rsdec_fix_result.tag);

  assign dec_out_fail = (dec_out_status == RS_UNCORRECTABLE);
  assign blind_out = dec_out_valid && (dec_out_side.pass == PASS_BLIND);
  assign first_failure = blind_out && dec_out_fail && !hyp_set_q;

  // Once one device is named, a codeword whose check bytes sit on it cannot
  // pass blind, so its erasure is queued as it arrives instead of after its
  // blind result
  assign early_load = load_fire && !round_q &&
      ((hyp_set_q && hyp_a_valid_q && !hyp_b_valid_q &&
        (load_group_q == hyp_a_device_q[DEVICE_WIDTH-1:1])) ||
       (!hyp_set_q && erase_valid_q && (load_group_q == erase_device_q[DEVICE_WIDTH-1:1])));

  // Pending erasures: cleared when issued, set by a blind failure, an early
  // load or a new round. The issue clears through the one-hot pick, which
  // keeps an index decode off the pick's loop.
  assign pending_b_set = hyp_set_q ? hyp_b_valid_q : (!erase_valid_q && !blind_device_valid_q);

  always_comb begin
    for (int index = 0; index < FIX_MAX_CODEWORDS; index++) begin
      blind_fail_hit[index] = blind_out && dec_out_fail &&
          (dec_out_side.index == fix_index_t'(index));
      early_hit[index] = early_load && (load_index_q == fix_index_t'(index));
    end
    pending_a_next = ((pending_a_q | early_hit) &
                      ~(erase_select_a & {FIX_MAX_CODEWORDS{erase_free_s1}})) |
        (blind_fail_hit & ~early_a_q);
    pending_b_next = (pending_b_q & ~(erase_select_b & {FIX_MAX_CODEWORDS{erase_free_s1}}) &
                      ~blind_fail_hit) | (blind_fail_hit & {FIX_MAX_CODEWORDS{pending_b_set}});
  end

  // Decoder results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q           <= '0;
      blind_done_q         <= '0;
      blind_fail_q         <= '0;
      done_a_q             <= '0;
      done_b_q             <= '0;
      fail_a_q             <= '0;
      fail_b_q             <= '0;
      pending_a_q          <= '0;
      pending_b_q          <= '0;
      early_a_q            <= '0;
      hyp_set_q            <= 1'b0;
      hyp_a_valid_q        <= 1'b0;
      hyp_b_valid_q        <= 1'b0;
      hyp_a_device_q       <= '0;
      hyp_b_device_q       <= '0;
      first_fail_group_q   <= '0;
      blind_device_valid_q <= 1'b0;
      blind_spread_q       <= 1'b0;
      blind_device_q       <= '0;
      blind_fixed_q        <= '0;
      blind_failed_q       <= '0;
    end else begin
      if (dec_take != dec_out_valid) begin
        inflight_q <= dec_take ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if (req_fire) begin
        blind_done_q         <= '0;
        blind_fail_q         <= '0;
        done_a_q             <= '0;
        done_b_q             <= '0;
        fail_a_q             <= '0;
        fail_b_q             <= '0;
        pending_a_q          <= '0;
        pending_b_q          <= '0;
        early_a_q            <= '0;
        hyp_set_q            <= 1'b0;
        hyp_a_valid_q        <= 1'b0;
        hyp_b_valid_q        <= 1'b0;
        hyp_a_device_q       <= path_fix_req.erase_device;
        blind_device_valid_q <= 1'b0;
        blind_spread_q       <= 1'b0;
        blind_fixed_q        <= '0;
        blind_failed_q       <= '0;
      end else if (decide_round) begin
        hyp_a_device_q <= {first_fail_group_q, 1'b0};
        hyp_b_device_q <= {first_fail_group_q, 1'b1};
        hyp_b_valid_q  <= 1'b1;
        done_a_q       <= '0;
        done_b_q       <= '0;
        fail_a_q       <= '0;
        fail_b_q       <= '0;
        pending_a_q    <= blind_fail_q;
        pending_b_q    <= blind_fail_q;
        early_a_q      <= '0;
      end else begin
        pending_a_q <= pending_a_next;
        pending_b_q <= pending_b_next;
        if (early_load) begin
          early_a_q[load_index_q] <= 1'b1;
        end
        if (first_failure) begin
          hyp_set_q          <= 1'b1;
          hyp_a_valid_q      <= 1'b1;
          first_fail_group_q <= dec_out_side.group;
          if (erase_valid_q) begin
            hyp_a_device_q <= erase_device_q;
          end else if (blind_device_valid_q) begin
            hyp_a_device_q <= blind_device_q;
          end else begin
            hyp_a_device_q <= {dec_out_side.group, 1'b0};
            hyp_b_device_q <= {dec_out_side.group, 1'b1};
            hyp_b_valid_q  <= 1'b1;
          end
        end
        if (blind_out) begin
          blind_done_q[dec_out_side.index] <= 1'b1;
          blind_fail_q[dec_out_side.index] <= dec_out_fail;
          if (dec_out_fail) begin
            blind_failed_q <= blind_failed_q + 1'b1;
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
        if (dec_out_valid && (dec_out_side.pass == PASS_ERASE_A)) begin
          done_a_q[dec_out_side.index] <= 1'b1;
          fail_a_q[dec_out_side.index] <= dec_out_fail;
        end
        if (dec_out_valid && (dec_out_side.pass == PASS_ERASE_B)) begin
          done_b_q[dec_out_side.index] <= 1'b1;
          fail_b_q[dec_out_side.index] <= dec_out_fail;
        end
      end
    end
  end

  // Decoded data: the blind pass and each hypothesis keep their own copy
  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(CODEWORD_BITS)
  ) blind_ram (
      .clk(clk),
      .ram_read(walk_step),
      .ram_read_addr(walk_index_q),
      .ram_rdata(blind_rdata),
      .ram_write(blind_out),
      .ram_write_addr(dec_out_side.index),
      .ram_wdata(dec_out_data)
  );

  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(CODEWORD_BITS)
  ) a_ram (
      .clk(clk),
      .ram_read(walk_step),
      .ram_read_addr(walk_index_q),
      .ram_rdata(a_rdata),
      .ram_write(dec_out_valid && (dec_out_side.pass == PASS_ERASE_A)),
      .ram_write_addr(dec_out_side.index),
      .ram_wdata(dec_out_data)
  );

  rga_ram_1r1w #(
      .DEPTH(FIX_RAM_DEPTH),
      .WIDTH(CODEWORD_BITS)
  ) b_ram (
      .clk(clk),
      .ram_read(walk_step),
      .ram_read_addr(walk_index_q),
      .ram_rdata(b_rdata),
      .ram_write(dec_out_valid && (dec_out_side.pass == PASS_ERASE_B)),
      .ram_write_addr(dec_out_side.index),
      .ram_wdata(dec_out_data)
  );

  // A codeword is final once its blind result is in and, when that failed,
  // every open hypothesis has decoded it
  always_comb begin
    walk_ready = blind_done_q[walk_index_q];
    if (blind_fail_q[walk_index_q]) begin
      walk_ready = (!hyp_a_valid_q || done_a_q[walk_index_q]) &&
          (!hyp_b_valid_q || done_b_q[walk_index_q]) && hyp_set_q;
    end
  end

  // Piece of the current segment in the current codeword
  assign walk_room = LANE_WIDTH'(CODEWORD_DATA_BYTES) - walk_lo_q;
  assign walk_ends = (walk_left_q <= chunk_len_t'(walk_room));
  assign walk_hi = walk_ends ? walk_lo_q + LANE_WIDTH'(walk_left_q) :
      LANE_WIDTH'(CODEWORD_DATA_BYTES);
  assign walk_last = walk_ends && (walk_unit_q == last_unit_q);
  assign send_step = (32'(out_count) + 32'(walk_valid_q)) < OUT_DEPTH;
  assign preview_walk = (phase_q == FIX_RUN) && preview_q && !round_q;
  assign walk_step = ((phase_q == FIX_RUN) && !checked_all_q && walk_ready &&
                      (!preview_walk || (send_step && erase_free_s1 && !erase_found))) ||
      ((phase_q == FIX_SEND) && send_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q      <= 1'b0;
      walk_first_q      <= 1'b0;
      walk_end_q        <= 1'b0;
      walk_last_q       <= 1'b0;
      walk_word_end_q   <= 1'b0;
      walk_piece_lo_q   <= '0;
      walk_piece_hi_q   <= '0;
      walk_piece_unit_q <= '0;
      walk_blind_fail_q <= 1'b0;
      walk_phase_q      <= FIX_IDLE;
      walk_preview_q    <= 1'b0;
    end else begin
      walk_valid_q <= walk_step;
      if (walk_step) begin
        walk_first_q <= walk_start_q;
        walk_end_q <= walk_ends;
        walk_last_q <= walk_last;
        walk_word_end_q <= !walk_ends || (walk_hi == LANE_WIDTH'(CODEWORD_DATA_BYTES)) || walk_last;
        walk_piece_lo_q <= walk_lo_q;
        walk_piece_hi_q <= walk_hi;
        walk_piece_unit_q <= walk_unit_q;
        walk_blind_fail_q <= blind_fail_q[walk_index_q];
        walk_phase_q <= phase_q;
        walk_preview_q <= preview_walk;
      end
    end
  end

  // Segment control
  assign any_blind_fail = |blind_fail_q;
  assign checks_done = check_a_valid && (check_a_unit == last_unit_q);
  // The named device did not restore every segment: erase the check-byte
  // devices of the first failing codeword instead
  assign decide_round = decide_ready_q && ((unit_ok | ~unit_used) != '1) && any_blind_fail &&
      !round_q && !hyp_b_valid_q;

  // Decide a cycle after the last segment's checks, once they are recorded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_ready_q <= 1'b0;
    end else begin
      decide_ready_q <= (phase_q == FIX_DECIDE) && checks_done;
    end
  end

  always_comb begin
    for (int unit = 0; unit < FIX_UNITS; unit++) begin
      unit_used[unit] = (fix_unit_t'(unit) <= last_unit_q);
    end
  end

  // A segment with no failing codeword is judged by the blind data, which
  // both checks carry for it. Once the first hypothesis has been streamed,
  // its CRC alone decides, because a resend that passed it may have ended
  // the job, and no other resend may follow.
  assign preview_kept = preview_q && !round_q;

  // The preview takes the second check-byte device when a blind correction
  // has named it by the time the walk meets the first codeword that failed
  // blind, and keeps that choice for the run
  assign preview_pick_b = preview_chosen_q ? preview_b_q :
      (hyp_b_valid_q && blind_device_valid_q && (blind_device_q == hyp_b_device_q));
  assign preview_pass = preview_b_q ? pass_b_q : pass_a_q;

  // Data of each restored segment: the streamed hypothesis when the preview
  // stands, otherwise the first hypothesis that restores it
  always_comb begin
    for (int unit = 0; unit < FIX_UNITS; unit++) begin
      select_b[unit] = (preview_kept && ((preview_pass | ~unit_used) == '1)) ? preview_b_q :
          !ok_a[unit];
    end
  end

  always_comb begin
    for (int unit = 0; unit < FIX_UNITS; unit++) begin
      ok_a[unit] = hyp_a_valid_q && pass_a_q[unit] && (!unit_fail_a_q[unit] || preview_kept);
      ok_b[unit] = hyp_b_valid_q && pass_b_q[unit] && (!unit_fail_b_q[unit] || preview_kept);
      unit_ok[unit] = unit_used[unit] && (unit_blind_fail_q[unit] ? (ok_a[unit] || ok_b[unit]) :
                                          pass_a_q[unit]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= FIX_IDLE;
      round_q           <= 1'b0;
      use_b_q           <= '0;
      unit_ok_q         <= '0;
      checked_all_q     <= 1'b0;
      walk_index_q      <= '0;
      walk_lo_q         <= '0;
      walk_unit_q       <= '0;
      walk_left_q       <= '0;
      walk_start_q      <= 1'b0;
      seg_lane_q        <= '0;
      erase_valid_q     <= 1'b0;
      erase_device_q    <= '0;
      last_index_q      <= '0;
      last_unit_q       <= '0;
      unit_bytes_q      <= '0;
      pass_a_q          <= '0;
      pass_b_q          <= '0;
      unit_blind_fail_q <= '0;
      unit_fail_a_q     <= '0;
      unit_fail_b_q     <= '0;
      unit_touch_a_q    <= '0;
      unit_touch_b_q    <= '0;
      report_device_q   <= DEVICE_SPREAD;
      preview_q         <= 1'b0;
      kept_q            <= 1'b0;
      preview_b_q       <= 1'b0;
      preview_chosen_q  <= 1'b0;
    end else begin
      if (walk_step && preview_walk && blind_fail_q[walk_index_q] && !preview_chosen_q) begin
        preview_chosen_q <= 1'b1;
        preview_b_q      <= preview_pick_b;
      end
      if (walk_step) begin
        if (walk_last) begin
          walk_index_q <= '0;
          walk_lo_q    <= LANE_WIDTH'(seg_lane_q);
          walk_unit_q  <= '0;
          walk_left_q  <= unit_bytes_q[0];
          walk_start_q <= 1'b1;
        end else if (walk_ends) begin
          walk_unit_q  <= walk_unit_q + 1'b1;
          walk_left_q  <= unit_bytes_q[walk_unit_q+1'b1];
          walk_start_q <= 1'b1;
          if (walk_hi == LANE_WIDTH'(CODEWORD_DATA_BYTES)) begin
            walk_index_q <= walk_index_q + 1'b1;
            walk_lo_q    <= '0;
          end else begin
            walk_lo_q <= walk_hi;
          end
        end else begin
          walk_index_q <= walk_index_q + 1'b1;
          walk_lo_q    <= '0;
          walk_left_q  <= walk_left_q - chunk_len_t'(walk_room);
          walk_start_q <= 1'b0;
        end
      end

      // What the walk and the checks find per segment
      if (walk_step && (phase_q == FIX_RUN)) begin
        if (blind_fail_q[walk_index_q]) begin
          unit_blind_fail_q[walk_unit_q] <= 1'b1;
        end
        if (blind_fail_q[walk_index_q] && fail_a_q[walk_index_q]) begin
          unit_fail_a_q[walk_unit_q] <= 1'b1;
        end
        if (blind_fail_q[walk_index_q] && fail_b_q[walk_index_q]) begin
          unit_fail_b_q[walk_unit_q] <= 1'b1;
        end
      end
      if (touch_valid_q && (touch_lanes_a_q != '0)) begin
        unit_touch_a_q[touch_unit_q] <= 1'b1;
      end
      if (touch_valid_q && (touch_lanes_b_q != '0)) begin
        unit_touch_b_q[touch_unit_q] <= 1'b1;
      end
      if (check_a_valid) begin
        pass_a_q[check_a_unit] <= check_a_pass;
      end
      if (check_b_valid) begin
        pass_b_q[check_b_unit] <= check_b_pass;
      end

      unique case (phase_q)
        FIX_IDLE: begin
          if (req_fire) begin
            seg_lane_q        <= path_fix_req.seg_lane;
            erase_valid_q     <= path_fix_req.erase_valid;
            erase_device_q    <= path_fix_req.erase_device;
            last_index_q      <= path_fix_req.codewords - 1'b1;
            last_unit_q       <= path_fix_req.last_unit;
            unit_bytes_q      <= path_fix_req.unit_bytes;
            preview_q         <= path_fix_req.preview;
            kept_q            <= 1'b0;
            preview_b_q       <= 1'b0;
            preview_chosen_q  <= 1'b0;
            walk_index_q      <= '0;
            walk_lo_q         <= LANE_WIDTH'(path_fix_req.seg_lane);
            walk_unit_q       <= '0;
            walk_left_q       <= path_fix_req.unit_bytes[0];
            walk_start_q      <= 1'b1;
            round_q           <= 1'b0;
            use_b_q           <= '0;
            unit_ok_q         <= '0;
            checked_all_q     <= 1'b0;
            unit_blind_fail_q <= '0;
            unit_fail_a_q     <= '0;
            unit_fail_b_q     <= '0;
            unit_touch_a_q    <= '0;
            unit_touch_b_q    <= '0;
            phase_q           <= FIX_RUN;
          end
        end
        FIX_RUN: begin
          if (walk_step && walk_last) begin
            checked_all_q <= 1'b1;
            phase_q       <= FIX_DECIDE;
          end
        end
        FIX_DECIDE: begin
          if (decide_ready_q) begin
            checked_all_q   <= 1'b0;
            use_b_q         <= select_b;
            unit_ok_q       <= unit_ok;
            report_device_q <= report_device;
            kept_q          <= preview_kept && ((preview_pass | ~unit_used) == '1);
            if (decide_round) begin
              round_q           <= 1'b1;
              unit_blind_fail_q <= '0;
              unit_fail_a_q     <= '0;
              unit_fail_b_q     <= '0;
              unit_touch_a_q    <= '0;
              unit_touch_b_q    <= '0;
              phase_q           <= FIX_RUN;
            end else begin
              phase_q <= (unit_ok != '0) ? FIX_SEND : FIX_FAIL;
            end
          end
        end
        FIX_SEND: begin
          if (walk_step && walk_last) begin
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

  // CRC rechecks over each segment's bytes, with each codeword in the top
  // 64 lanes of a stripe-wide check
  assign check_in_valid = walk_valid_q && (walk_phase_q == FIX_RUN);
  assign check_lo = STRIPE_LANE_WIDTH'(BLOCK_LANE) + STRIPE_LANE_WIDTH'(walk_piece_lo_q);
  assign check_hi = STRIPE_LANE_WIDTH'(BLOCK_LANE) + STRIPE_LANE_WIDTH'(walk_piece_hi_q);
  assign check_a_data = walk_blind_fail_q ? a_rdata : blind_rdata;
  assign check_b_data = walk_blind_fail_q ? b_rdata : blind_rdata;

  rga_integ_crc_check #(
      .meta_t(fix_unit_t),
      .BLOCK_BYTES(CODEWORD_DATA_BYTES)
  ) check_a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_in_valid),
      .in_data({check_a_data, (BLOCK_LANE * 8)'(0)}),
      .in_lo(check_lo),
      .in_hi(check_hi),
      .in_first(walk_first_q),
      .in_last(walk_end_q),
      .in_meta(walk_piece_unit_q),
      .out_valid(check_a_valid),
      .out_pass(check_a_pass),
      .out_meta(check_a_unit)
  );

  rga_integ_crc_check #(
      .meta_t(fix_unit_t),
      .BLOCK_BYTES(CODEWORD_DATA_BYTES)
  ) check_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_in_valid),
      .in_data({check_b_data, (BLOCK_LANE * 8)'(0)}),
      .in_lo(check_lo),
      .in_hi(check_hi),
      .in_first(walk_first_q),
      .in_last(walk_end_q),
      .in_meta(walk_piece_unit_q),
      .out_valid(check_b_valid),
      .out_pass(check_b_pass),
      .out_meta(check_b_unit)
  );

  // Erasure changes inside the segment
  // An erasure pass rewrites every symbol of its device, so a wrong device
  // can restore a segment that holds none of its bytes. We compare each
  // hypothesis's data with the blind copy, which keeps the bytes as read
  // for a codeword that failed blind, over the piece's own lanes only. The
  // compare is registered per lane before it is reduced, to keep it off
  // the RAM read paths.
  always_comb begin
    for (int lane = 0; lane < CODEWORD_DATA_BYTES; lane++) begin
      piece_lanes[lane] = (LANE_WIDTH'(lane) >= walk_piece_lo_q) &&
          (LANE_WIDTH'(lane) < walk_piece_hi_q);
      touch_lanes_a[lane] = piece_lanes[lane] && (a_rdata[lane*8+:8] != blind_rdata[lane*8+:8]);
      touch_lanes_b[lane] = piece_lanes[lane] && (b_rdata[lane*8+:8] != blind_rdata[lane*8+:8]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_valid_q <= 1'b0;
    end else begin
      touch_valid_q <= check_in_valid && walk_blind_fail_q;
    end
  end

  always_ff @(posedge clk) begin
    if (check_in_valid && walk_blind_fail_q) begin
      touch_unit_q    <= walk_piece_unit_q;
      touch_lanes_a_q <= touch_lanes_a;
      touch_lanes_b_q <= touch_lanes_b;
    end
  end

  // Reported device
  // The log names the device of the corrections that reach the restored
  // segments: the blind corrections and the erasure changes found above.
  // Two sources on different devices, or a blind correction on several,
  // give DEVICE_SPREAD. A run whose restored bytes no correction reached
  // has no failing CRC in the block, but a request can still name one, and
  // it gets the device of the restoring hypothesis.
  assign blind_used = (blind_fixed_q != '0);
  assign erase_a_used = |(unit_ok & unit_blind_fail_q & ~select_b & unit_touch_a_q);
  assign erase_b_used = |(unit_ok & unit_blind_fail_q & select_b & unit_touch_b_q);
  assign report_none = !(blind_used || erase_a_used || erase_b_used);
  assign report_spread = (blind_used && (blind_spread_q || !blind_device_valid_q)) ||
      (blind_used && erase_a_used && (hyp_a_device_q != blind_device_q)) ||
      (blind_used && erase_b_used && (hyp_b_device_q != blind_device_q)) ||
      (erase_a_used && erase_b_used && (hyp_a_device_q != hyp_b_device_q));
  assign report_restore = (|(unit_ok & unit_blind_fail_q & select_b)) ? hyp_b_device_q :
      ((|(unit_ok & unit_blind_fail_q)) ? hyp_a_device_q : DEVICE_SPREAD);

  always_comb begin
    if (report_none) begin
      report_device = report_restore;
    end else if (report_spread) begin
      report_device = DEVICE_SPREAD;
    end else if (blind_used) begin
      report_device = blind_device_q;
    end else if (erase_a_used) begin
      report_device = hyp_a_device_q;
    end else begin
      report_device = hyp_b_device_q;
    end
  end

  // Send: each piece of a restored segment takes the chosen data, and every
  // other lane keeps the stored bytes. A codeword leaves with its last piece.
  assign piece_data = !walk_blind_fail_q ? blind_rdata :
      ((walk_preview_q ? preview_pick_b : use_b_q[walk_piece_unit_q]) ? b_rdata : a_rdata);

  always_comb begin
    for (int lane = 0; lane < CODEWORD_DATA_BYTES; lane++) begin
      logic in_piece;
      in_piece = (unit_ok_q[walk_piece_unit_q] || walk_preview_q) &&
          (LANE_WIDTH'(lane) >= walk_piece_lo_q) &&
          (LANE_WIDTH'(lane) < walk_piece_hi_q);
      if (in_piece) begin
        word_merged[lane*8+:8] = piece_data[lane*8+:8];
      end else if (walk_piece_lo_q == '0 || (walk_first_q && walk_piece_unit_q == '0)) begin
        word_merged[lane*8+:8] = raw_rdata[lane*8+:8];
      end else begin
        word_merged[lane*8+:8] = word_q[lane*8+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_q && ((walk_phase_q == FIX_SEND) || walk_preview_q)) begin
      word_q <= word_merged;
    end
  end

  // Result beats
  assign out_push = (walk_valid_q && (walk_phase_q == FIX_SEND) && walk_word_end_q &&
                     (unit_ok_q != '0)) || (walk_valid_q && walk_preview_q && walk_word_end_q) ||
      ((phase_q == FIX_FAIL) && out_ready);
  assign out_beat.preview = walk_valid_q && walk_preview_q;
  assign out_beat.kept = kept_q;
  assign out_beat.corrected = (phase_q != FIX_FAIL);
  assign out_beat.unit_ok = ((phase_q == FIX_FAIL) || out_beat.preview) ? '0 : unit_ok_q;
  assign out_beat.device = report_device_q;
  assign out_beat.fixed_codewords = blind_fixed_q + blind_failed_q;
  assign out_beat.data = word_merged;
  assign out_beat.last = (phase_q == FIX_FAIL) || walk_last_q;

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
