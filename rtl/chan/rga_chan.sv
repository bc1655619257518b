// Per-subchannel scheduler. Read jobs are split into stripe runs by one
// expander per class (error path, map and free list, host, fill and scrub),
// writes from every source share one write queue, and a fixed-priority
// arbiter with a bounded write drain feeds the stripe port. Each read class
// owns a return ring whose free slots are its credits, so a read is issued
// only with room for its beat and error-path reads never wait on others.
module rga_chan
  import rga_pkg::*;
  import rga_chan_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Host read and fill jobs from the dispatcher
    input  logic             disp_chan_job_valid,
    output logic             disp_chan_job_ready,
    input  read_job_t        disp_chan_job,
    // Error-path fetches from read-side integrity
    input  logic             integ_chan_ecc_valid,
    output logic             integ_chan_ecc_ready,
    input  chan_ecc_req_t    integ_chan_ecc_req,
    // Map walker
    input  logic             map_chan_read_valid,
    output logic             map_chan_read_ready,
    input  chan_meta_read_t  map_chan_read,
    input  logic             map_chan_write_valid,
    output logic             map_chan_write_ready,
    input  stripe_write_t    map_chan_write,
    // Allocator free lists
    input  logic             alloc_chan_read_valid,
    output logic             alloc_chan_read_ready,
    input  chan_meta_read_t  alloc_chan_read,
    input  logic             alloc_chan_write_valid,
    output logic             alloc_chan_write_ready,
    input  stripe_write_t    alloc_chan_write,
    // Eviction stripes from write-side integrity
    input  logic             integ_chan_write_valid,
    output logic             integ_chan_write_ready,
    input  stripe_write_t    integ_chan_write,
    // Patrol scrub
    input  logic             scrub_chan_job_valid,
    output logic             scrub_chan_job_ready,
    input  read_job_t        scrub_chan_job,
    input  logic             scrub_chan_write_valid,
    output logic             scrub_chan_write_ready,
    input  stripe_write_t    scrub_chan_write,
    // Stripe port
    output logic             stripe_cmd_valid,
    input  logic             stripe_cmd_ready,
    output stripe_cmd_t      stripe_cmd,
    output stripe_data_t     stripe_cmd_wdata,
    input  logic             stripe_rsp_valid,
    input  stripe_rsp_t      stripe_rsp,
    // Read stripes to read-side integrity
    output logic             chan_integ_valid,
    input  logic             chan_integ_ready,
    output stripe_beat_t     chan_integ_beat,
    output read_job_t        chan_integ_job,
    output logic             chan_integ_ecc_valid,
    input  logic             chan_integ_ecc_ready,
    output stripe_beat_t     chan_integ_ecc_beat,
    output chan_ecc_req_t    chan_integ_ecc_job,
    // Single-stripe read data
    output logic             chan_map_rsp_valid,
    input  logic             chan_map_rsp_ready,
    output chan_meta_rsp_t   chan_map_rsp,
    output logic             chan_alloc_rsp_valid,
    input  logic             chan_alloc_rsp_ready,
    output chan_meta_rsp_t   chan_alloc_rsp,
    // Writes taken by the stripe port
    output logic             chan_write_done_valid,
    output chan_write_done_t chan_write_done
);

  localparam int unsigned CMD_DEPTH = 2;
  localparam int unsigned WRITE_SOURCES = 4;
  localparam int unsigned SOURCE_WIDTH = $clog2(WRITE_SOURCES);
  localparam int unsigned WQ_COUNT_WIDTH = $clog2(WQ_DEPTH + 1);
  localparam int unsigned BATCH_WIDTH = $clog2(WQ_BATCH);

  // Inputs open one cycle after reset
  logic live_q;

  // Queued read jobs
  logic host_in_ready;
  logic host_valid;
  read_job_t host_job;
  logic fill_in_ready;
  logic fill_valid;
  read_job_t fill_job;
  logic scrub_chan_job_open;
  logic map_chan_read_open;
  logic alloc_chan_read_open;
  logic ecc_open;
  logic scrub_valid;
  read_job_t scrub_job;
  logic map_read_valid;
  chan_meta_read_t map_read_head;
  logic alloc_read_valid;
  chan_meta_read_t alloc_read_head;

  // Expander handshakes
  logic host_load;
  logic host_range_ready;
  logic bulk_load;
  logic bulk_range_ready;
  logic bulk_pick_fill;
  read_job_t bulk_job;
  logic meta_load;
  logic meta_range_ready;
  logic meta_pick_map;
  logic meta_turn_alloc_q;
  chan_meta_read_t meta_read;
  chan_meta_job_t meta_job;
  logic err_addr_valid;
  logic err_addr_ready;
  logic err_range_valid;
  logic err_range_ready;
  chan_range_t err_range;
  chan_ecc_req_t err_req;

  // Ring bookkeeping
  logic host_ring_job_ready;
  logic bulk_ring_job_ready;
  logic meta_ring_job_ready;
  logic err_ring_job_ready;
  logic host_slot_free;
  logic bulk_slot_free;
  logic meta_slot_free;
  logic err_slot_free;
  stripe_tag_t host_tag;
  stripe_tag_t bulk_tag;
  stripe_tag_t meta_tag;
  stripe_tag_t err_tag;

  // Candidate reads
  logic host_cand_valid;
  logic host_cand_blocked;
  stripe_addr_t host_cand_addr;
  logic host_cand_first;
  logic host_cand_last;
  logic bulk_cand_valid;
  logic bulk_cand_blocked;
  stripe_addr_t bulk_cand_addr;
  logic bulk_cand_first;
  logic bulk_cand_last;
  logic meta_cand_valid;
  logic meta_cand_blocked;
  stripe_addr_t meta_cand_addr;
  logic meta_cand_first;
  logic meta_cand_last;
  logic err_cand_valid;
  logic err_cand_blocked;
  stripe_addr_t err_cand_addr;
  logic err_cand_first;
  logic err_cand_last;

  // Write queue
  logic [WRITE_SOURCES-1:0] source_valid;
  stripe_write_t [WRITE_SOURCES-1:0] source_write;
  logic [WRITE_SOURCES-1:0] source_grant;
  logic [SOURCE_WIDTH-1:0] source_turn_q;
  logic wq_in_valid;
  logic wq_in_ready;
  stripe_write_t wq_in_write;
  logic wq_out_valid;
  logic wq_out_ready;
  stripe_write_t wq_out_write;
  logic [WQ_DEPTH-1:0] wq_valid;
  stripe_addr_t [WQ_DEPTH-1:0] wq_addr;
  logic [WQ_COUNT_WIDTH-1:0] wq_unsent;
  logic wq_aged;
  logic port_write_accept;

  // Arbiter
  chan_arb_state_e arb_state_q;
  logic [BATCH_WIDTH-1:0] batch_q;
  logic host_ok;
  logic bulk_ok;
  logic meta_ok;
  logic err_ok;
  logic any_blocked;
  logic drain_start;
  logic drain_end;
  logic cmd_room;
  logic grant_err;
  logic grant_meta;
  logic grant_host;
  logic grant_bulk;
  logic grant_write;
  logic cmd_push;
  logic cmd_in_ready;
  chan_cmd_t cmd_in;
  chan_cmd_t cmd_head;
  logic cmd_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Host and fill jobs
  rga_fifo #(
      .DEPTH (4),
      .data_t(read_job_t)
  ) host_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(live_q && disp_chan_job_valid && (disp_chan_job.kind == JOB_HOST_READ)),
      .in_ready(host_in_ready),
      .in_data(disp_chan_job),
      .out_valid(host_valid),
      .out_ready(host_load),
      .out_data(host_job),
      .fifo_count()
  );

  rga_fifo #(
      .DEPTH (2),
      .data_t(read_job_t)
  ) fill_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(live_q && disp_chan_job_valid && (disp_chan_job.kind != JOB_HOST_READ)),
      .in_ready(fill_in_ready),
      .in_data(disp_chan_job),
      .out_valid(fill_valid),
      .out_ready(bulk_load && bulk_pick_fill),
      .out_data(fill_job),
      .fifo_count()
  );

  assign disp_chan_job_ready = live_q &&
      ((disp_chan_job.kind == JOB_HOST_READ) ? host_in_ready : fill_in_ready);

  rga_fifo #(
      .DEPTH (2),
      .data_t(read_job_t)
  ) scrub_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(live_q && scrub_chan_job_valid),
      .in_ready(scrub_chan_job_open),
      .in_data(scrub_chan_job),
      .out_valid(scrub_valid),
      .out_ready(bulk_load && !bulk_pick_fill),
      .out_data(scrub_job),
      .fifo_count()
  );

  // Single-stripe reads
  rga_fifo #(
      .DEPTH (2),
      .data_t(chan_meta_read_t)
  ) map_read_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(live_q && map_chan_read_valid),
      .in_ready(map_chan_read_open),
      .in_data(map_chan_read),
      .out_valid(map_read_valid),
      .out_ready(meta_load && meta_pick_map),
      .out_data(map_read_head),
      .fifo_count()
  );

  rga_fifo #(
      .DEPTH (2),
      .data_t(chan_meta_read_t)
  ) alloc_read_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(live_q && alloc_chan_read_valid),
      .in_ready(alloc_chan_read_open),
      .in_data(alloc_chan_read),
      .out_valid(alloc_read_valid),
      .out_ready(meta_load && !meta_pick_map),
      .out_data(alloc_read_head),
      .fifo_count()
  );

  assign scrub_chan_job_ready = live_q && scrub_chan_job_open;
  assign map_chan_read_ready = live_q && map_chan_read_open;
  assign alloc_chan_read_ready = live_q && alloc_chan_read_open;

  // Host expander
  assign host_load = host_valid && host_ring_job_ready && host_range_ready;

  rga_chan_expand host_expand (
      .clk(clk),
      .rst_n(rst_n),
      .range_valid(host_valid && host_ring_job_ready),
      .range_ready(host_range_ready),
      .range_in(
      '{
          first: host_job.first_stripe,
          count: host_job.stripe_count,
          job_first: 1'b1,
          job_last: 1'b1
      }
      ),
      .wq_chan_valid(wq_valid),
      .wq_chan_addr(wq_addr),
      .expand_arb_valid(host_cand_valid),
      .expand_arb_blocked(host_cand_blocked),
      .expand_arb_addr(host_cand_addr),
      .expand_arb_first(host_cand_first),
      .expand_arb_last(host_cand_last),
      .arb_expand_issue(grant_host)
  );

  // Fill and scrub expander, fills first
  assign bulk_pick_fill = fill_valid;
  assign bulk_job = bulk_pick_fill ? fill_job : scrub_job;
  assign bulk_load = (fill_valid || scrub_valid) && bulk_ring_job_ready && bulk_range_ready;

  rga_chan_expand bulk_expand (
      .clk(clk),
      .rst_n(rst_n),
      .range_valid((fill_valid || scrub_valid) && bulk_ring_job_ready),
      .range_ready(bulk_range_ready),
      .range_in(
      '{
          first: bulk_job.first_stripe,
          count: bulk_job.stripe_count,
          job_first: 1'b1,
          job_last: 1'b1
      }
      ),
      .wq_chan_valid(wq_valid),
      .wq_chan_addr(wq_addr),
      .expand_arb_valid(bulk_cand_valid),
      .expand_arb_blocked(bulk_cand_blocked),
      .expand_arb_addr(bulk_cand_addr),
      .expand_arb_first(bulk_cand_first),
      .expand_arb_last(bulk_cand_last),
      .arb_expand_issue(grant_bulk)
  );

  // Map and free-list expander, taking turns
  assign meta_pick_map = map_read_valid && (!alloc_read_valid || !meta_turn_alloc_q);
  assign meta_read = meta_pick_map ? map_read_head : alloc_read_head;
  assign meta_job.kind = meta_pick_map ? JOB_MAP_READ : JOB_FREELIST_READ;
  assign meta_job.id = meta_read.id;
  assign meta_load = (map_read_valid || alloc_read_valid) && meta_ring_job_ready &&
      meta_range_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_turn_alloc_q <= 1'b0;
    end else if (meta_load) begin
      meta_turn_alloc_q <= meta_pick_map;
    end
  end

  rga_chan_expand meta_expand (
      .clk(clk),
      .rst_n(rst_n),
      .range_valid((map_read_valid || alloc_read_valid) && meta_ring_job_ready),
      .range_ready(meta_range_ready),
      .range_in(
      '{first: meta_read.addr, count: stripe_count_t'(1), job_first: 1'b1, job_last: 1'b1}
      ),
      .wq_chan_valid(wq_valid),
      .wq_chan_addr(wq_addr),
      .expand_arb_valid(meta_cand_valid),
      .expand_arb_blocked(meta_cand_blocked),
      .expand_arb_addr(meta_cand_addr),
      .expand_arb_first(meta_cand_first),
      .expand_arb_last(meta_cand_last),
      .arb_expand_issue(grant_meta)
  );

  // Error-path expander
  rga_chan_ecc_addr ecc_addr (
      .clk(clk),
      .rst_n(rst_n),
      .integ_addr_valid(live_q && integ_chan_ecc_valid),
      .integ_addr_ready(ecc_open),
      .integ_addr_req(integ_chan_ecc_req),
      .addr_expand_valid(err_addr_valid),
      .addr_expand_ready(err_addr_ready),
      .addr_expand_range(err_range),
      .addr_expand_req(err_req)
  );

  assign integ_chan_ecc_ready = live_q && ecc_open;

  assign err_range_valid = err_addr_valid && (!err_range.job_first || err_ring_job_ready);
  assign err_addr_ready = err_range_ready && (!err_range.job_first || err_ring_job_ready);

  rga_chan_expand err_expand (
      .clk(clk),
      .rst_n(rst_n),
      .range_valid(err_range_valid),
      .range_ready(err_range_ready),
      .range_in(err_range),
      .wq_chan_valid(wq_valid),
      .wq_chan_addr(wq_addr),
      .expand_arb_valid(err_cand_valid),
      .expand_arb_blocked(err_cand_blocked),
      .expand_arb_addr(err_cand_addr),
      .expand_arb_first(err_cand_first),
      .expand_arb_last(err_cand_last),
      .arb_expand_issue(grant_err)
  );

  // Write sources, round robin into the write queue
  assign source_valid = {
    scrub_chan_write_valid, alloc_chan_write_valid, map_chan_write_valid, integ_chan_write_valid
  } & {WRITE_SOURCES{live_q}};
  assign source_write = {scrub_chan_write, alloc_chan_write, map_chan_write, integ_chan_write};

  always_comb begin
    logic [SOURCE_WIDTH-1:0] source;
    logic found;
    source_grant = '0;
    found = 1'b0;
    for (int step = 0; step < WRITE_SOURCES; step++) begin
      source = source_turn_q + SOURCE_WIDTH'(step);
      if (!found && source_valid[source]) begin
        source_grant[source] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_comb begin
    wq_in_write = '0;
    for (int source = 0; source < WRITE_SOURCES; source++) begin
      if (source_grant[source]) begin
        wq_in_write = source_write[source];
      end
    end
  end

  assign wq_in_valid = |source_valid;
  assign integ_chan_write_ready = wq_in_ready && source_grant[0];
  assign map_chan_write_ready = wq_in_ready && source_grant[1];
  assign alloc_chan_write_ready = wq_in_ready && source_grant[2];
  assign scrub_chan_write_ready = wq_in_ready && source_grant[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_turn_q <= '0;
    end else if (wq_in_valid && wq_in_ready) begin
      for (int source = 0; source < WRITE_SOURCES; source++) begin
        if (source_grant[source]) begin
          source_turn_q <= SOURCE_WIDTH'(source + 1);
        end
      end
    end
  end

  rga_chan_wq wq (
      .clk(clk),
      .rst_n(rst_n),
      .src_wq_valid(wq_in_valid),
      .src_wq_ready(wq_in_ready),
      .src_wq_write(wq_in_write),
      .wq_arb_valid(wq_out_valid),
      .wq_arb_ready(wq_out_ready),
      .wq_arb_write(wq_out_write),
      .port_wq_accept(port_write_accept),
      .wq_chan_valid(wq_valid),
      .wq_chan_addr(wq_addr),
      .wq_arb_unsent(wq_unsent),
      .wq_arb_aged(wq_aged)
  );

  // Arbitration
  assign cmd_room = cmd_in_ready;
  assign err_ok = err_cand_valid && err_slot_free;
  assign meta_ok = meta_cand_valid && meta_slot_free;
  assign host_ok = host_cand_valid && host_slot_free;
  assign bulk_ok = bulk_cand_valid && bulk_slot_free;
  assign any_blocked = err_cand_blocked || meta_cand_blocked || host_cand_blocked ||
      bulk_cand_blocked;

  always_comb begin
    grant_err   = 1'b0;
    grant_meta  = 1'b0;
    grant_host  = 1'b0;
    grant_bulk  = 1'b0;
    grant_write = 1'b0;
    if (cmd_room) begin
      if (err_ok) begin
        grant_err = 1'b1;
      end else if ((arb_state_q == ARB_DRAIN) && wq_out_valid) begin
        grant_write = 1'b1;
      end else if (meta_ok) begin
        grant_meta = 1'b1;
      end else if (host_ok) begin
        grant_host = 1'b1;
      end else if (bulk_ok) begin
        grant_bulk = 1'b1;
      end else begin
        grant_write = wq_out_valid;
      end
    end
  end

  assign wq_out_ready = grant_write;

  // The write drain starts on a full queue, an old write or a read waiting on
  // a queued write, and ends after one batch or when the queue runs dry
  assign drain_start = (wq_unsent != '0) && ((wq_unsent >= WQ_COUNT_WIDTH'(WQ_WATERMARK)) ||
      wq_aged || any_blocked);
  assign drain_end = (grant_write && (batch_q == BATCH_WIDTH'(WQ_BATCH - 1))) || (wq_unsent == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_state_q <= ARB_READS;
    end else begin
      case (arb_state_q)
        ARB_READS: begin
          if (drain_start) begin
            arb_state_q <= ARB_DRAIN;
          end
        end
        ARB_DRAIN: begin
          if (drain_end) begin
            arb_state_q <= ARB_READS;
          end
        end
        default: begin
          arb_state_q <= ARB_READS;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_q <= '0;
    end else if (arb_state_q == ARB_READS) begin
      batch_q <= '0;
    end else if (grant_write) begin
      batch_q <= batch_q + 1'b1;
    end
  end

  // Command in front of the port
  assign cmd_push = grant_err || grant_meta || grant_host || grant_bulk || grant_write;

  always_comb begin
    cmd_in = '0;
    if (grant_write) begin
      cmd_in.cmd.op = STRIPE_WRITE;
      cmd_in.cmd.addr = wq_out_write.addr;
      cmd_in.wdata = wq_out_write.data;
      cmd_in.kind = wq_out_write.kind;
      cmd_in.last = wq_out_write.last;
    end else begin
      cmd_in.cmd.op = STRIPE_READ;
      if (grant_err) begin
        cmd_in.cmd.tag  = err_tag;
        cmd_in.cmd.addr = err_cand_addr;
        cmd_in.kind     = JOB_ECC_FETCH;
      end else if (grant_meta) begin
        cmd_in.cmd.tag  = meta_tag;
        cmd_in.cmd.addr = meta_cand_addr;
        cmd_in.kind     = JOB_MAP_READ;
      end else if (grant_host) begin
        cmd_in.cmd.tag  = host_tag;
        cmd_in.cmd.addr = host_cand_addr;
        cmd_in.kind     = JOB_HOST_READ;
      end else begin
        cmd_in.cmd.tag  = bulk_tag;
        cmd_in.cmd.addr = bulk_cand_addr;
        cmd_in.kind     = JOB_FILL;
      end
    end
  end

  rga_fifo #(
      .DEPTH (CMD_DEPTH),
      .data_t(chan_cmd_t)
  ) cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_push),
      .in_ready(cmd_in_ready),
      .in_data(cmd_in),
      .out_valid(stripe_cmd_valid),
      .out_ready(stripe_cmd_ready),
      .out_data(cmd_head),
      .fifo_count()
  );

  assign stripe_cmd = cmd_head.cmd;
  assign stripe_cmd_wdata = cmd_head.wdata;
  assign cmd_pop = stripe_cmd_valid && stripe_cmd_ready;
  assign port_write_accept = cmd_pop && (cmd_head.cmd.op == STRIPE_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_write_done_valid <= 1'b0;
    end else begin
      chan_write_done_valid <= port_write_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_write_done <= '0;
    end else if (port_write_accept) begin
      chan_write_done <= '{kind: cmd_head.kind, addr: cmd_head.cmd.addr, last: cmd_head.last};
    end
  end

  // Return rings and outputs
  rga_chan_return return_side (
      .clk(clk),
      .rst_n(rst_n),
      .arb_return_host_job_valid(host_load),
      .return_arb_host_job_ready(host_ring_job_ready),
      .arb_return_host_job(host_job),
      .arb_return_bulk_job_valid(bulk_load),
      .return_arb_bulk_job_ready(bulk_ring_job_ready),
      .arb_return_bulk_job(bulk_job),
      .arb_return_meta_job_valid(meta_load),
      .return_arb_meta_job_ready(meta_ring_job_ready),
      .arb_return_meta_job(meta_job),
      .arb_return_err_job_valid(err_addr_valid && err_range.job_first && err_range_ready),
      .return_arb_err_job_ready(err_ring_job_ready),
      .arb_return_err_job(err_req),
      .return_arb_host_free(host_slot_free),
      .return_arb_host_tag(host_tag),
      .arb_return_host_take(grant_host),
      .arb_return_host_first(host_cand_first),
      .arb_return_host_last(host_cand_last),
      .return_arb_bulk_free(bulk_slot_free),
      .return_arb_bulk_tag(bulk_tag),
      .arb_return_bulk_take(grant_bulk),
      .arb_return_bulk_first(bulk_cand_first),
      .arb_return_bulk_last(bulk_cand_last),
      .return_arb_meta_free(meta_slot_free),
      .return_arb_meta_tag(meta_tag),
      .arb_return_meta_take(grant_meta),
      .arb_return_meta_first(meta_cand_first),
      .arb_return_meta_last(meta_cand_last),
      .return_arb_err_free(err_slot_free),
      .return_arb_err_tag(err_tag),
      .arb_return_err_take(grant_err),
      .arb_return_err_first(err_cand_first),
      .arb_return_err_last(err_cand_last),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp),
      .chan_integ_valid(chan_integ_valid),
      .chan_integ_ready(chan_integ_ready),
      .chan_integ_beat(chan_integ_beat),
      .chan_integ_job(chan_integ_job),
      .chan_integ_ecc_valid(chan_integ_ecc_valid),
      .chan_integ_ecc_ready(chan_integ_ecc_ready),
      .chan_integ_ecc_beat(chan_integ_ecc_beat),
      .chan_integ_ecc_job(chan_integ_ecc_job),
      .chan_map_rsp_valid(chan_map_rsp_valid),
      .chan_map_rsp_ready(chan_map_rsp_ready),
      .chan_map_rsp(chan_map_rsp),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp)
  );

endmodule
