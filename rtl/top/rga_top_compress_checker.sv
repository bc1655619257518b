// Compression cluster boundary: handshakes it drives, reset and idle
module rga_top_compress_checker
  import rga_pkg::*;
#(
    parameter int unsigned COMPRESSORS = 4,
    parameter int unsigned SUBS = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          comp_top_idle,
    input logic          comp_csr_withdrawn,
    input logic          comp_front_line_ready    [COMPRESSORS],
    input logic          comp_front_commit_valid,
    input logic          front_comp_commit_ready,
    input evict_commit_t comp_front_commit,
    input logic          comp_front_withdraw_valid,
    input logic          front_comp_withdraw_ready,
    input evict_job_t    comp_front_withdraw,
    input logic          comp_mem_slab_valid,
    input logic          mem_comp_slab_ready,
    input slab_req_t     comp_mem_slab,
    input logic          comp_mem_grant_ready,
    input logic          comp_mem_write_valid     [       SUBS],
    input logic          mem_comp_write_ready     [       SUBS],
    input stripe_write_t comp_mem_write           [       SUBS]
);

  // Unpacked ports into vectors, which the sampled-value functions take
  logic [SUBS-1:0] write_valid;
  logic [SUBS-1:0] write_ready;
  stripe_write_t [SUBS-1:0] write;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      write_valid[sub] = comp_mem_write_valid[sub];
      write_ready[sub] = mem_comp_write_ready[sub];
      write[sub] = comp_mem_write[sub];
    end
  end

  // Outputs hold until accepted
  commit_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_front_commit_valid && !front_comp_commit_ready |=>
      comp_front_commit_valid && $stable(
      comp_front_commit
  ));

  withdraw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_front_withdraw_valid && !front_comp_withdraw_ready |=>
      comp_front_withdraw_valid && $stable(
      comp_front_withdraw
  ));

  slab_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_mem_slab_valid && !mem_comp_slab_ready |=> comp_mem_slab_valid && $stable(
      comp_mem_slab
  ));

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    write_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[sub] && !write_ready[sub] |=> write_valid[sub] && $stable(
        write[sub]
    ));

    write_kind_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[sub] |-> write[sub].kind == JOB_EVICT_WRITE);

    write_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n) comp_top_idle |-> !write_valid[sub]);

    write_reset_a :
    assert property (@(posedge clk) !rst_n |-> !write_valid[sub]);
  end

  // Nothing offered or taken in reset
  for (genvar lane = 0; lane < COMPRESSORS; lane++) begin : g_lane
    line_reset_a :
    assert property (@(posedge clk) !rst_n |-> !comp_front_line_ready[lane]);
  end

  outputs_reset_a :
  assert property (@(posedge clk) !rst_n |->
      !comp_front_commit_valid && !comp_front_withdraw_valid && !comp_mem_slab_valid &&
      !comp_mem_grant_ready && !comp_csr_withdrawn);

  // One pulse per withdraw taken
  withdrawn_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) comp_csr_withdrawn == $past(
      comp_front_withdraw_valid && front_comp_withdraw_ready
  ) || $past(
      !rst_n
  ));

  idle_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_top_idle |-> !comp_front_commit_valid && !comp_front_withdraw_valid &&
      !comp_mem_slab_valid && !comp_mem_grant_ready);

endmodule
