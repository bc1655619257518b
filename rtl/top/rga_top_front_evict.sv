// Eviction side of the front end. Victim offers pass to the hazard table,
// and an eviction of a frame that is not full takes a fill slot. The slot
// learns the page's entry from the eviction's map lookup, registers as a
// reader, sends one job per chunk, counts the returned lines into the page
// buffer and ends with a fill completion at the hazard table. Commits from
// the compressors wait in a holding register for the hazard table, and the
// map results of commits and zero-range steps release the old slab.
module rga_top_front_evict
  import rga_pkg::*;
  import rga_lzd_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_pbuf_pkg::*;
  import rga_map_pkg::*;
  import rga_top_front_pkg::*;
  import rga_csr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input deadline_t top_evict_time,
    input logic      cmd_evict_block,

    // Victim offers
    input  logic         pbuf_evict_victim_valid,
    output logic         evict_pbuf_victim_ready,
    input  pbuf_victim_t pbuf_evict_victim,
    output logic         evict_haz_victim_valid,
    input  logic         haz_evict_victim_ready,
    output haz_victim_t  evict_haz_victim,

    // Commits
    input  logic          comp_front_commit_valid,
    output logic          front_comp_commit_ready,
    input  evict_commit_t comp_front_commit,
    output logic          evict_haz_commit_valid,
    input  logic          haz_evict_commit_ready,
    output evict_commit_t evict_haz_commit,

    // Final map results of eviction lookups, commits and zero-range steps
    input logic        map_evict_result_valid,
    input map_result_t map_evict_result,

    // Zero-range steps
    input  logic cmd_evict_zero_issue,
    output logic evict_cmd_zero_credit,
    output logic evict_cmd_zero_done,

    // Commit slots still waiting for their map results
    output logic [COMMIT_SLOTS-1:0] evict_cmd_commit_busy,

    // Deferred frees
    output logic       front_mem_free_valid,
    input  logic       mem_front_free_ready,
    output slab_free_t front_mem_free,

    // Fill jobs toward the builder
    output logic           evict_build_valid,
    input  logic           build_evict_ready,
    output front_job_src_t evict_build,

    // Fill lines into the page buffer
    input  logic           mem_front_fill_valid,
    output logic           front_mem_fill_ready,
    input  lzd_fill_line_t mem_front_fill,
    output logic           evict_pbuf_fill_valid,
    input  logic           pbuf_evict_fill_ready,
    output pbuf_fill_req_t evict_pbuf_fill,

    // Fill completions
    output logic          evict_haz_fill_done_valid,
    input  logic          haz_evict_fill_done_ready,
    output haz_frame_op_t evict_haz_fill_done,

    // Reader epochs of fills
    output logic   evict_epoch_enter_valid,
    input  logic   epoch_evict_enter_ready,
    input  epoch_t epoch_evict_enter,
    output logic   evict_epoch_leave_valid,
    input  logic   epoch_evict_leave_ready,
    output epoch_t evict_epoch_leave,

    // Statistics and idle
    output csr_stat_event_t evict_csr_stat,
    output logic            evict_top_idle
);

  localparam int unsigned FREE_COUNT_WIDTH = $clog2(FREE_QUEUE_DEPTH + 1);
  localparam int unsigned OWED_WIDTH = $clog2(FREE_QUEUE_DEPTH + COMMIT_SLOTS + 2);

  typedef logic [FILL_SLOT_WIDTH-1:0] fill_index_t;
  typedef logic [COMMIT_SLOT_WIDTH-1:0] commit_index_t;
  typedef logic [OWED_WIDTH-1:0] owed_t;

  // Map result, registered
  logic result_valid_r;
  map_result_t result_r;
  front_map_id_t result_id_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= map_evict_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (map_evict_result_valid) begin
      result_r <= map_evict_result;
    end
  end

  assign result_id_r = front_map_id_t'(result_r.id);

  // Slots
  fill_slot_t fill_q[FILL_SLOTS];
  commit_slot_t commit_q[COMMIT_SLOTS];

  // Free slots, lowest first
  logic fill_free_any;
  fill_index_t fill_free;
  logic commit_free_any;
  commit_index_t commit_free;
  logic commit_frame_busy;
  owed_t commit_busy_count;

  always_comb begin
    fill_free_any = 1'b0;
    fill_free = '0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (fill_q[slot].state == FILL_FREE) begin
        fill_free_any = 1'b1;
        fill_free = fill_index_t'(slot);
      end
    end
    commit_free_any = 1'b0;
    commit_free = '0;
    commit_frame_busy = 1'b0;
    commit_busy_count = '0;
    for (int slot = COMMIT_SLOTS - 1; slot >= 0; slot--) begin
      if (!commit_q[slot].valid) begin
        commit_free_any = 1'b1;
        commit_free = commit_index_t'(slot);
      end else begin
        commit_busy_count = commit_busy_count + owed_t'(1);
        if (commit_q[slot].frame == comp_front_commit.frame) begin
          commit_frame_busy = 1'b1;
        end
      end
    end
  end

  // Victim offers
  // An eviction that needs a fill is passed on only with a fill slot free,
  // and nothing is passed while a command holds evictions back.
  logic victim_pass;
  logic victim_go;
  logic fill_alloc;

  assign victim_pass = !cmd_evict_block &&
      ((pbuf_evict_victim.kind == rga_pbuf_pkg::VICTIM_DROP) || pbuf_evict_victim.full || fill_free_any);
  assign evict_haz_victim_valid = pbuf_evict_victim_valid && victim_pass;
  assign evict_haz_victim.kind = (pbuf_evict_victim.kind == rga_pbuf_pkg::VICTIM_DROP) ?
      rga_host_hazard_pkg::VICTIM_DROP : rga_host_hazard_pkg::VICTIM_EVICT;
  assign evict_haz_victim.page = pbuf_evict_victim.page;
  assign evict_haz_victim.frame = pbuf_evict_victim.frame;
  assign evict_pbuf_victim_ready = haz_evict_victim_ready && victim_pass;
  assign victim_go = evict_haz_victim_valid && haz_evict_victim_ready;
  assign fill_alloc = victim_go && (pbuf_evict_victim.kind == rga_pbuf_pkg::VICTIM_EVICT) &&
      !pbuf_evict_victim.full;

  // Map result of an eviction lookup, by frame
  logic lookup_hit;
  fill_index_t lookup_slot;

  always_comb begin
    lookup_hit  = 1'b0;
    lookup_slot = '0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (result_valid_r && (result_id_r.owner == MAP_ID_EVICT) &&
          (fill_q[slot].state == FILL_LOOKUP) && (fill_q[slot].frame == result_id_r.index)) begin
        lookup_hit  = 1'b1;
        lookup_slot = fill_index_t'(slot);
      end
    end
  end

  // One slot per cycle for the epoch port, the job port, the leave port
  // and the completion register
  logic enter_any;
  fill_index_t enter_slot;
  logic jobs_any;
  fill_index_t jobs_slot;
  logic leave_any;
  fill_index_t leave_slot;
  logic done_any;
  fill_index_t done_slot;
  logic poison_any;
  fill_index_t poison_slot;

  always_comb begin
    enter_any   = 1'b0;
    enter_slot  = '0;
    jobs_any    = 1'b0;
    jobs_slot   = '0;
    leave_any   = 1'b0;
    leave_slot  = '0;
    done_any    = 1'b0;
    done_slot   = '0;
    poison_any  = 1'b0;
    poison_slot = '0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (fill_q[slot].state == FILL_ENTER) begin
        enter_any  = 1'b1;
        enter_slot = fill_index_t'(slot);
      end
      if ((fill_q[slot].state == FILL_JOBS) || (fill_q[slot].state == FILL_MASK)) begin
        jobs_any  = 1'b1;
        jobs_slot = fill_index_t'(slot);
      end
      if (fill_q[slot].state == FILL_LEAVE) begin
        leave_any  = 1'b1;
        leave_slot = fill_index_t'(slot);
      end
      if (fill_q[slot].state == FILL_DONE) begin
        done_any  = 1'b1;
        done_slot = fill_index_t'(slot);
      end
      if ((fill_q[slot].state == FILL_POISON) &&
          (fill_q[slot].poison_sent != (LINE_INDEX_WIDTH + 1)'(LINES_PER_PAGE))) begin
        poison_any  = 1'b1;
        poison_slot = fill_index_t'(slot);
      end
    end
  end

  // Epochs
  logic enter_go;
  logic leave_go;

  assign evict_epoch_enter_valid = enter_any;
  assign enter_go = enter_any && epoch_evict_enter_ready;
  assign evict_epoch_leave_valid = leave_any;
  assign evict_epoch_leave = fill_q[leave_slot].epoch;
  assign leave_go = leave_any && epoch_evict_leave_ready;

  // Chunk jobs, after the mask job of a raw page with a line-poison mask
  logic jobs_go;
  logic jobs_last;
  logic jobs_mask;

  assign jobs_mask = (fill_q[jobs_slot].state == FILL_MASK);
  assign evict_build_valid = jobs_any;
  always_comb begin
    evict_build = '0;
    evict_build.fill = 1'b1;
    evict_build.mask = jobs_mask;
    evict_build.tag = read_tag_t'(fill_q[jobs_slot].frame);
    evict_build.line = {fill_q[jobs_slot].chunk, 4'b0000};
    evict_build.frame = fill_q[jobs_slot].frame;
    evict_build.entry = fill_q[jobs_slot].entry;
    evict_build.stamp = top_evict_time;
  end
  assign jobs_go   = jobs_any && build_evict_ready;
  assign jobs_last = mode_4k(fill_q[jobs_slot].entry.mode) || (fill_q[jobs_slot].chunk == 2'd3);

  // The mask line of a fill is kept in its slot and never reaches the page
  // buffer. Later lines of the fill are poisoned where the mask says so,
  // and every line is when the mask failed its CRC.
  logic mask_take;
  logic line_found;
  fill_index_t line_slot;
  logic line_masked;

  always_comb begin
    mask_take   = 1'b0;
    line_found  = 1'b0;
    line_slot   = '0;
    line_masked = 1'b0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (fill_q[slot].state == FILL_MASK_WAIT && (fill_q[slot].frame == mem_front_fill.frame)) begin
        mask_take = mem_front_fill_valid;
      end
      if (((fill_q[slot].state == FILL_JOBS) || (fill_q[slot].state == FILL_LINES)) &&
          (fill_q[slot].frame == mem_front_fill.frame)) begin
        line_found = 1'b1;
        line_slot  = fill_index_t'(slot);
      end
    end
    line_masked = line_found && fill_q[line_slot].mask[mem_front_fill.line];
  end

  // Fill lines: decoded lines first, then poisoned lines of a poisoned page
  logic fill_go;
  logic fill_hit;
  fill_index_t fill_slot;
  logic poison_go;
  logic line_pass;

  assign line_pass = mem_front_fill_valid && !mask_take;
  assign front_mem_fill_ready = mask_take || pbuf_evict_fill_ready;
  always_comb begin
    evict_pbuf_fill_valid  = line_pass || poison_any;
    evict_pbuf_fill.frame  = mem_front_fill.frame;
    evict_pbuf_fill.line   = mem_front_fill.line;
    evict_pbuf_fill.data   = line_masked ? '0 : mem_front_fill.data;
    evict_pbuf_fill.poison = mem_front_fill.error || line_masked;
    if (!line_pass) begin
      evict_pbuf_fill.frame  = fill_q[poison_slot].frame;
      evict_pbuf_fill.line   = line_t'(fill_q[poison_slot].poison_sent);
      evict_pbuf_fill.data   = '0;
      evict_pbuf_fill.poison = 1'b1;
    end
  end
  assign fill_go   = evict_pbuf_fill_valid && pbuf_evict_fill_ready;
  assign poison_go = fill_go && !line_pass;

  always_comb begin
    fill_hit  = 1'b0;
    fill_slot = '0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (((fill_q[slot].state == FILL_JOBS) || (fill_q[slot].state == FILL_LINES) ||
           (fill_q[slot].state == FILL_POISON)) &&
          (fill_q[slot].frame == evict_pbuf_fill.frame)) begin
        fill_hit  = 1'b1;
        fill_slot = fill_index_t'(slot);
      end
    end
  end

  // Fill completion register
  logic done_hold_q;
  logic done_load;

  assign done_load = done_any && !done_hold_q;
  assign evict_haz_fill_done_valid = done_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_hold_q <= 1'b0;
    end else if (done_load) begin
      done_hold_q <= 1'b1;
    end else if (haz_evict_fill_done_ready) begin
      done_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      evict_haz_fill_done.page  <= fill_q[done_slot].page;
      evict_haz_fill_done.frame <= fill_q[done_slot].frame;
    end
  end

  // Fill slot state
  localparam logic [LINE_INDEX_WIDTH:0] PAGE_LINES = (LINE_INDEX_WIDTH + 1)'(LINES_PER_PAGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < FILL_SLOTS; slot++) begin
        fill_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < FILL_SLOTS; slot++) begin
        unique case (fill_q[slot].state)
          FILL_FREE: begin
            if (fill_alloc && (fill_free == fill_index_t'(slot))) begin
              fill_q[slot] <= '0;
              fill_q[slot].state <= FILL_LOOKUP;
              fill_q[slot].page <= pbuf_evict_victim.page;
              fill_q[slot].frame <= pbuf_evict_victim.frame;
            end
          end
          FILL_LOOKUP: begin
            if (lookup_hit && (lookup_slot == fill_index_t'(slot))) begin
              fill_q[slot].entry <= result_r.entry;
              if (entry_poisoned(result_r.entry)) begin
                fill_q[slot].state <= FILL_POISON;
              end else if (result_r.entry.mode == MODE_ZERO) begin
                fill_q[slot].state <= FILL_DONE;
              end else begin
                fill_q[slot].state <= FILL_ENTER;
              end
            end
          end
          FILL_ENTER: begin
            if (enter_go && (enter_slot == fill_index_t'(slot))) begin
              fill_q[slot].epoch <= epoch_evict_enter;
              fill_q[slot].state <= entry_masked(fill_q[slot].entry) ? FILL_MASK : FILL_JOBS;
            end
          end
          FILL_MASK: begin
            if (jobs_go && (jobs_slot == fill_index_t'(slot))) begin
              fill_q[slot].state <= FILL_MASK_WAIT;
            end
          end
          FILL_MASK_WAIT: begin
            if (mask_take && (fill_q[slot].frame == mem_front_fill.frame)) begin
              fill_q[slot].mask  <= mem_front_fill.error ? '1 :
                  mem_front_fill.data[LINES_PER_PAGE-1:0];
              fill_q[slot].state <= FILL_JOBS;
            end
          end
          FILL_LEAVE: begin
            if (leave_go && (leave_slot == fill_index_t'(slot))) begin
              fill_q[slot].state <= FILL_DONE;
            end
          end
          FILL_DONE: begin
            if (done_load && (done_slot == fill_index_t'(slot))) begin
              fill_q[slot].state <= FILL_FREE;
            end
          end
          default: begin
            if (jobs_go && (jobs_slot == fill_index_t'(slot))) begin
              fill_q[slot].chunk <= fill_q[slot].chunk + 2'd1;
              if (jobs_last) begin
                fill_q[slot].state <= FILL_LINES;
              end
            end
            if (poison_go && (poison_slot == fill_index_t'(slot))) begin
              fill_q[slot].poison_sent <= fill_q[slot].poison_sent + 1'b1;
            end
            if (fill_go && fill_hit && (fill_slot == fill_index_t'(slot))) begin
              fill_q[slot].lines <= fill_q[slot].lines + 1'b1;
            end
            if (fill_q[slot].lines == PAGE_LINES) begin
              fill_q[slot].state <= (fill_q[slot].state == FILL_POISON) ? FILL_DONE : FILL_LEAVE;
            end
          end
        endcase
      end
    end
  end

  // Commits
  logic hold_q;
  owed_t owed;
  logic [FREE_COUNT_WIDTH-1:0] free_count;
  logic zero_pending_q;
  logic commit_accept;

  assign owed = commit_busy_count + owed_t'(zero_pending_q) + owed_t'(free_count);
  assign front_comp_commit_ready = !hold_q && commit_free_any && !commit_frame_busy &&
      (owed < owed_t'(FREE_QUEUE_DEPTH - 1));
  assign commit_accept = comp_front_commit_valid && front_comp_commit_ready;
  assign evict_haz_commit_valid = hold_q;
  assign evict_cmd_zero_credit = (owed < owed_t'(FREE_QUEUE_DEPTH - 1)) && !zero_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (commit_accept) begin
      hold_q <= 1'b1;
    end else if (haz_evict_commit_ready) begin
      hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_accept) begin
      evict_haz_commit <= comp_front_commit;
    end
  end

  // Map results of commits, by frame
  logic commit_hit;
  commit_index_t commit_slot;

  always_comb begin
    commit_hit  = 1'b0;
    commit_slot = '0;
    for (int slot = COMMIT_SLOTS - 1; slot >= 0; slot--) begin
      if (result_valid_r && (result_id_r.owner == MAP_ID_COMMIT) && commit_q[slot].valid &&
          (commit_q[slot].frame == result_id_r.index)) begin
        commit_hit  = 1'b1;
        commit_slot = commit_index_t'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < COMMIT_SLOTS; slot++) begin
        commit_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < COMMIT_SLOTS; slot++) begin
        if (commit_accept && (commit_free == commit_index_t'(slot))) begin
          commit_q[slot].valid <= 1'b1;
          commit_q[slot].frame <= comp_front_commit.frame;
          commit_q[slot].mode  <= comp_front_commit.entry.mode;
          commit_q[slot].bytes <= entry_bytes(comp_front_commit.entry);
        end else if (commit_hit && (commit_slot == commit_index_t'(slot))) begin
          commit_q[slot].valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < COMMIT_SLOTS; slot++) begin
      evict_cmd_commit_busy[slot] = commit_q[slot].valid;
    end
  end

  // Zero-range steps
  logic zero_result;

  assign zero_result = result_valid_r && (result_id_r.owner == MAP_ID_ZERO) &&
      (result_id_r.index == MAP_INDEX_ZERO);
  assign evict_cmd_zero_done = zero_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_pending_q <= 1'b0;
    end else if (cmd_evict_zero_issue) begin
      zero_pending_q <= 1'b1;
    end else if (zero_result) begin
      zero_pending_q <= 1'b0;
    end
  end

  // Old slabs to the deferred free
  logic free_push;
  slab_free_t free_in;

  assign free_push = (commit_hit || zero_result) && (result_r.entry.mode != MODE_ZERO);
  assign free_in.sub = result_r.entry.sub;
  assign free_in.start_stripe = result_r.entry.start_stripe;
  assign free_in.slab_class = result_r.entry.slab_class;

  rga_fifo #(
      .DEPTH (FREE_QUEUE_DEPTH),
      .data_t(slab_free_t)
  ) free_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (free_push),
      .in_ready  (),
      .in_data   (free_in),
      .out_valid (front_mem_free_valid),
      .out_ready (mem_front_free_ready),
      .out_data  (front_mem_free),
      .fifo_count(free_count)
  );

  // Entry changes for the statistics
  always_comb begin
    evict_csr_stat = '0;
    evict_csr_stat.entry_valid = commit_hit || zero_result;
    evict_csr_stat.old_mode = result_r.entry.mode;
    evict_csr_stat.old_bytes = entry_bytes(result_r.entry);
    evict_csr_stat.new_mode = zero_result ? MODE_ZERO : commit_q[commit_slot].mode;
    evict_csr_stat.new_bytes = zero_result ? '0 : commit_q[commit_slot].bytes;
  end

  // Idle
  always_comb begin
    evict_top_idle = !hold_q && !zero_pending_q && !done_hold_q && (free_count == '0) &&
        (commit_busy_count == '0) && !result_valid_r;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      if (fill_q[slot].state != FILL_FREE) begin
        evict_top_idle = 1'b0;
      end
    end
  end

endmodule
