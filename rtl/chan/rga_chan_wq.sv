// Write queue with an address CAM. Entries stay visible to the read
// expanders from enqueue until the stripe port accepts the write, and data
// is prefetched from the RAM into a two-entry stage so writes can issue
// back to back. The age of the oldest unsent write drives the drain.
module rga_chan_wq
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter int unsigned DEPTH = WQ_DEPTH,
    localparam int unsigned INDEX_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            src_wq_valid,
    output logic                            src_wq_ready,
    input  stripe_write_t                   src_wq_write,
    output logic                            wq_arb_valid,
    input  logic                            wq_arb_ready,
    output stripe_write_t                   wq_arb_write,
    input  logic                            port_wq_accept,
    output logic          [      DEPTH-1:0] wq_chan_valid,
    output stripe_addr_t  [      DEPTH-1:0] wq_chan_addr,
    output logic          [COUNT_WIDTH-1:0] wq_arb_unsent,
    output logic                            wq_arb_aged
);

  localparam int unsigned STAGE_DEPTH = 3;

  typedef struct packed {
    stripe_write_t write;
    chan_time_t stamp;
  } wq_stage_t;

  chan_wq_tag_t [DEPTH-1:0] tag_q;
  logic [DEPTH-1:0] valid_q;
  logic [INDEX_WIDTH-1:0] head_q;
  logic [INDEX_WIDTH-1:0] fetch_q;
  logic [INDEX_WIDTH-1:0] tail_q;
  logic [COUNT_WIDTH-1:0] total_q;
  logic [COUNT_WIDTH-1:0] unfetched_q;
  logic [COUNT_WIDTH-1:0] unsent_q;
  logic fetch_pending_q;
  chan_wq_tag_t fetch_tag_q;
  chan_time_t now_q;
  logic aged_q;

  logic push;
  logic fetch;
  logic send;
  stripe_data_t ram_rdata;
  logic [1:0] stage_count;
  logic stage_in_ready;
  wq_stage_t stage_in;
  wq_stage_t stage_head;
  chan_time_t oldest_stamp;

  assign push = src_wq_valid && src_wq_ready;
  assign send = wq_arb_valid && wq_arb_ready;
  assign src_wq_ready = (total_q != COUNT_WIDTH'(DEPTH));

  // Free-running time for write ages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Enqueue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (push) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (push) begin
      tag_q[tail_q] <= '{
          kind: src_wq_write.kind,
          addr: src_wq_write.addr,
          last: src_wq_write.last,
          stamp: now_q
      };
    end
  end

  rga_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STRIPE_BITS)
  ) data_ram (
      .clk(clk),
      .ram_read(fetch),
      .ram_read_addr(fetch_q),
      .ram_rdata(ram_rdata),
      .ram_write(push),
      .ram_write_addr(tail_q),
      .ram_wdata(src_wq_write.data)
  );

  // CAM view, cleared when the port takes the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (push && (tail_q == INDEX_WIDTH'(entry))) begin
          valid_q[entry] <= 1'b1;
        end else if (port_wq_accept && (head_q == INDEX_WIDTH'(entry))) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      wq_chan_addr[entry] = tag_q[entry].addr;
    end
  end
  assign wq_chan_valid = valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (port_wq_accept) begin
      head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (push != port_wq_accept) begin
      total_q <= push ? total_q + 1'b1 : total_q - 1'b1;
    end
  end

  // Data prefetch into the send stage
  assign fetch = (unfetched_q != '0) &&
      (({1'b0, stage_count} + 3'(fetch_pending_q)) < 3'(STAGE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= '0;
    end else if (fetch) begin
      fetch_q <= fetch_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfetched_q <= '0;
    end else if (push != fetch) begin
      unfetched_q <= push ? unfetched_q + 1'b1 : unfetched_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_q <= '0;
    end else if (push != send) begin
      unsent_q <= push ? unsent_q + 1'b1 : unsent_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= 1'b0;
    end else begin
      fetch_pending_q <= fetch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_tag_q <= '0;
    end else if (fetch) begin
      fetch_tag_q <= tag_q[fetch_q];
    end
  end

  assign stage_in.write.kind = fetch_tag_q.kind;
  assign stage_in.write.addr = fetch_tag_q.addr;
  assign stage_in.write.data = ram_rdata;
  assign stage_in.write.last = fetch_tag_q.last;
  assign stage_in.stamp = fetch_tag_q.stamp;

  rga_fifo #(
      .DEPTH (STAGE_DEPTH),
      .data_t(wq_stage_t)
  ) stage_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetch_pending_q),
      .in_ready(stage_in_ready),
      .in_data(stage_in),
      .out_valid(wq_arb_valid),
      .out_ready(wq_arb_ready),
      .out_data(stage_head),
      .fifo_count(stage_count)
  );

  assign wq_arb_write  = stage_head.write;
  assign wq_arb_unsent = unsent_q;

  // Age of the oldest write not yet sent
  always_comb begin
    if (wq_arb_valid) begin
      oldest_stamp = stage_head.stamp;
    end else if (fetch_pending_q) begin
      oldest_stamp = fetch_tag_q.stamp;
    end else begin
      oldest_stamp = tag_q[fetch_q].stamp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_q <= 1'b0;
    end else begin
      aged_q <= (unsent_q != '0) && ((now_q - oldest_stamp) >= chan_time_t'(WQ_AGE_LIMIT));
    end
  end

  assign wq_arb_aged = aged_q;

endmodule
