// Deferred free by reader epochs. Readers count into the current epoch and
// leave from the epoch they were given. A free is tagged with the current
// epoch, which then moves on, and it is released once the oldest epoch that
// still has readers has moved past its tag.
module rga_alloc_epoch
  import rga_pkg::*;
  import rga_alloc_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       reader_alloc_enter,
    output epoch_t     alloc_reader_epoch,
    input  logic       reader_alloc_leave,
    input  epoch_t     reader_alloc_leave_epoch,
    input  logic       commit_alloc_free_valid,
    output logic       commit_alloc_free_ready,
    input  slab_free_t commit_alloc_free,
    output logic       epoch_alloc_release_valid,
    input  logic       epoch_alloc_release_ready,
    output slab_free_t epoch_alloc_release,
    input  logic       alloc_epoch_clear,
    output logic       epoch_alloc_empty
);

  reader_count_t readers_q[EPOCHS];
  epoch_t current_q;
  epoch_t oldest_q;
  logic waiting_q;

  logic free_push;
  logic defer_valid;
  alloc_deferred_t defer_head;
  logic defer_in_ready;
  logic defer_out_ready;
  epoch_t next_epoch;
  logic advance;
  epoch_t head_distance;
  epoch_t window;

  assign alloc_reader_epoch = current_q;
  assign next_epoch = current_q + 1'b1;

  // The epoch moves on after a free, unless that would reuse an epoch that
  // still holds readers or the oldest waiting free from a full turn ago. A
  // free left in the current epoch keeps asking, so it cannot wait for a
  // later free to move it.
  assign free_push = commit_alloc_free_valid && commit_alloc_free_ready;
  assign advance = (free_push || waiting_q) && (readers_q[next_epoch] == '0) &&
      (next_epoch != oldest_q) && !(defer_valid && (defer_head.epoch == next_epoch));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= (free_push || waiting_q) && !advance;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
    end else if (advance) begin
      current_q <= next_epoch;
    end
  end

  // Reader counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < EPOCHS; index++) begin
        readers_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < EPOCHS; index++) begin
        if ((reader_alloc_enter && (current_q == EPOCH_WIDTH'(index))) !=
            (reader_alloc_leave && (reader_alloc_leave_epoch == EPOCH_WIDTH'(index)))) begin
          if (reader_alloc_enter && (current_q == EPOCH_WIDTH'(index))) begin
            readers_q[index] <= readers_q[index] + 1'b1;
          end else begin
            readers_q[index] <= readers_q[index] - 1'b1;
          end
        end
      end
    end
  end

  // Oldest epoch that may still hold readers, one step per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= '0;
    end else if ((oldest_q != current_q) && (readers_q[oldest_q] == '0)) begin
      oldest_q <= oldest_q + 1'b1;
    end
  end

  // Deferred frees in epoch order
  rga_fifo #(
      .DEPTH (DEFER_DEPTH),
      .data_t(alloc_deferred_t)
  ) defer_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(commit_alloc_free_valid && !alloc_epoch_clear),
      .in_ready(defer_in_ready),
      .in_data('{slab: commit_alloc_free, epoch: current_q}),
      .out_valid(defer_valid),
      .out_ready(defer_out_ready),
      .out_data(defer_head),
      .fifo_count()
  );

  assign commit_alloc_free_ready = defer_in_ready && !alloc_epoch_clear;

  // A tag is released once it lies outside the live window [oldest, current]
  assign head_distance = defer_head.epoch - oldest_q;
  assign window = current_q - oldest_q;
  assign epoch_alloc_release_valid = defer_valid && (head_distance > window) && !alloc_epoch_clear;
  assign epoch_alloc_release = defer_head.slab;
  assign defer_out_ready = alloc_epoch_clear || (epoch_alloc_release_ready && epoch_alloc_release_valid);
  assign epoch_alloc_empty = !defer_valid;

endmodule
