// Per-ID response order for one kind of tracker. Each ID keeps a linked list
// of its pending trackers: a RAM holds the newest tracker of every ID, and a
// new tracker links behind it when that tracker is still pending with the
// same ID. A tracker may be issued once it is complete and at the head of its
// list. Every tracker compares the issued index with its own predecessor, so
// issuing a tracker makes its successor the head without a lookup.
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
    input  logic    [   INDEX_WIDTH-1:0]                  resp_order_lookup,
    output axi_id_t                                       order_resp_id
);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  logic [TRACKERS-1:0] pending_q;
  logic [TRACKERS-1:0] head_q;
  logic [TRACKERS-1:0] complete_q;
  logic [TRACKERS-1:0] has_prev_q;
  index_t [TRACKERS-1:0] prev_q;
  axi_id_t [TRACKERS-1:0] id_q;

  logic link_valid_s2_q;
  index_t link_index_s2_q;
  axi_id_t link_id_s2_q;
  index_t tail_index_s2;
  logic link_behind;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_s2_q <= 1'b0;
    end else begin
      link_valid_s2_q <= alloc_order_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_index_s2_q <= '0;
      link_id_s2_q <= '0;
    end else if (alloc_order_valid) begin
      link_index_s2_q <= alloc_order_index;
      link_id_s2_q <= alloc_order_id;
    end
  end

  // The tail read from the RAM may be stale, so it counts only while it is
  // still pending with the same ID and is not leaving this cycle
  assign link_behind = link_valid_s2_q && pending_q[tail_index_s2] &&
      (id_q[tail_index_s2] == link_id_s2_q) && (tail_index_s2 != link_index_s2_q) &&
      !(order_resp_valid && (order_resp_index == tail_index_s2));

  // Issue
  assign eligible = pending_q & head_q & complete_q;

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

  assign order_resp_id = id_q[resp_order_lookup];

  // Tracker state
  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    logic alloc;
    logic issue;
    logic done;
    logic link_head;
    logic linked;
    logic promote;

    assign alloc = alloc_order_valid && (alloc_order_index == index_t'(t));
    assign issue = order_resp_valid && (order_resp_index == index_t'(t));
    assign link_head = link_valid_s2_q && !link_behind && (link_index_s2_q == index_t'(t));
    assign linked = link_behind && (link_index_s2_q == index_t'(t));
    assign promote = order_resp_valid && has_prev_q[t] && (prev_q[t] == order_resp_index);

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
      end else if (alloc || issue || link_head || promote) begin
        head_q[t] <= !alloc && !issue;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        has_prev_q[t] <= 1'b0;
      end else if (alloc || linked || promote) begin
        has_prev_q[t] <= linked;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_q[t] <= '0;
      end else if (linked) begin
        prev_q[t] <= tail_index_s2;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_q[t] <= '0;
      end else if (alloc) begin
        id_q[t] <= alloc_order_id;
      end
    end
  end

endmodule
