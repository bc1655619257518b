// Far window: a 256-bucket hash of 4-byte strings at every fourth page
// position, checked against a history RAM that holds the whole page. Each beat
// gets one far distance, kept while it still matches, and the far column
// reports which of the beat's 8 bytes and the 8 lookahead bytes match at it.
module rga_lzc_far
  import rga_lzc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pipe_advance,
    input  logic                             beat_valid_s0,
    input  beat_info_t                       beat_info_s0,
    input  logic       [BEAT_DATA_WIDTH-1:0] beat_data_s0,
    input  logic                             beat_valid_s1,
    input  beat_info_t                       beat_info_s1,
    input  logic       [BEAT_DATA_WIDTH-1:0] beat_data_s1,
    input  logic       [BEAT_DATA_WIDTH-1:0] beat_data_s5,
    input  logic       [BEAT_DATA_WIDTH-1:0] beat_data_s6,
    output logic       [LOOKAHEAD_LANES-1:0] far_hits_s7,
    output dist_t                            far_dist_s7
);

  localparam int unsigned WORD_WIDTH = $clog2(rga_pkg::LZC_BEATS_PER_PAGE);
  localparam int unsigned BANK_INDEX_WIDTH = $clog2(HISTORY_BANKS);
  localparam int unsigned BANK_ADDR_WIDTH = $clog2(HISTORY_BANK_DEPTH);
  localparam int unsigned SOURCE_BYTES = HISTORY_BANKS * LANES;

  typedef struct packed {
    logic [HASH_POS_WIDTH-1:0] pos;
    logic [HASH_TAG_WIDTH-1:0] tag;
  } bucket_t;

  // History write
  logic [  HISTORY_BANKS-1:0] history_write;
  logic [BANK_ADDR_WIDTH-1:0] history_write_addr;

  assign history_write_addr = {
    beat_info_s0.parity, beat_info_s0.beat[WORD_WIDTH-1:BANK_INDEX_WIDTH]
  };

  always_comb begin
    for (int bank = 0; bank < HISTORY_BANKS; bank++) begin
      history_write[bank] = pipe_advance && beat_valid_s0
          && (beat_info_s0.beat[BANK_INDEX_WIDTH-1:0] == BANK_INDEX_WIDTH'(bank));
    end
  end

  // Hash of the 4 bytes at each lane
  logic [LANES+2:0][7:0] hash_bytes_s1;
  logic [LANES-1:0][HASH_WIDTH-1:0] hash_s1;
  logic [LANES-1:0][HASH_TAG_WIDTH-1:0] tag_s1;

  always_comb begin
    for (int lane = 0; lane < LANES + 3; lane++) begin
      hash_bytes_s1[lane] = (lane < LANES) ? beat_data_s1[8*lane+:8]
          : beat_data_s0[8*(lane-LANES)+:8];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      hash_s1[lane] = hash_bytes_s1[lane]
          ^ {hash_bytes_s1[lane+1][4:0], hash_bytes_s1[lane+1][7:5]}
          ^ {hash_bytes_s1[lane+2][1:0], hash_bytes_s1[lane+2][7:2]}
          ^ {hash_bytes_s1[lane+3][6:0], hash_bytes_s1[lane+3][7]};
      tag_s1[lane] = hash_bytes_s1[lane][7:2] ^ hash_bytes_s1[lane+1][5:0]
          ^ {hash_bytes_s1[lane+2][2:0], hash_bytes_s1[lane+2][7:5]}
          ^ hash_bytes_s1[lane+3][6:1];
    end
  end

  logic [LANES-1:0][HASH_WIDTH-1:0] hash_s2;
  logic [LANES-1:0][HASH_TAG_WIDTH-1:0] tag_s2;
  logic beat_valid_s2;
  beat_info_t beat_info_s2;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      hash_s2 <= hash_s1;
      tag_s2 <= tag_s1;
      beat_info_s2 <= beat_info_s1;
    end
  end

  // Hash table read and insert
  bucket_t table_bucket[HASH_BUCKETS];
  logic [HASH_BUCKETS-1:0] table_valid;
  bucket_t [LANES-1:0] cand_s2;
  logic [LANES-1:0] cand_valid_s2;
  logic table_insert_s2;

  assign table_insert_s2 = pipe_advance && beat_valid_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cand_s2[lane] = table_bucket[hash_s2[lane]];
      cand_valid_s2[lane] = table_valid[hash_s2[lane]];
    end
  end

  // Lane 4 is written second, so it wins a bucket it shares with lane 0
  always_ff @(posedge clk) begin
    if (table_insert_s2) begin
      table_bucket[hash_s2[0]] <= '{pos: {beat_info_s2.beat, 1'b0}, tag: tag_s2[0]};
      table_bucket[hash_s2[LANES/2]] <= '{pos: {beat_info_s2.beat, 1'b1}, tag: tag_s2[LANES/2]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid <= '0;
    end else if (table_insert_s2) begin
      table_valid[hash_s2[0]] <= 1'b1;
      table_valid[hash_s2[LANES/2]] <= 1'b1;
    end
  end

  bucket_t [LANES-1:0] cand_s3;
  logic [LANES-1:0] cand_valid_s3;
  logic [LANES-1:0][HASH_TAG_WIDTH-1:0] tag_s3;
  beat_info_t beat_info_s3;
  logic beat_valid_s3;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      cand_s3 <= cand_s2;
      cand_valid_s3 <= cand_valid_s2;
      tag_s3 <= tag_s2;
      beat_info_s3 <= beat_info_s2;
    end
  end

  // Candidate check and far distance choice
  logic [LANES-1:0] cand_hit_s3;
  logic [LANES-1:0][POS_WIDTH:0] cand_diff_s3;
  logic [LANES-1:0] cand_same_s3;
  logic first_hit_found_s3;
  logic [LANE_INDEX_WIDTH-1:0] first_hit_lane_s3;
  dist_t far_dist_s3;
  logic far_valid_s3;
  dist_t far_dist_s4;
  logic far_valid_s4;
  logic beat_valid_s4;
  beat_info_t beat_info_s4;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cand_diff_s3[lane] = {1'b0, beat_info_s3.beat, LANE_INDEX_WIDTH'(lane)}
          - {1'b0, cand_s3[lane].pos, HASH_STRIDE_LOG2'(0)};
      cand_hit_s3[lane] = cand_valid_s3[lane]
          && (cand_s3[lane].tag == tag_s3[lane])
          && !cand_diff_s3[lane][POS_WIDTH]
          && (cand_diff_s3[lane][POS_WIDTH-1:0] >= POS_WIDTH'(FAR_MIN_DIST));
      cand_same_s3[lane] = cand_hit_s3[lane] && far_valid_s4
          && (cand_diff_s3[lane][POS_WIDTH-1:0] == far_dist_s4);
    end
  end

  rga_lzc_first #(
      .WIDTH(LANES)
  ) first_hit (
      .first_bits (cand_hit_s3),
      .first_found(first_hit_found_s3),
      .first_index(first_hit_lane_s3)
  );

  // Keep the previous beat's distance while any lane still finds it, or while
  // its column still matched in the lookahead of the newest compared beat. The
  // hash table forgets old positions, so a long repeat would otherwise lose
  // its column to the first unrelated candidate.
  logic far_running_s3;

  assign far_running_s3 = (|far_hits_s7[LOOKAHEAD_LANES-1:LANES]) && (far_dist_s7 == far_dist_s4);

  always_comb begin
    if (beat_info_s3.beat == '0) begin
      far_valid_s3 = first_hit_found_s3;
      far_dist_s3  = cand_diff_s3[first_hit_lane_s3][POS_WIDTH-1:0];
    end else if (|cand_same_s3 || !first_hit_found_s3 || (far_valid_s4 && far_running_s3)) begin
      far_valid_s3 = far_valid_s4;
      far_dist_s3  = far_dist_s4;
    end else begin
      far_valid_s3 = 1'b1;
      far_dist_s3  = cand_diff_s3[first_hit_lane_s3][POS_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      beat_info_s4 <= beat_info_s3;
      far_dist_s4  <= far_dist_s3;
    end
  end

  // History read of the 16 source bytes
  pos_t source_start_s4;
  logic [WORD_WIDTH-1:0] source_word_s4;
  logic [HISTORY_BANKS-1:0][BANK_ADDR_WIDTH-1:0] history_read_addr;
  logic history_read;
  logic [LOOKAHEAD_LANES-1:0] lane_ok_s4;

  assign source_start_s4 = {beat_info_s4.beat, LANE_INDEX_WIDTH'(0)} - far_dist_s4;
  assign source_word_s4 = source_start_s4[POS_WIDTH-1:LANE_INDEX_WIDTH];
  assign history_read = pipe_advance && beat_valid_s4 && far_valid_s4;

  always_comb begin
    for (int bank = 0; bank < HISTORY_BANKS; bank++) begin
      logic [WORD_WIDTH-BANK_INDEX_WIDTH-1:0] row;
      row = source_word_s4[WORD_WIDTH-1:BANK_INDEX_WIDTH]
          + (WORD_WIDTH - BANK_INDEX_WIDTH)'(BANK_INDEX_WIDTH'(bank) < source_word_s4[BANK_INDEX_WIDTH-1:0]);
      history_read_addr[bank] = {beat_info_s4.parity, row};
    end
    for (int lane = 0; lane < LOOKAHEAD_LANES; lane++) begin
      lane_ok_s4[lane] = far_valid_s4
          && ({1'b0, far_dist_s4} <= {beat_info_s4.beat, LANE_INDEX_WIDTH'(0)} + (POS_WIDTH + 1)'(lane));
    end
  end

  logic [HISTORY_BANKS-1:0][BEAT_DATA_WIDTH-1:0] history_rdata_s5;

  for (genvar bank = 0; bank < HISTORY_BANKS; bank++) begin : g_history
    rga_ram_1r1w #(
        .DEPTH(HISTORY_BANK_DEPTH),
        .WIDTH(BEAT_DATA_WIDTH)
    ) history_ram (
        .clk(clk),
        .ram_read(history_read),
        .ram_read_addr(history_read_addr[bank]),
        .ram_rdata(history_rdata_s5[bank]),
        .ram_write(history_write[bank]),
        .ram_write_addr(history_write_addr),
        .ram_wdata(beat_data_s0)
    );
  end

  logic [LANE_INDEX_WIDTH-1:0] source_offset_s5;
  logic [BANK_INDEX_WIDTH-1:0] source_bank_s5;
  logic [LOOKAHEAD_LANES-1:0] lane_ok_s5;
  dist_t far_dist_s5;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      source_offset_s5 <= source_start_s4[LANE_INDEX_WIDTH-1:0];
      source_bank_s5 <= source_word_s4[BANK_INDEX_WIDTH-1:0];
      lane_ok_s5 <= lane_ok_s4;
      far_dist_s5 <= far_dist_s4;
    end
  end

  // Align the source bytes
  logic [SOURCE_BYTES-1:0][7:0] source_bytes_s5;
  logic [LOOKAHEAD_LANES-1:0][7:0] source_s5;

  always_comb begin
    for (int word = 0; word < HISTORY_BANKS; word++) begin
      for (int byte_index = 0; byte_index < LANES; byte_index++) begin
        source_bytes_s5[LANES*word+byte_index] =
            history_rdata_s5[BANK_INDEX_WIDTH'(word) + source_bank_s5][8*byte_index+:8];
      end
    end
    for (int lane = 0; lane < LOOKAHEAD_LANES; lane++) begin
      source_s5[lane] = source_bytes_s5[5'(lane)+5'(source_offset_s5)];
    end
  end

  logic [LOOKAHEAD_LANES-1:0][7:0] source_s6;
  logic [LOOKAHEAD_LANES-1:0] lane_ok_s6;
  dist_t far_dist_s6;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      source_s6   <= source_s5;
      lane_ok_s6  <= lane_ok_s5;
      far_dist_s6 <= far_dist_s5;
    end
  end

  // Compare against the beat and the next beat
  logic [LOOKAHEAD_LANES-1:0] far_hits_s6;

  always_comb begin
    for (int lane = 0; lane < LOOKAHEAD_LANES; lane++) begin
      logic [7:0] target;
      target = (lane < LANES) ? beat_data_s6[8*lane+:8] : beat_data_s5[8*(lane-LANES)+:8];
      far_hits_s6[lane] = lane_ok_s6[lane] && (source_s6[lane] == target);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      far_hits_s7 <= far_hits_s6;
      far_dist_s7 <= far_dist_s6;
    end
  end

  // Control flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_valid_s3 <= 1'b0;
      beat_valid_s4 <= 1'b0;
      far_valid_s4  <= 1'b0;
    end else if (pipe_advance) begin
      beat_valid_s2 <= beat_valid_s1;
      beat_valid_s3 <= beat_valid_s2;
      beat_valid_s4 <= beat_valid_s3;
      far_valid_s4  <= far_valid_s3 && beat_valid_s3;
    end
  end

endmodule
