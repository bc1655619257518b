// Front-end cluster assertions, bound into rga_top_front
module rga_top_front_checker
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_top_pkg::*;
  import rga_top_front_pkg::*;
#(
    parameter int unsigned S = 1
) (
    input logic clk,
    input logic rst_n,

    input logic          front_mem_read_valid,
    input logic          mem_front_read_ready,
    input top_read_req_t front_mem_read,
    input logic          front_mem_free_valid,
    input logic          mem_front_free_ready,
    input slab_free_t    front_mem_free,
    input logic          front_mem_meta_write_valid[S],
    input logic          mem_front_meta_write_ready[S],
    input stripe_write_t front_mem_meta_write      [S],
    input logic          front_comp_commit_ready,
    input logic          front_mem_reader_enter,
    input logic          front_mem_reader_leave,
    input logic          cmd_csr_ready,
    input logic          cmd_csr_done,
    input logic          cmd_top_block,
    input logic          cmd_evict_block,
    input logic          host_top_busy,
    input logic          front_mem_alloc_init,

    // Stage A, as the page buffer and the map queue see it
    input logic      op_write_a,
    input logic      pbuf_write_ready_a,
    input logic      op_pbuf_a,
    input logic      pbuf_op_ready_a,
    input logic      haz_read_valid_a,
    input haz_read_t haz_read_a,
    input logic      haz_op_valid_a,
    input haz_op_t   haz_op_a
);

  // Boundary handshakes the cluster drives
  a_read_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_read_valid && !mem_front_read_ready |=> front_mem_read_valid && $stable(
      front_mem_read
  ));

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_free_valid && !mem_front_free_ready |=> front_mem_free_valid && $stable(
      front_mem_free
  ));

  // Held check against registered copies, because $stable of an array element is not handled
  for (genvar sub = 0; sub < S; sub++) begin : g_sub
    logic write_held_q;
    stripe_write_t write_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_held_q <= 1'b0;
        write_q <= '0;
      end else begin
        write_held_q <= front_mem_meta_write_valid[sub] && !mem_front_meta_write_ready[sub];
        write_q <= front_mem_meta_write[sub];
      end
    end

    a_meta_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_held_q |-> front_mem_meta_write_valid[sub] && (front_mem_meta_write[sub] == write_q));
  end

  // Read jobs describe at least one stripe of a stored page
  a_read_job_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_read_valid |-> (front_mem_read.disp.job.stripe_count != '0) &&
      (front_mem_read.disp.job.first_offset < 7'(STRIPE_BYTES)) &&
      (front_mem_read.disp.mode != MODE_ZERO) && (front_mem_read.disp.job.chunk_len != '0));

  // Stage A is never refused, because the hazard table places only what fits
  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) op_write_a |-> pbuf_write_ready_a);
  a_op_taken :
  assert property (@(posedge clk) disable iff (!rst_n) op_pbuf_a |-> pbuf_op_ready_a);

  // The page buffer's bank rule at stage A
  a_stage_a_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_read_valid_a && haz_op_valid_a &&
      ((haz_op_a.kind == HAZ_OP_WRITE) || (haz_op_a.kind == HAZ_OP_CONVERT)) |->
      (haz_read_a.line[FRAME_BANK_WIDTH-1:0] != haz_op_a.line[FRAME_BANK_WIDTH-1:0]));

  // Commands
  a_cmd_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_csr_done |=> !cmd_csr_done);
  a_cmd_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_csr_done |-> !cmd_csr_ready);
  a_alloc_init_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) front_mem_alloc_init |-> cmd_top_block);

  // No victim is held back while a host request is outstanding, because it
  // may be a write waiting for a frame
  a_victims_pass_for_host :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_evict_block |-> !host_top_busy);
  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_alloc_init |-> !front_mem_reader_enter && !front_mem_reader_leave);

  c_read_job :
  cover property (@(posedge clk) disable iff (!rst_n) front_mem_read_valid && mem_front_read_ready);
  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) front_comp_commit_ready);

endmodule
