// Job tickets between the front end and the line outputs. Every accepted
// read or fill takes a ticket, which replaces its tag on the way through the
// dispatcher, the subchannel and read-side integrity, and indexes a table
// holding the decoder's half of the job. The table hands that half to the
// LZ4 decoder or Deflate slot named by the dispatcher's assignment, and to
// the raw builder of a subchannel when a raw job's first beat appears. An
// LZ4 decoder can be assigned a second read while it runs one, and that job
// waits here until the first is done. The job's slab goes to read-side
// integrity with the job, for its ECC fetches.
module rga_top_memory_jobs
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG       = CFG_DEFAULT,
    localparam int unsigned SUBS      = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Jobs from the front end
    input  logic                                       front_mem_read_valid,
    output logic                                       mem_front_read_ready,
    input  rga_top_pkg::top_read_req_t                 front_mem_read,
    // Jobs to the dispatcher, tagged with their ticket
    output logic                                       jobs_disp_valid,
    input  logic                                       disp_jobs_ready,
    output disp_req_t                                  jobs_disp_req,
    // Decoder assignments
    input  logic                                       disp_xbar_lz4_valid,
    input  disp_assign_t                               disp_xbar_lz4,
    input  logic                                       disp_xbar_deflate_valid,
    input  disp_assign_t                               disp_xbar_deflate,
    // LZ4 decoder jobs and completions
    output logic                                       jobs_lzd_valid         [LZ4_SLOTS],
    input  logic                                       lzd_jobs_ready         [LZ4_SLOTS],
    output rga_lzd_pkg::lzd_job_t                      jobs_lzd_job           [LZ4_SLOTS],
    output logic                       [LZ4_SLOTS-1:0] jobs_lzd_open,
    output ticket_t                                    jobs_lzd_ticket        [LZ4_SLOTS],
    output logic                       [LZ4_SLOTS-1:0] jobs_disp_lzd_done,
    // Deflate slot jobs
    output logic                                       jobs_deflate_valid,
    output decoder_t                                   jobs_deflate_slot,
    output ticket_t                                    jobs_deflate_ticket,
    output ticket_entry_t                              jobs_deflate_entry,
    input  logic                                       deflate_jobs_release,
    input  ticket_t                                    deflate_jobs_ticket,
    // Raw builders
    input  ticket_t                                    raw_jobs_ticket        [     SUBS],
    output ticket_entry_t                              jobs_raw_entry         [     SUBS],
    input  logic                                       raw_jobs_release       [     SUBS],
    input  ticket_t                                    raw_jobs_release_ticket[     SUBS],
    // Slabs of the jobs entering read-side integrity
    input  ticket_t                                    sub_jobs_slab_ticket   [     SUBS],
    output rga_integ_pkg::rd_slab_t                    jobs_sub_slab          [     SUBS],
    // Status
    output logic                                       jobs_top_idle
);

  localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1;

  // Ticket pool
  ticket_mask_t free_q;
  ticket_mask_t free_with_release;
  ticket_mask_t release_mask;
  ticket_mask_t next_mask;
  logic next_valid_q;
  ticket_t next_q;
  logic first_found;
  ticket_t first_ticket;
  logic second_found;
  ticket_t second_ticket;
  logic accept;

  // Table
  ticket_entry_t table_q[TICKETS];
  rga_integ_pkg::rd_slab_t slab_q[TICKETS];
  ticket_entry_t accept_entry;
  line_t raw_lines;
  line_t raw_line_mask;
  line_t raw_seg_lines;
  line_t raw_seg_offset;
  line_t raw_base;

  // LZ4 decoder jobs, the current one and one waiting behind it
  logic lzd_pending_q[LZ4_SLOTS];
  logic lzd_busy_q[LZ4_SLOTS];
  ticket_t lzd_ticket_q[LZ4_SLOTS];
  rga_lzd_pkg::lzd_job_t lzd_job_q[LZ4_SLOTS];
  logic lzd_next_valid_q[LZ4_SLOTS];
  ticket_t lzd_next_ticket_q[LZ4_SLOTS];
  rga_lzd_pkg::lzd_job_t lzd_next_job_q[LZ4_SLOTS];
  logic [LZ4_SLOTS-1:0] lzd_done;
  logic [LZ4_SLOTS-1:0] lzd_done_q;

  // Accept a job while a ticket is ready
  assign accept = front_mem_read_valid && mem_front_read_ready;
  assign mem_front_read_ready = next_valid_q && disp_jobs_ready;
  assign jobs_disp_valid = front_mem_read_valid && next_valid_q;

  always_comb begin
    jobs_disp_req = front_mem_read.disp;
    jobs_disp_req.job.tag = read_tag_t'(next_q);
    if (front_mem_read.disp.mode == MODE_RAW) begin
      jobs_disp_req.job.decoder = RAW_DECODER;
      jobs_disp_req.job.decoder_deflate = 1'b0;
    end
  end

  // First data line of a raw job. A job over one segment of a raw chunk
  // has that segment's length as its chunk length, so the requested line
  // rounded down to the job's line count gives the segment's first line.
  assign raw_lines = line_t'(front_mem_read.disp.job.chunk_len >> 6);
  assign raw_line_mask = raw_lines - 1'b1;
  assign raw_seg_lines = raw_lines >> front_mem_read.disp.job.seg_log2;
  assign raw_seg_offset = (front_mem_read.disp.job.seg_first[0] ? raw_seg_lines : '0) +
      (front_mem_read.disp.job.seg_first[1] ? (raw_seg_lines << 1) : '0);
  assign raw_base = (front_mem_read.decode.kind == rga_lzd_pkg::LZD_FILL) ?
      front_mem_read.decode.first_line : (front_mem_read.decode.req_line & ~raw_line_mask);

  assign accept_entry = '{
          decode: front_mem_read.decode,
          raw_first_line: raw_base + raw_seg_offset
      };

  always_ff @(posedge clk) begin
    if (accept) begin
      table_q[next_q] <= accept_entry;
      slab_q[next_q]  <= front_mem_read.slab;
    end
  end

  // Releases from the three kinds of job end
  always_comb begin
    release_mask = '0;
    for (int slot = 0; slot < LZ4_SLOTS; slot++) begin
      if (lzd_done[slot]) begin
        release_mask[lzd_ticket_q[slot]] = 1'b1;
      end
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      if (raw_jobs_release[sub]) begin
        release_mask[raw_jobs_release_ticket[sub]] = 1'b1;
      end
    end
    if (deflate_jobs_release) begin
      release_mask[deflate_jobs_ticket] = 1'b1;
    end
  end

  // The next ticket is picked from two candidates that do not depend on
  // this cycle's accept, which only drives the final select
  assign free_with_release = free_q | release_mask;
  assign next_mask = TICKETS'(1) << next_q;

  always_comb begin
    first_found   = 1'b0;
    first_ticket  = '0;
    second_found  = 1'b0;
    second_ticket = '0;
    for (int ticket = TICKETS - 1; ticket >= 0; ticket--) begin
      if (free_with_release[ticket]) begin
        first_found  = 1'b1;
        first_ticket = ticket_t'(ticket);
      end
      if (free_with_release[ticket] && !(next_valid_q && next_mask[ticket])) begin
        second_found  = 1'b1;
        second_ticket = ticket_t'(ticket);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= free_with_release & ~(accept ? next_mask : '0);
    end
  end

  // The offered ticket stays put until the job is taken, so the request the
  // dispatcher sees does not change under it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_q <= '0;
    end else if (accept || !next_valid_q) begin
      next_valid_q <= accept ? second_found : first_found;
      next_q <= accept ? second_ticket : first_ticket;
    end
  end

  // LZ4 decoders: the job waits in a register until the decoder is idle,
  // and the decoder's ready coming back marks the end of the job. A job
  // assigned while another one is open waits in the next register. The
  // dispatcher sees a completion a cycle late, so it never assigns a third.
  for (genvar slot = 0; slot < LZ4_SLOTS; slot++) begin : g_lzd
    logic assign_here;
    logic open_here;
    logic assign_next;
    logic advance;

    assign assign_here = disp_xbar_lz4_valid &&
        (LZ4_INDEX_WIDTH'(disp_xbar_lz4.decoder) == LZ4_INDEX_WIDTH'(slot));
    assign lzd_done[slot] = lzd_busy_q[slot] && lzd_jobs_ready[slot];
    assign open_here = lzd_pending_q[slot] || lzd_busy_q[slot];
    assign assign_next = assign_here && open_here && !lzd_done[slot];
    assign advance = lzd_done[slot] && lzd_next_valid_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lzd_pending_q[slot] <= 1'b0;
        lzd_busy_q[slot] <= 1'b0;
        lzd_ticket_q[slot] <= '0;
      end else begin
        if ((assign_here && !assign_next) || advance) begin
          lzd_pending_q[slot] <= 1'b1;
          lzd_ticket_q[slot]  <= advance ? lzd_next_ticket_q[slot] : ticket_t'(disp_xbar_lz4.tag);
        end else if (lzd_pending_q[slot] && lzd_jobs_ready[slot]) begin
          lzd_pending_q[slot] <= 1'b0;
        end
        if (lzd_pending_q[slot] && lzd_jobs_ready[slot]) begin
          lzd_busy_q[slot] <= 1'b1;
        end else if (lzd_done[slot]) begin
          lzd_busy_q[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lzd_next_valid_q[slot]  <= 1'b0;
        lzd_next_ticket_q[slot] <= '0;
      end else if (assign_next || advance) begin
        lzd_next_valid_q[slot]  <= assign_next;
        lzd_next_ticket_q[slot] <= ticket_t'(disp_xbar_lz4.tag);
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        lzd_job_q[slot] <= lzd_next_job_q[slot];
      end else if (assign_here && !assign_next) begin
        lzd_job_q[slot] <= table_q[ticket_t'(disp_xbar_lz4.tag)].decode;
      end
      if (assign_next) begin
        lzd_next_job_q[slot] <= table_q[ticket_t'(disp_xbar_lz4.tag)].decode;
      end
    end

    assign jobs_lzd_valid[slot] = lzd_pending_q[slot];
    assign jobs_lzd_job[slot] = lzd_job_q[slot];
    assign jobs_lzd_open[slot] = open_here;
    assign jobs_lzd_ticket[slot] = lzd_ticket_q[slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzd_done_q <= '0;
    end else begin
      lzd_done_q <= lzd_done;
    end
  end

  assign jobs_disp_lzd_done = lzd_done_q;

  // Deflate slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_deflate_valid  <= 1'b0;
      jobs_deflate_slot   <= '0;
      jobs_deflate_ticket <= '0;
    end else begin
      jobs_deflate_valid <= disp_xbar_deflate_valid;
      if (disp_xbar_deflate_valid) begin
        jobs_deflate_slot   <= disp_xbar_deflate.decoder;
        jobs_deflate_ticket <= ticket_t'(disp_xbar_deflate.tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_xbar_deflate_valid) begin
      jobs_deflate_entry <= table_q[ticket_t'(disp_xbar_deflate.tag)];
    end
  end

  // Raw builders and read-side integrity read the tables directly
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_raw
    assign jobs_raw_entry[sub] = table_q[raw_jobs_ticket[sub]];
    assign jobs_sub_slab[sub]  = slab_q[sub_jobs_slab_ticket[sub]];
  end

  assign jobs_top_idle = (free_q == '1);

endmodule
