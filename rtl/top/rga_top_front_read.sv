// Read completion of the front end. The page-buffer result of every read goes
// to rga_host_axi as its frame completion, final for a full line or a
// poisoned one. The map result then decides the rest: a stored page sends a
// read job in the same cycle, the read resolves at the hazard table and the
// host a cycle later, and a zero page or a poisoned page is answered here
// with a line of our own. Decoded lines pass through to the host and end the
// reader's registration. A raw page with a line-poison mask is read in two
// jobs: the mask first, and the line only if its mask bit is clear.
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

    // Poison requests: placement count of a tag and whether its read has
    // been answered, reads whose line is held back, and their placement
    input  read_tag_t       poison_read_tag,
    output tag_generation_t read_poison_generation,
    output logic            read_poison_answered,
    input  logic            poison_read_hold_valid,
    input  read_tag_t       poison_read_hold_tag,
    input  logic            poison_read_place_valid,
    input  read_tag_t       poison_read_place_tag,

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
  tag_generation_t generation_q[TAGS];

  always_ff @(posedge clk) begin
    if (haz_read_valid_a) begin
      line_q[haz_read_a.tag] <= haz_read_a.line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        generation_q[tag] <= '0;
      end
    end else if (haz_read_valid_a) begin
      generation_q[haz_read_a.tag] <= generation_q[haz_read_a.tag] + 1'b1;
    end
  end

  assign read_poison_generation = generation_q[poison_read_tag];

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

  // Read job, straight from the map result. A raw page with a line-poison
  // mask sends a mask job first, and the line's own job follows only once
  // the mask clears the line.
  read_tag_t tag_d;
  logic stored_d;
  logic masked_d;
  logic mask_issue;
  logic reissue_go;
  logic reissue_1_q;
  read_tag_t mask_tag_q;
  map_entry_t record_entry_r;
  deadline_t record_stamp_r;
  deadline_t reissue_stamp_q;

  assign tag_d = map_read_result.id[READ_TAG_WIDTH-1:0];
  assign stored_d = !final_q[tag_d] && !entry_poisoned(
      map_read_result.entry
  ) && (map_read_result.entry.mode != MODE_ZERO);
  assign masked_d = entry_masked(map_read_result.entry);
  assign mask_issue = map_read_result_valid && stored_d && masked_d;

  assign read_build_valid = (map_read_result_valid && stored_d) || reissue_go;
  assign read_build_stamp = reissue_1_q ? reissue_stamp_q : stamp_r;
  always_comb begin
    read_build = '0;
    read_build.fill = 1'b0;
    if (reissue_go) begin
      read_build.tag   = mask_tag_q;
      read_build.line  = line_q[mask_tag_q];
      read_build.frame = frame_t'(generation_q[mask_tag_q]);
      read_build.entry = record_entry_r;
    end else begin
      read_build.tag   = tag_d;
      read_build.line  = line_q[tag_d];
      read_build.frame = frame_t'(generation_q[tag_d]);
      read_build.entry = map_read_result.entry;
      read_build.mask  = masked_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_1_q <= 1'b0;
    end else begin
      reissue_1_q <= reissue_go;
    end
  end

  always_ff @(posedge clk) begin
    if (reissue_go) begin
      reissue_stamp_q <= record_stamp_r;
    end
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
  logic masked_r;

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
  assign masked_r = entry_masked(entry_r);

  assign read_haz_resolve_valid = result_valid_r;
  assign read_haz_resolve.reader = reader_t'(tag_r);
  assign read_haz_resolve.stored = stored_r;

  // The host holds back a read answered by its frame until this point
  assign read_host_resolve_valid = result_valid_r;
  assign read_host_resolve_tag = tag_r;

  // Mask jobs in flight, by read tag. Their line is kept here and never
  // reaches the host. The line of a read whose poison request waits for
  // its place in page order is held back too, and answered as SLVERR once
  // the hazard table has placed the request.
  logic [TAGS-1:0] mask_wait_q;
  logic [TAGS-1:0] hold_q;
  logic [TAGS-1:0] held_q;
  logic [TAGS-1:0] answered_q;
  logic hold_line;
  logic mask_line;
  logic pass_line;
  logic release_push;

  assign hold_line = mem_read_line_valid && hold_q[mem_read_line.tag];
  assign mask_line = mem_read_line_valid && mask_wait_q[mem_read_line.tag] && !hold_line;
  assign pass_line = mem_read_line_valid && !mask_line && !hold_line;
  assign release_push = poison_read_place_valid && (held_q[poison_read_place_tag] ||
      (hold_line && (mem_read_line.tag == poison_read_place_tag)));

  // A decoded line leaving in this cycle already answers its read. Our own
  // lines need no such check, because their reads raise no poison request.
  assign read_poison_answered = answered_q[poison_read_tag] ||
      (pass_line && (mem_read_line.tag == poison_read_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      held_q <= '0;
      answered_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (poison_read_hold_valid && (poison_read_hold_tag == read_tag_t'(tag))) begin
          hold_q[tag] <= 1'b1;
        end else if (poison_read_place_valid && (poison_read_place_tag == read_tag_t'(tag))) begin
          hold_q[tag] <= 1'b0;
        end

        if (poison_read_place_valid && (poison_read_place_tag == read_tag_t'(tag))) begin
          held_q[tag] <= 1'b0;
        end else if (hold_line && (mem_read_line.tag == read_tag_t'(tag))) begin
          held_q[tag] <= 1'b1;
        end

        if (haz_read_valid_a && (haz_read_a.tag == read_tag_t'(tag))) begin
          answered_q[tag] <= 1'b0;
        end else if (read_host_line_valid && (read_host_line.tag == read_tag_t'(tag))) begin
          answered_q[tag] <= 1'b1;
        end
      end
    end
  end

  // Held lines released by their placement, in order
  logic release_valid;
  logic release_pop;
  read_tag_t release_tag;
  logic [$clog2(HOST_QUEUE_DEPTH+1)-1:0] release_count;

  rga_top_front_ramq #(
      .DEPTH (HOST_QUEUE_DEPTH),
      .data_t(read_tag_t)
  ) release_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (release_push),
      .in_ready   (),
      .in_data    (poison_read_place_tag),
      .out_valid  (release_valid),
      .out_ready  (release_pop),
      .out_data   (release_tag),
      .queue_count(release_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_wait_q <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (mask_issue && (tag_d == read_tag_t'(tag))) begin
          mask_wait_q[tag] <= 1'b1;
        end else if ((mask_line || hold_line) && (mem_read_line.tag == read_tag_t'(tag))) begin
          mask_wait_q[tag] <= 1'b0;
        end
      end
    end
  end

  // Mask line, registered, then judged for the read's own line. A mask
  // that failed its CRC poisons every line.
  logic mask_valid_q;
  read_tag_t mask_line_tag_q;
  logic mask_error_q;
  logic [LINES_PER_PAGE-1:0] mask_bits_q;
  front_mask_verdict_t verdict_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid_q <= 1'b0;
    end else begin
      mask_valid_q <= mask_line;
    end
  end

  always_ff @(posedge clk) begin
    if (mask_line) begin
      mask_line_tag_q <= mem_read_line.tag;
      mask_error_q <= mem_read_line.error;
      mask_bits_q <= mem_read_line.data[LINES_PER_PAGE-1:0];
    end
  end

  assign verdict_in.tag = mask_line_tag_q;
  assign verdict_in.poisoned = mask_error_q || mask_bits_q[line_q[mask_line_tag_q]];

  // Verdicts wait for a free builder cycle or a free own-line push
  logic verdict_valid;
  logic verdict_pop;
  front_mask_verdict_t verdict;
  logic [$clog2(HOST_QUEUE_DEPTH+1)-1:0] verdict_count;
  logic mask_pending_q;
  logic mask_poisoned_q;
  logic mask_done;
  logic own_mask;

  rga_top_front_ramq #(
      .DEPTH (HOST_QUEUE_DEPTH),
      .data_t(front_mask_verdict_t)
  ) verdict_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mask_valid_q),
      .in_ready   (),
      .in_data    (verdict_in),
      .out_valid  (verdict_valid),
      .out_ready  (verdict_pop),
      .out_data   (verdict),
      .queue_count(verdict_count)
  );

  assign verdict_pop = verdict_valid && (!mask_pending_q || mask_done);

  // Entry and stamp of a masked read, for the job that follows its mask
  rga_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(map_entry_t) + $bits(deadline_t))
  ) records (
      .clk           (clk),
      .ram_read      (verdict_pop),
      .ram_read_addr (verdict.tag),
      .ram_rdata     ({record_entry_r, record_stamp_r}),
      .ram_write     (result_valid_r && stored_r && masked_r),
      .ram_write_addr(tag_r),
      .ram_wdata     ({entry_r, stamp_r})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_pending_q <= 1'b0;
    end else if (verdict_pop) begin
      mask_pending_q <= 1'b1;
    end else if (mask_done) begin
      mask_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_pop) begin
      mask_tag_q <= verdict.tag;
      mask_poisoned_q <= verdict.poisoned;
    end
  end

  // A cleared line's job takes a cycle without a map result's job, and a
  // poisoned line a cycle without an own line from the map result. A
  // released line comes last.
  logic own_push;

  assign own_push    = result_valid_r && !final_r && (zero_r || poisoned_r);
  assign reissue_go  = mask_pending_q && !mask_poisoned_q && !map_read_result_valid;
  assign own_mask    = mask_pending_q && mask_poisoned_q && !own_push;
  assign mask_done   = reissue_go || own_mask;
  assign release_pop = release_valid && !own_push && !own_mask;

  // Our own lines wait for a cycle without a decoded line
  front_host_line_t own_in;
  logic own_valid;
  logic own_ready;
  front_host_line_t own_line;
  logic [$clog2(HOST_QUEUE_DEPTH+1)-1:0] own_count;

  always_comb begin
    own_in.tag   = tag_r;
    own_in.error = poisoned_r;
    own_in.leave = 1'b0;
    if (own_mask) begin
      own_in.tag   = mask_tag_q;
      own_in.error = 1'b1;
      own_in.leave = 1'b1;
    end else if (!own_push) begin
      own_in.tag   = release_tag;
      own_in.error = 1'b1;
    end
  end

  rga_top_front_ramq #(
      .DEPTH (HOST_QUEUE_DEPTH),
      .data_t(front_host_line_t)
  ) own_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (own_push || own_mask || release_pop),
      .in_ready   (),
      .in_data    (own_in),
      .out_valid  (own_valid),
      .out_ready  (own_ready),
      .out_data   (own_line),
      .queue_count(own_count)
  );

  assign own_ready = !pass_line;

  always_comb begin
    read_host_line_valid = pass_line || own_valid;
    read_host_line = mem_read_line;
    if (!pass_line) begin
      read_host_line = '0;
      read_host_line.tag = own_line.tag;
      read_host_line.error = own_line.error;
    end
  end

  // Decoded lines end their reader registration, and so does the own line
  // of a masked read. A released line's registration has already moved to
  // its poison request.
  assign read_haz_leave_valid = pass_line || (own_valid && own_line.leave);
  assign read_haz_leave = pass_line ? reader_t'(mem_read_line.tag) : reader_t'(own_line.tag);

  // Misses by the mode they resolved to
  always_comb begin
    read_csr_stat = '0;
    read_csr_stat.read_valid = result_valid_r && !hit_r;
    read_csr_stat.read_mode = entry_r.mode;
  end

  assign read_top_idle = !result_valid_r && (own_count == '0) && (mask_wait_q == '0) &&
      !mask_valid_q && (verdict_count == '0) && !mask_pending_q && (hold_q == '0) &&
      (release_count == '0);

endmodule
