// AXI4 read side of the host front end. An accepted AR gets a tracker and,
// when legal and within capacity, goes to the hazard table one cycle later
// without waiting behind anything of its own. The frame bytes and the decoded
// line of a read land in two buffer RAMs and are merged under the frame mask
// when the read is issued, in ID order, to the R channel. A read answered by
// its frame alone completes once the hazard table has its resolution.
module rga_host_rd
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width,
    localparam int unsigned INDEX_WIDTH = READ_TAG_WIDTH,
    localparam int unsigned COUNT_WIDTH = $clog2(READ_TRACKERS + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   host_rd_open,
    input  capacity_t                              csr_host_open_pages,
    input  axi_id_t                                s_axi_arid,
    input  logic             [     ADDR_WIDTH-1:0] s_axi_araddr,
    input  axi_len_t                               s_axi_arlen,
    input  logic             [ AXI_SIZE_WIDTH-1:0] s_axi_arsize,
    input  logic             [AXI_BURST_WIDTH-1:0] s_axi_arburst,
    input  logic                                   s_axi_arvalid,
    output logic                                   s_axi_arready,
    output axi_id_t                                s_axi_rid,
    output line_data_t                             s_axi_rdata,
    output logic             [                1:0] s_axi_rresp,
    output logic                                   s_axi_rlast,
    output logic                                   s_axi_rvalid,
    input  logic                                   s_axi_rready,
    output logic                                   host_haz_read_valid,
    input  logic                                   haz_host_read_ready,
    output host_read_req_t                         host_haz_read,
    input  logic                                   haz_host_frame_valid,
    input  host_read_frame_t                       haz_host_frame,
    input  logic                                   haz_host_resolve_valid,
    input  read_tag_t                              haz_host_resolve_tag,
    input  logic                                   dec_host_line_valid,
    input  dec_line_t                              dec_host_line,
    input  write_seq_t                             wr_rd_seq,
    output logic                                   rd_wr_wait_valid,
    output write_seq_t                             rd_wr_wait_seq,
    output logic             [    COUNT_WIDTH-1:0] rd_host_outstanding
);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  typedef struct packed {
    axi_id_t id;
    logic [ADDR_WIDTH-1:0] addr;
    axi_len_t len;
    logic [AXI_SIZE_WIDTH-1:0] size;
    logic [AXI_BURST_WIDTH-1:0] burst;
  } ar_beat_t;

  typedef struct packed {
    host_read_req_t req;
    write_seq_t seq;
  } read_wait_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t mask;
  } frame_word_t;

  // Response code and burst length, fixed at allocation
  typedef struct packed {
    axi_resp_e resp;
    axi_len_t  len;
  } alloc_word_t;

  typedef struct packed {
    axi_id_t id;
    line_data_t data;
    axi_resp_e resp;
    axi_len_t len;
    index_t index;
  } r_entry_t;

  localparam int unsigned REQ_COUNT_WIDTH = $clog2(READ_REQ_DEPTH + 1);
  localparam int unsigned RESP_COUNT_WIDTH = $clog2(RESP_DEPTH + 1);
  localparam int unsigned FREE_COUNT_WIDTH = $clog2(READ_TRACKERS + 1);

  // AR stage
  logic ar_handshake;
  logic open_q;
  logic [COUNT_WIDTH-1:0] outstanding_q;
  logic ar_valid_s1_q;
  ar_beat_t ar_s1_q;
  index_t alloc_index_s1;
  logic fresh_left;
  logic [COUNT_WIDTH-1:0] fresh_q;
  logic legal_s1;
  logic in_capacity_s1;
  logic to_hazard_s1;
  page_t page_s1;
  axi_resp_e resp_s1;

  // Hazard request queue
  logic req_in_ready;
  logic req_out_valid;
  read_wait_t req_out;
  logic [REQ_COUNT_WIDTH-1:0] req_count;

  // Tracker state beside the order lists
  logic [READ_TRACKERS-1:0] error_q;
  logic [READ_TRACKERS-1:0] frame_done_q;
  logic [READ_TRACKERS-1:0] resolved_q;
  logic [READ_TRACKERS-1:0] final_wait_q;
  alloc_word_t alloc_word_s1;
  alloc_word_t alloc_word_s2;
  axi_resp_e resp_s2;

  // Free trackers
  logic free_push;
  logic free_pop;
  index_t free_head;
  logic free_out_valid;
  logic [FREE_COUNT_WIDTH-1:0] free_count;

  // Completions and issue
  logic [3:0] done_valid;
  index_t [3:0] done_index;
  logic frame_done;
  logic frame_resolved;
  logic issue_enable;
  logic issue_valid;
  index_t issue_index;
  logic issue_valid_s2_q;
  index_t issue_index_s2_q;
  axi_id_t issue_id_s2;
  frame_word_t frame_word_s2;
  line_data_t line_s2;
  line_data_t merged_s2;
  r_entry_t r_in;
  logic r_in_ready;
  r_entry_t r_out;
  logic r_out_valid;
  logic [RESP_COUNT_WIDTH-1:0] r_count;
  axi_len_t beat_q;
  logic r_handshake;
  logic r_final;

  // Acceptance
  assign s_axi_arready = open_q && (outstanding_q != COUNT_WIDTH'(READ_TRACKERS)) &&
      (32'(req_count) + 32'(ar_valid_s1_q) < READ_REQ_DEPTH);
  assign ar_handshake = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= host_rd_open;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_handshake != r_final) begin
      outstanding_q <= ar_handshake ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign rd_host_outstanding = outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_s1_q <= 1'b0;
    end else begin
      ar_valid_s1_q <= ar_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_s1_q <= '0;
    end else if (ar_handshake) begin
      ar_s1_q.id <= s_axi_arid;
      ar_s1_q.addr <= s_axi_araddr;
      ar_s1_q.len <= s_axi_arlen;
      ar_s1_q.size <= s_axi_arsize;
      ar_s1_q.burst <= s_axi_arburst;
    end
  end

  // Tracker allocation, untouched trackers first
  assign fresh_left = (fresh_q != COUNT_WIDTH'(READ_TRACKERS));
  assign alloc_index_s1 = fresh_left ? index_t'(fresh_q) : free_head;
  assign free_pop = ar_valid_s1_q && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (ar_valid_s1_q && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  rga_fifo_ram #(
      .DEPTH (READ_TRACKERS),
      .data_t(index_t)
  ) free_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_push),
      .in_ready(),
      .in_data(r_out.index),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data(free_head),
      .fifo_count(free_count)
  );

  // Classification
  assign page_s1 = page_t'(ar_s1_q.addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH]);
  assign legal_s1 = (ar_s1_q.len == '0) && (ar_s1_q.size == AXI_SIZE_LINE) &&
      (ar_s1_q.burst != AXI_BURST_RESERVED) && (ar_s1_q.addr[LINE_INDEX_WIDTH-1:0] == '0);
  assign in_capacity_s1 = (capacity_t'(page_s1) < csr_host_open_pages);
  assign to_hazard_s1 = ar_valid_s1_q && legal_s1 && in_capacity_s1;
  assign resp_s1 = !legal_s1 ? RESP_SLVERR : (!in_capacity_s1 ? RESP_DECERR : RESP_OKAY);

  // Reads waiting for the hazard table, each with the write sequence number
  // of its acceptance so that later writes cannot pass it
  read_wait_t req_in;
  assign req_in.req.page = page_s1;
  assign req_in.req.line = ar_s1_q.addr[PAGE_OFFSET_WIDTH-1:LINE_INDEX_WIDTH];
  assign req_in.req.tag = alloc_index_s1;
  assign req_in.seq = wr_rd_seq;

  rga_fifo #(
      .DEPTH (READ_REQ_DEPTH),
      .data_t(read_wait_t)
  ) req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(to_hazard_s1),
      .in_ready(req_in_ready),
      .in_data(req_in),
      .out_valid(req_out_valid),
      .out_ready(haz_host_read_ready),
      .out_data(req_out),
      .fifo_count(req_count)
  );

  assign host_haz_read_valid = req_out_valid;
  assign host_haz_read = req_out.req;
  assign rd_wr_wait_valid = req_out_valid;
  assign rd_wr_wait_seq = req_out.seq;

  // Completions
  // A final frame completes only once its read has resolved at the hazard
  // table, because a tag freed earlier can be placed again while its reader
  // entry is still pending.
  assign frame_done = haz_host_frame_valid && (haz_host_frame.done || haz_host_frame.error);
  assign frame_resolved = resolved_q[haz_host_frame.tag] ||
      (haz_host_resolve_valid && (haz_host_resolve_tag == haz_host_frame.tag));
  assign done_valid[0] = ar_valid_s1_q && !to_hazard_s1;
  assign done_index[0] = alloc_index_s1;
  assign done_valid[1] = frame_done && frame_resolved;
  assign done_index[1] = haz_host_frame.tag;
  assign done_valid[2] = dec_host_line_valid;
  assign done_index[2] = dec_host_line.tag;
  assign done_valid[3] = haz_host_resolve_valid && final_wait_q[haz_host_resolve_tag];
  assign done_index[3] = haz_host_resolve_tag;

  for (genvar t = 0; t < READ_TRACKERS; t++) begin : g_tracker
    logic alloc;
    logic frame;
    logic line;
    logic resolve;

    assign alloc = ar_valid_s1_q && (alloc_index_s1 == index_t'(t));
    assign frame = haz_host_frame_valid && (haz_host_frame.tag == index_t'(t));
    assign line = dec_host_line_valid && (dec_host_line.tag == index_t'(t));
    assign resolve = haz_host_resolve_valid && (haz_host_resolve_tag == index_t'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_q[t] <= 1'b0;
      end else if (alloc || (frame && haz_host_frame.error) || (line && dec_host_line.error)) begin
        error_q[t] <= !alloc;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_done_q[t] <= 1'b0;
      end else if (alloc || frame) begin
        frame_done_q[t] <= frame && haz_host_frame.done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resolved_q[t] <= 1'b0;
      end else if (alloc || resolve) begin
        resolved_q[t] <= !alloc;
      end
    end

    // Final frame in, resolution still to come
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_wait_q[t] <= 1'b0;
      end else if (alloc || resolve || (frame && frame_done)) begin
        final_wait_q[t] <= !alloc && !resolve && !resolved_q[t];
      end
    end
  end

  assign alloc_word_s1.resp = resp_s1;
  assign alloc_word_s1.len  = legal_s1 ? '0 : ar_s1_q.len;

  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH($bits(alloc_word_t))
  ) alloc_ram (
      .clk(clk),
      .ram_read(issue_valid),
      .ram_read_addr(issue_index),
      .ram_rdata(alloc_word_s2),
      .ram_write(ar_valid_s1_q),
      .ram_write_addr(alloc_index_s1),
      .ram_wdata(alloc_word_s1)
  );

  // Read-data buffer
  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH($bits(frame_word_t))
  ) frame_ram (
      .clk(clk),
      .ram_read(issue_valid),
      .ram_read_addr(issue_index),
      .ram_rdata(frame_word_s2),
      .ram_write(haz_host_frame_valid),
      .ram_write_addr(haz_host_frame.tag),
      .ram_wdata({haz_host_frame.data, haz_host_frame.mask})
  );

  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH(LINE_BITS)
  ) line_ram (
      .clk(clk),
      .ram_read(issue_valid),
      .ram_read_addr(issue_index),
      .ram_rdata(line_s2),
      .ram_write(dec_host_line_valid),
      .ram_write_addr(dec_host_line.tag),
      .ram_wdata(dec_host_line.data)
  );

  // Per-ID order and issue
  assign issue_enable = (32'(r_count) + 32'(issue_valid_s2_q) + 1 <= RESP_DEPTH);

  rga_host_order #(
      .TRACKERS(READ_TRACKERS),
      .COMPLETE_PORTS(4)
  ) order (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_order_valid(ar_valid_s1_q),
      .alloc_order_index(alloc_index_s1),
      .alloc_order_id(ar_s1_q.id),
      .done_order_valid(done_valid),
      .done_order_index(done_index),
      .resp_order_enable(issue_enable),
      .order_resp_valid(issue_valid),
      .order_resp_index(issue_index),
      .order_resp_id_s2(issue_id_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s2_q <= 1'b0;
    end else begin
      issue_valid_s2_q <= issue_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_s2_q <= '0;
    end else if (issue_valid) begin
      issue_index_s2_q <= issue_index;
    end
  end

  // Byte merge under the frame mask
  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_merge
    logic [7:0] frame_byte;
    logic [7:0] line_byte;

    assign frame_byte = frame_word_s2.data[8*b+:8];
    assign line_byte = line_s2[8*b+:8];
    assign merged_s2[8*b+:8] = frame_word_s2.mask[b] ? frame_byte :
        (frame_done_q[issue_index_s2_q] ? 8'd0 : line_byte);
  end

  assign resp_s2 = error_q[issue_index_s2_q] ? RESP_SLVERR : alloc_word_s2.resp;
  assign r_in.id = issue_id_s2;
  assign r_in.resp = resp_s2;
  assign r_in.data = (resp_s2 == RESP_OKAY) ? merged_s2 : '0;
  assign r_in.len = alloc_word_s2.len;
  assign r_in.index = issue_index_s2_q;

  rga_fifo #(
      .DEPTH (RESP_DEPTH),
      .data_t(r_entry_t)
  ) r_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid_s2_q),
      .in_ready(r_in_ready),
      .in_data(r_in),
      .out_valid(r_out_valid),
      .out_ready(r_final),
      .out_data(r_out),
      .fifo_count(r_count)
  );

  // R beats, repeated for a malformed burst
  assign r_handshake = r_out_valid && s_axi_rready;
  assign r_final = r_handshake && (beat_q == r_out.len);
  assign free_push = r_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (r_handshake) begin
      beat_q <= r_final ? '0 : beat_q + 1'b1;
    end
  end

  assign s_axi_rvalid = r_out_valid;
  assign s_axi_rid = r_out.id;
  assign s_axi_rdata = r_out.data;
  assign s_axi_rresp = r_out.resp;
  assign s_axi_rlast = (beat_q == r_out.len);

endmodule
