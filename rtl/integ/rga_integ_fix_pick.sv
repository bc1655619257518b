// Erasure pick of the segment correction: the lowest pending codeword of
// hypothesis A, or of hypothesis B when A has none pending. Each mask goes
// through a log-depth prefix OR, so the pick comes out one-hot, and the
// codeword's group is taken by an AND-OR over that pick instead of a
// decoded index.
module rga_integ_fix_pick
  import rga_integ_pkg::*;
(
    input  logic       [FIX_MAX_CODEWORDS-1:0]                     fix_pick_pending_a,
    input  logic       [FIX_MAX_CODEWORDS-1:0]                     fix_pick_pending_b,
    input  logic       [FIX_MAX_CODEWORDS-1:0][RS_GROUP_WIDTH-1:0] fix_pick_group,
    output logic                                                   pick_fix_found,
    output logic                                                   pick_fix_pass_b,
    output logic       [FIX_MAX_CODEWORDS-1:0]                     pick_fix_select_a,
    output logic       [FIX_MAX_CODEWORDS-1:0]                     pick_fix_select_b,
    output fix_index_t                                             pick_fix_index,
    output logic       [   RS_GROUP_WIDTH-1:0]                     pick_fix_group
);

  localparam int unsigned PREFIX_LEVELS = $clog2(FIX_MAX_CODEWORDS);

  typedef logic [FIX_MAX_CODEWORDS-1:0] pick_mask_t;

  // Kogge-Stone prefix OR, then the set bit with nothing set below it
  function automatic pick_mask_t lowest_of(input pick_mask_t mask);
    pick_mask_t prefix;
    pick_mask_t shifted;
    prefix = mask;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      shifted = prefix << (1 << level);
      prefix  = prefix | shifted;
    end
    return mask & ~(prefix << 1);
  endfunction

  logic found_a;
  logic found_b;
  pick_mask_t lowest_a;
  pick_mask_t lowest_b;
  pick_mask_t select;

  assign found_a = |fix_pick_pending_a;
  assign found_b = |fix_pick_pending_b;
  assign lowest_a = lowest_of(fix_pick_pending_a);
  assign lowest_b = lowest_of(fix_pick_pending_b);

  // Hypothesis A first
  assign pick_fix_found = found_a || found_b;
  assign pick_fix_pass_b = !found_a;
  assign pick_fix_select_a = lowest_a;
  assign pick_fix_select_b = found_a ? '0 : lowest_b;
  assign select = pick_fix_select_a | pick_fix_select_b;

  // Index and group of the one-hot pick
  always_comb begin
    pick_fix_index = '0;
    pick_fix_group = '0;
    for (int index = 0; index < FIX_MAX_CODEWORDS; index++) begin
      pick_fix_index |= select[index] ? fix_index_t'(index) : '0;
      pick_fix_group |= select[index] ? fix_pick_group[index] : '0;
    end
  end

endmodule
