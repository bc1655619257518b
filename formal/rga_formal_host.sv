// Proof harness for one response per accepted read, in order per ID, in rga_host_axi
module rga_formal_host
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
    input logic                       clk,
    input logic                       rst_n,
    input logic                       env_ar_valid,
    input logic [        ID_BITS-1:0] env_ar_id,
    input logic [     ADDR_WIDTH-1:0] env_ar_addr,
    input logic [ AXI_SIZE_WIDTH-1:0] env_ar_size,
    input logic [AXI_BURST_WIDTH-1:0] env_ar_burst,
    input logic                       env_r_ready,
    input logic                       env_haz_ready,
    input logic                       env_frame_pick,
    input logic [     SLOT_WIDTH-1:0] env_frame_slot,
    input logic                       env_frame_done,
    input logic                       env_frame_error,
    input logic                       env_resolve_pick,
    input logic [     SLOT_WIDTH-1:0] env_resolve_slot,
    input logic                       env_line_pick,
    input logic [     SLOT_WIDTH-1:0] env_line_slot,
    input logic                       env_line_error
);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [AGE_WIDTH-1:0] age_t;

  // One harness slot per outstanding read
  typedef struct packed {
    logic valid;
    axi_id_t id;
    seq_t seq;
    logic hazard;
    logic sent;
    logic framed;
    logic final_frame;
    logic resolved;
    logic complete;
    read_tag_t tag;
    axi_resp_e resp;
  } slot_t;

  slot_t slot_q[REQUESTS];
  logic [REQUESTS-1:0] older_q[REQUESTS];
  seq_t seq_q;
  age_t age_q[REQUESTS];

  logic s_axi_arready;
  axi_id_t s_axi_rid;
  line_data_t s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic host_haz_read_valid;
  host_read_req_t host_haz_read;
  logic haz_host_frame_valid;
  host_read_frame_t haz_host_frame;
  logic haz_host_resolve_valid;
  read_tag_t haz_host_resolve_tag;
  logic dec_host_line_valid;
  dec_line_t dec_host_line;

  logic [REQUESTS-1:0] free_mask;
  logic [REQUESTS-1:0] enter_mask;
  logic ar_fire;
  axi_id_t ar_id;
  logic ar_legal;
  logic ar_in_capacity;
  logic [REQUESTS-1:0] hazard_mask;
  logic r_fire;
  logic [REQUESTS-1:0] match_mask;
  logic [REQUESTS-1:0] oldest_mask;
  logic frame_fire;
  logic resolve_fire;
  logic line_fire;

  function automatic line_data_t marker(input seq_t seq);
    return {(LINE_BITS / SEQ_WIDTH) {seq}};
  endfunction

  // At most REQUESTS reads in flight, IDs drawn from a small set
  always_comb begin
    free_mask  = '0;
    enter_mask = '0;
    for (int slot = REQUESTS - 1; slot >= 0; slot--) begin
      free_mask[slot] = !slot_q[slot].valid;
      if (!slot_q[slot].valid) begin
        enter_mask = '0;
        enter_mask[slot] = 1'b1;
      end
    end
  end

  assign ar_id = axi_id_t'(env_ar_id);
  assign ar_fire = env_ar_valid && (free_mask != '0) && s_axi_arready;
  assign ar_legal = (env_ar_size == AXI_SIZE_LINE) && (env_ar_burst != AXI_BURST_RESERVED) &&
      (env_ar_addr[LINE_INDEX_WIDTH-1:0] == '0);
  assign ar_in_capacity = (env_ar_addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH] <
                           (ADDR_WIDTH - PAGE_OFFSET_WIDTH)'(OPEN_PAGES));

  rga_host_axi #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_host_open(1'b1),
      .csr_host_open_pages(capacity_t'(OPEN_PAGES)),
      .s_axi_awid('0),
      .s_axi_awaddr('0),
      .s_axi_awlen('0),
      .s_axi_awsize('0),
      .s_axi_awburst('0),
      .s_axi_awlock(1'b0),
      .s_axi_awcache('0),
      .s_axi_awprot('0),
      .s_axi_awqos('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_wdata('0),
      .s_axi_wstrb('0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_bvalid(),
      .s_axi_bready(1'b1),
      .s_axi_arid(ar_id),
      .s_axi_araddr(env_ar_addr),
      .s_axi_arlen('0),
      .s_axi_arsize(env_ar_size),
      .s_axi_arburst(env_ar_burst),
      .s_axi_arlock(1'b0),
      .s_axi_arcache('0),
      .s_axi_arprot('0),
      .s_axi_arqos('0),
      .s_axi_arvalid(env_ar_valid && (free_mask != '0)),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(env_r_ready),
      .host_haz_read_valid(host_haz_read_valid),
      .haz_host_read_ready(env_haz_ready),
      .host_haz_read(host_haz_read),
      .host_haz_write_valid(),
      .haz_host_write_ready(1'b1),
      .host_haz_write(),
      .haz_host_frame_valid(haz_host_frame_valid),
      .haz_host_frame(haz_host_frame),
      .haz_host_resolve_valid(haz_host_resolve_valid),
      .haz_host_resolve_tag(haz_host_resolve_tag),
      .dec_host_line_valid(dec_host_line_valid),
      .dec_host_line(dec_host_line),
      .pbuf_host_wbuf_read(1'b0),
      .pbuf_host_wbuf_tag('0),
      .host_pbuf_wbuf_data(),
      .pbuf_host_done_valid(1'b0),
      .pbuf_host_done('0),
      .host_top_busy()
  );

  // Hazard table side: requests arrive in AR order, so the oldest slot not
  // yet sent is the one named by each request
  always_comb begin
    for (int slot = 0; slot < REQUESTS; slot++) begin
      hazard_mask[slot] = slot_q[slot].valid && slot_q[slot].hazard && !slot_q[slot].sent;
      for (int other = 0; other < REQUESTS; other++) begin
        if (slot_q[other].valid && slot_q[other].hazard && !slot_q[other].sent &&
            older_q[other][slot]) begin
          hazard_mask[slot] = 1'b0;
        end
      end
    end
  end

  // Frame and decoded line for a read the hazard table holds
  assign frame_fire = env_frame_pick && slot_q[env_frame_slot].valid &&
      slot_q[env_frame_slot].sent && !slot_q[env_frame_slot].framed;
  assign haz_host_frame_valid = frame_fire;
  assign haz_host_frame = '{
          tag: slot_q[env_frame_slot].tag,
          data: env_frame_done ? marker(slot_q[env_frame_slot].seq) : '0,
          mask: env_frame_done ? '1 : '0,
          done: env_frame_done || env_frame_error,
          error: env_frame_error
      };

  // Resolution at the hazard table, before or after the frame, and always
  // before a decoded line
  assign resolve_fire = env_resolve_pick && slot_q[env_resolve_slot].valid &&
      slot_q[env_resolve_slot].sent && !slot_q[env_resolve_slot].resolved;
  assign haz_host_resolve_valid = resolve_fire;
  assign haz_host_resolve_tag = slot_q[env_resolve_slot].tag;

  assign line_fire = env_line_pick && slot_q[env_line_slot].valid &&
      slot_q[env_line_slot].framed && slot_q[env_line_slot].resolved &&
      !slot_q[env_line_slot].final_frame && !slot_q[env_line_slot].complete &&
      !(frame_fire && (env_frame_slot == env_line_slot));
  assign dec_host_line_valid = line_fire;
  assign dec_host_line = '{
          tag: slot_q[env_line_slot].tag,
          line: '0,
          data: marker(slot_q[env_line_slot].seq),
          error: env_line_error
      };

  // Response: the oldest outstanding read with the same ID
  assign r_fire = s_axi_rvalid && env_r_ready;

  always_comb begin
    match_mask  = '0;
    oldest_mask = '0;
    for (int slot = 0; slot < REQUESTS; slot++) begin
      match_mask[slot] = slot_q[slot].valid && (slot_q[slot].id == s_axi_rid);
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
      seq_q <= '0;
      for (int slot = 0; slot < REQUESTS; slot++) begin
        slot_q[slot]  <= '0;
        older_q[slot] <= '0;
      end
    end else begin
      if (ar_fire) begin
        seq_q <= seq_q + 1'b1;
      end

      // Entry order between slots
      for (int slot = 0; slot < REQUESTS; slot++) begin
        for (int other = 0; other < REQUESTS; other++) begin
          if (ar_fire && enter_mask[other]) begin
            older_q[slot][other] <= slot_q[slot].valid && !(r_fire && oldest_mask[slot]);
          end else if (ar_fire && enter_mask[slot]) begin
            older_q[slot][other] <= 1'b0;
          end
        end
      end

      for (int slot = 0; slot < REQUESTS; slot++) begin
        if (ar_fire && enter_mask[slot]) begin
          slot_q[slot] <= '{
              valid: 1'b1,
              id: ar_id,
              seq: seq_q,
              hazard: ar_legal && ar_in_capacity,
              sent: 1'b0,
              framed: 1'b0,
              final_frame: 1'b0,
              resolved: 1'b0,
              complete: !(ar_legal && ar_in_capacity),
              tag: '0,
              resp: !ar_legal ? RESP_SLVERR : (!ar_in_capacity ? RESP_DECERR : RESP_OKAY)
          };
        end else if (r_fire && oldest_mask[slot]) begin
          slot_q[slot].valid <= 1'b0;
        end else begin
          if (host_haz_read_valid && env_haz_ready && hazard_mask[slot]) begin
            slot_q[slot].sent <= 1'b1;
            slot_q[slot].tag  <= host_haz_read.tag;
          end
          if (resolve_fire && (env_resolve_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].resolved <= 1'b1;
            if (slot_q[slot].final_frame) begin
              slot_q[slot].complete <= 1'b1;
            end
          end
          if (frame_fire && (env_frame_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].framed <= 1'b1;
            slot_q[slot].final_frame <= env_frame_done || env_frame_error;
            slot_q[slot].complete <= (env_frame_done || env_frame_error) &&
                (slot_q[slot].resolved || (resolve_fire && (env_resolve_slot == SLOT_WIDTH'(slot))));
            if (env_frame_error) begin
              slot_q[slot].resp <= RESP_SLVERR;
            end
          end
          if (line_fire && (env_line_slot == SLOT_WIDTH'(slot))) begin
            slot_q[slot].complete <= 1'b1;
            if (env_line_error) begin
              slot_q[slot].resp <= RESP_SLVERR;
            end
          end
        end
      end
    end
  end

  // Cycles a complete read has waited at the head of its ID with R ready
  logic [REQUESTS-1:0] head_mask;

  always_comb begin
    for (int slot = 0; slot < REQUESTS; slot++) begin
      head_mask[slot] = slot_q[slot].valid;
      for (int other = 0; other < REQUESTS; other++) begin
        if (slot_q[other].valid && (slot_q[other].id == slot_q[slot].id) &&
            older_q[other][slot]) begin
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
        if (!(slot_q[slot].valid && slot_q[slot].complete && head_mask[slot])) begin
          age_q[slot] <= '0;
        end else if (env_r_ready && (age_q[slot] != age_t'(RESPONSE_BOUND))) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  // Expected beat of the read being answered
  logic response_known;
  logic response_matches;
  logic response_late;

  always_comb begin
    response_known   = (oldest_mask != '0);
    response_matches = 1'b0;
    response_late    = 1'b0;
    for (int slot = 0; slot < REQUESTS; slot++) begin
      if (oldest_mask[slot]) begin
        response_matches = slot_q[slot].complete && s_axi_rlast &&
            (s_axi_rresp == slot_q[slot].resp) &&
            (s_axi_rdata == ((slot_q[slot].resp == RESP_OKAY) ? marker(slot_q[slot].seq) : '0));
      end
      if (age_q[slot] == age_t'(RESPONSE_BOUND)) begin
        response_late = 1'b1;
      end
    end
  end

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
      response_expected_a : assert (!s_axi_rvalid || response_known);
      response_in_order_a : assert (!s_axi_rvalid || response_matches);
      response_bounded_a : assert (!response_late);
    end
  end
`else
  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> response_known);

  response_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> response_matches);

  response_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) !response_late);
`endif

endmodule
