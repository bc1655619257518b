// Cycles a host read waits at the hazard table's read lane, with the reason
module rga_host_hazard_trace
  import rga_pkg::*;
  import rga_host_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           host_haz_read_valid,
    input logic           haz_host_read_ready,
    input host_read_req_t host_haz_read,
    input logic           read_hit_h,
    input logic           read_hold_h,
    input logic           read_drain_h,
    input logic           any_free_h,
    input logic           read_room_h
);

  bit enabled;
  longint cycle;

  initial enabled = $test$plusargs("LOAD_TRACE");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    if (enabled && rst_n && host_haz_read_valid && !haz_host_read_ready) begin
      $display("trace %0d hazard_wait tag %0d hold %0d drain %0d slot %0d room %0d", cycle,
               host_haz_read.tag, read_hit_h && read_hold_h, read_hit_h && read_drain_h,
               !read_hit_h && !any_free_h, read_room_h);
    end
  end

endmodule
