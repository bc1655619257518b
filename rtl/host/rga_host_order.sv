// Per-ID response order for one kind of tracker. Each ID keeps a linked list
// of its pending trackers: a RAM holds the newest tracker of every ID, and a
// new tracker links behind it when that tracker is still pending with the
// same ID. A tracker may be issued once it is complete and at the head of its
// list. Issuing a tracker reads its successor from the link RAM, and the
// successor counts as a head in the next cycle, before its head flag is set.
module rga_host_order
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter  int unsigned TRACKERS       = READ_TRACKERS,
    parameter  int unsigned COMPLETE_PORTS = 2,
    localparam int unsigned INDEX_WIDTH    = $clog2(TRACKERS)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          alloc_order_valid,
    input  logic    [   INDEX_WIDTH-1:0]                  alloc_order_index,
    input  axi_id_t                                       alloc_order_id,
    input  logic    [COMPLETE_PORTS-1:0]                  done_order_valid,
    input  logic    [COMPLETE_PORTS-1:0][INDEX_WIDTH-1:0] done_order_index,
    input  logic                                          resp_order_enable,
    output logic                                          order_resp_valid,
    output logic    [   INDEX_WIDTH-1:0]                  order_resp_index,
    output axi_id_t                                       order_resp_id_s2
);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  // Link pipeline: the tail is read at s1, its ID at s2, and the link is made at s3
  typedef struct packed {
    logic valid;
    index_t index;
    axi_id_t id;
  } link_t;

  logic [TRACKERS-1:0] pending_q;
  logic [TRACKERS-1:0] head_q;
  logic [TRACKERS-1:0] complete_q;
  logic [TRACKERS-1:0] has_next_q;

  link_t link_s2_q;
  link_t link_s3_q;
  index_t tail_index_s2;
  index_t tail_index_s3_q;
  axi_id_t tail_id_s3;
  logic tail_reused_s3_q;
  logic tail_match;
  logic link_behind;
  logic [TRACKERS-1:0] new_head_now;
  logic [TRACKERS-1:0] head_now;
  logic promote_valid_q;
  index_t promote_index;
  logic [TRACKERS-1:0] promote_now;
  logic [TRACKERS-1:0] eligible;

  // Newest tracker of every ID. A read in the cycle of the write returns the
  // previous tracker, which is the one the new tracker links behind.
  rga_ram_1r1w #(
      .DEPTH(AXI_ID_COUNT),
      .WIDTH(INDEX_WIDTH)
  ) tail_ram (
      .clk(clk),
      .ram_read(alloc_order_valid),
      .ram_read_addr(alloc_order_id),
      .ram_rdata(tail_index_s2),
      .ram_write(alloc_order_valid),
      .ram_write_addr(alloc_order_id),
      .ram_wdata(alloc_order_index)
  );

  // ID of every tracker, once for the tail check and once for the response
  rga_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(AXI_ID_WIDTH)
  ) tail_id_ram (
      .clk(clk),
      .ram_read(link_s2_q.valid),
      .ram_read_addr(tail_index_s2),
      .ram_rdata(tail_id_s3),
      .ram_write(alloc_order_valid),
      .ram_write_addr(alloc_order_index),
      .ram_wdata(alloc_order_id)
  );

  rga_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(AXI_ID_WIDTH)
  ) resp_id_ram (
      .clk(clk),
      .ram_read(order_resp_valid),
      .ram_read_addr(order_resp_index),
      .ram_rdata(order_resp_id_s2),
      .ram_write(alloc_order_valid),
      .ram_write_addr(alloc_order_index),
      .ram_wdata(alloc_order_id)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_s2_q.valid <= 1'b0;
      link_s3_q.valid <= 1'b0;
    end else begin
      link_s2_q.valid <= alloc_order_valid;
      link_s3_q.valid <= link_s2_q.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_s2_q.index <= '0;
      link_s2_q.id <= '0;
    end else if (alloc_order_valid) begin
      link_s2_q.index <= alloc_order_index;
      link_s2_q.id <= alloc_order_id;
    end
  end

  // A tail taken by a new allocation at s2 is newer than the tracker
  // linking, and its ID from the RAM is still the old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_s3_q.index <= '0;
      link_s3_q.id <= '0;
      tail_index_s3_q <= '0;
      tail_reused_s3_q <= 1'b0;
    end else if (link_s2_q.valid) begin
      link_s3_q.index <= link_s2_q.index;
      link_s3_q.id <= link_s2_q.id;
      tail_index_s3_q <= tail_index_s2;
      tail_reused_s3_q <= alloc_order_valid && (alloc_order_index == tail_index_s2);
    end
  end

  // The tail read from the RAM may be stale, so it counts only while it is
  // still pending with the same ID and is not leaving this cycle. A tracker
  // whose tail leaves this cycle becomes a head at the next edge, and it
  // cannot be issued in this cycle anyway.
  assign tail_match = link_s3_q.valid && pending_q[tail_index_s3_q] && !tail_reused_s3_q &&
      (tail_id_s3 == link_s3_q.id) && (tail_index_s3_q != link_s3_q.index);
  assign link_behind = tail_match && !(order_resp_valid && (order_resp_index == tail_index_s3_q));

  // Successor of every tracker that has one
  rga_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(INDEX_WIDTH)
  ) next_ram (
      .clk(clk),
      .ram_read(order_resp_valid),
      .ram_read_addr(order_resp_index),
      .ram_rdata(promote_index),
      .ram_write(link_behind),
      .ram_write_addr(tail_index_s3_q),
      .ram_wdata(link_s3_q.index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promote_valid_q <= 1'b0;
    end else begin
      promote_valid_q <= order_resp_valid && has_next_q[order_resp_index];
    end
  end

  // Heads of this cycle: the flags, a successor of last cycle's issue, and
  // a new tracker with nothing ahead of it
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      promote_now[t]  = promote_valid_q && (promote_index == index_t'(t));
      new_head_now[t] = link_s3_q.valid && !tail_match && (link_s3_q.index == index_t'(t));
    end
  end

  assign head_now = head_q | promote_now | new_head_now;

  // Issue
  assign eligible = pending_q & head_now & complete_q;

  rga_host_pick #(
      .WIDTH(TRACKERS),
      .GROUP(PICK_GROUP)
  ) pick (
      .clk(clk),
      .rst_n(rst_n),
      .pick_request(eligible),
      .pick_enable(resp_order_enable),
      .pick_valid(order_resp_valid),
      .pick_index(order_resp_index)
  );

  // Tracker state
  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    logic alloc;
    logic issue;
    logic done;
    logic link_head;
    logic link_tail;

    assign alloc = alloc_order_valid && (alloc_order_index == index_t'(t));
    assign issue = order_resp_valid && (order_resp_index == index_t'(t));
    assign link_head = link_s3_q.valid && !link_behind && (link_s3_q.index == index_t'(t));
    assign link_tail = link_behind && (tail_index_s3_q == index_t'(t));

    always_comb begin
      done = 1'b0;
      for (int p = 0; p < COMPLETE_PORTS; p++) begin
        if (done_order_valid[p] && (done_order_index[p] == index_t'(t))) begin
          done = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[t] <= 1'b0;
      end else if (alloc || issue) begin
        pending_q[t] <= alloc;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        complete_q[t] <= 1'b0;
      end else if (alloc || issue || done) begin
        complete_q[t] <= done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[t] <= 1'b0;
      end else if (alloc || issue || link_head || promote_now[t]) begin
        head_q[t] <= !alloc && !issue;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        has_next_q[t] <= 1'b0;
      end else if (alloc || link_tail) begin
        has_next_q[t] <= link_tail;
      end
    end
  end

endmodule
