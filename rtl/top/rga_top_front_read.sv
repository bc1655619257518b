// Read completion of the front end. The page-buffer result of every read goes
// to rga_host_axi as its frame completion, final for a full line or a
// poisoned one. The map result then decides the rest: a stored page sends a
// read job in the same cycle, the read resolves at the hazard table and the
// host a cycle later, and a zero page or a poisoned page is answered here
// with a line of our own. Decoded lines pass
// through to the host and end the reader's registration.
module rga_top_front_read
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_pbuf_pkg::*;
  import rga_map_pkg::*;
  import rga_top_front_pkg::*;
  import rga_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input deadline_t top_read_time,

    // Stage A reads, for their acceptance stamps
    input logic      haz_read_valid_a,
    input haz_read_t haz_read_a,

    // Page-buffer result and frame completion
    input  logic             pbuf_read_rsp_valid_c,
    input  pbuf_read_rsp_t   pbuf_read_rsp_c,
    output logic             read_host_frame_valid,
    output host_read_frame_t read_host_frame,

    // Map results of reads, raw from stage D
    input logic        map_read_result_valid,
    input map_result_t map_read_result,

    // Resolution toward the hazard table
    output logic         read_haz_resolve_valid,
    output haz_resolve_t read_haz_resolve,
    output logic         read_host_resolve_valid,
    output read_tag_t    read_host_resolve_tag,

    // Read jobs toward the builder, never refused, with the stamp a cycle later
    output logic           read_build_valid,
    output front_job_src_t read_build,
    output deadline_t      read_build_stamp,

    // Decoded lines and our own lines toward the host
    input  logic      mem_read_line_valid,
    input  dec_line_t mem_read_line,
    output logic      read_host_line_valid,
    output dec_line_t read_host_line,
    output logic      read_haz_leave_valid,
    output reader_t   read_haz_leave,

    // Statistics and idle
    output csr_stat_event_t read_csr_stat,
    output logic            read_top_idle
);

  localparam int unsigned TAGS = READ_TRACKERS;

  // Per-tag state of the frame result
  logic [TAGS-1:0] hit_q;
  logic [TAGS-1:0] final_q;

  logic frame_final_c;

  assign frame_final_c = pbuf_read_rsp_c.hit || pbuf_read_rsp_c.poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_host_frame_valid <= 1'b0;
    end else begin
      read_host_frame_valid <= pbuf_read_rsp_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (pbuf_read_rsp_valid_c) begin
      read_host_frame.tag   <= pbuf_read_rsp_c.tag;
      read_host_frame.data  <= pbuf_read_rsp_c.data;
      read_host_frame.mask  <= pbuf_read_rsp_c.mask;
      read_host_frame.done  <= pbuf_read_rsp_c.hit && !pbuf_read_rsp_c.poison;
      read_host_frame.error <= pbuf_read_rsp_c.poison;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q   <= '0;
      final_q <= '0;
    end else if (pbuf_read_rsp_valid_c) begin
      hit_q[pbuf_read_rsp_c.tag]   <= pbuf_read_rsp_c.hit;
      final_q[pbuf_read_rsp_c.tag] <= frame_final_c;
    end
  end

  // Line of each tag in flops, so a read job can leave with the map result,
  // and the acceptance stamp in a RAM, read with the map result
  line_t line_q[TAGS];
  deadline_t stamp_r;

  always_ff @(posedge clk) begin
    if (haz_read_valid_a) begin
      line_q[haz_read_a.tag] <= haz_read_a.line;
    end
  end

  rga_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(deadline_t))
  ) stamps (
      .clk           (clk),
      .ram_read      (map_read_result_valid),
      .ram_read_addr (map_read_result.id[READ_TAG_WIDTH-1:0]),
      .ram_rdata     (stamp_r),
      .ram_write     (haz_read_valid_a),
      .ram_write_addr(haz_read_a.tag),
      .ram_wdata     (top_read_time)
  );

  // Read job, straight from the map result
  read_tag_t tag_d;
  logic stored_d;

  assign tag_d = map_read_result.id[READ_TAG_WIDTH-1:0];
  assign stored_d = !final_q[tag_d] && !entry_poisoned(
      map_read_result.entry
  ) && (map_read_result.entry.mode != MODE_ZERO);

  assign read_build_valid = map_read_result_valid && stored_d;
  assign read_build_stamp = stamp_r;
  always_comb begin
    read_build = '0;
    read_build.fill = 1'b0;
    read_build.tag = tag_d;
    read_build.line = line_q[tag_d];
    read_build.entry = map_read_result.entry;
  end

  // Map result, registered
  logic result_valid_r;
  read_tag_t tag_r;
  map_entry_t entry_r;
  logic final_r;
  logic hit_r;
  logic zero_r;
  logic poisoned_r;
  logic stored_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= map_read_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (map_read_result_valid) begin
      tag_r   <= map_read_result.id[READ_TAG_WIDTH-1:0];
      entry_r <= map_read_result.entry;
    end
  end

  assign final_r = final_q[tag_r];
  assign hit_r = hit_q[tag_r];
  assign poisoned_r = entry_poisoned(entry_r);
  assign zero_r = (entry_r.mode == MODE_ZERO) && !poisoned_r;
  assign stored_r = !final_r && !zero_r && !poisoned_r;

  assign read_haz_resolve_valid = result_valid_r;
  assign read_haz_resolve.reader = reader_t'(tag_r);
  assign read_haz_resolve.stored = stored_r;

  // The host holds back a read answered by its frame until this point
  assign read_host_resolve_valid = result_valid_r;
  assign read_host_resolve_tag = tag_r;

  // Our own lines wait for a cycle without a decoded line
  logic own_push;
  front_host_line_t own_in;
  logic own_valid;
  logic own_ready;
  front_host_line_t own_line;
  logic [$clog2(HOST_QUEUE_DEPTH+1)-1:0] own_count;

  assign own_push = result_valid_r && !final_r && (zero_r || poisoned_r);
  assign own_in.tag = tag_r;
  assign own_in.error = poisoned_r;

  rga_top_front_ramq #(
      .DEPTH (HOST_QUEUE_DEPTH),
      .data_t(front_host_line_t)
  ) own_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (own_push),
      .in_ready   (),
      .in_data    (own_in),
      .out_valid  (own_valid),
      .out_ready  (own_ready),
      .out_data   (own_line),
      .queue_count(own_count)
  );

  assign own_ready = !mem_read_line_valid;

  always_comb begin
    read_host_line_valid = mem_read_line_valid || own_valid;
    read_host_line = mem_read_line;
    if (!mem_read_line_valid) begin
      read_host_line = '0;
      read_host_line.tag = own_line.tag;
      read_host_line.error = own_line.error;
    end
  end

  assign read_haz_leave_valid = mem_read_line_valid;
  assign read_haz_leave = reader_t'(mem_read_line.tag);

  // Misses by the mode they resolved to
  always_comb begin
    read_csr_stat = '0;
    read_csr_stat.read_valid = result_valid_r && !hit_r;
    read_csr_stat.read_mode = entry_r.mode;
  end

  assign read_top_idle = !result_valid_r && (own_count == '0);

endmodule
