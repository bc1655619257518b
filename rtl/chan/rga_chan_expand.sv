// Stripe expander: turns a run of stripes into one read per cycle. The
// next address and its write-queue hit are kept registered, so a run issues
// back to back and a read never leaves while an older write to its stripe
// waits in the write queue.
module rga_chan_expand
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter int unsigned WQ_ENTRIES = WQ_DEPTH
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          range_valid,
    output logic                          range_ready,
    input  chan_range_t                   range_in,
    input  logic         [WQ_ENTRIES-1:0] wq_chan_valid,
    input  stripe_addr_t [WQ_ENTRIES-1:0] wq_chan_addr,
    output logic                          expand_arb_valid,
    output logic                          expand_arb_blocked,
    output stripe_addr_t                  expand_arb_addr,
    output logic                          expand_arb_first,
    output logic                          expand_arb_last,
    input  logic                          arb_expand_issue
);

  logic active_q;
  stripe_addr_t addr_q;
  stripe_addr_t next_addr_q;
  stripe_count_t left_q;
  logic first_q;
  logic job_last_q;
  logic hit_q;

  logic load;
  logic advance;
  logic hit_range;
  logic hit_current;
  logic hit_next;
  logic hit_d;
  stripe_addr_t range_second;
  stripe_addr_t next_addr_after;

  // Write-queue hits
  function automatic logic wq_hit(input stripe_addr_t addr, input logic [WQ_ENTRIES-1:0] valid,
                                  input stripe_addr_t [WQ_ENTRIES-1:0] entry_addr);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < WQ_ENTRIES; i++) begin
      hit = hit | (valid[i] && (entry_addr[i] == addr));
    end
    return hit;
  endfunction

  assign hit_range = wq_hit(range_in.first, wq_chan_valid, wq_chan_addr);
  assign hit_current = wq_hit(addr_q, wq_chan_valid, wq_chan_addr);
  assign hit_next = wq_hit(next_addr_q, wq_chan_valid, wq_chan_addr);

  // Both increments are formed ahead of the load and issue decisions, which
  // arrive late from the arbiter
  assign range_second = range_in.first + 1'b1;
  assign next_addr_after = next_addr_q + 1'b1;

  // Run control
  assign advance = arb_expand_issue && (left_q != stripe_count_t'(1));
  assign range_ready = !active_q || (arb_expand_issue && (left_q == stripe_count_t'(1)));
  assign load = range_valid && range_ready;

  always_comb begin
    if (load) begin
      hit_d = hit_range;
    end else if (advance) begin
      hit_d = hit_next;
    end else begin
      hit_d = hit_current;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load || arb_expand_issue) begin
      active_q <= load || advance;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q      <= '0;
      next_addr_q <= '0;
      left_q      <= '0;
      first_q     <= 1'b0;
      job_last_q  <= 1'b0;
    end else if (load) begin
      addr_q      <= range_in.first;
      next_addr_q <= range_second;
      left_q      <= range_in.count;
      first_q     <= range_in.job_first;
      job_last_q  <= range_in.job_last;
    end else if (advance) begin
      addr_q      <= next_addr_q;
      next_addr_q <= next_addr_after;
      left_q      <= left_q - 1'b1;
      first_q     <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else begin
      hit_q <= hit_d;
    end
  end

  // Candidate read
  assign expand_arb_valid   = active_q && !hit_q;
  assign expand_arb_blocked = active_q && hit_q;
  assign expand_arb_addr    = addr_q;
  assign expand_arb_first   = first_q;
  assign expand_arb_last    = job_last_q && (left_q == stripe_count_t'(1));

endmodule
