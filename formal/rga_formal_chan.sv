// Proof harness for stripe-port credits and read-after-write order in rga_chan
module rga_formal_chan
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter  int unsigned WINDOW_WIDTH = 4,
    localparam int unsigned COUNT_WIDTH  = 8
) (
    input logic            clk,
    input logic            rst_n,
    input stripe_addr_t    env_watch_addr,
    input logic            env_job_valid,
    input read_job_t       env_job,
    input logic            env_map_read_valid,
    input chan_meta_read_t env_map_read,
    input logic            env_alloc_read_valid,
    input chan_meta_read_t env_alloc_read,
    input logic            env_integ_write_valid,
    input stripe_write_t   env_integ_write,
    input logic            env_map_write_valid,
    input stripe_write_t   env_map_write,
    input logic            env_alloc_write_valid,
    input stripe_write_t   env_alloc_write,
    input logic            env_cmd_ready,
    input logic            env_rsp_pick,
    input stripe_tag_t     env_rsp_tag,
    input stripe_data_t    env_rsp_data,
    input logic            env_integ_ready,
    input logic            env_ecc_ready,
    input logic            env_map_rsp_ready,
    input logic            env_alloc_rsp_ready
);

  typedef logic [COUNT_WIDTH-1:0] count_t;

  logic disp_chan_job_ready;
  logic map_chan_read_ready;
  logic alloc_chan_read_ready;
  logic integ_chan_write_ready;
  logic map_chan_write_ready;
  logic alloc_chan_write_ready;
  logic stripe_cmd_valid;
  stripe_cmd_t stripe_cmd;
  stripe_data_t stripe_cmd_wdata;
  logic stripe_rsp_valid;
  stripe_rsp_t stripe_rsp;
  read_job_t job;
  chan_meta_read_t map_read;
  chan_meta_read_t alloc_read;
  stripe_write_t integ_write;
  stripe_write_t map_write;
  stripe_write_t alloc_write;
  stripe_addr_t watch_addr;

  function automatic stripe_addr_t window(input stripe_addr_t addr);
    return STRIPE_ADDR_WIDTH'(addr[WINDOW_WIDTH-1:0]);
  endfunction

  // Stripes are drawn from a small window so that requests collide, and
  // jobs name one to four stripes
  always_comb begin
    job = env_job;
    job.kind = (env_job.kind == JOB_FILL) ? JOB_FILL : JOB_HOST_READ;
    job.first_stripe = window(env_job.first_stripe);
    job.stripe_count = 7'(env_job.stripe_count[1:0]) + 7'd1;
    map_read = env_map_read;
    map_read.addr = window(env_map_read.addr);
    alloc_read = env_alloc_read;
    alloc_read.addr = window(env_alloc_read.addr);
    integ_write = env_integ_write;
    integ_write.addr = window(env_integ_write.addr);
    map_write = env_map_write;
    map_write.addr = window(env_map_write.addr);
    alloc_write = env_alloc_write;
    alloc_write.addr = window(env_alloc_write.addr);
    watch_addr = window(env_watch_addr);
  end

  rga_chan dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_chan_job_valid(env_job_valid),
      .disp_chan_job_ready(disp_chan_job_ready),
      .disp_chan_job(job),
      .integ_chan_ecc_valid(1'b0),
      .integ_chan_ecc_ready(),
      .integ_chan_ecc_req('0),
      .map_chan_read_valid(env_map_read_valid),
      .map_chan_read_ready(map_chan_read_ready),
      .map_chan_read(map_read),
      .map_chan_write_valid(env_map_write_valid),
      .map_chan_write_ready(map_chan_write_ready),
      .map_chan_write(map_write),
      .alloc_chan_read_valid(env_alloc_read_valid),
      .alloc_chan_read_ready(alloc_chan_read_ready),
      .alloc_chan_read(alloc_read),
      .alloc_chan_write_valid(env_alloc_write_valid),
      .alloc_chan_write_ready(alloc_chan_write_ready),
      .alloc_chan_write(alloc_write),
      .integ_chan_write_valid(env_integ_write_valid),
      .integ_chan_write_ready(integ_chan_write_ready),
      .integ_chan_write(integ_write),
      .scrub_chan_job_valid(1'b0),
      .scrub_chan_job_ready(),
      .scrub_chan_job('0),
      .scrub_chan_write_valid(1'b0),
      .scrub_chan_write_ready(),
      .scrub_chan_write('0),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(env_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp),
      .chan_integ_valid(),
      .chan_integ_ready(env_integ_ready),
      .chan_integ_beat(),
      .chan_integ_job(),
      .chan_integ_ecc_valid(),
      .chan_integ_ecc_ready(env_ecc_ready),
      .chan_integ_ecc_beat(),
      .chan_integ_ecc_job(),
      .chan_map_rsp_valid(),
      .chan_map_rsp_ready(env_map_rsp_ready),
      .chan_map_rsp(),
      .chan_alloc_rsp_valid(),
      .chan_alloc_rsp_ready(env_alloc_rsp_ready),
      .chan_alloc_rsp(),
      .chan_write_done_valid(),
      .chan_write_done()
  );

  // Memory side: a response for any outstanding tag, at least one cycle on
  logic [STRIPE_READS_OUTSTANDING-1:0] outstanding_q;
  logic port_read;
  logic port_write;

  assign port_read = stripe_cmd_valid && env_cmd_ready && (stripe_cmd.op == STRIPE_READ);
  assign port_write = stripe_cmd_valid && env_cmd_ready && (stripe_cmd.op == STRIPE_WRITE);
  assign stripe_rsp_valid = env_rsp_pick && outstanding_q[env_rsp_tag];
  assign stripe_rsp = '{tag: env_rsp_tag, data: env_rsp_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int tag = 0; tag < STRIPE_READS_OUTSTANDING; tag++) begin
        if (port_read && (stripe_cmd.tag == STRIPE_TAG_WIDTH'(tag))) begin
          outstanding_q[tag] <= 1'b1;
        end else if (stripe_rsp_valid && (env_rsp_tag == STRIPE_TAG_WIDTH'(tag))) begin
          outstanding_q[tag] <= 1'b0;
        end
      end
    end
  end

  // Writes to the watched stripe, queued and sent
  logic [2:0] write_enter;
  count_t write_enter_count;
  count_t write_in_q;
  count_t write_out_q;

  assign write_enter = {
    env_alloc_write_valid && alloc_chan_write_ready && (alloc_write.addr == watch_addr),
    env_map_write_valid && map_chan_write_ready && (map_write.addr == watch_addr),
    env_integ_write_valid && integ_chan_write_ready && (integ_write.addr == watch_addr)
  };
  assign write_enter_count = count_t'(write_enter[0]) + count_t'(write_enter[1]) +
      count_t'(write_enter[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_in_q  <= '0;
      write_out_q <= '0;
    end else begin
      write_in_q <= write_in_q + write_enter_count;
      if (port_write && (stripe_cmd.addr == watch_addr)) begin
        write_out_q <= write_out_q + 1'b1;
      end
    end
  end

  // Read jobs covering the watched stripe, with the writes ahead of each
  logic [STRIPE_ADDR_WIDTH:0] job_end;
  logic job_covers;
  logic map_covers;
  logic alloc_covers;
  logic [1:0] cover_count;
  logic watched_q;
  count_t snapshot_q;

  assign job_end = {1'b0, job.first_stripe} + (STRIPE_ADDR_WIDTH + 1)'(job.stripe_count);
  assign job_covers = env_job_valid && disp_chan_job_ready && (job.first_stripe <= watch_addr) &&
      ({1'b0, watch_addr} < job_end);
  assign map_covers = env_map_read_valid && map_chan_read_ready && (map_read.addr == watch_addr);
  assign alloc_covers = env_alloc_read_valid && alloc_chan_read_ready &&
      (alloc_read.addr == watch_addr);
  assign cover_count = 2'(job_covers) + 2'(map_covers) + 2'(alloc_covers);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_q  <= 1'b0;
      snapshot_q <= '0;
    end else if (cover_count != '0) begin
      watched_q  <= 1'b1;
      snapshot_q <= write_in_q + write_enter_count;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  stripe_addr_t watch_previous_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_previous_q <= env_watch_addr;
  end

  // One fixed watched stripe, and one read job per run that covers it
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (env_watch_addr == watch_previous_q);
    end
    assume ((cover_count == '0) || ((cover_count == 2'd1) && !watched_q));
  end

  always_comb begin
    if (rst_n) begin
      read_tag_free_a : assert (!port_read || !outstanding_q[stripe_cmd.tag]);
      read_tag_range_a : assert (!port_read || (stripe_cmd.tag < STRIPE_TAG_WIDTH'(RING_TAGS)));
      read_after_write_a :
      assert (!(port_read && (stripe_cmd.addr == watch_addr)) ||
              (watched_q && (write_out_q >= snapshot_q)));
    end
  end
`else
  read_tag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_read |-> !outstanding_q[stripe_cmd.tag]);

  read_tag_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_read |-> stripe_cmd.tag < STRIPE_TAG_WIDTH'(RING_TAGS));

  read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_read && (stripe_cmd.addr == watch_addr) |-> watched_q && (write_out_q >= snapshot_q));
`endif

endmodule
