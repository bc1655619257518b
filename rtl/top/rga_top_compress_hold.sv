// Commit hold of one compressor. Every page header that enters write-side
// integrity is kept here in page order with the address of its slab's last
// stripe. A write done with last set on the page's subchannel and at that
// address marks the page written, and the oldest page leaves once it is
// marked. A zero page has no stripes and is marked when it enters.
module rga_top_compress_hold
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
#(
    parameter int unsigned SUBS = 8,
    localparam int unsigned SUB_INDEX_WIDTH = index_width(SUBS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    output logic                                      hold_enc_room,
    input  logic                                      enc_hold_push,
    input  evict_commit_t                             enc_hold_commit,
    input  logic                           [SUBS-1:0] mem_hold_done_valid,
    input  rga_chan_pkg::chan_write_done_t [SUBS-1:0] mem_hold_done,
    output logic                                      hold_merge_valid,
    input  logic                                      merge_hold_ready,
    output evict_commit_t                             hold_merge_commit
);

  hold_entry_t [HOLD_DEPTH-1:0] entry_q;
  logic [HOLD_DEPTH-1:0] entry_valid_q;
  logic [HOLD_DEPTH-1:0] entry_done_q;
  logic [HOLD_INDEX_WIDTH-1:0] head_q;
  logic [HOLD_INDEX_WIDTH-1:0] tail_q;
  logic [HOLD_DEPTH-1:0] entry_hit;
  logic pop;
  stripe_addr_t push_last_stripe;

  assign hold_enc_room = !entry_valid_q[tail_q];
  assign push_last_stripe = enc_hold_commit.entry.start_stripe +
      STRIPE_ADDR_WIDTH'(enc_hold_commit.entry.slab_class) - 1'b1;

  // Last-stripe match per entry
  always_comb begin
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      logic [SUB_INDEX_WIDTH-1:0] sub;
      sub = SUB_INDEX_WIDTH'(entry_q[entry].commit.entry.sub);
      entry_hit[entry] = entry_valid_q[entry] && mem_hold_done_valid[sub] &&
          (mem_hold_done[sub].kind == JOB_EVICT_WRITE) && mem_hold_done[sub].last &&
          (mem_hold_done[sub].addr == entry_q[entry].last_stripe);
    end
  end

  // Oldest page out
  assign hold_merge_valid = entry_valid_q[head_q] && entry_done_q[head_q];
  assign hold_merge_commit = entry_q[head_q].commit;
  assign pop = hold_merge_valid && merge_hold_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_done_q  <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
        if (enc_hold_push && (tail_q == HOLD_INDEX_WIDTH'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_done_q[entry]  <= (enc_hold_commit.entry.mode == MODE_ZERO);
        end else if (pop && (head_q == HOLD_INDEX_WIDTH'(entry))) begin
          entry_valid_q[entry] <= 1'b0;
          entry_done_q[entry]  <= 1'b0;
        end else if (entry_hit[entry]) begin
          entry_done_q[entry] <= 1'b1;
        end
      end
      if (enc_hold_push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      if (enc_hold_push && (tail_q == HOLD_INDEX_WIDTH'(entry))) begin
        entry_q[entry].commit      <= enc_hold_commit;
        entry_q[entry].last_stripe <= push_last_stripe;
      end
    end
  end

endmodule
