// Poison request checks of the memory side: every error path's request held
// until taken, a host read's taken only with the front end's handshake, and
// a waiting request's ticket not handed to a new job
module rga_top_memory_poison_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG  = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic clk,
    input logic rst_n,
    input logic jobs_poison_accept,
    input ticket_t jobs_poison_ticket,
    input logic ecc_top_poison_valid[SUBS],
    input logic top_ecc_poison_ready[SUBS],
    input ecc_poison_t ecc_top_poison[SUBS],
    input logic mem_front_poison_valid,
    input logic front_mem_poison_ready,
    input rga_top_pkg::top_poison_t mem_front_poison,
    input logic [SUBS-1:0] slot_full_q,
    input logic [(SUBS > 1 ? $clog2(SUBS) : 1)-1:0] offer_sub_q
);

  logic [SUBS-1:0] taken;
  logic [SUBS-1:0] ticket_reused;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      taken[sub] = ecc_top_poison_valid[sub] && top_ecc_poison_ready[sub];
      ticket_reused[sub] = ecc_top_poison_valid[sub] && jobs_poison_accept &&
          (ticket_t'(ecc_top_poison[sub].tag) == jobs_poison_ticket);
    end
  end

  // No request is dropped: each stays offered until taken
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_held
    rga_chan_hold_checker #(
        .WIDTH($bits(ecc_poison_t))
    ) request_held (
        .clk(clk),
        .rst_n(rst_n),
        .valid(ecc_top_poison_valid[sub]),
        .ready(top_ecc_poison_ready[sub]),
        .payload(ecc_top_poison[sub])
    );
  end

  rga_chan_hold_checker #(
      .WIDTH($bits(rga_top_pkg::top_poison_t))
  ) front_held (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_front_poison_valid),
      .ready(front_mem_poison_ready),
      .payload(mem_front_poison)
  );

  // Requests are taken only while offered, a host read's only with ours
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_taken
    ready_needs_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        top_ecc_poison_ready[sub] |-> ecc_top_poison_valid[sub]);

    read_taken_with_front_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken[sub] && ecc_top_poison[sub].read |->
        mem_front_poison_valid && front_mem_poison_ready && (32'(offer_sub_q) == sub));
  end

  offer_from_full_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_front_poison_valid |-> slot_full_q[offer_sub_q] &&
      (32'(mem_front_poison.sub) == 32'(offer_sub_q)));

  // The job of a waiting request keeps its ticket, so its owner entry stays
  ticket_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) ticket_reused == '0);

endmodule
