// Read-side checks: R channel rules, limits, queues and completion order
module rga_host_rd_checker
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 9
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_axi_arready,
    input axi_id_t                            s_axi_rid,
    input line_data_t                         s_axi_rdata,
    input logic             [            1:0] s_axi_rresp,
    input logic                               s_axi_rlast,
    input logic                               s_axi_rvalid,
    input logic                               s_axi_rready,
    input logic                               host_haz_read_valid,
    input logic                               haz_host_read_ready,
    input host_read_req_t                     host_haz_read,
    input logic                               haz_host_frame_valid,
    input host_read_frame_t                   haz_host_frame,
    input logic                               haz_host_resolve_valid,
    input read_tag_t                          haz_host_resolve_tag,
    input logic                               dec_host_line_valid,
    input dec_line_t                          dec_host_line,
    input logic             [COUNT_WIDTH-1:0] outstanding_q,
    input logic             [COUNT_WIDTH-1:0] fresh_q,
    input logic             [COUNT_WIDTH-1:0] free_count,
    input logic                               free_pop,
    input logic                               free_out_valid,
    input logic                               ar_valid_s1_q,
    input logic                               to_hazard_s1,
    input logic                               req_in_ready,
    input logic                               issue_valid_s2_q,
    input logic                               r_in_ready,
    input read_tag_t                          alloc_index_s1,
    input logic                               issue_valid,
    input read_tag_t                          issue_index,
    input logic                               free_push,
    input read_tag_t                          free_index
);

  // Which trackers may take which completion, tracked beside the design
  logic [READ_TRACKERS-1:0] waiting_frame_q;
  logic [READ_TRACKERS-1:0] waiting_line_q;
  logic [READ_TRACKERS-1:0] waiting_resolve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_frame_q <= '0;
      waiting_line_q <= '0;
      waiting_resolve_q <= '0;
    end else begin
      if (ar_valid_s1_q && to_hazard_s1) begin
        waiting_frame_q[alloc_index_s1]   <= 1'b1;
        waiting_resolve_q[alloc_index_s1] <= 1'b1;
      end
      if (haz_host_resolve_valid) begin
        waiting_resolve_q[haz_host_resolve_tag] <= 1'b0;
      end
      if (haz_host_frame_valid) begin
        waiting_frame_q[haz_host_frame.tag] <= 1'b0;
        waiting_line_q[haz_host_frame.tag]  <= !haz_host_frame.done && !haz_host_frame.error;
      end
      if (dec_host_line_valid) begin
        waiting_line_q[dec_host_line.tag] <= 1'b0;
      end
    end
  end

  // R channel
  r_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));

  r_error_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && (s_axi_rresp != RESP_OKAY) |-> s_axi_rdata == '0);

  r_never_exokay_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rresp != RESP_EXOKAY);

  // Limits and tracker accounting
  read_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= COUNT_WIDTH'(READ_TRACKERS));

  read_limit_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_q == COUNT_WIDTH'(READ_TRACKERS)) |-> !s_axi_arready);

  trackers_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fresh_q) - 32'(free_count) + 32'(ar_valid_s1_q) == 32'(outstanding_q));

  free_available_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_out_valid);

  request_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) to_hazard_s1 |-> req_in_ready);

  response_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_s2_q |-> r_in_ready);

  // Hazard-table request held until taken
  request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_haz_read_valid && !haz_host_read_ready |=>
      host_haz_read_valid && $stable(
      host_haz_read
  ));

  // Completion order: frame bytes first, then at most one decoded line
  frame_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_host_frame_valid |-> waiting_frame_q[haz_host_frame.tag]);

  line_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_host_line_valid |-> waiting_line_q[dec_host_line.tag]);

  // Resolutions: one per read sent to the hazard table, and ahead of every
  // decoded line. A tag is never freed while its reader entry is pending.
  resolve_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_host_resolve_valid |-> waiting_resolve_q[haz_host_resolve_tag]);

  line_after_resolve_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_host_line_valid |-> !waiting_resolve_q[dec_host_line.tag] ||
      (haz_host_resolve_valid && (haz_host_resolve_tag == dec_host_line.tag)));

  free_after_resolve_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_push |-> !waiting_resolve_q[free_index]);

  issue_not_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> !waiting_frame_q[issue_index] && !waiting_line_q[issue_index] &&
      !waiting_resolve_q[issue_index]);

endmodule
