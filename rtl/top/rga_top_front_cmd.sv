// Command sequencer of the front end. Init waits until the front end is
// idle, empties the allocator, the page buffer and the map cache, and then
// writes zeroed map-table stripes on every subchannel in parallel until the
// stripe ports have accepted them all. A zero-range command sends one page
// step at a time through the hazard table and waits for its map result.
// Flush evicts the marked frames and then scans the map cache, so the map
// lines its own commits dirtied are written too, while invalidate runs the
// frame walk and the map scan side by side.
module rga_top_front_cmd
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_csr_pkg::*;
  import rga_map_pkg::*;
  import rga_top_front_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic     clk,
    input logic     rst_n,
    input csr_cfg_t csr_cfg,

    // Commands
    input  logic     csr_cmd_valid,
    output logic     cmd_csr_ready,
    input  csr_cmd_t csr_cmd,
    output logic     cmd_csr_done,

    // Front-end state
    input  logic top_cmd_idle,
    input  logic map_cmd_ready,
    output logic cmd_top_block,
    output logic cmd_top_meta,
    output logic cmd_top_clear,

    // Allocator
    output logic front_mem_alloc_init,
    input  logic mem_front_alloc_busy,

    // Zero-range steps
    output logic  cmd_haz_zero_valid,
    input  logic  haz_cmd_zero_ready,
    output page_t cmd_haz_zero_page,
    input  logic  evict_cmd_zero_credit,
    output logic  cmd_evict_zero_issue,
    input  logic  evict_cmd_zero_done,

    // Commit slots still waiting for their map results
    input logic [COMMIT_SLOTS-1:0] evict_cmd_commit_busy,
    input logic poison_cmd_open,

    // Flush and invalidate
    output logic           cmd_pbuf_flush_start,
    output logic           cmd_pbuf_invalidate_start,
    input  logic           pbuf_cmd_flush_busy,
    input  logic           pbuf_cmd_invalidate_busy,
    output logic           cmd_map_scan_start,
    output map_scan_mode_e cmd_map_scan_mode,
    input  logic           map_cmd_scan_busy,

    // Zeroed map-table stripes
    output logic          cmd_meta_write_valid[SUBS],
    input  logic          meta_cmd_write_ready[SUBS],
    output stripe_write_t cmd_meta_write      [SUBS],
    input  logic          meta_cmd_done_valid [SUBS]
);

  localparam int unsigned SUB_BITS = $clog2(SUBS);
  localparam int unsigned SETTLE_CYCLES = 3;

  typedef logic [META_PENDING_WIDTH-1:0] pending_t;

  front_cmd_state_e state_q;
  logic flush_start_q;
  logic scan_start_q;
  reg_t zero_page_q;
  reg_t zero_left_q;
  logic zero_valid_q;
  logic [1:0] settle_q;
  stripe_addr_t index_q[SUBS];
  stripe_addr_t limit_q[SUBS];
  pending_t pending_q[SUBS];
  logic [SUBS-1:0] sub_busy;
  logic cmd_go;
  logic init_start;
  stripe_addr_t map_stripes;

  assign cmd_csr_ready = (state_q == CMD_IDLE);
  assign cmd_csr_done = (state_q == CMD_FINISH);
  assign cmd_go = csr_cmd_valid && cmd_csr_ready;
  assign init_start = (state_q == CMD_INIT_WAIT) && top_cmd_idle;
  assign cmd_top_block = (state_q == CMD_INIT_WAIT) || (state_q == CMD_INIT_SETTLE) ||
      (state_q == CMD_INIT_WRITE);
  assign cmd_top_meta = (state_q == CMD_INIT_SETTLE) || (state_q == CMD_INIT_WRITE);
  assign cmd_top_clear = init_start;
  assign front_mem_alloc_init = init_start;

  // Each unit raises its busy flag in the cycle after its start
  logic frames_flushed;

  assign cmd_pbuf_flush_start = cmd_go && (csr_cmd.kind == CMD_FLUSH);
  assign cmd_pbuf_invalidate_start = cmd_go && (csr_cmd.kind == CMD_INVALIDATE);
  assign frames_flushed = (state_q == CMD_FLUSH_FRAMES) && !flush_start_q && !pbuf_cmd_flush_busy;

  // The commit that clears a frame's flush mark may still wait for its map
  // line, which the walker can install after the scan has passed its set.
  // The scan therefore starts once every commit slot held when the frames
  // were flushed has had its map result. A poison request placed by then
  // is waited for the same way, for the same reason.
  logic [COMMIT_SLOTS-1:0] commit_wait_q;
  logic poison_wait_q;
  logic commits_applied;

  assign commits_applied = (state_q == CMD_FLUSH_COMMITS) &&
      ((commit_wait_q & evict_cmd_commit_busy) == '0) && !(poison_wait_q && poison_cmd_open);
  assign cmd_map_scan_start = commits_applied || cmd_pbuf_invalidate_start;
  assign cmd_map_scan_mode = cmd_pbuf_invalidate_start ? MAP_SCAN_INVALIDATE : MAP_SCAN_FLUSH;

  // Map-table stripes of the configured pages, four entries per stripe
  assign map_stripes = (csr_cfg.host_pages + reg_t'(MAP_ENTRIES_PER_STRIPE - 1)) >> 2;

  // Stripe writers, one per subchannel
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    logic write_go;
    logic done;

    assign cmd_meta_write_valid[sub] = (state_q == CMD_INIT_WRITE) &&
        (index_q[sub] != limit_q[sub]);
    assign cmd_meta_write[sub].kind = JOB_MAP_WRITE;
    assign cmd_meta_write[sub].addr = index_q[sub];
    assign cmd_meta_write[sub].data = '0;
    assign cmd_meta_write[sub].last = 1'b1;
    assign write_go = cmd_meta_write_valid[sub] && meta_cmd_write_ready[sub];
    assign done = (state_q == CMD_INIT_WRITE) && meta_cmd_done_valid[sub];
    assign sub_busy[sub] = (index_q[sub] != limit_q[sub]) || (pending_q[sub] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index_q[sub]   <= '0;
        limit_q[sub]   <= '0;
        pending_q[sub] <= '0;
      end else if (init_start) begin
        index_q[sub]   <= '0;
        limit_q[sub]   <= (map_stripes + stripe_addr_t'(SUBS - 1 - sub)) >> SUB_BITS;
        pending_q[sub] <= '0;
      end else begin
        if (write_go) begin
          index_q[sub] <= index_q[sub] + 1'b1;
        end
        if (write_go != done) begin
          pending_q[sub] <= write_go ? pending_q[sub] + 1'b1 : pending_q[sub] - 1'b1;
        end
      end
    end
  end

  // Zero-range step toward the hazard table, held until taken
  assign cmd_haz_zero_valid = zero_valid_q;
  assign cmd_haz_zero_page = page_t'(zero_page_q);
  assign cmd_evict_zero_issue = zero_valid_q && haz_cmd_zero_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_start_q <= 1'b0;
      scan_start_q  <= 1'b0;
    end else begin
      flush_start_q <= cmd_pbuf_flush_start;
      scan_start_q  <= cmd_map_scan_start;
    end
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CMD_IDLE;
      zero_page_q   <= '0;
      zero_left_q   <= '0;
      zero_valid_q  <= 1'b0;
      settle_q      <= '0;
      commit_wait_q <= '0;
      poison_wait_q <= 1'b0;
    end else begin
      unique case (state_q)
        CMD_IDLE: begin
          if (cmd_go) begin
            unique case (csr_cmd.kind)
              CMD_INIT: state_q <= CMD_INIT_WAIT;
              CMD_ZERO_RANGE: begin
                zero_page_q <= csr_cmd.zero_start;
                zero_left_q <= csr_cmd.zero_count;
                state_q <= (csr_cmd.zero_count == '0) ? CMD_FINISH : CMD_ZERO_STEP;
              end
              CMD_FLUSH: state_q <= CMD_FLUSH_FRAMES;
              CMD_INVALIDATE: state_q <= CMD_INVALIDATE_RUN;
              default: state_q <= CMD_FINISH;
            endcase
          end
        end
        CMD_INIT_WAIT: begin
          if (init_start) begin
            settle_q <= '0;
            state_q  <= CMD_INIT_SETTLE;
          end
        end
        CMD_INIT_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == 2'(SETTLE_CYCLES - 1)) begin
            state_q <= CMD_INIT_WRITE;
          end
        end
        CMD_INIT_WRITE: begin
          if ((sub_busy == '0) && !mem_front_alloc_busy && map_cmd_ready) begin
            state_q <= CMD_FINISH;
          end
        end
        CMD_ZERO_STEP: begin
          if (!zero_valid_q && evict_cmd_zero_credit) begin
            zero_valid_q <= 1'b1;
          end
          if (cmd_evict_zero_issue) begin
            zero_valid_q <= 1'b0;
            state_q <= CMD_ZERO_WAIT;
          end
        end
        CMD_FLUSH_FRAMES: begin
          if (frames_flushed) begin
            commit_wait_q <= evict_cmd_commit_busy;
            poison_wait_q <= poison_cmd_open;
            state_q <= CMD_FLUSH_COMMITS;
          end
        end
        CMD_FLUSH_COMMITS: begin
          commit_wait_q <= commit_wait_q & evict_cmd_commit_busy;
          poison_wait_q <= poison_wait_q && poison_cmd_open;
          if (commits_applied) begin
            state_q <= CMD_FLUSH_MAP;
          end
        end
        CMD_FLUSH_MAP: begin
          if (!scan_start_q && !map_cmd_scan_busy) begin
            state_q <= CMD_FINISH;
          end
        end
        CMD_INVALIDATE_RUN: begin
          if (!scan_start_q && !map_cmd_scan_busy && !pbuf_cmd_invalidate_busy) begin
            state_q <= CMD_FINISH;
          end
        end
        CMD_ZERO_WAIT: begin
          if (evict_cmd_zero_done) begin
            zero_page_q <= zero_page_q + 1'b1;
            zero_left_q <= zero_left_q - 1'b1;
            state_q <= (zero_left_q == reg_t'(1)) ? CMD_FINISH : CMD_ZERO_STEP;
          end
        end
        default: begin
          state_q <= CMD_IDLE;
        end
      endcase
    end
  end

endmodule
