// Slab ownership at the ports of rga_alloc
//
// We watch one stripe, taken from the watch inputs at the first chance
// after reset or init (the proof harness holds them constant, the
// top-level bind offers every grant). The stripe is owned from a grant
// that covers it to the free of that slab. The free keeps, per epoch, the
// number of readers registered up to and with it, and the stripe is
// protected until each of those readers has left. A grant that covers the
// stripe while it is owned or protected fails, and every grant must lie in
// its subchannel's slab area.
module rga_alloc_own_checker
  import rga_pkg::*;
  import rga_alloc_pkg::*;
#(
    parameter  rga_cfg_t    CFG  = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    checker_watch_take,
    input sub_t                    checker_watch_sub,
    input stripe_addr_t            checker_watch_addr,
    input logic                    csr_alloc_init,
    input stripe_addr_t [SUBS-1:0] csr_alloc_base,
    input stripe_addr_t [SUBS-1:0] csr_alloc_limit,
    input logic                    alloc_enc_grant_valid,
    input logic                    alloc_enc_grant_ready,
    input slab_grant_t             alloc_enc_grant,
    input logic                    commit_alloc_free_valid,
    input logic                    commit_alloc_free_ready,
    input slab_free_t              commit_alloc_free,
    input logic                    reader_alloc_enter,
    input epoch_t                  alloc_reader_epoch,
    input logic                    reader_alloc_leave,
    input epoch_t                  reader_alloc_leave_epoch
);

  logic watch_q;
  sub_t watch_sub_q;
  stripe_addr_t watch_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else if (csr_alloc_init) begin
      watch_q <= 1'b0;
    end else if (checker_watch_take) begin
      watch_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!watch_q && checker_watch_take) begin
      watch_sub_q  <= checker_watch_sub;
      watch_addr_q <= checker_watch_addr;
    end
  end

  // A grant taken in the cycle the watch is set is checked against the
  // offered stripe, so the first grant after reset counts too
  sub_t watch_sub;
  stripe_addr_t watch_addr;

  assign watch_sub  = watch_q ? watch_sub_q : checker_watch_sub;
  assign watch_addr = watch_q ? watch_addr_q : checker_watch_addr;

  function automatic logic covers(input sub_t sub, input stripe_addr_t start,
                                  input slab_class_t slab_class);
    return (sub == watch_sub) && (start <= watch_addr) &&
        ({1'b0, watch_addr} < ({1'b0, start} + (STRIPE_ADDR_WIDTH + 1)'(slab_class)));
  endfunction

  logic grant_fire;
  logic free_fire;
  logic watching;
  logic watch_grant;
  logic watch_free;
  logic grant_in_area;

  assign grant_fire = alloc_enc_grant_valid && alloc_enc_grant_ready && alloc_enc_grant.granted;
  assign free_fire = commit_alloc_free_valid && commit_alloc_free_ready;
  assign watching = (watch_q || checker_watch_take) && !csr_alloc_init;
  assign watch_grant = watching && grant_fire && covers(
      alloc_enc_grant.sub, alloc_enc_grant.start_stripe, alloc_enc_grant.slab_class
  );
  assign watch_free = watching && free_fire && covers(
      commit_alloc_free.sub, commit_alloc_free.start_stripe, commit_alloc_free.slab_class
  );
  assign grant_in_area = (int'(alloc_enc_grant.sub) < SUBS) &&
      (alloc_enc_grant.start_stripe >= csr_alloc_base[alloc_enc_grant.sub]) &&
      (({1'b0, alloc_enc_grant.start_stripe} + (STRIPE_ADDR_WIDTH + 1)'(alloc_enc_grant.slab_class)) <=
       {1'b0, csr_alloc_limit[alloc_enc_grant.sub]});

  // Readers per epoch, and those a free must wait for
  reader_count_t active_q[EPOCHS];
  reader_count_t protect_q[EPOCHS];
  reader_count_t active_next[EPOCHS];
  logic protected_now;
  logic owned_q;

  always_comb begin
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      active_next[epoch] = active_q[epoch];
      if (reader_alloc_enter && (alloc_reader_epoch == EPOCH_WIDTH'(epoch))) begin
        active_next[epoch] = active_next[epoch] + 1'b1;
      end
      if (reader_alloc_leave && (reader_alloc_leave_epoch == EPOCH_WIDTH'(epoch))) begin
        active_next[epoch] = active_next[epoch] - 1'b1;
      end
    end
    protected_now = 1'b0;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      if (protect_q[epoch] != '0) begin
        protected_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= 1'b0;
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        active_q[epoch]  <= '0;
        protect_q[epoch] <= '0;
      end
    end else begin
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        active_q[epoch] <= active_next[epoch];
      end
      if (csr_alloc_init) begin
        owned_q <= 1'b0;
        for (int epoch = 0; epoch < EPOCHS; epoch++) begin
          protect_q[epoch] <= '0;
        end
      end else begin
        if (watch_grant) begin
          owned_q <= 1'b1;
        end else if (watch_free) begin
          owned_q <= 1'b0;
        end
        for (int epoch = 0; epoch < EPOCHS; epoch++) begin
          if (watch_free) begin
            protect_q[epoch] <= active_next[epoch];
          end else if (reader_alloc_leave && (reader_alloc_leave_epoch == EPOCH_WIDTH'(epoch)) &&
                       (protect_q[epoch] != '0)) begin
            protect_q[epoch] <= protect_q[epoch] - 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      grant_not_owned_a : assert (!watch_grant || !owned_q);
      grant_after_readers_a : assert (!watch_grant || !protected_now);
      grant_in_area_a : assert (!grant_fire || grant_in_area);
    end
  end
`else
  grant_not_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) watch_grant |-> !owned_q);

  grant_after_readers_a :
  assert property (@(posedge clk) disable iff (!rst_n) watch_grant |-> !protected_now);

  grant_in_area_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> grant_in_area);
`endif

endmodule
