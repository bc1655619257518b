// Stand-in for the Deflate decoder pool until rga_infl exists. Every job the
// dispatcher assigns to a Deflate slot is answered with error lines (one for
// a host read, every line of the chunk for a fill), its beats are dropped,
// and the slot is handed back once the job's last beat has gone by.
module rga_top_memory_deflate
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG           = CFG_DEFAULT,
    localparam int unsigned SUBS          = CFG.subchannels,
    localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Assignment with its table entry
    input  logic                                            jobs_deflate_valid,
    input  decoder_t                                        jobs_deflate_slot,
    input  ticket_t                                         jobs_deflate_ticket,
    input  ticket_entry_t                                   jobs_deflate_entry,
    // Last beat of a Deflate job, per subchannel
    input  logic                                            xbar_deflate_end       [SUBS],
    input  decoder_t                                        xbar_deflate_end_slot  [SUBS],
    // Slot and ticket back
    output logic                        [DEFLATE_SLOTS-1:0] deflate_disp_done,
    output logic                                            deflate_jobs_release,
    output ticket_t                                         deflate_jobs_ticket,
    // Error lines
    output logic                                            deflate_host_line_valid,
    input  logic                                            host_deflate_line_ready,
    output dec_line_t                                       deflate_host_line,
    output logic                                            deflate_fill_line_valid,
    input  logic                                            fill_deflate_line_ready,
    output rga_lzd_pkg::lzd_fill_line_t                     deflate_fill_line
);

  localparam int unsigned SLOT_WIDTH = (DEFLATE_SLOTS > 1) ? $clog2(DEFLATE_SLOTS) : 1;
  localparam int unsigned LEFT_WIDTH = LINE_INDEX_WIDTH + 1;

  typedef logic [LEFT_WIDTH-1:0] left_t;

  logic busy_q[DEFLATE_SLOTS];
  logic end_seen_q[DEFLATE_SLOTS];
  left_t left_q[DEFLATE_SLOTS];
  line_t line_q[DEFLATE_SLOTS];
  ticket_t ticket_q[DEFLATE_SLOTS];
  rga_lzd_pkg::lzd_job_t job_q[DEFLATE_SLOTS];

  logic [DEFLATE_SLOTS-1:0] want_line;
  logic [DEFLATE_SLOTS-1:0] grant;
  logic [DEFLATE_SLOTS-1:0] finish;
  logic [DEFLATE_SLOTS-1:0] end_now;
  logic line_fire;
  logic pick_found;
  logic [SLOT_WIDTH-1:0] pick;
  logic release_found;
  logic [SLOT_WIDTH-1:0] release_slot;

  // Last beats seen on any subchannel
  always_comb begin
    end_now = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (xbar_deflate_end[sub]) begin
        end_now[SLOT_WIDTH'(xbar_deflate_end_slot[sub])] = 1'b1;
      end
    end
  end

  // One line a cycle from the lowest slot that owes one
  always_comb begin
    pick_found = 1'b0;
    pick = '0;
    for (int slot = DEFLATE_SLOTS - 1; slot >= 0; slot--) begin
      want_line[slot] = busy_q[slot] && (left_q[slot] != '0);
      if (want_line[slot]) begin
        pick_found = 1'b1;
        pick = SLOT_WIDTH'(slot);
      end
    end
  end

  assign deflate_host_line_valid = pick_found && (job_q[pick].kind == rga_lzd_pkg::LZD_HOST_READ);
  assign deflate_fill_line_valid = pick_found && (job_q[pick].kind == rga_lzd_pkg::LZD_FILL);
  assign line_fire = (deflate_host_line_valid && host_deflate_line_ready) ||
      (deflate_fill_line_valid && fill_deflate_line_ready);
  assign grant = line_fire ? (DEFLATE_SLOTS'(1) << pick) : '0;

  assign deflate_host_line = '{
          tag: job_q[pick].tag,
          line: job_q[pick].req_line,
          data: '0,
          error: 1'b1
      };
  assign deflate_fill_line = '{
          frame: job_q[pick].frame,
          line: line_q[pick],
          data: '0,
          error: 1'b1
      };

  // A slot ends once its lines are out and its last beat has passed; one
  // ticket goes back per cycle
  always_comb begin
    release_found = 1'b0;
    release_slot  = '0;
    for (int slot = DEFLATE_SLOTS - 1; slot >= 0; slot--) begin
      if (busy_q[slot] && (left_q[slot] == '0) && end_seen_q[slot]) begin
        release_found = 1'b1;
        release_slot  = SLOT_WIDTH'(slot);
      end
    end
    finish = release_found ? (DEFLATE_SLOTS'(1) << release_slot) : '0;
  end

  assign deflate_jobs_release = release_found;
  assign deflate_jobs_ticket  = ticket_q[release_slot];

  for (genvar slot = 0; slot < DEFLATE_SLOTS; slot++) begin : g_slot
    logic start;

    assign start = jobs_deflate_valid && (SLOT_WIDTH'(jobs_deflate_slot) == SLOT_WIDTH'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[slot] <= 1'b0;
        end_seen_q[slot] <= 1'b0;
        left_q[slot] <= '0;
        line_q[slot] <= '0;
        ticket_q[slot] <= '0;
        job_q[slot] <= '0;
      end else if (start) begin
        busy_q[slot] <= 1'b1;
        end_seen_q[slot] <= end_now[slot];
        left_q[slot] <= (jobs_deflate_entry.decode.kind == rga_lzd_pkg::LZD_FILL) ?
            left_t'(jobs_deflate_entry.decode.chunk_len >> 6) : left_t'(1);
        line_q[slot] <= jobs_deflate_entry.decode.first_line;
        ticket_q[slot] <= jobs_deflate_ticket;
        job_q[slot] <= jobs_deflate_entry.decode;
      end else begin
        if (finish[slot]) begin
          busy_q[slot] <= 1'b0;
        end
        if (end_now[slot]) begin
          end_seen_q[slot] <= 1'b1;
        end
        if (grant[slot]) begin
          left_q[slot] <= left_q[slot] - 1'b1;
          line_q[slot] <= line_q[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deflate_disp_done <= '0;
    end else begin
      deflate_disp_done <= finish;
    end
  end

endmodule
