// Output buffer. Parsed beats wait in a RAM until every match that starts in
// them has a shaping verdict, then leave with dropped matches rewritten as
// literals. The RAM also absorbs backpressure from the encoder.
module rga_lzc_out
  import rga_lzc_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       pipe_advance,
    input  logic                                       beat_valid_s12,
    input  out_entry_t                                 entry_s12,
    input  logic                [RECORD_INDEX_WIDTH:0] decided_count_4k,
    input  logic                [RECORD_INDEX_WIDTH:0] decided_count_1k,
    output record_index_t       [ EVENTS_PER_BEAT-1:0] record_index_4k,
    output record_index_t       [ EVENTS_PER_BEAT-1:0] record_index_1k,
    input  match_record_t       [ EVENTS_PER_BEAT-1:0] record_4k,
    input  match_record_t       [ EVENTS_PER_BEAT-1:0] record_1k,
    input  logic                                       job_valid,
    input  rga_pkg::evict_job_t                        job_head,
    output logic                                       job_pop,
    output logic                                       out_read_issue,
    output logic                [ OUT_COUNT_WIDTH-1:0] out_count,
    output logic                                       out_final_valid,
    output rga_pkg::lz_beat_t                          out_final_beat,
    output logic                                       lzc_enc_beat_valid,
    input  logic                                       lzc_enc_beat_ready,
    output rga_pkg::lz_beat_t                          lzc_enc_beat,
    output lzc_side_t                                  lzc_enc_side
);

  import rga_pkg::LANE_LITERAL;
  import rga_pkg::LANE_MATCH;
  import rga_pkg::LANE_COVERED;

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_COUNT_WIDTH = $clog2(SKID_DEPTH + 1);
  localparam int unsigned RECORD_COUNT_WIDTH = RECORD_INDEX_WIDTH + 1;

  typedef struct packed {
    rga_pkg::lz_beat_t beat;
    lzc_side_t side;
  } out_beat_t;

  typedef struct packed {
    logic [1:0] matches_4k;
    logic [1:0] matches_1k;
  } entry_matches_t;

  function automatic logic [1:0] count_matches(input lane_kinds_t kinds);
    count_matches = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count_matches = count_matches + 2'(kinds[lane] == LANE_MATCH);
    end
  endfunction

  // Buffer write
  logic [OUT_INDEX_WIDTH-1:0] write_index;
  logic [OUT_INDEX_WIDTH-1:0] read_index;
  logic buffer_write;
  entry_matches_t entry_matches[OUT_DEPTH];

  assign buffer_write = pipe_advance && beat_valid_s12;

  always_ff @(posedge clk) begin
    if (buffer_write) begin
      entry_matches[write_index] <= '{
          matches_4k: count_matches(entry_s12.kinds_4k),
          matches_1k: count_matches(entry_s12.kinds_1k)
      };
    end
  end

  // Release once the head's matches all have verdicts
  logic [RECORD_COUNT_WIDTH-1:0] read_count_4k;
  logic [RECORD_COUNT_WIDTH-1:0] read_count_1k;
  logic [RECORD_COUNT_WIDTH-1:0] pending_4k;
  logic [RECORD_COUNT_WIDTH-1:0] pending_1k;
  entry_matches_t head_matches;
  logic head_decided;
  logic read_pending;
  logic [SKID_COUNT_WIDTH-1:0] skid_count;
  logic skid_room;

  assign head_matches = entry_matches[read_index];
  assign pending_4k = decided_count_4k - read_count_4k;
  assign pending_1k = decided_count_1k - read_count_1k;
  assign head_decided = (pending_4k >= RECORD_COUNT_WIDTH'(head_matches.matches_4k))
      && (pending_1k >= RECORD_COUNT_WIDTH'(head_matches.matches_1k));
  assign skid_room = (skid_count + SKID_COUNT_WIDTH'(read_pending)) < SKID_COUNT_WIDTH'(SKID_DEPTH);
  assign out_read_issue = (out_count != '0) && head_decided && skid_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      out_count <= '0;
      read_count_4k <= '0;
      read_count_1k <= '0;
      read_pending <= 1'b0;
    end else begin
      if (buffer_write) begin
        write_index <= write_index + 1'b1;
      end
      if (out_read_issue) begin
        read_index <= read_index + 1'b1;
        read_count_4k <= read_count_4k + RECORD_COUNT_WIDTH'(head_matches.matches_4k);
        read_count_1k <= read_count_1k + RECORD_COUNT_WIDTH'(head_matches.matches_1k);
      end
      if (buffer_write != out_read_issue) begin
        out_count <= buffer_write ? out_count + 1'b1 : out_count - 1'b1;
      end
      read_pending <= out_read_issue;
    end
  end

  out_entry_t entry_read;

  rga_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) buffer_ram (
      .clk(clk),
      .ram_read(out_read_issue),
      .ram_read_addr(read_index),
      .ram_rdata(entry_read),
      .ram_write(buffer_write),
      .ram_write_addr(write_index),
      .ram_wdata(entry_s12)
  );

  // Records of the beat being read, taken when its read issues
  match_record_t [EVENTS_PER_BEAT-1:0] record_held_4k;
  match_record_t [EVENTS_PER_BEAT-1:0] record_held_1k;

  assign record_index_4k[0] = read_count_4k[RECORD_INDEX_WIDTH-1:0];
  assign record_index_4k[1] = read_count_4k[RECORD_INDEX_WIDTH-1:0] + 1'b1;
  assign record_index_1k[0] = read_count_1k[RECORD_INDEX_WIDTH-1:0];
  assign record_index_1k[1] = read_count_1k[RECORD_INDEX_WIDTH-1:0] + 1'b1;

  always_ff @(posedge clk) begin
    if (out_read_issue) begin
      record_held_4k <= record_4k;
      record_held_1k <= record_1k;
    end
  end

  // Rewrite dropped matches, and the cut-off tail of shortened ones, as literals.
  // A covered lane checks the last match before it in the beat, or the end
  // carried from earlier beats when there is none.
  pos_t cover_end_4k;
  pos_t cover_end_1k;
  pos_t cover_end_next_4k;
  pos_t cover_end_next_1k;
  rga_pkg::lz_lane_t [LANES-1:0] lanes_4k;
  rga_pkg::lz_lane_t [LANES-1:0] lanes_1k;

  function automatic rga_pkg::lz_lane_t [LANES-1:0] rewrite(
      input lane_kinds_t kinds, input match_record_t [EVENTS_PER_BEAT-1:0] records,
      input beat_t beat, input pos_t cover_end_in, output pos_t cover_end_out);
    logic [EVENTS_PER_BEAT-1:0][LANE_INDEX_WIDTH-1:0] match_lane;
    logic [LANE_COUNT_WIDTH-1:0] seen;
    seen = '0;
    match_lane = '0;
    cover_end_out = cover_end_in;
    for (int lane = 0; lane < LANES; lane++) begin
      logic slot;
      logic covered;
      logic [LANE_INDEX_WIDTH-1:0] span;
      slot = seen[0] || seen[1];
      span = LANE_INDEX_WIDTH'(lane) - match_lane[seen[1]];
      if (seen == '0) begin
        covered = {beat, LANE_INDEX_WIDTH'(lane)} < cover_end_in;
      end else begin
        covered = records[seen[1]].keep && records[seen[1]].len > len_t'(span);
      end
      rewrite[lane] = '{kind: LANE_LITERAL, match_len: '0, match_dist: '0};
      if (kinds[lane] == LANE_MATCH) begin
        if (records[slot].keep) begin
          rewrite[lane] = '{
              kind: LANE_MATCH,
              match_len: records[slot].len,
              match_dist: records[slot].distance
          };
        end
        match_lane[slot] = LANE_INDEX_WIDTH'(lane);
        cover_end_out = {beat, LANE_INDEX_WIDTH'(lane)}
            + (records[slot].keep ? pos_t'(records[slot].len) : '0);
        seen = seen + 1'b1;
      end else if (kinds[lane] == LANE_COVERED && covered) begin
        rewrite[lane].kind = LANE_COVERED;
      end
    end
  endfunction

  always_comb begin
    lanes_4k = rewrite(entry_read.kinds_4k, record_held_4k, entry_read.beat, cover_end_4k,
                       cover_end_next_4k);
    lanes_1k = rewrite(entry_read.kinds_1k, record_held_1k, entry_read.beat, cover_end_1k,
                       cover_end_next_1k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_end_4k <= '0;
      cover_end_1k <= '0;
    end else if (read_pending) begin
      cover_end_4k <= cover_end_next_4k;
      cover_end_1k <= cover_end_next_1k;
    end
  end

  // Final beat and skid buffer
  out_beat_t final_beat;

  assign final_beat = '{
          beat: '{
              data: entry_read.data,
              lane_4k: lanes_4k,
              lane_1k: lanes_1k,
              beat: entry_read.beat,
              last: entry_read.last
          },
          side: '{job: job_head, zero: entry_read.zero}
      };
  assign out_final_valid = read_pending;
  assign out_final_beat = final_beat.beat;
  assign job_pop = read_pending && entry_read.last;

  out_beat_t skid_out;
  logic skid_ready;

  rga_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(out_beat_t)
  ) skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(skid_ready),
      .in_data(final_beat),
      .out_valid(lzc_enc_beat_valid),
      .out_ready(lzc_enc_beat_ready),
      .out_data(skid_out),
      .fifo_count(skid_count)
  );

  assign lzc_enc_beat = skid_out.beat;
  assign lzc_enc_side = skid_out.side;

endmodule
