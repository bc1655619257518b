// Proof harness for the deferred free in rga_alloc_epoch
module rga_formal_epoch
  import rga_pkg::*;
  import rga_alloc_pkg::*;
#(
    parameter int unsigned READERS = 4,
    localparam int unsigned READER_INDEX_WIDTH = $clog2(READERS),
    localparam int unsigned SHADOW_INDEX_WIDTH = $clog2(DEFER_DEPTH),
    localparam int unsigned SHADOW_COUNT_WIDTH = $clog2(DEFER_DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                env_enter_pick,
    input logic                                env_leave_pick,
    input logic       [READER_INDEX_WIDTH-1:0] env_leave_slot,
    input logic                                env_free_valid,
    input slab_free_t                          env_free,
    input logic                                env_release_ready,
    input logic                                env_clear
);

  typedef logic [READERS-1:0] reader_mask_t;

  logic reader_alloc_enter;
  epoch_t alloc_reader_epoch;
  logic reader_alloc_leave;
  epoch_t reader_alloc_leave_epoch;
  logic commit_alloc_free_ready;
  logic release_valid;
  slab_free_t release_slab;
  logic epoch_empty;

  reader_mask_t active_q;
  epoch_t reader_epoch_q[READERS];
  reader_mask_t enter_mask;
  reader_mask_t leave_mask;

  reader_mask_t shadow_q[DEFER_DEPTH];
  logic [SHADOW_INDEX_WIDTH-1:0] shadow_read_q;
  logic [SHADOW_INDEX_WIDTH-1:0] shadow_write_q;
  logic [SHADOW_COUNT_WIDTH-1:0] shadow_count_q;
  logic free_push;
  logic defer_pop;
  logic release_fire;
  reader_mask_t head_mask;

  rga_alloc_epoch dut (
      .clk(clk),
      .rst_n(rst_n),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .commit_alloc_free_valid(env_free_valid),
      .commit_alloc_free_ready(commit_alloc_free_ready),
      .commit_alloc_free(env_free),
      .epoch_alloc_release_valid(release_valid),
      .epoch_alloc_release_ready(env_release_ready),
      .epoch_alloc_release(release_slab),
      .alloc_epoch_clear(env_clear),
      .epoch_alloc_empty(epoch_empty)
  );

  // Reader slots
  always_comb begin
    enter_mask = '0;
    for (int slot = READERS - 1; slot >= 0; slot--) begin
      if (!active_q[slot]) begin
        enter_mask = '0;
        enter_mask[slot] = env_enter_pick;
      end
    end
    leave_mask = '0;
    leave_mask[env_leave_slot] = env_leave_pick && active_q[env_leave_slot];
  end

  assign reader_alloc_enter = (enter_mask != '0);
  assign reader_alloc_leave = (leave_mask != '0);
  assign reader_alloc_leave_epoch = reader_epoch_q[env_leave_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      for (int slot = 0; slot < READERS; slot++) begin
        reader_epoch_q[slot] <= '0;
      end
    end else begin
      active_q <= (active_q | enter_mask) & ~leave_mask;
      for (int slot = 0; slot < READERS; slot++) begin
        if (enter_mask[slot]) begin
          reader_epoch_q[slot] <= alloc_reader_epoch;
        end
      end
    end
  end

  // Shadow queue of the readers each waiting free must outlive
  assign free_push = env_free_valid && commit_alloc_free_ready;
  assign release_fire = release_valid && env_release_ready;
  assign defer_pop = env_clear || release_fire;
  assign head_mask = shadow_q[shadow_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q  <= '0;
      shadow_write_q <= '0;
      shadow_count_q <= '0;
      for (int index = 0; index < DEFER_DEPTH; index++) begin
        shadow_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < DEFER_DEPTH; index++) begin
        if (free_push && (shadow_write_q == SHADOW_INDEX_WIDTH'(index))) begin
          shadow_q[index] <= (active_q | enter_mask) & ~leave_mask;
        end else begin
          shadow_q[index] <= shadow_q[index] & ~leave_mask;
        end
      end
      if (free_push) begin
        shadow_write_q <= shadow_write_q + 1'b1;
      end
      if (defer_pop && (shadow_count_q != '0)) begin
        shadow_read_q <= shadow_read_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + SHADOW_COUNT_WIDTH'(free_push) -
          SHADOW_COUNT_WIDTH'(defer_pop && (shadow_count_q != '0));
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      release_after_readers_a : assert (!release_fire || (head_mask == '0));
      release_has_free_a : assert (!release_valid || (shadow_count_q != '0));
      empty_matches_a : assert (epoch_empty == (shadow_count_q == '0));
    end
  end
`else
  release_after_readers_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_fire |-> head_mask == '0);

  release_has_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> shadow_count_q != '0);

  empty_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_empty == (shadow_count_q == '0));
`endif

endmodule
