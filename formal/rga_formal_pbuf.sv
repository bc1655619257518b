// Proof harness for the page-buffer half of same-page order
module rga_formal_pbuf
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter  rga_cfg_t    CFG       = CFG_REDUCED,
    parameter  int unsigned PAGE_BITS = 2,
    // The proof checks one byte's data, the random run every byte
    parameter  bit          ONE_BYTE  = 1'b1,
    localparam int unsigned STREAMS   = CFG.compressors
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       env_read_valid,
    input logic       [PAGE_BITS-1:0] env_read_page,
    input line_t                      env_read_line,
    input read_tag_t                  env_read_tag,
    input logic                       env_write_valid,
    input logic       [PAGE_BITS-1:0] env_write_page,
    input line_t                      env_write_line,
    input write_tag_t                 env_write_tag,
    input line_mask_t                 env_write_strb,
    input logic       [PAGE_BITS-1:0] env_watch_page,
    input line_t                      env_watch_line
);

  function automatic page_t page_of(input logic [PAGE_BITS-1:0] index);
    return PAGE_WIDTH'(index);
  endfunction

  logic read_valid;
  pbuf_read_req_t read;
  logic read_ready;
  logic rsp_valid;
  pbuf_read_rsp_t rsp;
  logic write_valid;
  pbuf_write_req_t write;
  logic write_ready;
  logic wbuf_read;
  write_tag_t wbuf_tag;
  line_data_t wbuf_data_q;
  logic [7:0] write_count_q;
  logic lzc_ready[STREAMS];

  assign read_valid = env_read_valid;
  assign read.page = page_of(env_read_page);
  assign read.line = env_read_line;
  assign read.tag = env_read_tag;

  assign write_valid = env_write_valid;
  assign write.page = page_of(env_write_page);
  assign write.line = env_write_line;
  assign write.tag = env_write_tag;
  assign write.strb = env_write_strb;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      lzc_ready[stream] = 1'b0;
    end
  end

  // Write data: every byte of the n-th accepted write carries n, so a
  // returned byte names the write it came from
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (wbuf_read) begin
      write_count_q <= write_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wbuf_read) begin
      wbuf_data_q <= {LINE_BYTES{write_count_q + 8'd1}};
    end
  end

  // Unit under proof, with fills, operations, victims and streams held
  // off so that only host reads and writes reach the lines
  rga_pbuf #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_pbuf_free_low('0),
      .alloc_pbuf_retry(1'b0),
      .top_pbuf_clear(1'b0),
      .pbuf_csr_free_frames(),
      .cmd_pbuf_flush_start(1'b0),
      .cmd_pbuf_invalidate_start(1'b0),
      .pbuf_cmd_flush_busy(),
      .pbuf_cmd_invalidate_busy(),
      .pbuf_top_marked(),
      .haz_pbuf_read_valid(read_valid),
      .pbuf_haz_read_ready(read_ready),
      .haz_pbuf_read(read),
      .pbuf_haz_rsp_valid_c_q(rsp_valid),
      .pbuf_haz_rsp_c_q(rsp),
      .haz_pbuf_write_valid(write_valid),
      .pbuf_haz_write_ready(write_ready),
      .haz_pbuf_write(write),
      .haz_pbuf_write_mark(1'b0),
      .pbuf_haz_frame_ready(),
      .pbuf_host_wbuf_read(wbuf_read),
      .pbuf_host_wbuf_tag(wbuf_tag),
      .host_pbuf_wbuf_data(wbuf_data_q),
      .pbuf_host_done_valid_c_q(),
      .pbuf_host_done_c_q(),
      .fill_pbuf_valid(1'b0),
      .pbuf_fill_ready(),
      .fill_pbuf_line('0),
      .haz_pbuf_op_valid(1'b0),
      .pbuf_haz_op_ready(),
      .haz_pbuf_op('0),
      .pbuf_haz_victim_valid(),
      .haz_pbuf_victim_ready(1'b0),
      .pbuf_haz_victim(),
      .pbuf_lzc_valid(),
      .lzc_pbuf_ready(lzc_ready),
      .pbuf_lzc_line()
  );

  rga_pbuf_order_checker #(
      .EXACT(1'b1),
      .ONE_BYTE(ONE_BYTE)
  ) order_checker (
      .clk(clk),
      .rst_n(rst_n),
      .checker_watch_take(1'b1),
      .checker_watch_page(page_of(env_watch_page)),
      .checker_watch_line(env_watch_line),
      .checker_watch_byte('0),
      .top_pbuf_clear(1'b0),
      .cmd_pbuf_invalidate_start(1'b0),
      .haz_pbuf_read_valid(read_valid),
      .pbuf_haz_read_ready(read_ready),
      .haz_pbuf_read(read),
      .pbuf_haz_rsp_valid_c_q(rsp_valid),
      .pbuf_haz_rsp_c_q(rsp),
      .haz_pbuf_write_valid(write_valid),
      .pbuf_haz_write_ready(write_ready),
      .haz_pbuf_write(write),
      .host_pbuf_wbuf_data(wbuf_data_q),
      .haz_pbuf_op_valid(1'b0),
      .pbuf_haz_op_ready(1'b0),
      .haz_pbuf_op('0),
      .pbuf_haz_victim_valid(1'b0),
      .haz_pbuf_victim_ready(1'b0),
      .pbuf_haz_victim('0)
  );

`ifdef FORMAL
  logic started_q = 1'b0;
  logic after_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    after_reset_q <= started_q && rst_n;
  end

  // One reset at the start, and no write in the cycle the checker takes
  // its watched line, which no event ends in this harness
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (!after_reset_q) begin
      assume (!env_write_valid);
    end
    assume (env_write_strb != '0);
  end

  // The write buffer is read with the tag of the accepted write
  always_comb begin
    if (rst_n) begin
      wbuf_tag_a : assert (!wbuf_read || (wbuf_tag == env_write_tag));
    end
  end
`endif

endmodule
