// Proof harness for exclusive slab ownership in rga_alloc
module rga_formal_alloc
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_alloc_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_REDUCED,
    parameter int unsigned SLABS = 4,
    parameter int unsigned READERS = 4,
    parameter int unsigned AREA_BASE = 16,
    parameter int unsigned AREA_STRIPES = 80,
    localparam int unsigned SUBS = CFG.subchannels,
    localparam int unsigned SLAB_INDEX_WIDTH = $clog2(SLABS),
    localparam int unsigned READER_INDEX_WIDTH = $clog2(READERS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input sub_t                                  env_watch_sub,
    input stripe_addr_t                          env_watch_addr,
    input logic                                  env_req_valid,
    input slab_class_t                           env_req_class,
    input logic                                  env_grant_ready,
    input logic                                  env_free_pick,
    input logic         [  SLAB_INDEX_WIDTH-1:0] env_free_slot,
    input logic                                  env_enter_pick,
    input logic                                  env_leave_pick,
    input logic         [READER_INDEX_WIDTH-1:0] env_leave_slot,
    input logic         [              SUBS-1:0] env_read_ready,
    input logic         [              SUBS-1:0] env_rsp_pick,
    input stripe_data_t                          env_rsp_data,
    input logic         [              SUBS-1:0] env_write_ready
);

  typedef logic [SLABS-1:0] slab_mask_t;
  typedef logic [READERS-1:0] reader_mask_t;

  logic enc_alloc_req_ready;
  slab_req_t enc_alloc_req;
  logic alloc_enc_grant_valid;
  slab_grant_t alloc_enc_grant;
  logic commit_alloc_free_valid;
  logic commit_alloc_free_ready;
  slab_free_t commit_alloc_free;
  logic reader_alloc_enter;
  epoch_t alloc_reader_epoch;
  logic reader_alloc_leave;
  epoch_t reader_alloc_leave_epoch;
  logic [SUBS-1:0] alloc_chan_read_valid;
  chan_meta_read_t [SUBS-1:0] alloc_chan_read;
  logic [SUBS-1:0] chan_alloc_rsp_valid;
  logic [SUBS-1:0] chan_alloc_rsp_ready;
  chan_meta_rsp_t [SUBS-1:0] chan_alloc_rsp;
  logic [SUBS-1:0] alloc_chan_write_valid;
  stripe_write_t [SUBS-1:0] alloc_chan_write;
  stripe_addr_t [SUBS-1:0] area_base;
  stripe_addr_t [SUBS-1:0] area_limit;
  logic alloc_csr_busy;

  slab_mask_t live_q;
  slab_grant_t slab_q[SLABS];
  slab_mask_t grant_mask;
  logic grant_fire;
  logic free_fire;

  reader_mask_t active_q;
  epoch_t reader_epoch_q[READERS];
  reader_mask_t enter_mask;
  reader_mask_t leave_mask;

  // Requests only while a slot can take the grant, classes 1 to 65
  always_comb begin
    grant_mask = '0;
    for (int slot = SLABS - 1; slot >= 0; slot--) begin
      if (!live_q[slot]) begin
        grant_mask = '0;
        grant_mask[slot] = 1'b1;
      end
    end
    enc_alloc_req = '0;
    enc_alloc_req.slab_class = ((env_req_class == '0) || (env_req_class > SLAB_CLASS_WIDTH'(RAW_CLASS))) ?
        SLAB_CLASS_WIDTH'(1) : env_req_class;
  end

  for (genvar sub = 0; sub < SUBS; sub++) begin : gen_area
    assign area_base[sub]  = STRIPE_ADDR_WIDTH'(AREA_BASE);
    assign area_limit[sub] = STRIPE_ADDR_WIDTH'(AREA_BASE + AREA_STRIPES);
  end

  // Node check on a decoder of its own; its results are cut in the proof
  logic node_rsdec_valid;
  logic rsdec_node_ready;
  rga_integ_pkg::rs_request_t node_rsdec_request;
  logic rsdec_node_valid;
  rga_integ_pkg::rs_result_t rsdec_node_result;

  rga_alloc #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enc_alloc_req_valid(env_req_valid && (grant_mask != '0)),
      .enc_alloc_req_ready(enc_alloc_req_ready),
      .enc_alloc_req(enc_alloc_req),
      .alloc_enc_grant_valid(alloc_enc_grant_valid),
      .alloc_enc_grant_ready(env_grant_ready),
      .alloc_enc_grant(alloc_enc_grant),
      .commit_alloc_free_valid(commit_alloc_free_valid),
      .commit_alloc_free_ready(commit_alloc_free_ready),
      .commit_alloc_free(commit_alloc_free),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .alloc_chan_read_valid(alloc_chan_read_valid),
      .alloc_chan_read_ready(env_read_ready),
      .alloc_chan_read(alloc_chan_read),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp),
      .alloc_chan_write_valid(alloc_chan_write_valid),
      .alloc_chan_write_ready(env_write_ready),
      .alloc_chan_write(alloc_chan_write),
      .csr_alloc_init(1'b0),
      .csr_alloc_base(area_base),
      .csr_alloc_limit(area_limit),
      .csr_alloc_low_water('0),
      .alloc_csr_busy(alloc_csr_busy),
      .alloc_csr_free_stripes(),
      .alloc_csr_capacity_low(),
      .alloc_csr_list_error(),
      .alloc_rsdec_valid(node_rsdec_valid),
      .rsdec_alloc_ready(rsdec_node_ready),
      .alloc_rsdec_request(node_rsdec_request),
      .rsdec_alloc_valid(rsdec_node_valid),
      .rsdec_alloc_result(rsdec_node_result)
  );

  rga_integ_rsdec_share #(
      .REQUESTERS(1)
  ) rsdec (
      .clk(clk),
      .rst_n(rst_n),
      .user_rsdec_valid(node_rsdec_valid),
      .rsdec_user_ready(rsdec_node_ready),
      .user_rsdec_request(node_rsdec_request),
      .rsdec_user_valid(rsdec_node_valid),
      .rsdec_user_result(rsdec_node_result)
  );

  // Granted slabs, freed again in any order
  assign grant_fire = alloc_enc_grant_valid && env_grant_ready && alloc_enc_grant.granted;
  assign commit_alloc_free_valid = env_free_pick && live_q[env_free_slot];
  assign commit_alloc_free = '{
          sub: slab_q[env_free_slot].sub,
          start_stripe: slab_q[env_free_slot].start_stripe,
          slab_class: slab_q[env_free_slot].slab_class
      };
  assign free_fire = commit_alloc_free_valid && commit_alloc_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      for (int slot = 0; slot < SLABS; slot++) begin
        slab_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLABS; slot++) begin
        if (grant_fire && grant_mask[slot]) begin
          live_q[slot] <= 1'b1;
          slab_q[slot] <= alloc_enc_grant;
        end else if (free_fire && (env_free_slot == SLAB_INDEX_WIDTH'(slot))) begin
          live_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Reader slots
  always_comb begin
    enter_mask = '0;
    for (int slot = READERS - 1; slot >= 0; slot--) begin
      if (!active_q[slot]) begin
        enter_mask = '0;
        enter_mask[slot] = env_enter_pick;
      end
    end
    leave_mask = '0;
    leave_mask[env_leave_slot] = env_leave_pick && active_q[env_leave_slot];
  end

  assign reader_alloc_enter = (enter_mask != '0);
  assign reader_alloc_leave = (leave_mask != '0);
  assign reader_alloc_leave_epoch = reader_epoch_q[env_leave_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      for (int slot = 0; slot < READERS; slot++) begin
        reader_epoch_q[slot] <= '0;
      end
    end else begin
      active_q <= (active_q | enter_mask) & ~leave_mask;
      for (int slot = 0; slot < READERS; slot++) begin
        if (enter_mask[slot]) begin
          reader_epoch_q[slot] <= alloc_reader_epoch;
        end
      end
    end
  end

  // Free-list memory: any node data, one response per accepted read
  logic [SUBS-1:0] node_wait_q;

  for (genvar sub = 0; sub < SUBS; sub++) begin : gen_list
    assign chan_alloc_rsp_valid[sub] = node_wait_q[sub] && env_rsp_pick[sub];
    assign chan_alloc_rsp[sub] = '{id: '0, data: env_rsp_data};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_wait_q[sub] <= 1'b0;
      end else if (alloc_chan_read_valid[sub] && env_read_ready[sub]) begin
        node_wait_q[sub] <= 1'b1;
      end else if (chan_alloc_rsp_valid[sub] && chan_alloc_rsp_ready[sub]) begin
        node_wait_q[sub] <= 1'b0;
      end
    end
  end

  // Watched stripe, the same checker that is bound at the top level
  rga_alloc_own_checker #(
      .CFG(CFG)
  ) own_checker (
      .clk(clk),
      .rst_n(rst_n),
      .checker_watch_take(1'b1),
      .checker_watch_sub(env_watch_sub),
      .checker_watch_addr(env_watch_addr),
      .csr_alloc_init(1'b0),
      .csr_alloc_base(area_base),
      .csr_alloc_limit(area_limit),
      .alloc_enc_grant_valid(alloc_enc_grant_valid),
      .alloc_enc_grant_ready(env_grant_ready),
      .alloc_enc_grant(alloc_enc_grant),
      .commit_alloc_free_valid(commit_alloc_free_valid),
      .commit_alloc_free_ready(commit_alloc_free_ready),
      .commit_alloc_free(commit_alloc_free),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // One reset at the start. The checker takes its watched stripe in the
  // first cycle after it and keeps it, because nothing inits here.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
`endif

endmodule
