// Raw-page line builder of one subchannel. A raw chunk needs no decoding,
// so the aligned bytes from read-side integrity are cut into lines and kept
// until the CRC verdict of their own segment arrives. A host read releases
// its requested line, a fill every line of the job in order, and a failed
// segment releases its lines with error set and zero data.
module rga_top_memory_raw
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Raw beats and verdicts of this subchannel
    input  logic                        integ_raw_beat_valid,
    output logic                        raw_integ_beat_ready,
    input  dec_beat_t                   integ_raw_beat,
    input  rd_route_t                   integ_raw_beat_route,
    input  logic                        integ_raw_verdict_valid,
    input  seg_verdict_t                integ_raw_verdict,
    // Job table
    output ticket_t                     raw_jobs_ticket,
    input  ticket_entry_t               jobs_raw_entry,
    output logic                        raw_jobs_release,
    output ticket_t                     raw_jobs_release_ticket,
    // Lines out
    output logic                        raw_host_line_valid,
    input  logic                        host_raw_line_ready,
    output dec_line_t                   raw_host_line,
    output logic                        raw_fill_line_valid,
    input  logic                        fill_raw_line_ready,
    output rga_lzd_pkg::lzd_fill_line_t raw_fill_line
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SEGMENTS = 4;

  typedef enum logic [1:0] {
    RAW_IDLE  = 2'd0,
    RAW_LOAD  = 2'd1,
    RAW_RUN   = 2'd2,
    RAW_CLOSE = 2'd3
  } raw_state_e;

  typedef logic [RAW_LINE_WIDTH:0] raw_count_t;

  // Line as it leaves, with where it goes
  typedef struct packed {
    logic fill;
    read_tag_t tag;
    frame_t frame;
    line_t line;
    logic error;
  } raw_out_t;

  raw_state_e state_q;
  ticket_t ticket_q;
  ticket_entry_t job_q;
  logic host_q;
  raw_count_t written_q;
  raw_count_t released_q;
  raw_count_t release_end_q;
  logic chunk_last_seen_q;
  seg_index_t last_seg_q;
  logic [SEGMENTS-1:0] verdict_seen_q;
  logic [SEGMENTS-1:0] verdict_pass_q;
  seg_index_t line_seg_q[RAW_LINES];
  logic read_pending_q;
  raw_out_t read_side_q;

  logic beat_take;
  logic [RAW_LINE_WIDTH-1:0] release_index;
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

  // Job start: the first raw beat names the ticket, and the table entry is
  // taken one cycle later
  assign raw_jobs_ticket = ticket_q;

  assign beat_take = integ_raw_beat_valid && raw_integ_beat_ready;
  assign raw_integ_beat_ready = (state_q == RAW_RUN) && !chunk_last_seen_q &&
      (written_q != raw_count_t'(RAW_LINES));

  assign verdicts_needed = SEGMENTS'((1 << (int'(last_seg_q) + 1)) - 1);
  assign verdicts_done = (verdict_seen_q & verdicts_needed) == verdicts_needed;
  assign job_end = (state_q == RAW_RUN) && chunk_last_seen_q && verdicts_done &&
      (released_q == release_end_q) && !read_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RAW_IDLE;
      ticket_q <= '0;
      host_q <= 1'b0;
      written_q <= '0;
      released_q <= '0;
      release_end_q <= '0;
      chunk_last_seen_q <= 1'b0;
      last_seg_q <= '0;
      verdict_seen_q <= '0;
      verdict_pass_q <= '0;
    end else begin
      case (state_q)
        RAW_IDLE: begin
          if (integ_raw_beat_valid) begin
            ticket_q <= ticket_t'(integ_raw_beat_route.tag);
            state_q  <= RAW_LOAD;
          end
        end

        RAW_LOAD: begin
          host_q <= (jobs_raw_entry.decode.kind == rga_lzd_pkg::LZD_HOST_READ);
          written_q <= '0;
          chunk_last_seen_q <= 1'b0;
          last_seg_q <= '0;
          verdict_seen_q <= '0;
          verdict_pass_q <= '0;
          if (jobs_raw_entry.decode.kind == rga_lzd_pkg::LZD_HOST_READ) begin
            released_q <= raw_count_t'(jobs_raw_entry.decode.req_line -
                                       jobs_raw_entry.raw_first_line);
            release_end_q <= raw_count_t'(jobs_raw_entry.decode.req_line -
                                          jobs_raw_entry.raw_first_line) + 1'b1;
          end else begin
            released_q <= '0;
            release_end_q <= '0;
          end
          state_q <= RAW_RUN;
        end

        RAW_RUN: begin
          if (beat_take) begin
            written_q <= written_q + 1'b1;
            if (integ_raw_beat.chunk_last) begin
              chunk_last_seen_q <= 1'b1;
              last_seg_q <= integ_raw_beat.seg;
              if (!host_q) begin
                release_end_q <= written_q + 1'b1;
              end
            end
          end
          if (integ_raw_verdict_valid) begin
            verdict_seen_q[integ_raw_verdict.seg] <= 1'b1;
            verdict_pass_q[integ_raw_verdict.seg] <= integ_raw_verdict.pass;
          end
          if (release_fire) begin
            released_q <= released_q + 1'b1;
          end
          if (job_end) begin
            state_q <= RAW_CLOSE;
          end
        end

        default: begin
          state_q <= RAW_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (state_q == RAW_LOAD) begin
      job_q <= jobs_raw_entry;
    end
  end

  assign raw_jobs_release = (state_q == RAW_CLOSE);
  assign raw_jobs_release_ticket = ticket_q;

  // Line store and the segment of every line
  rga_ram_1r1w #(
      .DEPTH(RAW_LINES),
      .WIDTH(LINE_BITS)
  ) line_ram (
      .clk(clk),
      .ram_read(release_fire),
      .ram_read_addr(release_index),
      .ram_rdata(ram_rdata),
      .ram_write(beat_take),
      .ram_write_addr(RAW_LINE_WIDTH'(written_q)),
      .ram_wdata(integ_raw_beat.data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < RAW_LINES; line++) begin
        line_seg_q[line] <= '0;
      end
    end else if (beat_take) begin
      line_seg_q[RAW_LINE_WIDTH'(written_q)] <= integ_raw_beat.seg;
    end
  end

  // Release in order once the line is in and its segment has a verdict. A
  // line read from the store must find room in the output queue, counting
  // the read still in flight.
  assign release_index = RAW_LINE_WIDTH'(released_q);
  assign release_seg = line_seg_q[release_index];
  assign release_ready = (state_q == RAW_RUN) && (released_q < written_q) &&
      (!host_q || (released_q < release_end_q)) && verdict_seen_q[release_seg];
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
            fill: !host_q,
            tag: job_q.decode.tag,
            frame: job_q.decode.frame,
            line: job_q.raw_first_line + line_t'(release_index),
            error: !verdict_pass_q[release_seg]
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
