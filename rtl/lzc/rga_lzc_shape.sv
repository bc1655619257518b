// Output shaping for one LZ4 stream. We run the decoder cycle model over the
// sequences as their matches end and keep a match only when its last byte
// leaves the model decoder within ceil(E/32) + 4 cycles. Otherwise the match
// is cut at the last model cycle boundary inside it, or dropped, and its
// bytes join the next sequence as literals. Verdicts land in a record table
// indexed by match number for the output stage.
module rga_lzc_shape
  import rga_lzc_pkg::*;
#(
    parameter int unsigned BLOCK_BYTES = rga_pkg::PAGE_BYTES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pipe_advance,
    input  logic                                 beat_valid_s12,
    input  beat_info_t                           beat_info_s12,
    input  match_event_t  [ EVENTS_PER_BEAT-1:0] events_s12,
    input  record_index_t [ EVENTS_PER_BEAT-1:0] record_read_index,
    output match_record_t [ EVENTS_PER_BEAT-1:0] record_read,
    output logic          [RECORD_INDEX_WIDTH:0] decided_count
);

  localparam int unsigned BYTES_PER_CYCLE = rga_pkg::LZD_BYTES_PER_CYCLE;
  localparam int unsigned SEQUENCES_PER_CYCLE = rga_pkg::LZD_SEQUENCES_PER_CYCLE;
  localparam int unsigned SLACK = rga_pkg::SHAPE_SLACK_CYCLES;
  localparam int unsigned CYCLE_SHIFT = $clog2(BYTES_PER_CYCLE);
  localparam int unsigned SIZE_WIDTH = POS_WIDTH + 1;
  localparam int unsigned SEQUENCE_COUNT_WIDTH = $clog2(SEQUENCES_PER_CYCLE + 1);

  typedef logic [SHAPE_CYCLE_WIDTH-1:0] cycle_t;
  typedef logic [SIZE_WIDTH-1:0] size_t;
  typedef logic [SEQUENCE_COUNT_WIDTH-1:0] sequence_count_t;

  // Model decoder after the last kept sequence. The open cycle ends at
  // boundary, and ceil((boundary - base) / 32) is kept beside it.
  typedef struct packed {
    cycle_t          cycle;
    size_t           boundary;
    cycle_t          boundary_cycles;
    sequence_count_t sequences;
    size_t           last_end;
    cycle_t          last_end_cycles;
  } model_t;

  typedef struct packed {
    logic   keep;
    len_t   len;
    model_t model;
  } verdict_t;

  // Event fields that do not depend on the model, a stage ahead
  typedef struct packed {
    logic valid;
    record_index_t index;
    size_t start;
    size_t finish;
    size_t finish_round;
    cycle_t finish_cycles;
    dist_t distance;
  } shape_event_t;

  function automatic model_t block_start(input size_t base);
    block_start = '{
        cycle: '0,
        boundary: base,
        boundary_cycles: '0,
        sequences: '0,
        last_end: base,
        last_end_cycles: '0
    };
  endfunction

  // A new cycle opens when the last one is full or has all its sequences
  function automatic model_t open_cycle(input model_t model);
    open_cycle = model;
    if (model.last_end == model.boundary || model.sequences == sequence_count_t'(SEQUENCES_PER_CYCLE)) begin
      open_cycle.cycle = model.cycle + 1'b1;
      open_cycle.boundary = model.last_end + size_t'(BYTES_PER_CYCLE);
      open_cycle.boundary_cycles = model.last_end_cycles + 1'b1;
      open_cycle.sequences = '0;
    end
  endfunction

  function automatic verdict_t decide(input model_t model, input size_t start, input size_t finish,
                                      input size_t finish_round, input cycle_t finish_cycles);
    model_t opened;
    model_t whole;
    model_t part;
    size_t  beyond;
    cycle_t steps;
    size_t  cut;
    opened = open_cycle(model);

    // Whole match: whole cycles beyond the open one
    beyond = finish_round - opened.boundary;
    steps = cycle_t'(beyond >> CYCLE_SHIFT);
    whole = opened;
    whole.cycle = opened.cycle + steps;
    whole.boundary = opened.boundary + (size_t'(steps) << CYCLE_SHIFT);
    whole.boundary_cycles = opened.boundary_cycles + steps;
    whole.sequences = (steps == '0) ? opened.sequences + 1'b1 : sequence_count_t'(1);
    whole.last_end = finish;
    whole.last_end_cycles = finish_cycles;

    // Cut at the last boundary inside the match, which leaves the model
    // exactly as far behind as it was when the cycle opened
    cut = whole.boundary - size_t'(BYTES_PER_CYCLE);
    part = whole;
    part.cycle = whole.cycle - 1'b1;
    part.boundary = cut;
    part.boundary_cycles = whole.boundary_cycles - 1'b1;
    part.sequences = sequence_count_t'(1);
    part.last_end = cut;
    part.last_end_cycles = whole.boundary_cycles - 1'b1;

    if (whole.cycle <= finish_cycles + cycle_t'(SLACK)) begin
      decide = '{keep: 1'b1, len: len_t'(finish - start), model: whole};
    end else if (steps != '0 && cut >= start + size_t'(rga_pkg::MATCH_MIN)
                 && opened.cycle <= opened.boundary_cycles + cycle_t'(SLACK)) begin
      decide = '{keep: 1'b1, len: len_t'(cut - start), model: part};
    end else begin
      decide = '{keep: 1'b0, len: '0, model: model};
    end
  endfunction

  // Stage ahead of the model
  logic block_first_s12;
  size_t base_s12;
  shape_event_t event_s12;
  shape_event_t event_s13;
  logic extra_valid_s13;
  record_index_t extra_index_s13;
  logic block_first_s13;
  size_t base_s13;
  logic shape_pending_s13;

  pos_t beat_start_s12;
  pos_t base_pos_s12;

  assign beat_start_s12 = {beat_info_s12.beat, LANE_INDEX_WIDTH'(0)};
  assign base_pos_s12 = beat_start_s12 & ~pos_t'(BLOCK_BYTES - 1);
  assign base_s12 = size_t'(base_pos_s12);
  assign block_first_s12 = (beat_start_s12 & pos_t'(BLOCK_BYTES - 1)) == '0;

  always_comb begin
    event_s12 = '{
        valid: events_s12[0].valid,
        index: events_s12[0].index,
        start: size_t'(events_s12[0].start),
        finish: size_t'(events_s12[0].finish),
        finish_round: size_t'(events_s12[0].finish) + size_t'(BYTES_PER_CYCLE - 1),
        finish_cycles:
        cycle_t
        '(
        (size_t'(events_s12[0].finish) - base_s12 + size_t'(BYTES_PER_CYCLE - 1)) >> CYCLE_SHIFT
        ),
        distance: events_s12[0].distance
    };
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      event_s13 <= event_s12;
      extra_valid_s13 <= events_s12[1].valid;
      extra_index_s13 <= events_s12[1].index;
      block_first_s13 <= block_first_s12;
      base_s13 <= base_s12;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_pending_s13 <= 1'b0;
    end else begin
      shape_pending_s13 <= pipe_advance && beat_valid_s12;
    end
  end

  // Model update, once per beat
  model_t   model_q;
  model_t   model_start_s13;
  verdict_t verdict_s13;

  assign model_start_s13 = block_first_s13 ? block_start(base_s13) : model_q;
  assign verdict_s13 = decide(
      model_start_s13,
      event_s13.start,
      event_s13.finish,
      event_s13.finish_round,
      event_s13.finish_cycles
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= block_start('0);
      decided_count <= '0;
    end else if (shape_pending_s13) begin
      model_q <= event_s13.valid ? verdict_s13.model : model_start_s13;
      decided_count <= decided_count + (RECORD_INDEX_WIDTH + 1)'(event_s13.valid)
          + (RECORD_INDEX_WIDTH + 1)'(extra_valid_s13);
    end
  end

  // Record table. A second match ending in the same beat only happens right
  // at a block end and is always dropped, so the model takes one match a cycle.
  match_record_t record_table[RECORDS];

  always_ff @(posedge clk) begin
    if (shape_pending_s13 && event_s13.valid) begin
      record_table[event_s13.index] <= '{
          keep: verdict_s13.keep,
          len: verdict_s13.len,
          distance: event_s13.distance
      };
    end
    if (shape_pending_s13 && extra_valid_s13) begin
      record_table[extra_index_s13] <= '{keep: 1'b0, len: '0, distance: '0};
    end
  end

  always_comb begin
    for (int slot = 0; slot < EVENTS_PER_BEAT; slot++) begin
      record_read[slot] = record_table[record_read_index[slot]];
    end
  end

endmodule
