// Canonical code walk and code checks, one code length per cycle
module rga_infl_canon
  import rga_infl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        job_canon_clear,
    input  logic                        header_canon_start,
    input  count_t    [MAX_CODE_BITS:1] header_canon_count,
    output logic                        canon_header_done,
    output logic                        canon_header_step,
    output code_len_t                   canon_header_length,
    output first_t                      canon_header_code,
    output logic                        canon_header_over,
    output logic                        canon_header_incomplete,
    output code_len_t                   canon_header_max_len
);

  localparam int unsigned LEFT_WIDTH = FIRST_WIDTH + 2;

  typedef enum logic [1:0] {
    CANON_IDLE = 2'd0,
    CANON_STEP = 2'd1,
    CANON_DONE = 2'd2
  } canon_state_e;

  canon_state_e state;
  code_len_t length;
  first_t code;
  logic signed [LEFT_WIDTH-1:0] left;
  logic signed [LEFT_WIDTH-1:0] left_next;
  first_t code_next;
  count_t count_now;

  assign count_now = header_canon_count[length];
  assign left_next = (left <<< 1) - LEFT_WIDTH'(count_now);
  assign code_next = (code + first_t'(count_now)) << 1;
  assign canon_header_done = (state == CANON_DONE);
  assign canon_header_step = (state == CANON_STEP);
  assign canon_header_length = length;
  assign canon_header_code = code;
  assign canon_header_incomplete = (left != '0);

  // Walk the lengths from 1 to 15
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CANON_IDLE;
      length <= '0;
      code <= '0;
      left <= '0;
      canon_header_over <= 1'b0;
      canon_header_max_len <= '0;
    end else if (job_canon_clear) begin
      state <= CANON_IDLE;
      length <= '0;
      code <= '0;
      left <= '0;
      canon_header_over <= 1'b0;
      canon_header_max_len <= '0;
    end else begin
      case (state)
        CANON_IDLE: begin
          if (header_canon_start) begin
            state <= CANON_STEP;
            length <= code_len_t'(1);
            code <= '0;
            left <= LEFT_WIDTH'(1);
            canon_header_over <= 1'b0;
            canon_header_max_len <= '0;
          end
        end
        CANON_STEP: begin
          code <= code_next;
          left <= left_next;
          if (left_next < 0) begin
            canon_header_over <= 1'b1;
          end
          if (count_now != '0) begin
            canon_header_max_len <= length;
          end
          if (length == code_len_t'(MAX_CODE_BITS)) begin
            state <= CANON_DONE;
          end else begin
            length <= length + 1'b1;
          end
        end
        CANON_DONE: begin
          if (header_canon_start) begin
            state <= CANON_STEP;
            length <= code_len_t'(1);
            code <= '0;
            left <= LEFT_WIDTH'(1);
            canon_header_over <= 1'b0;
            canon_header_max_len <= '0;
          end
        end
        default: state <= CANON_IDLE;
      endcase
    end
  end

endmodule
