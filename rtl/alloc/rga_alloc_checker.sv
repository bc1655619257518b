// Slab allocator checks: handshakes, classes, stack bounds, reader counts
module rga_alloc_checker
  import rga_pkg::*;
  import rga_alloc_pkg::*;
#(
    parameter int unsigned SUBS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enc_alloc_req_valid,
    input logic                    enc_alloc_req_ready,
    input slab_req_t               enc_alloc_req,
    input logic                    alloc_enc_grant_valid,
    input logic                    alloc_enc_grant_ready,
    input slab_grant_t             alloc_enc_grant,
    input logic                    commit_alloc_free_valid,
    input slab_free_t              commit_alloc_free,
    input logic         [SUBS-1:0] alloc_chan_read_valid,
    input logic         [SUBS-1:0] alloc_chan_read_ready,
    input logic         [SUBS-1:0] alloc_chan_write_valid,
    input logic         [SUBS-1:0] alloc_chan_write_ready,
    input stack_count_t            current_count,
    input alloc_state_e            state_q,
    input logic                    node_bad,
    input logic                    node_fixed
);

  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_alloc_req_valid && !enc_alloc_req_ready |=> enc_alloc_req_valid && $stable(
      enc_alloc_req
  ));

  req_class_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_alloc_req_valid |-> (enc_alloc_req.slab_class != '0) &&
      (enc_alloc_req.slab_class <= slab_class_t'(RAW_CLASS)));

  free_class_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_alloc_free_valid |-> (commit_alloc_free.slab_class != '0) &&
      (commit_alloc_free.slab_class <= slab_class_t'(RAW_CLASS)) &&
      (32'(commit_alloc_free.sub) < SUBS));

  grant_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_enc_grant_valid && !alloc_enc_grant_ready |=> alloc_enc_grant_valid && $stable(
      alloc_enc_grant
  ));

  grant_matches_req_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_enc_grant_valid |-> enc_alloc_req_valid &&
      (alloc_enc_grant.slab_class == enc_alloc_req.slab_class));

  stack_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_count <= STACK_COUNT_WIDTH'(STACK_DEPTH));

  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_chan_read_valid & ~alloc_chan_read_ready) != '0 |=> (alloc_chan_read_valid & $past(
      alloc_chan_read_valid
  )) == $past(
      alloc_chan_read_valid
  ));

  write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_chan_write_valid & ~alloc_chan_write_ready) != '0 |=> (alloc_chan_write_valid & $past(
      alloc_chan_write_valid
  )) == $past(
      alloc_chan_write_valid
  ));

  one_port_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {alloc_chan_read_valid, alloc_chan_write_valid}
  ));

  state_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= ALLOC_INIT);

  // A node is linked only after its check bytes matched or it was corrected
  node_checked_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ALLOC_REFILL_LINK |-> $past(
      (state_q == ALLOC_REFILL_VERIFY && !node_bad) || (state_q == ALLOC_REFILL_FIX && node_fixed)
  ));

endmodule
