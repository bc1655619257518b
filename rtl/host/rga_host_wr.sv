// AXI4 write side of the host front end. AW and W pair in order, whichever
// comes first takes a tracker, and the write joins once both are in. Joined
// writes go to the hazard table in AW order, held back only behind a read
// that was accepted before them and is still waiting for the hazard table.
// The data stays in the write buffer, where the page buffer reads it.
module rga_host_wr
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width,
    localparam int unsigned INDEX_WIDTH = WRITE_TAG_WIDTH,
    localparam int unsigned COUNT_WIDTH = $clog2(WRITE_TRACKERS + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   host_wr_open,
    input  capacity_t                              csr_host_open_pages,
    input  axi_id_t                                s_axi_awid,
    input  logic             [     ADDR_WIDTH-1:0] s_axi_awaddr,
    input  axi_len_t                               s_axi_awlen,
    input  logic             [ AXI_SIZE_WIDTH-1:0] s_axi_awsize,
    input  logic             [AXI_BURST_WIDTH-1:0] s_axi_awburst,
    input  logic                                   s_axi_awvalid,
    output logic                                   s_axi_awready,
    input  line_data_t                             s_axi_wdata,
    input  line_mask_t                             s_axi_wstrb,
    input  logic                                   s_axi_wlast,
    input  logic                                   s_axi_wvalid,
    output logic                                   s_axi_wready,
    output axi_id_t                                s_axi_bid,
    output logic             [                1:0] s_axi_bresp,
    output logic                                   s_axi_bvalid,
    input  logic                                   s_axi_bready,
    output logic                                   host_haz_write_valid,
    input  logic                                   haz_host_write_ready,
    output host_write_req_t                        host_haz_write,
    input  logic                                   pbuf_host_wbuf_read,
    input  write_tag_t                             pbuf_host_wbuf_tag,
    output line_data_t                             host_pbuf_wbuf_data,
    input  logic                                   pbuf_host_done_valid,
    input  host_write_done_t                       pbuf_host_done,
    output write_seq_t                             wr_rd_seq,
    input  logic                                   rd_wr_wait_valid,
    input  write_seq_t                             rd_wr_wait_seq,
    output logic             [    COUNT_WIDTH-1:0] wr_host_outstanding,
    output logic                                   wr_host_partial
);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  typedef enum logic {
    PAIR_AW = 1'b0,
    PAIR_W  = 1'b1
  } pair_side_e;

  typedef struct packed {
    axi_id_t id;
    logic [ADDR_WIDTH-1:0] addr;
    axi_len_t len;
    logic [AXI_SIZE_WIDTH-1:0] size;
    logic [AXI_BURST_WIDTH-1:0] burst;
    index_t index;
  } aw_beat_t;

  typedef struct packed {
    line_data_t data;
    line_mask_t strb;
    logic first;
    logic last;
    index_t index;
  } w_beat_t;

  typedef struct packed {
    page_t page;
    line_t line;
  } write_place_t;

  typedef struct packed {
    index_t index;
    write_seq_t seq;
  } join_entry_t;

  typedef struct packed {
    axi_id_t id;
    axi_resp_e resp;
    index_t index;
  } b_entry_t;

  localparam int unsigned PAIR_COUNT_WIDTH = $clog2(WRITE_TRACKERS + 1);
  localparam int unsigned RESP_COUNT_WIDTH = $clog2(RESP_DEPTH + 1);

  // Acceptance and pairing
  logic open_q;
  logic [COUNT_WIDTH-1:0] outstanding_q;
  logic aw_handshake;
  logic w_handshake;
  logic w_first;
  logic w_burst_q;
  index_t w_burst_index_q;
  pair_side_e pair_side_q;
  logic pair_out_valid;
  index_t pair_head;
  logic pair_has_aw;
  logic pair_has_w;
  logic pair_push;
  logic pair_pop;
  pair_side_e push_side;
  logic pair_in_ready;
  logic [PAIR_COUNT_WIDTH-1:0] pair_count;
  logic shared;
  logic alloc;
  index_t new_index;
  index_t aw_index;
  index_t w_index;
  logic fresh_left;
  logic [COUNT_WIDTH-1:0] fresh_q;
  logic free_pop;
  logic free_out_valid;
  index_t free_head;
  logic [COUNT_WIDTH-1:0] free_count;

  // Stage 1
  logic aw_valid_s1_q;
  aw_beat_t aw_s1_q;
  logic w_valid_s1_q;
  w_beat_t w_s1_q;
  logic legal_s1;
  logic in_capacity_s1;
  page_t page_s1;
  axi_resp_e resp_s1;
  logic [WRITE_TRACKERS-1:0] aw_in_q;
  logic [WRITE_TRACKERS-1:0] w_in_q;
  axi_resp_e [WRITE_TRACKERS-1:0] resp_q;
  logic join_aw;
  logic join_w;
  write_seq_t seq_q;
  join_entry_t join_in;
  logic join_in_ready;
  logic join_out_valid;
  join_entry_t join_out;
  logic [COUNT_WIDTH-1:0] join_count;

  // Request formation
  logic join_pop;
  logic form_valid_q;
  join_entry_t form_q;
  write_place_t form_place;
  line_mask_t form_strb;
  axi_resp_e form_resp;
  write_seq_t wait_distance;
  logic older_than_wait;
  logic form_done;

  // Completion and B
  logic [1:0] done_valid;
  index_t [1:0] done_index;
  logic issue_enable;
  logic issue_valid;
  index_t issue_index;
  logic issue_valid_s2_q;
  index_t issue_index_s2_q;
  axi_id_t issue_id_s2;
  b_entry_t b_in;
  logic b_in_ready;
  b_entry_t b_out;
  logic b_out_valid;
  logic [RESP_COUNT_WIDTH-1:0] b_count;
  logic b_handshake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= host_wr_open;
    end
  end

  // At the limit, and while the port is closed, only the partner of a
  // half-accepted write and the rest of a W burst are taken. Init closes the
  // port and then waits for every write to finish, so it must still let a
  // write that is half in complete.
  assign pair_has_aw = pair_out_valid && (pair_side_q == PAIR_AW);
  assign pair_has_w = pair_out_valid && (pair_side_q == PAIR_W);
  assign s_axi_awready = pair_has_w || (open_q && (outstanding_q != COUNT_WIDTH'(WRITE_TRACKERS)));
  assign s_axi_wready = w_burst_q || pair_has_aw ||
      (open_q && (outstanding_q != COUNT_WIDTH'(WRITE_TRACKERS)));
  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign w_handshake = s_axi_wvalid && s_axi_wready;
  assign w_first = w_handshake && !w_burst_q;

  // Pairing
  assign shared = aw_handshake && w_first && !pair_out_valid;
  assign alloc = (aw_handshake && !pair_has_w) || (w_first && !pair_has_aw);
  assign pair_pop = (aw_handshake && pair_has_w) || (w_first && pair_has_aw);
  assign pair_push = alloc && !shared;
  assign push_side = (aw_handshake && !pair_has_w) ? PAIR_AW : PAIR_W;
  assign fresh_left = (fresh_q != COUNT_WIDTH'(WRITE_TRACKERS));
  assign new_index = fresh_left ? index_t'(fresh_q) : free_head;
  assign free_pop = alloc && !fresh_left;
  assign aw_index = pair_has_w ? pair_head : new_index;
  assign w_index = w_burst_q ? w_burst_index_q : (pair_has_aw ? pair_head : new_index);

  rga_fifo_ram #(
      .DEPTH (WRITE_TRACKERS),
      .data_t(index_t)
  ) pair_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pair_push),
      .in_ready(pair_in_ready),
      .in_data(new_index),
      .out_valid(pair_out_valid),
      .out_ready(pair_pop),
      .out_data(pair_head),
      .fifo_count(pair_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_side_q <= PAIR_AW;
    end else if (pair_push) begin
      pair_side_q <= push_side;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_burst_q <= 1'b0;
    end else if (w_handshake) begin
      w_burst_q <= !s_axi_wlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_burst_index_q <= '0;
    end else if (w_first) begin
      w_burst_index_q <= w_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (alloc != b_handshake) begin
      outstanding_q <= alloc ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign wr_host_outstanding = outstanding_q;
  assign wr_host_partial = w_burst_q || pair_out_valid;

  // Tracker allocation, untouched trackers first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (alloc && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  rga_fifo_ram #(
      .DEPTH (WRITE_TRACKERS),
      .data_t(index_t)
  ) free_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(b_handshake),
      .in_ready(),
      .in_data(b_out.index),
      .out_valid(free_out_valid),
      .out_ready(free_pop),
      .out_data(free_head),
      .fifo_count(free_count)
  );

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_s1_q <= 1'b0;
      w_valid_s1_q  <= 1'b0;
    end else begin
      aw_valid_s1_q <= aw_handshake;
      w_valid_s1_q  <= w_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_s1_q <= '0;
    end else if (aw_handshake) begin
      aw_s1_q.id <= s_axi_awid;
      aw_s1_q.addr <= s_axi_awaddr;
      aw_s1_q.len <= s_axi_awlen;
      aw_s1_q.size <= s_axi_awsize;
      aw_s1_q.burst <= s_axi_awburst;
      aw_s1_q.index <= aw_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_s1_q <= '0;
    end else if (w_handshake) begin
      w_s1_q.data  <= s_axi_wdata;
      w_s1_q.strb  <= s_axi_wstrb;
      w_s1_q.first <= w_first;
      w_s1_q.last  <= s_axi_wlast;
      w_s1_q.index <= w_index;
    end
  end

  // Classification
  assign page_s1 = page_t'(aw_s1_q.addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH]);
  assign legal_s1 = (aw_s1_q.len == '0) && (aw_s1_q.size == AXI_SIZE_LINE) &&
      (aw_s1_q.burst != AXI_BURST_RESERVED) && (aw_s1_q.addr[LINE_INDEX_WIDTH-1:0] == '0);
  assign in_capacity_s1 = (capacity_t'(page_s1) < csr_host_open_pages);
  assign resp_s1 = !legal_s1 ? RESP_SLVERR : (!in_capacity_s1 ? RESP_DECERR : RESP_OKAY);

  // Write buffer: first beat only, whole words
  rga_ram_1r1w #(
      .DEPTH(WRITE_TRACKERS),
      .WIDTH(LINE_BITS)
  ) data_ram (
      .clk(clk),
      .ram_read(pbuf_host_wbuf_read),
      .ram_read_addr(pbuf_host_wbuf_tag),
      .ram_rdata(host_pbuf_wbuf_data),
      .ram_write(w_valid_s1_q && w_s1_q.first),
      .ram_write_addr(w_s1_q.index),
      .ram_wdata(w_s1_q.data)
  );

  rga_ram_1r1w #(
      .DEPTH(WRITE_TRACKERS),
      .WIDTH(LINE_BYTES)
  ) strb_ram (
      .clk(clk),
      .ram_read(join_pop),
      .ram_read_addr(join_out.index),
      .ram_rdata(form_strb),
      .ram_write(w_valid_s1_q && w_s1_q.first),
      .ram_write_addr(w_s1_q.index),
      .ram_wdata(w_s1_q.strb)
  );

  write_place_t place_s1;
  assign place_s1.page = page_s1;
  assign place_s1.line = aw_s1_q.addr[PAGE_OFFSET_WIDTH-1:LINE_INDEX_WIDTH];

  rga_ram_1r1w #(
      .DEPTH(WRITE_TRACKERS),
      .WIDTH($bits(write_place_t))
  ) place_ram (
      .clk(clk),
      .ram_read(join_pop),
      .ram_read_addr(join_out.index),
      .ram_rdata(form_place),
      .ram_write(aw_valid_s1_q),
      .ram_write_addr(aw_s1_q.index),
      .ram_wdata(place_s1)
  );

  // Half flags and response codes
  for (genvar t = 0; t < WRITE_TRACKERS; t++) begin : g_tracker
    logic fresh;
    logic aw_arrive;
    logic w_arrive;
    logic done;

    assign fresh = alloc && (new_index == index_t'(t));
    assign aw_arrive = aw_valid_s1_q && (aw_s1_q.index == index_t'(t));
    assign w_arrive = w_valid_s1_q && w_s1_q.last && (w_s1_q.index == index_t'(t));
    assign done = pbuf_host_done_valid && (pbuf_host_done.tag == index_t'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_in_q[t] <= 1'b0;
      end else if (fresh || aw_arrive) begin
        aw_in_q[t] <= aw_arrive;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        w_in_q[t] <= 1'b0;
      end else if (fresh || w_arrive) begin
        w_in_q[t] <= w_arrive;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resp_q[t] <= RESP_OKAY;
      end else if (aw_arrive || done) begin
        resp_q[t] <= aw_arrive ? resp_s1 : pbuf_host_done.resp;
      end
    end
  end

  // Join when the second half of a write arrives
  assign join_aw = aw_valid_s1_q && (w_in_q[aw_s1_q.index] ||
      (w_valid_s1_q && w_s1_q.last && (w_s1_q.index == aw_s1_q.index)));
  assign join_w = w_valid_s1_q && w_s1_q.last && aw_in_q[w_s1_q.index];
  assign join_in.index = join_aw ? aw_s1_q.index : w_s1_q.index;
  assign join_in.seq = seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (join_aw || join_w) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  assign wr_rd_seq = seq_q;

  rga_fifo_ram #(
      .DEPTH (WRITE_TRACKERS),
      .data_t(join_entry_t)
  ) join_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(join_aw || join_w),
      .in_ready(join_in_ready),
      .in_data(join_in),
      .out_valid(join_out_valid),
      .out_ready(join_pop),
      .out_data(join_out),
      .fifo_count(join_count)
  );

  // Request formation. The place and strobes come from their RAMs a cycle
  // after the pop.
  assign form_resp = resp_q[form_q.index];
  assign wait_distance = rd_wr_wait_seq - form_q.seq;
  assign older_than_wait = !rd_wr_wait_valid ||
      ((wait_distance != '0) && !wait_distance[WRITE_SEQ_WIDTH-1]);
  assign host_haz_write_valid = form_valid_q && (form_resp == RESP_OKAY) && older_than_wait;
  assign host_haz_write.page = form_place.page;
  assign host_haz_write.line = form_place.line;
  assign host_haz_write.tag = form_q.index;
  assign host_haz_write.strb = form_strb;
  assign form_done = form_valid_q &&
      ((form_resp != RESP_OKAY) || (older_than_wait && haz_host_write_ready));
  assign join_pop = join_out_valid && (!form_valid_q || form_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_valid_q <= 1'b0;
    end else if (join_pop || form_done) begin
      form_valid_q <= join_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_q <= '0;
    end else if (join_pop) begin
      form_q <= join_out;
    end
  end

  // Completions
  assign done_valid[0] = form_valid_q && (form_resp != RESP_OKAY);
  assign done_index[0] = form_q.index;
  assign done_valid[1] = pbuf_host_done_valid;
  assign done_index[1] = pbuf_host_done.tag;

  assign issue_enable  = (32'(b_count) + 32'(issue_valid_s2_q) + 1 <= RESP_DEPTH);

  rga_host_order #(
      .TRACKERS(WRITE_TRACKERS),
      .COMPLETE_PORTS(2)
  ) order (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_order_valid(aw_valid_s1_q),
      .alloc_order_index(aw_s1_q.index),
      .alloc_order_id(aw_s1_q.id),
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

  assign b_in.id = issue_id_s2;
  assign b_in.resp = resp_q[issue_index_s2_q];
  assign b_in.index = issue_index_s2_q;

  rga_fifo #(
      .DEPTH (RESP_DEPTH),
      .data_t(b_entry_t)
  ) b_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid_s2_q),
      .in_ready(b_in_ready),
      .in_data(b_in),
      .out_valid(b_out_valid),
      .out_ready(s_axi_bready),
      .out_data(b_out),
      .fifo_count(b_count)
  );

  assign b_handshake = b_out_valid && s_axi_bready;
  assign s_axi_bvalid = b_out_valid;
  assign s_axi_bid = b_out.id;
  assign s_axi_bresp = b_out.resp;

endmodule
