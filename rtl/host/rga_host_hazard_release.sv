// Delayed no_evict release of the hazard table. A zero-range step or a
// poison request's conversion keeps its page's no_evict set until it has
// left stage C, because the page buffer starts an eviction in the cycle it
// is placed and would otherwise stream the frame that the step drops at
// stage A. The executed steps' slots run down a pipeline of the stage
// depth, and the last stage clears the flag from registers only.
module rga_host_hazard_release
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  engine_release_start_h,
    input  slot_t engine_release_slot_h,
    input  logic  engine_release_zero_valid,
    input  slot_t engine_release_zero_slot,
    input  logic  engine_release_poison_valid,
    input  logic  engine_release_poison_done,
    input  logic  engine_release_poison_convert,
    input  slot_t engine_release_poison_slot,
    output logic  release_slot_clear,
    output slot_t release_slot
);

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } release_t;

  release_t release_q[PIPE_STAGES];
  release_t release_last;
  logic release_newer;
  logic release_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PIPE_STAGES; stage++) begin
        release_q[stage] <= '0;
      end
    end else begin
      release_q[0].valid <= engine_release_start_h;
      release_q[0].slot  <= engine_release_slot_h;
      for (int stage = 1; stage < PIPE_STAGES; stage++) begin
        release_q[stage] <= release_q[stage-1];
      end
    end
  end

  assign release_last = release_q[PIPE_STAGES-1];

  // The release skips a slot that a newer step has taken in the meantime
  // or that a poison request still holds. A poison request without a
  // conversion releases at its map result, which comes after it has left
  // stage C.
  always_comb begin
    release_newer = 1'b0;
    for (int stage = 0; stage < PIPE_STAGES - 1; stage++) begin
      if (release_q[stage].valid && (release_q[stage].slot == release_last.slot)) begin
        release_newer = 1'b1;
      end
    end
  end

  assign release_waiting =
      (engine_release_zero_valid && (engine_release_zero_slot == release_last.slot)) ||
      (engine_release_poison_valid &&
       (!engine_release_poison_done || engine_release_poison_convert) &&
       (engine_release_poison_slot == release_last.slot));
  assign release_slot_clear = release_last.valid && !release_newer && !release_waiting;
  assign release_slot = release_last.slot;

endmodule
