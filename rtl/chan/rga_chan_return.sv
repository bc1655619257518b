// Return side of a subchannel: one ring per read class, response routing
// by tag range, and the outputs. Host and bulk jobs share the integrity
// input a whole job at a time, and map and free-list responses leave on
// their own ports in request order.
module rga_chan_return
  import rga_pkg::*;
  import rga_chan_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // Jobs, pushed when their first stripe run is loaded
    input  logic           arb_return_host_job_valid,
    output logic           return_arb_host_job_ready,
    input  read_job_t      arb_return_host_job,
    input  logic           arb_return_bulk_job_valid,
    output logic           return_arb_bulk_job_ready,
    input  read_job_t      arb_return_bulk_job,
    input  logic           arb_return_meta_job_valid,
    output logic           return_arb_meta_job_ready,
    input  chan_meta_job_t arb_return_meta_job,
    input  logic           arb_return_err_job_valid,
    output logic           return_arb_err_job_ready,
    input  chan_ecc_req_t  arb_return_err_job,
    // Credits and tags
    output logic           return_arb_host_free,
    output stripe_tag_t    return_arb_host_tag,
    input  logic           arb_return_host_take,
    input  logic           arb_return_host_first,
    input  logic           arb_return_host_last,
    output logic           return_arb_bulk_free,
    output stripe_tag_t    return_arb_bulk_tag,
    input  logic           arb_return_bulk_take,
    input  logic           arb_return_bulk_first,
    input  logic           arb_return_bulk_last,
    output logic           return_arb_meta_free,
    output stripe_tag_t    return_arb_meta_tag,
    input  logic           arb_return_meta_take,
    input  logic           arb_return_meta_first,
    input  logic           arb_return_meta_last,
    output logic           return_arb_err_free,
    output stripe_tag_t    return_arb_err_tag,
    input  logic           arb_return_err_take,
    input  logic           arb_return_err_first,
    input  logic           arb_return_err_last,
    // Stripe port responses
    input  logic           stripe_rsp_valid,
    input  stripe_rsp_t    stripe_rsp,
    // Outputs
    output logic           chan_integ_valid,
    input  logic           chan_integ_ready,
    output stripe_beat_t   chan_integ_beat,
    output read_job_t      chan_integ_job,
    output logic           chan_integ_ecc_valid,
    input  logic           chan_integ_ecc_ready,
    output stripe_beat_t   chan_integ_ecc_beat,
    output chan_ecc_req_t  chan_integ_ecc_job,
    output logic           chan_map_rsp_valid,
    input  logic           chan_map_rsp_ready,
    output chan_meta_rsp_t chan_map_rsp,
    output logic           chan_alloc_rsp_valid,
    input  logic           chan_alloc_rsp_ready,
    output chan_meta_rsp_t chan_alloc_rsp
);

  localparam int unsigned HOST_SLOT_WIDTH = $clog2(HOST_SLOTS);
  localparam int unsigned BULK_SLOT_WIDTH = $clog2(BULK_SLOTS);
  localparam int unsigned META_SLOT_WIDTH = $clog2(META_SLOTS);
  localparam int unsigned ERR_SLOT_WIDTH = $clog2(ERR_SLOTS);
  localparam int unsigned HOST_COUNT_WIDTH = $clog2(HOST_SLOTS + 1);

  logic [HOST_SLOT_WIDTH-1:0] host_slot;
  logic [BULK_SLOT_WIDTH-1:0] bulk_slot;
  logic [META_SLOT_WIDTH-1:0] meta_slot;
  logic [ERR_SLOT_WIDTH-1:0] err_slot;
  logic rsp_host;
  logic rsp_bulk;
  logic rsp_meta;
  logic rsp_err;
  logic host_out_valid;
  logic host_out_ready;
  stripe_beat_t host_out_beat;
  read_job_t host_out_job;
  logic bulk_out_valid;
  logic bulk_out_ready;
  stripe_beat_t bulk_out_beat;
  read_job_t bulk_out_job;
  logic meta_out_valid;
  logic meta_out_ready;
  stripe_beat_t meta_out_beat;
  chan_meta_job_t meta_out_job;
  logic [HOST_COUNT_WIDTH-1:0] host_used;
  logic host_busy;
  logic bulk_out_whole;
  logic bulk_long;
  logic bulk_pass;
  chan_merge_e merge_q;
  chan_merge_e merge_sel;

  // Tags
  assign return_arb_host_tag = stripe_tag_t'(HOST_TAG_BASE) + stripe_tag_t'(host_slot);
  assign return_arb_bulk_tag = stripe_tag_t'(BULK_TAG_BASE) + stripe_tag_t'(bulk_slot);
  assign return_arb_meta_tag = stripe_tag_t'(META_TAG_BASE) + stripe_tag_t'(meta_slot);
  assign return_arb_err_tag = stripe_tag_t'(ERR_TAG_BASE) + stripe_tag_t'(err_slot);

  // Response routing by tag range
  assign rsp_host = stripe_rsp_valid && (stripe_rsp.tag < stripe_tag_t'(BULK_TAG_BASE));
  assign rsp_bulk = stripe_rsp_valid && (stripe_rsp.tag >= stripe_tag_t'(BULK_TAG_BASE)) &&
      (stripe_rsp.tag < stripe_tag_t'(META_TAG_BASE));
  assign rsp_meta = stripe_rsp_valid && (stripe_rsp.tag >= stripe_tag_t'(META_TAG_BASE)) &&
      (stripe_rsp.tag < stripe_tag_t'(ERR_TAG_BASE));
  assign rsp_err = stripe_rsp_valid && (stripe_rsp.tag >= stripe_tag_t'(ERR_TAG_BASE)) &&
      (stripe_rsp.tag < stripe_tag_t'(RING_TAGS));

  // Return rings
  rga_chan_ring #(
      .SLOTS(HOST_SLOTS),
      .JOBS (HOST_JOBS),
      .job_t(read_job_t)
  ) host_ring (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ring_job_valid(arb_return_host_job_valid),
      .arb_ring_job_ready(return_arb_host_job_ready),
      .arb_ring_job(arb_return_host_job),
      .ring_arb_slot_free(return_arb_host_free),
      .ring_arb_slot(host_slot),
      .arb_ring_take(arb_return_host_take),
      .arb_ring_first(arb_return_host_first),
      .arb_ring_last(arb_return_host_last),
      .port_ring_rsp_valid(rsp_host),
      .port_ring_rsp_slot(HOST_SLOT_WIDTH'(stripe_rsp.tag - stripe_tag_t'(HOST_TAG_BASE))),
      .port_ring_rsp_data(stripe_rsp.data),
      .ring_out_valid(host_out_valid),
      .ring_out_ready(host_out_ready),
      .ring_out_beat(host_out_beat),
      .ring_out_job(host_out_job),
      .ring_out_whole(),
      .ring_used(host_used)
  );

  rga_chan_ring #(
      .SLOTS(BULK_SLOTS),
      .JOBS (BULK_JOBS),
      .job_t(read_job_t)
  ) bulk_ring (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ring_job_valid(arb_return_bulk_job_valid),
      .arb_ring_job_ready(return_arb_bulk_job_ready),
      .arb_ring_job(arb_return_bulk_job),
      .ring_arb_slot_free(return_arb_bulk_free),
      .ring_arb_slot(bulk_slot),
      .arb_ring_take(arb_return_bulk_take),
      .arb_ring_first(arb_return_bulk_first),
      .arb_ring_last(arb_return_bulk_last),
      .port_ring_rsp_valid(rsp_bulk),
      .port_ring_rsp_slot(BULK_SLOT_WIDTH'(stripe_rsp.tag - stripe_tag_t'(BULK_TAG_BASE))),
      .port_ring_rsp_data(stripe_rsp.data),
      .ring_out_valid(bulk_out_valid),
      .ring_out_ready(bulk_out_ready),
      .ring_out_beat(bulk_out_beat),
      .ring_out_job(bulk_out_job),
      .ring_out_whole(bulk_out_whole),
      .ring_used()
  );

  rga_chan_ring #(
      .SLOTS(META_SLOTS),
      .JOBS (META_JOBS),
      .job_t(chan_meta_job_t)
  ) meta_ring (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ring_job_valid(arb_return_meta_job_valid),
      .arb_ring_job_ready(return_arb_meta_job_ready),
      .arb_ring_job(arb_return_meta_job),
      .ring_arb_slot_free(return_arb_meta_free),
      .ring_arb_slot(meta_slot),
      .arb_ring_take(arb_return_meta_take),
      .arb_ring_first(arb_return_meta_first),
      .arb_ring_last(arb_return_meta_last),
      .port_ring_rsp_valid(rsp_meta),
      .port_ring_rsp_slot(META_SLOT_WIDTH'(stripe_rsp.tag - stripe_tag_t'(META_TAG_BASE))),
      .port_ring_rsp_data(stripe_rsp.data),
      .ring_out_valid(meta_out_valid),
      .ring_out_ready(meta_out_ready),
      .ring_out_beat(meta_out_beat),
      .ring_out_job(meta_out_job),
      .ring_out_whole(),
      .ring_used()
  );

  rga_chan_ring #(
      .SLOTS(ERR_SLOTS),
      .JOBS (ERR_JOBS),
      .job_t(chan_ecc_req_t)
  ) err_ring (
      .clk(clk),
      .rst_n(rst_n),
      .arb_ring_job_valid(arb_return_err_job_valid),
      .arb_ring_job_ready(return_arb_err_job_ready),
      .arb_ring_job(arb_return_err_job),
      .ring_arb_slot_free(return_arb_err_free),
      .ring_arb_slot(err_slot),
      .arb_ring_take(arb_return_err_take),
      .arb_ring_first(arb_return_err_first),
      .arb_ring_last(arb_return_err_last),
      .port_ring_rsp_valid(rsp_err),
      .port_ring_rsp_slot(ERR_SLOT_WIDTH'(stripe_rsp.tag - stripe_tag_t'(ERR_TAG_BASE))),
      .port_ring_rsp_data(stripe_rsp.data),
      .ring_out_valid(chan_integ_ecc_valid),
      .ring_out_ready(chan_integ_ecc_ready),
      .ring_out_beat(chan_integ_ecc_beat),
      .ring_out_job(chan_integ_ecc_job),
      .ring_out_whole(),
      .ring_used()
  );

  // Host and bulk rings share the integrity input a whole job at a time. The
  // choice is held from the first offer, so a stalled beat is never withdrawn.
  // Host jobs go first. A bulk job goes ahead of them when its ring is full
  // and all of its beats have arrived, because the fills behind it would
  // otherwise back up into the job input and stop the host reads there too.
  // A bulk job still waiting for beats can hold the output for a round trip,
  // so it starts in a gap of the host output only while the host ring is at
  // most half full and can take the host reads of that time. A job longer
  // than the ring is never whole and goes once the ring is full.
  assign host_busy = 32'(host_used) > HOST_SLOTS / 2;
  assign bulk_long = 32'(bulk_out_job.stripe_count) > BULK_SLOTS;
  assign bulk_pass = bulk_out_valid && !return_arb_bulk_free && (bulk_out_whole || bulk_long);

  always_comb begin
    if (merge_q != MERGE_IDLE) begin
      merge_sel = merge_q;
    end else if (bulk_pass) begin
      merge_sel = MERGE_BULK;
    end else if (host_out_valid) begin
      merge_sel = MERGE_HOST;
    end else if (bulk_out_valid && (bulk_out_whole || !host_busy)) begin
      merge_sel = MERGE_BULK;
    end else begin
      merge_sel = MERGE_IDLE;
    end
  end

  assign chan_integ_valid = (merge_sel == MERGE_HOST) ? host_out_valid :
      ((merge_sel == MERGE_BULK) && bulk_out_valid);
  assign chan_integ_beat = (merge_sel == MERGE_HOST) ? host_out_beat : bulk_out_beat;
  assign chan_integ_job = (merge_sel == MERGE_HOST) ? host_out_job : bulk_out_job;
  assign host_out_ready = chan_integ_ready && (merge_sel == MERGE_HOST);
  assign bulk_out_ready = chan_integ_ready && (merge_sel == MERGE_BULK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= MERGE_IDLE;
    end else if (chan_integ_valid) begin
      merge_q <= (chan_integ_ready && chan_integ_beat.last) ? MERGE_IDLE : merge_sel;
    end
  end

  // Map and allocator responses
  assign chan_map_rsp_valid = meta_out_valid && (meta_out_job.kind == JOB_MAP_READ);
  assign chan_alloc_rsp_valid = meta_out_valid && (meta_out_job.kind != JOB_MAP_READ);
  assign chan_map_rsp = '{id: meta_out_job.id, data: meta_out_beat.data};
  assign chan_alloc_rsp = '{id: meta_out_job.id, data: meta_out_beat.data};
  assign meta_out_ready = (meta_out_job.kind == JOB_MAP_READ) ? chan_map_rsp_ready :
      chan_alloc_rsp_ready;

endmodule
