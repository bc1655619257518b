// Raw-page line builder of one subchannel. A raw chunk needs no decoding,
// so the aligned bytes from read-side integrity are cut into lines and kept
// until the final CRC verdict of their own segment arrives. A host read
// releases its requested line, a fill every line of the job in order, and a
// failed segment releases its lines with error set and zero data. A segment
// under correction holds its lines until the error path resends the job from
// that segment, and the resent lines are written over the job's own ring
// lines. The ring holds two jobs, so the next job's beats are taken while
// the lines of the one before wait for their verdicts or for the fill port.
module rga_top_memory_raw
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Raw beats and verdicts of this subchannel
    input  logic                              integ_raw_beat_valid,
    output logic                              raw_integ_beat_ready,
    input  dec_beat_t                         integ_raw_beat,
    input  rd_route_t                         integ_raw_beat_route,
    input  logic                              integ_raw_verdict_valid,
    input  seg_verdict_t                      integ_raw_verdict,
    input  rd_route_t                         integ_raw_verdict_route,
    // Job table
    output ticket_t                           raw_jobs_ticket,
    input  ticket_entry_t                     jobs_raw_entry,
    output logic                              raw_jobs_release,
    output ticket_t                           raw_jobs_release_ticket,
    // Lines out
    output logic                              raw_host_line_valid,
    input  logic                              host_raw_line_ready,
    output dec_line_t                         raw_host_line,
    output logic                              raw_fill_line_valid,
    input  logic                              fill_raw_line_ready,
    output rga_lzd_pkg::lzd_fill_line_t       raw_fill_line,
    // Jobs holding a slot, and a new job taking one, for the integrity input
    output logic                        [1:0] raw_sub_jobs,
    output logic                              raw_sub_job_start
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned JOBS = RAW_JOBS;
  localparam int unsigned RING_LINES = JOBS * RAW_LINES;
  localparam int unsigned RING_WIDTH = $clog2(RING_LINES);

  typedef logic [RAW_LINE_WIDTH:0] raw_count_t;
  typedef logic [RING_WIDTH-1:0] ring_index_t;

  // Job in the ring
  typedef struct packed {
    ticket_t ticket;
    ticket_entry_t entry;
    logic host;
    ring_index_t base;
    raw_count_t written;
    raw_count_t released;
    raw_count_t release_end;
    logic closed;
    seg_index_t last_seg;
    logic [SEGMENTS-1:0] verdict_seen;
    logic [SEGMENTS-1:0] verdict_pass;
    raw_count_t [SEGMENTS-1:0] seg_start;
    logic resend_due;
  } raw_job_t;

  // Line as it leaves, with where it goes
  typedef struct packed {
    logic fill;
    read_tag_t tag;
    frame_t frame;
    line_t line;
    logic error;
  } raw_out_t;

  logic [JOBS-1:0] job_valid_q;
  raw_job_t job_q[JOBS];
  logic write_open_q;
  logic write_sel_q;
  logic release_sel_q;
  ring_index_t write_ptr_q;
  logic [RING_WIDTH:0] used_q;
  seg_index_t line_seg_q[RING_LINES];
  logic read_pending_q;
  raw_out_t read_side_q;

  logic beat_take;
  logic first_take;
  logic resend_take;
  logic resend_open_q;
  logic resend_sel_q;
  ring_index_t resend_ptr_q;
  logic resend_hit[JOBS];
  logic resend_sel;
  ring_index_t resend_start;
  ring_index_t write_index;
  logic seg_begin_q;
  raw_count_t request_offset;
  logic verdict_hit[JOBS];
  raw_job_t release_job;
  ring_index_t release_index;
  seg_index_t release_seg;
  logic release_ready;
  logic release_fire;
  logic [SEGMENTS-1:0] verdicts_needed;
  logic verdicts_done;
  logic job_end;
  logic [OUT_COUNT_WIDTH-1:0] out_count;
  line_data_t ram_rdata;
  raw_out_t out_side;
  logic out_valid;
  logic out_ready;
  logic out_in_valid;
  logic out_in_ready;
  line_data_t out_data;
  line_data_t line_data;

  // Write side. The first beat of a job takes the next job slot, and its
  // table entry is read by the beat's own ticket in the same cycle.
  assign raw_jobs_ticket = ticket_t'(integ_raw_beat_route.tag);
  assign raw_integ_beat_ready = integ_raw_beat.restart || resend_open_q ||
      ((used_q != (RING_WIDTH + 1)'(RING_LINES)) && (write_open_q || !job_valid_q[write_sel_q]));
  assign beat_take = integ_raw_beat_valid && raw_integ_beat_ready;
  assign resend_take = beat_take && (integ_raw_beat.restart || resend_open_q);
  assign first_take = beat_take && !resend_take;
  assign request_offset = raw_count_t'(jobs_raw_entry.decode.req_line -
                                       jobs_raw_entry.raw_first_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
      write_sel_q  <= 1'b0;
      write_ptr_q  <= '0;
    end else if (first_take) begin
      write_open_q <= !integ_raw_beat.chunk_last;
      write_ptr_q  <= write_ptr_q + 1'b1;
      if (integ_raw_beat.chunk_last) begin
        write_sel_q <= !write_sel_q;
      end
    end
  end

  // A resend finds its job by ticket and starts at the ring line where the
  // first pass wrote the first line of the resent segment
  always_comb begin
    resend_sel = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      resend_hit[job] = job_valid_q[job] &&
          (job_q[job].ticket == ticket_t'(integ_raw_beat_route.tag));
      if (resend_hit[job]) resend_sel = 1'(job);
    end
  end

  assign resend_start = job_q[resend_sel].base +
      ring_index_t'(job_q[resend_sel].seg_start[integ_raw_beat.seg]);
  assign write_index = !resend_take ? write_ptr_q :
      (integ_raw_beat.restart ? resend_start : resend_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_open_q <= 1'b0;
      resend_sel_q  <= 1'b0;
      resend_ptr_q  <= '0;
    end else if (resend_take) begin
      resend_open_q <= !integ_raw_beat.chunk_last;
      resend_ptr_q  <= write_index + 1'b1;
      if (integ_raw_beat.restart) begin
        resend_sel_q <= resend_sel;
      end
    end
  end

  // Segment starts of the first pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_begin_q <= 1'b1;
    end else if (first_take) begin
      seg_begin_q <= integ_raw_beat.seg_last || integ_raw_beat.chunk_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < RING_LINES; line++) begin
        line_seg_q[line] <= '0;
      end
    end else if (first_take) begin
      line_seg_q[write_ptr_q] <= integ_raw_beat.seg;
    end
  end

  // Verdicts find their job by ticket. One that trails a job already
  // gone matches no slot and is dropped.
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      verdict_hit[job] = integ_raw_verdict_valid && job_valid_q[job] &&
          (job_q[job].ticket == ticket_t'(integ_raw_verdict_route.tag));
    end
  end

  // Job slots
  for (genvar job = 0; job < JOBS; job++) begin : g_job
    logic write_here;
    logic release_here;
    logic resend_here;
    logic resend_end_here;

    assign write_here = first_take && (write_sel_q == 1'(job));
    assign resend_here = resend_take &&
        ((integ_raw_beat.restart ? resend_sel : resend_sel_q) == 1'(job));
    assign resend_end_here = resend_here && integ_raw_beat.chunk_last;
    assign release_here = (release_sel_q == 1'(job));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_valid_q[job] <= 1'b0;
      end else if (write_here && !write_open_q) begin
        job_valid_q[job] <= 1'b1;
      end else if (release_here && job_end) begin
        job_valid_q[job] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[job] <= '0;
      end else begin
        if (write_here && !write_open_q) begin
          job_q[job].ticket <= ticket_t'(integ_raw_beat_route.tag);
          job_q[job].entry <= jobs_raw_entry;
          job_q[job].host <= (jobs_raw_entry.decode.kind == rga_lzd_pkg::LZD_HOST_READ);
          job_q[job].base <= write_ptr_q;
          job_q[job].written <= raw_count_t'(1);
          job_q[job].closed <= integ_raw_beat.chunk_last;
          job_q[job].last_seg <= integ_raw_beat.seg;
          job_q[job].verdict_seen <= '0;
          job_q[job].verdict_pass <= '0;
          job_q[job].seg_start <= '0;
          job_q[job].resend_due <= 1'b0;
          if (jobs_raw_entry.decode.kind == rga_lzd_pkg::LZD_HOST_READ) begin
            job_q[job].released <= request_offset;
            job_q[job].release_end <= request_offset + 1'b1;
          end else begin
            job_q[job].released <= '0;
            job_q[job].release_end <= raw_count_t'(1);
          end
        end else if (write_here) begin
          job_q[job].written <= job_q[job].written + 1'b1;
          if (seg_begin_q) begin
            job_q[job].seg_start[integ_raw_beat.seg] <= job_q[job].written;
          end
          if (integ_raw_beat.chunk_last) begin
            job_q[job].closed   <= 1'b1;
            job_q[job].last_seg <= integ_raw_beat.seg;
            if (!job_q[job].host) begin
              job_q[job].release_end <= job_q[job].written + 1'b1;
            end
          end
        end
        // A segment under correction is judged again by the resend
        if (verdict_hit[job] && !integ_raw_verdict.correcting) begin
          job_q[job].verdict_seen[integ_raw_verdict.seg] <= 1'b1;
          job_q[job].verdict_pass[integ_raw_verdict.seg] <= integ_raw_verdict.pass;
        end
        if (verdict_hit[job] && integ_raw_verdict.correcting) begin
          job_q[job].resend_due <= 1'b1;
        end else if (resend_end_here) begin
          job_q[job].resend_due <= 1'b0;
        end
        if (release_here && release_fire) begin
          job_q[job].released <= job_q[job].released + 1'b1;
        end
      end
    end
  end

  // Release side, oldest job first. A job ends once all of its beats and
  // verdicts are in and its lines have left, and its ring lines go free.
  assign release_job = job_q[release_sel_q];
  assign verdicts_needed = SEGMENTS'((1 << (int'(release_job.last_seg) + 1)) - 1);
  assign verdicts_done = (release_job.verdict_seen & verdicts_needed) == verdicts_needed;
  assign job_end = job_valid_q[release_sel_q] && release_job.closed && verdicts_done &&
      !release_job.resend_due && (release_job.released == release_job.release_end) &&
      !read_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_sel_q <= 1'b0;
    end else if (job_end) begin
      release_sel_q <= !release_sel_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (first_take || job_end) begin
      used_q <= used_q + (RING_WIDTH + 1)'(first_take) -
          (job_end ? (RING_WIDTH + 1)'(release_job.written) : '0);
    end
  end

  assign raw_sub_jobs = 2'(job_valid_q[0]) + 2'(job_valid_q[1]);
  assign raw_sub_job_start = first_take && !write_open_q;

  assign raw_jobs_release = job_end;
  assign raw_jobs_release_ticket = release_job.ticket;

  // Line store
  rga_ram_1r1w #(
      .DEPTH(RING_LINES),
      .WIDTH(LINE_BITS)
  ) line_ram (
      .clk(clk),
      .ram_read(release_fire),
      .ram_read_addr(release_index),
      .ram_rdata(ram_rdata),
      .ram_write(beat_take),
      .ram_write_addr(write_index),
      .ram_wdata(integ_raw_beat.data)
  );

  // Release in order once the line is in and its segment has a verdict. A
  // line read from the store must find room in the output queue, counting
  // the read still in flight.
  assign release_index = release_job.base + ring_index_t'(release_job.released);
  assign release_seg = line_seg_q[release_index];
  assign release_ready = job_valid_q[release_sel_q] &&
      (release_job.released < release_job.written) &&
      (!release_job.host || (release_job.released < release_job.release_end)) &&
      release_job.verdict_seen[release_seg];
  assign release_fire = release_ready &&
      ((32'(out_count) + (read_pending_q ? 32'd1 : 32'd0)) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_side_q <= '0;
    end else begin
      read_pending_q <= release_fire;
      if (release_fire) begin
        read_side_q <= '{
            fill: !release_job.host,
            tag: release_job.entry.decode.tag,
            frame: release_job.entry.decode.frame,
            line: release_job.entry.raw_first_line + line_t'(release_job.released),
            error: !release_job.verdict_pass[release_seg]
        };
      end
    end
  end

  // Output queue
  assign out_in_valid = read_pending_q;
  assign line_data = read_side_q.error ? '0 : ram_rdata;

  rga_fifo #(
      .DEPTH (OUT_DEPTH),
      .data_t(logic [$bits(raw_out_t)+LINE_BITS-1:0])
  ) out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data({read_side_q, line_data}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data({out_side, out_data}),
      .fifo_count(out_count)
  );

  assign raw_host_line_valid = out_valid && !out_side.fill;
  assign raw_fill_line_valid = out_valid && out_side.fill;
  assign out_ready = out_side.fill ? fill_raw_line_ready : host_raw_line_ready;

  assign raw_host_line = '{
          tag: out_side.tag,
          line: out_side.line,
          data: out_data,
          error: out_side.error
      };
  assign raw_fill_line = '{
          frame: out_side.frame,
          line: out_side.line,
          data: out_data,
          error: out_side.error
      };

endmodule
