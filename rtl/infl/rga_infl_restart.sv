// Deflate restart: checkpoints at segment boundaries and the rewind for a resend
//
// For every segment boundary we record the decoder state at the start of the
// step whose bits cross it: the header prefix, a code-length step or a symbol
// step. A resend from segment s is held until the first pass has drained, then
// every stage is set back to the checkpoint of boundary s in one cycle and the
// resend's first beat is taken. When the job has stopped, or no step crossed
// the boundary, nothing after it depends on the segment, so only its verdicts
// are set back and the resend is dropped.
module rga_infl_restart
  import rga_infl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         job_restart_clear,
    input  logic                         integ_restart_beat_valid,
    input  logic                         integ_restart_beat_restart,
    input  seg_t                         integ_restart_beat_seg,
    input  bit_pos_t                     bits_read_pos,
    input  logic          [SEGMENTS-1:0] bits_seg_end_valid,
    input  bit_pos_t      [SEGMENTS-1:0] bits_seg_end_pos,
    input  logic                         header_restart_step,
    input  logic                         header_restart_prefix,
    input  logic                         header_restart_error,
    input  length_index_t                header_restart_length_index,
    input  code_len_t                    header_restart_previous_len,
    input  logic                         decode_restart_step,
    input  logic                         decode_restart_error,
    input  out_pos_t                     decode_restart_out_total,
    input  logic                         lane_restart_quiet,
    input  logic                         lane_restart_stopped,
    output logic                         restart_bits_capture,
    output logic          [SEGMENTS-1:0] restart_bits_save,
    output logic                         restart_bits_save_prefix,
    output logic                         restart_take,
    output logic                         restart_rewind,
    output restart_kind_e                restart_rewind_kind,
    output logic          [SEGMENTS-1:1] restart_point_valid,
    output seg_t                         restart_rewind_seg,
    output bit_pos_t                     restart_rewind_read_pos,
    output length_index_t                restart_rewind_length_index,
    output code_len_t                    restart_rewind_previous_len,
    output out_pos_t                     restart_rewind_out_pos
);

  typedef enum logic [1:0] {
    RESTART_IDLE   = 2'd0,
    RESTART_WAIT   = 2'd1,
    RESTART_REWIND = 2'd2,
    RESTART_TAKE   = 2'd3
  } restart_state_e;

  restart_state_e state;
  logic [SEGMENTS-1:1] point_valid;
  restart_point_t point[SEGMENTS-1];
  restart_point_t point_now;
  logic stepping;
  logic stepping_error;

  // Step of the cycle before, registered so that its crossing test starts
  // from flops
  logic step_valid_d1;
  logic step_error_d1;
  bit_pos_t step_start_d1;
  logic [SEGMENTS-1:0] step_seg_end_valid_d1;
  restart_point_t point_d1;

  // State at the start of this cycle's step
  assign stepping = header_restart_step || decode_restart_step;
  assign stepping_error = header_restart_error || decode_restart_error;

  always_comb begin
    point_now = '0;
    point_now.length_index = header_restart_length_index;
    point_now.previous_len = header_restart_previous_len;
    // A header step comes before any output. While a next job's header runs,
    // the decode's count belongs to the current job.
    if (header_restart_prefix) begin
      point_now.kind = RESTART_PREFIX;
    end else if (header_restart_step) begin
      point_now.kind = RESTART_LENGTHS;
      point_now.read_pos = bits_read_pos;
    end else begin
      point_now.kind = RESTART_DECODE;
      point_now.read_pos = bits_read_pos;
      point_now.out_pos = decode_restart_out_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_d1 <= 1'b0;
      step_error_d1 <= 1'b0;
    end else if (job_restart_clear || restart_rewind) begin
      step_valid_d1 <= 1'b0;
      step_error_d1 <= 1'b0;
    end else begin
      step_valid_d1 <= stepping;
      step_error_d1 <= stepping_error;
    end
  end

  always_ff @(posedge clk) begin
    if (stepping) begin
      step_start_d1 <= bits_read_pos;
      step_seg_end_valid_d1 <= bits_seg_end_valid;
      point_d1 <= point_now;
    end
  end

  // Boundary t lies at the end of segment t - 1. The read position has moved
  // past the step by now, so it is the step's end. A step that fails is taken
  // to cross every boundary known at its start that lies at or after it,
  // because its code may have been read from there.
  always_comb begin
    restart_bits_save = '0;
    for (int unsigned boundary = 1; boundary < SEGMENTS; boundary++) begin
      if (step_valid_d1 && !point_valid[boundary] && step_seg_end_valid_d1[boundary-1] &&
          (step_start_d1 <= bits_seg_end_pos[boundary-1]) &&
          (step_error_d1 || (bits_read_pos > bits_seg_end_pos[boundary-1]))) begin
        restart_bits_save[boundary] = 1'b1;
      end
    end
  end

  assign restart_bits_capture = stepping;
  assign restart_bits_save_prefix = header_restart_prefix;

  // Rewind of the held resend
  seg_t seg;
  logic rewind_drop;
  restart_point_t point_seg;

  assign seg = integ_restart_beat_seg;
  assign rewind_drop = lane_restart_stopped || ((seg != '0) && !point_valid[seg]);
  assign point_seg = point[seg-1'b1];
  assign restart_point_valid = point_valid;
  assign restart_take = (state == RESTART_TAKE);
  assign restart_rewind = (state == RESTART_REWIND);
  assign restart_rewind_seg = seg;

  always_comb begin
    restart_rewind_read_pos = point_seg.read_pos;
    restart_rewind_length_index = point_seg.length_index;
    restart_rewind_previous_len = point_seg.previous_len;
    restart_rewind_out_pos = point_seg.out_pos;
    if (rewind_drop) begin
      restart_rewind_kind = RESTART_DROP;
    end else if (seg == '0) begin
      restart_rewind_kind = RESTART_FULL;
      restart_rewind_read_pos = '0;
      restart_rewind_out_pos = '0;
    end else begin
      restart_rewind_kind = point_seg.kind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RESTART_IDLE;
      point_valid <= '0;
    end else if (job_restart_clear) begin
      state <= RESTART_IDLE;
      point_valid <= '0;
    end else begin
      case (state)
        RESTART_IDLE: begin
          if (integ_restart_beat_valid && integ_restart_beat_restart) begin
            state <= RESTART_WAIT;
          end
        end
        RESTART_WAIT: begin
          if (lane_restart_quiet) begin
            state <= RESTART_REWIND;
          end
        end
        RESTART_REWIND: state <= RESTART_TAKE;
        RESTART_TAKE: begin
          if (integ_restart_beat_valid) begin
            state <= RESTART_IDLE;
          end
        end
        default: state <= RESTART_IDLE;
      endcase
      point_valid <= point_valid | restart_bits_save[SEGMENTS-1:1];
      if (restart_rewind && !rewind_drop) begin
        for (int unsigned boundary = 1; boundary < SEGMENTS; boundary++) begin
          if (boundary >= 32'(seg)) begin
            point_valid[boundary] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned boundary = 1; boundary < SEGMENTS; boundary++) begin
      if (restart_bits_save[boundary]) begin
        point[boundary-1] <= point_d1;
      end
    end
  end

endmodule
