// Proof harness for one response per accepted write, in order per ID, in rga_host_axi
module rga_formal_host_wr
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_REDUCED,
    parameter int unsigned REQUESTS = 4,
    parameter int unsigned ID_BITS = 2,
    parameter int unsigned OPEN_PAGES = 8,
    parameter int unsigned RESPONSE_BOUND = 16,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width,
    localparam int unsigned SLOT_WIDTH = $clog2(REQUESTS),
    localparam int unsigned SEQ_WIDTH = 8,
    localparam int unsigned AGE_WIDTH = $clog2(RESPONSE_BOUND + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             env_aw_valid,
    input logic       [        ID_BITS-1:0] env_aw_id,
    input logic       [     ADDR_WIDTH-1:0] env_aw_addr,
    input logic       [ AXI_SIZE_WIDTH-1:0] env_aw_size,
    input logic       [AXI_BURST_WIDTH-1:0] env_aw_burst,
    input logic                             env_w_valid,
    input line_mask_t                       env_w_strb,
    input logic                             env_b_ready,
    input logic                             env_haz_ready,
    input logic                             env_read_pick,
    input logic       [     SLOT_WIDTH-1:0] env_read_slot,
    input logic                             env_done_pick,
    input logic       [     SLOT_WIDTH-1:0] env_done_slot,
    input logic                             env_done_error
);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [AGE_WIDTH-1:0] age_t;

  // One harness slot per write, entered by whichever half arrives first.
  // Write k takes slot k mod REQUESTS, so AW and W find it by their own
  // counts.
  typedef struct packed {
    logic valid;
    logic has_aw;
    logic has_w;
    axi_id_t id;
    seq_t seq;
    logic legal;
    logic in_capacity;
    page_t page;
    line_t line;
    line_mask_t strb;
    logic sent;
    write_tag_t tag;
    logic complete;
    axi_resp_e resp;
  } slot_t;

  slot_t slot_q[REQUESTS];
  logic [REQUESTS-1:0] older_q[REQUESTS];
  seq_t aw_count_q;
  seq_t w_count_q;
  age_t age_q[REQUESTS];

  logic s_axi_awready;
  logic s_axi_wready;
  axi_id_t s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic host_haz_write_valid;
  host_write_req_t host_haz_write;
  line_data_t host_pbuf_wbuf_data;
  logic pbuf_host_done_valid;
  host_write_done_t pbuf_host_done;

  logic [SLOT_WIDTH-1:0] aw_slot;
  logic [SLOT_WIDTH-1:0] w_slot;
  logic aw_open;
  logic w_open;
  logic aw_fire;
  logic w_fire;
  logic aw_legal;
  logic aw_in_capacity;
  logic b_fire;
  logic [REQUESTS-1:0] match_mask;
  logic [REQUESTS-1:0] oldest_mask;
  logic [REQUESTS-1:0] present_mask;
  logic read_fire;
  logic done_fire;

  function automatic line_data_t marker(input seq_t seq);
    return {(LINE_BITS / SEQ_WIDTH) {seq}};
  endfunction

  // A half may enter only into a free slot or one its partner holds
  assign aw_slot = aw_count_q[SLOT_WIDTH-1:0];
  assign w_slot = w_count_q[SLOT_WIDTH-1:0];
  assign aw_open = !slot_q[aw_slot].valid || (slot_q[aw_slot].has_w && !slot_q[aw_slot].has_aw);
  assign w_open = !slot_q[w_slot].valid || (slot_q[w_slot].has_aw && !slot_q[w_slot].has_w);
  assign aw_fire = env_aw_valid && aw_open && s_axi_awready;
  assign w_fire = env_w_valid && w_open && s_axi_wready;

  assign aw_legal = (env_aw_size == AXI_SIZE_LINE) && (env_aw_burst != AXI_BURST_RESERVED) &&
      (env_aw_addr[LINE_INDEX_WIDTH-1:0] == '0);
  assign aw_in_capacity = (env_aw_addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH] <
                           (ADDR_WIDTH - PAGE_OFFSET_WIDTH)'(OPEN_PAGES));

  rga_host_axi #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_host_open(1'b1),
      .csr_host_open_pages(capacity_t'(OPEN_PAGES)),
      .s_axi_awid(axi_id_t'(env_aw_id)),
      .s_axi_awaddr(env_aw_addr),
      .s_axi_awlen('0),
      .s_axi_awsize(env_aw_size),
      .s_axi_awburst(env_aw_burst),
      .s_axi_awlock(1'b0),
      .s_axi_awcache('0),
      .s_axi_awprot('0),
      .s_axi_awqos('0),
      .s_axi_awvalid(env_aw_valid && aw_open),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(marker(w_count_q)),
      .s_axi_wstrb(env_w_strb),
      .s_axi_wlast(1'b1),
      .s_axi_wvalid(env_w_valid && w_open),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(env_b_ready),
      .s_axi_arid('0),
      .s_axi_araddr('0),
      .s_axi_arlen('0),
      .s_axi_arsize('0),
      .s_axi_arburst('0),
      .s_axi_arlock(1'b0),
      .s_axi_arcache('0),
      .s_axi_arprot('0),
      .s_axi_arqos('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(),
      .s_axi_rid(),
      .s_axi_rdata(),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .s_axi_rvalid(),
      .s_axi_rready(1'b1),
      .host_haz_read_valid(),
      .haz_host_read_ready(1'b1),
      .host_haz_read(),
      .host_haz_write_valid(host_haz_write_valid),
      .haz_host_write_ready(env_haz_ready),
      .host_haz_write(host_haz_write),
      .haz_host_frame_valid(1'b0),
      .haz_host_frame('0),
      .haz_host_resolve_valid(1'b0),
      .haz_host_resolve_tag('0),
      .dec_host_line_valid(1'b0),
      .dec_host_line('0),
      .pbuf_host_wbuf_read(read_fire),
      .pbuf_host_wbuf_tag(slot_q[env_read_slot].tag),
      .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
      .pbuf_host_done_valid(pbuf_host_done_valid),
      .pbuf_host_done(pbuf_host_done),
      .host_top_busy()
  );

  // Hazard side: legal joined writes arrive in AW order, so the request
  // names the oldest joined legal write not yet sent
  always_comb begin
    for (int slot = 0; slot < REQUESTS; slot++) begin
      present_mask[slot] = slot_q[slot].valid && slot_q[slot].has_aw &&
          slot_q[slot].legal && slot_q[slot].in_capacity && !slot_q[slot].sent;
      for (int other = 0; other < REQUESTS; other++) begin
        if (slot_q[other].valid && slot_q[other].has_aw && slot_q[other].legal &&
            slot_q[other].in_capacity && !slot_q[other].sent && older_q[other][slot]) begin
          present_mask[slot] = 1'b0;
        end
      end
    end
  end

  logic request_known;
  logic request_matches;
  logic request_tag_free;

  always_comb begin
    request_known = 1'b0;
    request_matches = 1'b0;
    request_tag_free = 1'b1;
    for (int slot = 0; slot < REQUESTS; slot++) begin
      if (present_mask[slot]) begin
        request_known = slot_q[slot].has_w;
        request_matches = (host_haz_write.page == slot_q[slot].page) &&
            (host_haz_write.line == slot_q[slot].line) &&
            (host_haz_write.strb == slot_q[slot].strb);
      end
      if (slot_q[slot].valid && slot_q[slot].sent && !slot_q[slot].complete &&
          (slot_q[slot].tag == host_haz_write.tag)) begin
        request_tag_free = 1'b0;
      end
    end
  end

  // Page buffer side: data reads and merges of sent writes, in any order
  assign read_fire = env_read_pick && slot_q[env_read_slot].valid && slot_q[env_read_slot].sent &&
      !slot_q[env_read_slot].complete;
  assign done_fire = env_done_pick && slot_q[env_done_slot].valid &&
      slot_q[env_done_slot].sent && !slot_q[env_done_slot].complete;
  assign pbuf_host_done_valid = done_fire;
  assign pbuf_host_done = '{
          tag: slot_q[env_done_slot].tag,
          resp: env_done_error ? RESP_SLVERR : RESP_OKAY
      };

  logic read_pending_q;
  seq_t read_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_seq_q <= '0;
    end else begin
      read_pending_q <= read_fire;
      if (read_fire) begin
        read_seq_q <= slot_q[env_read_slot].seq;
      end
    end
  end

  // Response: the oldest outstanding write with the same ID
  assign b_fire = s_axi_bvalid && env_b_ready;

  always_comb begin
    match_mask  = '0;
    oldest_mask = '0;
    for (int slot = 0; slot < REQUESTS; slot++) begin
      match_mask[slot] = slot_q[slot].valid && slot_q[slot].has_aw &&
          (slot_q[slot].id == s_axi_bid);
    end
    for (int slot = 0; slot < REQUESTS; slot++) begin
      oldest_mask[slot] = match_mask[slot];
      for (int other = 0; other < REQUESTS; other++) begin
        if (match_mask[other] && older_q[other][slot]) begin
          oldest_mask[slot] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      for (int slot = 0; slot < REQUESTS; slot++) begin
        slot_q[slot]  <= '0;
        older_q[slot] <= '0;
      end
    end else begin
      if (aw_fire) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_fire) begin
        w_count_q <= w_count_q + 1'b1;
      end

      // AW order between slots
      for (int slot = 0; slot < REQUESTS; slot++) begin
        for (int other = 0; other < REQUESTS; other++) begin
          if (aw_fire && (aw_slot == SLOT_WIDTH'(other))) begin
            older_q[slot][other] <= slot_q[slot].valid && slot_q[slot].has_aw &&
                !(b_fire && oldest_mask[slot]);
          end else if (aw_fire && (aw_slot == SLOT_WIDTH'(slot))) begin
            older_q[slot][other] <= 1'b0;
          end
        end
      end

      for (int slot = 0; slot < REQUESTS; slot++) begin
        if (b_fire && oldest_mask[slot]) begin
          slot_q[slot] <= '0;
        end else begin
          if (aw_fire && (aw_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].valid <= 1'b1;
            slot_q[slot].has_aw <= 1'b1;
            slot_q[slot].id <= axi_id_t'(env_aw_id);
            slot_q[slot].legal <= aw_legal;
            slot_q[slot].in_capacity <= aw_in_capacity;
            slot_q[slot].page <= page_t'(env_aw_addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH]);
            slot_q[slot].line <= line_t'(env_aw_addr[PAGE_OFFSET_WIDTH-1:LINE_INDEX_WIDTH]);
            slot_q[slot].resp <= !aw_legal ? RESP_SLVERR :
                (!aw_in_capacity ? RESP_DECERR : RESP_OKAY);
            if (slot_q[slot].has_w || (w_fire && (w_slot == aw_slot))) begin
              slot_q[slot].complete <= !(aw_legal && aw_in_capacity);
            end
          end
          if (w_fire && (w_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].valid <= 1'b1;
            slot_q[slot].has_w <= 1'b1;
            slot_q[slot].seq   <= w_count_q;
            slot_q[slot].strb  <= env_w_strb;
            if (slot_q[slot].has_aw) begin
              slot_q[slot].complete <= !(slot_q[slot].legal && slot_q[slot].in_capacity);
            end
          end
          if (host_haz_write_valid && env_haz_ready && present_mask[slot]) begin
            slot_q[slot].sent <= 1'b1;
            slot_q[slot].tag  <= host_haz_write.tag;
          end
          if (done_fire && (env_done_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].complete <= 1'b1;
            if (env_done_error) begin
              slot_q[slot].resp <= RESP_SLVERR;
            end
          end
        end
      end
    end
  end

  // Cycles a complete write has waited at the head of its ID with B ready.
  // Joined writes pass one queue in AW order, so a malformed write only
  // completes in the unit once every older legal write has been sent.
  logic [REQUESTS-1:0] head_mask;

  always_comb begin
    for (int slot = 0; slot < REQUESTS; slot++) begin
      head_mask[slot] = slot_q[slot].valid && slot_q[slot].has_aw;
      for (int other = 0; other < REQUESTS; other++) begin
        if (slot_q[other].valid && slot_q[other].has_aw && older_q[other][slot] &&
            ((slot_q[other].id == slot_q[slot].id) ||
             (slot_q[other].legal && slot_q[other].in_capacity && !slot_q[other].sent))) begin
          head_mask[slot] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < REQUESTS; slot++) begin
        age_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < REQUESTS; slot++) begin
        if (!(slot_q[slot].complete && head_mask[slot])) begin
          age_q[slot] <= '0;
        end else if (env_b_ready && (age_q[slot] != age_t'(RESPONSE_BOUND))) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  // Expected response of the write being answered
  logic response_known;
  logic response_matches;
  logic response_late;

  always_comb begin
    response_known   = (oldest_mask != '0);
    response_matches = 1'b0;
    response_late    = 1'b0;
    for (int slot = 0; slot < REQUESTS; slot++) begin
      if (oldest_mask[slot]) begin
        response_matches = slot_q[slot].complete && (s_axi_bresp == slot_q[slot].resp);
      end
      if (age_q[slot] == age_t'(RESPONSE_BOUND)) begin
        response_late = 1'b1;
      end
    end
  end

  logic data_matches;

  assign data_matches = (host_pbuf_wbuf_data == marker(read_seq_q));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      write_request_known_a : assert (!host_haz_write_valid || request_known);
      write_request_matches_a : assert (!host_haz_write_valid || request_matches);
      write_tag_free_a : assert (!host_haz_write_valid || request_tag_free);
      write_data_matches_a : assert (!read_pending_q || data_matches);
      write_response_expected_a : assert (!s_axi_bvalid || response_known);
      write_response_in_order_a : assert (!s_axi_bvalid || response_matches);
      write_response_bounded_a : assert (!response_late);
      write_okay_response_c : cover (b_fire && (s_axi_bresp == RESP_OKAY));
      write_error_response_c : cover (b_fire && (s_axi_bresp == RESP_SLVERR));
      write_data_read_c : cover (read_pending_q);
    end
  end
`else
  write_request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) host_haz_write_valid |-> request_known);

  write_request_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) host_haz_write_valid |-> request_matches);

  write_tag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) host_haz_write_valid |-> request_tag_free);

  write_data_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> data_matches);

  write_response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> response_known);

  write_response_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> response_matches);

  write_response_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) !response_late);
`endif

endmodule
