// Page-buffer half of same-page order, at the ports of rga_pbuf
//
// We watch one line. Its page and line are taken from the watch inputs
// when no line is watched (the proof harness holds them constant, the
// top-level bind offers every accepted write). A shadow keeps the bytes
// written to the watched line, with their data, and every read of the line
// at stage A must return them at stage C. A read placed in the same cycle
// as a write is ahead of it, because the read lane comes first. A drop of
// the page, an invalidate or a clear ends the watch.
module rga_pbuf_order_checker
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    // In the proof no fill or earlier frame adds bytes, so the returned
    // mask must equal the shadow's exactly
    parameter bit EXACT = 1'b0,
    // The proof compares one byte of the line, named by a constant on
    // checker_watch_byte, so that the rest of the line RAM drops out of
    // the solver's cone
    parameter bit ONE_BYTE = 1'b0,
    localparam int unsigned BYTE_INDEX_WIDTH = $clog2(LINE_BYTES)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   checker_watch_take,
    input page_t                                  checker_watch_page,
    input line_t                                  checker_watch_line,
    input logic            [BYTE_INDEX_WIDTH-1:0] checker_watch_byte,
    input logic                                   top_pbuf_clear,
    input logic                                   cmd_pbuf_invalidate_start,
    input logic                                   haz_pbuf_read_valid,
    input logic                                   pbuf_haz_read_ready,
    input pbuf_read_req_t                         haz_pbuf_read,
    input logic                                   pbuf_haz_rsp_valid_c_q,
    input pbuf_read_rsp_t                         pbuf_haz_rsp_c_q,
    input logic                                   haz_pbuf_write_valid,
    input logic                                   pbuf_haz_write_ready,
    input pbuf_write_req_t                        haz_pbuf_write,
    input line_data_t                             host_pbuf_wbuf_data,
    input logic                                   haz_pbuf_op_valid,
    input logic                                   pbuf_haz_op_ready,
    input pbuf_op_req_t                           haz_pbuf_op,
    input logic                                   pbuf_haz_victim_valid,
    input logic                                   haz_pbuf_victim_ready,
    input pbuf_victim_t                           pbuf_haz_victim
);

  // Watched line
  logic  watch_q;
  page_t watch_page_q;
  line_t watch_line_q;
  logic  watch_end;
  logic  watch_start;

  logic  read_go;
  logic  write_go;
  logic  read_watched;
  logic  write_watched;

  assign read_go = haz_pbuf_read_valid && pbuf_haz_read_ready;
  assign write_go = haz_pbuf_write_valid && pbuf_haz_write_ready;
  assign read_watched = read_go && watch_q && (haz_pbuf_read.page == watch_page_q) &&
      (haz_pbuf_read.line == watch_line_q);
  assign write_watched = write_go && watch_q && (haz_pbuf_write.page == watch_page_q) &&
      (haz_pbuf_write.line == watch_line_q);

  assign watch_end = top_pbuf_clear || cmd_pbuf_invalidate_start ||
      (haz_pbuf_op_valid && pbuf_haz_op_ready && watch_q && (haz_pbuf_op.page == watch_page_q) &&
      ((haz_pbuf_op.op == PBUF_OP_DROP) || (haz_pbuf_op.op == PBUF_OP_DROP_CLEAN))) ||
      (pbuf_haz_victim_valid && haz_pbuf_victim_ready && watch_q &&
      (pbuf_haz_victim.kind == VICTIM_DROP) && (pbuf_haz_victim.page == watch_page_q));
  assign watch_start = !watch_q && checker_watch_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else if (watch_end) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_page_q <= checker_watch_page;
      watch_line_q <= checker_watch_line;
    end
  end

  // Write data arrives from the write buffer one cycle after stage A
  logic write_b_q;
  line_mask_t write_b_strb_q;
  line_mask_t shadow_mask_q;
  line_data_t shadow_data_q;
  line_mask_t merged_mask;
  line_data_t merged_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_b_q <= 1'b0;
    end else begin
      write_b_q <= write_watched && !watch_end;
    end
  end

  always_ff @(posedge clk) begin
    if (write_watched) begin
      write_b_strb_q <= haz_pbuf_write.strb;
    end
  end

  assign merged_mask = shadow_mask_q | (write_b_q ? write_b_strb_q : '0);
  assign merged_data = merge_bytes(
      shadow_data_q, host_pbuf_wbuf_data, write_b_q ? write_b_strb_q : '0
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_mask_q <= '0;
    end else if (watch_end || watch_start) begin
      shadow_mask_q <= '0;
    end else begin
      shadow_mask_q <= merged_mask;
    end
  end

  always_ff @(posedge clk) begin
    shadow_data_q <= merged_data;
  end

  // Expected result of a watched read, carried to stage C
  logic expect_b_q;
  logic expect_c_q;
  logic read_b_q;
  logic read_c_q;
  read_tag_t tag_b_q;
  read_tag_t tag_c_q;
  line_mask_t expect_mask_b_q;
  line_mask_t expect_mask_c_q;
  line_data_t expect_data_b_q;
  line_data_t expect_data_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_b_q   <= 1'b0;
      read_c_q   <= 1'b0;
      expect_b_q <= 1'b0;
      expect_c_q <= 1'b0;
    end else begin
      read_b_q   <= read_go;
      read_c_q   <= read_b_q;
      expect_b_q <= read_watched && !top_pbuf_clear;
      expect_c_q <= expect_b_q && !top_pbuf_clear;
    end
  end

  always_ff @(posedge clk) begin
    tag_b_q         <= haz_pbuf_read.tag;
    tag_c_q         <= tag_b_q;
    expect_mask_b_q <= merged_mask;
    expect_mask_c_q <= expect_mask_b_q;
    expect_data_b_q <= merged_data;
    expect_data_c_q <= expect_data_b_q;
  end

  logic rsp_bytes_match;
  logic rsp_mask_match;
  line_mask_t compare_mask;

  always_comb begin
    rsp_bytes_match = 1'b1;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (compare_mask[b] && expect_mask_c_q[b] &&
          (pbuf_haz_rsp_c_q.data[8*b+:8] != expect_data_c_q[8*b+:8])) begin
        rsp_bytes_match = 1'b0;
      end
    end
  end

  // In one-byte mode the mask is compared at the watched byte only
  assign compare_mask = ONE_BYTE ? (line_mask_t'(1) << checker_watch_byte) : '1;
  assign rsp_mask_match = EXACT ?
      (((pbuf_haz_rsp_c_q.mask ^ expect_mask_c_q) & compare_mask) == '0) :
      ((~pbuf_haz_rsp_c_q.mask & expect_mask_c_q & compare_mask) == '0);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      read_answered_a : assert (pbuf_haz_rsp_valid_c_q == read_c_q);
      read_tag_kept_a : assert (!read_c_q || (pbuf_haz_rsp_c_q.tag == tag_c_q));
      read_present_a :
      assert (!expect_c_q || ((expect_mask_c_q & compare_mask) == '0) || pbuf_haz_rsp_c_q.present);
      read_mask_a : assert (!expect_c_q || rsp_mask_match);
      read_sees_writes_a : assert (!expect_c_q || rsp_bytes_match);
    end
  end

  // The depth must reach a read that meets a write at every stage of its
  // way into the line RAM: still at B, at C, and written
  logic [2:0] write_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_age_q <= '1;
    end else if (write_watched) begin
      write_age_q <= '0;
    end else if (write_age_q != '1) begin
      write_age_q <= write_age_q + 1'b1;
    end
  end

  // A second page holding a frame beside the watched one
  logic other_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_page_q <= 1'b0;
    end else if (write_go && watch_q && (haz_pbuf_write.page != watch_page_q)) begin
      other_page_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      read_beside_other_page_c : cover (expect_c_q && (expect_mask_c_q != '0) && other_page_q);
      read_after_write_1_c : cover (read_watched && (write_age_q == 3'd0));
      read_after_write_2_c : cover (read_watched && (write_age_q == 3'd1));
      read_after_write_3_c : cover (read_watched && (write_age_q == 3'd2));
      read_two_writes_c : cover (read_watched && write_b_q && (shadow_mask_q != '0));
    end
  end
`else
  read_answered_a :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_haz_rsp_valid_c_q == read_c_q);

  read_tag_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_c_q |-> pbuf_haz_rsp_c_q.tag == tag_c_q);

  read_present_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_c_q && (expect_mask_c_q != '0) |-> pbuf_haz_rsp_c_q.present);

  read_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n) expect_c_q |-> rsp_mask_match);

  read_sees_writes_a :
  assert property (@(posedge clk) disable iff (!rst_n) expect_c_q |-> rsp_bytes_match);
`endif

endmodule
