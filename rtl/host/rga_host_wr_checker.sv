// Write-side checks: B channel rules, limits, pairing and request order
module rga_host_wr_checker
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input axi_id_t                            s_axi_bid,
    input logic             [            1:0] s_axi_bresp,
    input logic                               s_axi_bvalid,
    input logic                               s_axi_bready,
    input logic                               host_haz_write_valid,
    input logic                               haz_host_write_ready,
    input host_write_req_t                    host_haz_write,
    input logic             [COUNT_WIDTH-1:0] outstanding_q,
    input logic             [COUNT_WIDTH-1:0] fresh_q,
    input logic             [COUNT_WIDTH-1:0] free_count,
    input logic             [COUNT_WIDTH-1:0] pair_count,
    input logic             [COUNT_WIDTH-1:0] join_count,
    input logic                               free_pop,
    input logic                               free_out_valid,
    input logic                               pair_push,
    input logic                               pair_in_ready,
    input logic                               join_aw,
    input logic                               join_w,
    input logic                               join_in_ready,
    input logic                               issue_valid_s2_q,
    input logic                               b_in_ready,
    input logic                               pbuf_host_done_valid,
    input host_write_done_t                   pbuf_host_done,
    input logic                               rd_wr_wait_valid,
    input write_seq_t                         rd_wr_wait_seq,
    input write_seq_t                         form_seq,
    input logic                               open_q,
    input logic                               alloc
);

  // Trackers sent to the hazard table and not yet merged
  logic [WRITE_TRACKERS-1:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      if (host_haz_write_valid && haz_host_write_ready) begin
        sent_q[host_haz_write.tag] <= 1'b1;
      end
      if (pbuf_host_done_valid) begin
        sent_q[pbuf_host_done.tag] <= 1'b0;
      end
    end
  end

  // B channel
  b_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  b_never_exokay_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bresp != RESP_EXOKAY);

  // Limits and tracker accounting
  // A closed port only completes writes that are half in
  closed_no_new_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> !alloc);

  write_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= COUNT_WIDTH'(WRITE_TRACKERS));

  trackers_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fresh_q) - 32'(free_count) == 32'(outstanding_q));

  pairs_within_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pair_count <= outstanding_q) && (join_count <= outstanding_q));

  free_available_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_out_valid);

  pair_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> pair_in_ready);

  one_join_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(join_aw && join_w));

  join_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) (join_aw || join_w) |-> join_in_ready);

  response_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid_s2_q |-> b_in_ready);

  // Requests toward the hazard table
  request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_haz_write_valid && !haz_host_write_ready |=>
      host_haz_write_valid && $stable(
      host_haz_write
  ));

  request_behind_no_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_haz_write_valid && rd_wr_wait_valid |->
      (rd_wr_wait_seq != form_seq) && !(write_seq_t'(rd_wr_wait_seq - form_seq) >
      write_seq_t'(WRITE_TRACKERS)));

  done_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_host_done_valid |-> sent_q[pbuf_host_done.tag]);

endmodule
