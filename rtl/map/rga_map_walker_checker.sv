// Walker port assertions: offers held until taken
module rga_map_walker_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;
#(
    parameter int unsigned SUBS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic            [SUBS-1:0] read_valid_q,
    input logic            [SUBS-1:0] read_ready,
    input chan_meta_read_t [SUBS-1:0] read_offer_q,
    input logic                       write_valid_s2,
    input logic                       write_ready_s2,
    input stripe_write_t              write_stripe_s2,
    input logic                       walk_map_fill_valid,
    input logic                       map_walk_fill_ready,
    input mshr_t                      walk_map_fill_mshr
);

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_port
    read_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid_q[sub] && !read_ready[sub] |=> read_valid_q[sub] && $stable(
        read_offer_q[sub]
    ));
  end

  write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_s2 && !write_ready_s2 |=> write_valid_s2 && $stable(
      write_stripe_s2
  ));

  fill_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_map_fill_valid && !map_walk_fill_ready |=>
      walk_map_fill_valid && $stable(
      walk_map_fill_mshr
  ));

endmodule
