// Random-stimulus run of the proof harnesses with their concurrent assertions
module rga_formal_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_alloc_pkg::*;
  import rga_integ_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_pbuf_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESET_INTERVAL = 5000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned ADDR_SPAN = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  // Epoch harness inputs
  logic epoch_enter_pick;
  logic epoch_leave_pick;
  logic [1:0] epoch_leave_slot;
  logic epoch_free_valid;
  slab_free_t epoch_free;
  logic epoch_release_ready;
  logic epoch_clear;

  // Allocator harness inputs
  sub_t alloc_watch_sub;
  stripe_addr_t alloc_watch_addr;
  logic alloc_req_valid;
  slab_class_t alloc_req_class;
  logic alloc_grant_ready;
  logic alloc_free_pick;
  logic [1:0] alloc_free_slot;
  logic alloc_enter_pick;
  logic alloc_leave_pick;
  logic [1:0] alloc_leave_slot;
  logic [1:0] alloc_read_ready;
  logic [1:0] alloc_rsp_pick;
  stripe_data_t alloc_rsp_data;
  logic [1:0] alloc_write_ready;

  // Subchannel harness inputs
  stripe_addr_t chan_watch_addr;
  logic chan_job_valid;
  read_job_t chan_job;
  logic chan_map_read_valid;
  chan_meta_read_t chan_map_read;
  logic chan_alloc_read_valid;
  chan_meta_read_t chan_alloc_read;
  logic chan_integ_write_valid;
  stripe_write_t chan_integ_write;
  logic chan_map_write_valid;
  stripe_write_t chan_map_write;
  logic chan_alloc_write_valid;
  stripe_write_t chan_alloc_write;
  logic chan_cmd_ready;
  logic chan_rsp_pick;
  stripe_tag_t chan_rsp_tag;
  stripe_data_t chan_rsp_data;
  logic chan_integ_ready;
  logic chan_ecc_ready;
  logic chan_map_rsp_ready;
  logic chan_alloc_rsp_ready;

  // Host harness inputs
  logic host_ar_valid;
  logic [1:0] host_ar_id;
  logic [23:0] host_ar_addr;
  logic [2:0] host_ar_size;
  logic [1:0] host_ar_burst;
  logic host_r_ready;
  logic host_haz_ready;
  logic host_frame_pick;
  logic [1:0] host_frame_slot;
  logic host_frame_done;
  logic host_frame_error;
  logic host_line_pick;
  logic [1:0] host_line_slot;
  logic host_line_error;

  // Host write harness inputs
  logic write_aw_valid;
  logic [1:0] write_aw_id;
  logic [23:0] write_aw_addr;
  logic [2:0] write_aw_size;
  logic [1:0] write_aw_burst;
  logic write_w_valid;
  line_mask_t write_w_strb;
  logic write_b_ready;
  logic write_haz_ready;
  logic write_read_pick;
  logic [1:0] write_read_slot;
  logic write_done_pick;
  logic [1:0] write_done_slot;
  logic write_done_error;

  // Hazard table harness inputs
  logic hazard_read_valid;
  logic [1:0] hazard_read_page;
  line_t hazard_read_line;
  logic [1:0] hazard_read_tag;
  logic hazard_write_valid;
  logic [1:0] hazard_write_page;
  host_write_req_t hazard_write;
  logic hazard_victim_valid;
  logic [1:0] hazard_victim_page;
  frame_t hazard_victim_frame;
  logic hazard_commit_valid;
  logic [1:0] hazard_commit_page;
  map_entry_t hazard_commit_entry;
  logic hazard_zero_valid;
  logic [1:0] hazard_zero_page;
  logic [4:0] hazard_ready;
  logic hazard_resolve_at_b;
  logic hazard_resolve_pick;
  logic [1:0] hazard_resolve_tag;
  epoch_t hazard_epoch;

  // Read-side integrity harness inputs
  logic integ_job_valid;
  read_job_t integ_job;
  rd_slab_t integ_slab;
  logic integ_beat_valid;
  stripe_data_t integ_beat_data;
  logic integ_dec_ready;
  logic integ_ecc_ready;
  logic integ_status_ready;

  // Page-buffer harness inputs
  logic pbuf_read_valid;
  logic [1:0] pbuf_read_page;
  line_t pbuf_read_line;
  read_tag_t pbuf_read_tag;
  logic pbuf_write_valid;
  logic [1:0] pbuf_write_page;
  line_t pbuf_write_line;
  write_tag_t pbuf_write_tag;
  line_mask_t pbuf_write_strb;
  logic [1:0] pbuf_watch_page;
  line_t pbuf_watch_line;

  rga_formal_pbuf #(
      .ONE_BYTE(1'b0)
  ) pbuf_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_read_valid(pbuf_read_valid),
      .env_read_page(pbuf_read_page),
      .env_read_line(pbuf_read_line),
      .env_read_tag(pbuf_read_tag),
      .env_write_valid(pbuf_write_valid),
      .env_write_page(pbuf_write_page),
      .env_write_line(pbuf_write_line),
      .env_write_tag(pbuf_write_tag),
      .env_write_strb(pbuf_write_strb),
      .env_watch_page(pbuf_watch_page),
      .env_watch_line(pbuf_watch_line)
  );

  rga_formal_host host_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_ar_valid(host_ar_valid),
      .env_ar_id(host_ar_id),
      .env_ar_addr(host_ar_addr),
      .env_ar_size(host_ar_size),
      .env_ar_burst(host_ar_burst),
      .env_r_ready(host_r_ready),
      .env_haz_ready(host_haz_ready),
      .env_frame_pick(host_frame_pick),
      .env_frame_slot(host_frame_slot),
      .env_frame_done(host_frame_done),
      .env_frame_error(host_frame_error),
      .env_line_pick(host_line_pick),
      .env_line_slot(host_line_slot),
      .env_line_error(host_line_error)
  );

  rga_formal_host_wr host_write_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_aw_valid(write_aw_valid),
      .env_aw_id(write_aw_id),
      .env_aw_addr(write_aw_addr),
      .env_aw_size(write_aw_size),
      .env_aw_burst(write_aw_burst),
      .env_w_valid(write_w_valid),
      .env_w_strb(write_w_strb),
      .env_b_ready(write_b_ready),
      .env_haz_ready(write_haz_ready),
      .env_read_pick(write_read_pick),
      .env_read_slot(write_read_slot),
      .env_done_pick(write_done_pick),
      .env_done_slot(write_done_slot),
      .env_done_error(write_done_error)
  );

  rga_formal_epoch epoch_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_enter_pick(epoch_enter_pick),
      .env_leave_pick(epoch_leave_pick),
      .env_leave_slot(epoch_leave_slot),
      .env_free_valid(epoch_free_valid),
      .env_free(epoch_free),
      .env_release_ready(epoch_release_ready),
      .env_clear(epoch_clear)
  );

  rga_formal_alloc alloc_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_watch_sub(alloc_watch_sub),
      .env_watch_addr(alloc_watch_addr),
      .env_req_valid(alloc_req_valid),
      .env_req_class(alloc_req_class),
      .env_grant_ready(alloc_grant_ready),
      .env_free_pick(alloc_free_pick),
      .env_free_slot(alloc_free_slot),
      .env_enter_pick(alloc_enter_pick),
      .env_leave_pick(alloc_leave_pick),
      .env_leave_slot(alloc_leave_slot),
      .env_read_ready(alloc_read_ready),
      .env_rsp_pick(alloc_rsp_pick),
      .env_rsp_data(alloc_rsp_data),
      .env_write_ready(alloc_write_ready)
  );

  rga_formal_chan chan_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_watch_addr(chan_watch_addr),
      .env_job_valid(chan_job_valid),
      .env_job(chan_job),
      .env_map_read_valid(chan_map_read_valid),
      .env_map_read(chan_map_read),
      .env_alloc_read_valid(chan_alloc_read_valid),
      .env_alloc_read(chan_alloc_read),
      .env_integ_write_valid(chan_integ_write_valid),
      .env_integ_write(chan_integ_write),
      .env_map_write_valid(chan_map_write_valid),
      .env_map_write(chan_map_write),
      .env_alloc_write_valid(chan_alloc_write_valid),
      .env_alloc_write(chan_alloc_write),
      .env_cmd_ready(chan_cmd_ready),
      .env_rsp_pick(chan_rsp_pick),
      .env_rsp_tag(chan_rsp_tag),
      .env_rsp_data(chan_rsp_data),
      .env_integ_ready(chan_integ_ready),
      .env_ecc_ready(chan_ecc_ready),
      .env_map_rsp_ready(chan_map_rsp_ready),
      .env_alloc_rsp_ready(chan_alloc_rsp_ready)
  );

  rga_formal_hazard hazard_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_read_valid(hazard_read_valid),
      .env_read_page(hazard_read_page),
      .env_read_line(hazard_read_line),
      .env_read_tag(hazard_read_tag),
      .env_write_valid(hazard_write_valid),
      .env_write_page(hazard_write_page),
      .env_write(hazard_write),
      .env_victim_valid(hazard_victim_valid),
      .env_victim_page(hazard_victim_page),
      .env_victim_frame(hazard_victim_frame),
      .env_commit_valid(hazard_commit_valid),
      .env_commit_page(hazard_commit_page),
      .env_commit_entry(hazard_commit_entry),
      .env_zero_valid(hazard_zero_valid),
      .env_zero_page(hazard_zero_page),
      .env_pbuf_read_ready(hazard_ready[0]),
      .env_map_read_ready(hazard_ready[1]),
      .env_pbuf_op_ready(hazard_ready[2]),
      .env_map_op_ready(hazard_ready[3]),
      .env_frame_ready(hazard_ready[4]),
      .env_resolve_at_b(hazard_resolve_at_b),
      .env_resolve_pick(hazard_resolve_pick),
      .env_resolve_tag(hazard_resolve_tag),
      .env_epoch(hazard_epoch)
  );

  rga_formal_integ integ_harness (
      .clk(clk),
      .rst_n(rst_n),
      .env_job_valid(integ_job_valid),
      .env_job(integ_job),
      .env_slab(integ_slab),
      .env_beat_valid(integ_beat_valid),
      .env_beat_data(integ_beat_data),
      .env_dec_ready(integ_dec_ready),
      .env_ecc_ready(integ_ecc_ready),
      .env_status_ready(integ_status_ready)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic stripe_addr_t near_addr();
    return stripe_addr_t'($urandom_range(ADDR_SPAN - 1));
  endfunction

  // Epoch stimulus
  task automatic drive_epoch();
    epoch_enter_pick = chance(30);
    epoch_leave_pick = chance(25);
    epoch_leave_slot = 2'($urandom);
    epoch_free_valid = chance(20);
    epoch_free = slab_free_t'({$urandom, $urandom});
    epoch_release_ready = chance(70);
    epoch_clear = chance(1);
  endtask

  // Allocator stimulus, small classes most of the time
  task automatic drive_alloc();
    alloc_req_valid = chance(50);
    alloc_req_class = chance(90) ? slab_class_t'($urandom_range(8, 1)) :
        slab_class_t'($urandom_range(65, 1));
    alloc_grant_ready = chance(70);
    alloc_free_pick = chance(40);
    alloc_free_slot = 2'($urandom);
    alloc_enter_pick = chance(30);
    alloc_leave_pick = chance(25);
    alloc_leave_slot = 2'($urandom);
    alloc_read_ready = 2'($urandom);
    alloc_rsp_pick = 2'($urandom);
    alloc_rsp_data = '0;
    alloc_write_ready = 2'($urandom);
  endtask

  // Subchannel stimulus. Only one read job per reset covers the watched
  // stripe, as in the proof.
  task automatic drive_chan();
    logic covered;
    covered = chan_harness.watched_q;

    chan_job_valid = chance(40);
    chan_job = read_job_t'({$urandom, $urandom, $urandom, $urandom});
    chan_job.kind = chance(70) ? JOB_HOST_READ : JOB_FILL;
    chan_job.first_stripe = near_addr();
    chan_job.stripe_count = 7'($urandom_range(3, 0));
    if ((chan_job.first_stripe <= chan_watch_addr) &&
        (chan_watch_addr <= chan_job.first_stripe + 32'(chan_job.stripe_count))) begin
      chan_job_valid = chan_job_valid && !covered;
      covered = covered || chan_job_valid;
    end

    chan_map_read_valid = chance(20);
    chan_map_read = '{id: '0, addr: near_addr()};
    if (chan_map_read.addr == chan_watch_addr) begin
      chan_map_read_valid = chan_map_read_valid && !covered;
      covered = covered || chan_map_read_valid;
    end

    chan_alloc_read_valid = chance(10);
    chan_alloc_read = '{id: '0, addr: near_addr()};
    if (chan_alloc_read.addr == chan_watch_addr) begin
      chan_alloc_read_valid = chan_alloc_read_valid && !covered;
    end

    chan_integ_write_valid = chance(30);
    chan_integ_write = '{kind: JOB_EVICT_WRITE, addr: near_addr(), data: '0, last: chance(20)};
    chan_map_write_valid = chance(10);
    chan_map_write = '{kind: JOB_MAP_WRITE, addr: near_addr(), data: '0, last: 1'b1};
    chan_alloc_write_valid = chance(5);
    chan_alloc_write = '{kind: JOB_FREELIST_WRITE, addr: near_addr(), data: '0, last: 1'b1};
    chan_cmd_ready = chance(85);
    chan_rsp_pick = chance(80);
    chan_rsp_tag = stripe_tag_t'($urandom_range(RING_TAGS - 1));
    chan_rsp_data = '0;
    chan_integ_ready = chance(80);
    chan_ecc_ready = chance(80);
    chan_map_rsp_ready = chance(80);
    chan_alloc_rsp_ready = chance(80);
  endtask

  // Host write stimulus, mostly legal writes inside the open pages
  task automatic drive_host_write();
    write_aw_valid = chance(40);
    write_aw_id = 2'($urandom);
    write_aw_addr = chance(80) ? {9'd0, 3'($urandom), 6'($urandom), 6'd0} : 24'($urandom);
    write_aw_size = chance(90) ? 3'd6 : 3'($urandom);
    write_aw_burst = chance(95) ? 2'b01 : 2'($urandom);
    write_w_valid = chance(40);
    write_w_strb = {$urandom, $urandom};
    write_b_ready = chance(70);
    write_haz_ready = chance(70);
    write_read_pick = chance(50);
    write_read_slot = 2'($urandom);
    write_done_pick = chance(40);
    write_done_slot = 2'($urandom);
    write_done_error = chance(5);
  endtask

  // Host stimulus, mostly legal reads inside the open pages
  task automatic drive_host();
    host_ar_valid = chance(40);
    host_ar_id = 2'($urandom);
    host_ar_addr = chance(80) ? {9'd0, 3'($urandom), 6'($urandom), 6'd0} : 24'($urandom);
    host_ar_size = chance(90) ? 3'd6 : 3'($urandom);
    host_ar_burst = chance(95) ? 2'b01 : 2'($urandom);
    host_r_ready = chance(70);
    host_haz_ready = chance(70);
    host_frame_pick = chance(50);
    host_frame_slot = 2'($urandom);
    host_frame_done = chance(50);
    host_frame_error = chance(5);
    host_line_pick = chance(50);
    host_line_slot = 2'($urandom);
    host_line_error = chance(5);
  endtask

  // Hazard table stimulus on four pages, with reads parked in the map
  // stand-in about half of the time
  task automatic drive_hazard();
    hazard_read_valid = chance(50);
    hazard_read_page = 2'($urandom);
    hazard_read_line = line_t'($urandom);
    hazard_read_tag = 2'($urandom);
    hazard_write_valid = chance(30);
    hazard_write_page = 2'($urandom);
    hazard_write = host_write_req_t'({$urandom, $urandom, $urandom});
    hazard_victim_valid = chance(10);
    hazard_victim_page = 2'($urandom);
    hazard_victim_frame = frame_t'($urandom);
    hazard_commit_valid = chance(10);
    hazard_commit_page = 2'($urandom);
    hazard_commit_entry = map_entry_t'({$urandom, $urandom, $urandom, $urandom});
    hazard_zero_valid = chance(5);
    hazard_zero_page = 2'($urandom);
    hazard_ready = 5'($urandom) | 5'($urandom);
    hazard_resolve_at_b = chance(50);
    hazard_resolve_pick = chance(30);
    hazard_resolve_tag = 2'($urandom);
    hazard_epoch = epoch_t'($urandom);
  endtask

  // Read-side integrity stimulus. Random stripe data fails its CRC, so
  // nearly every unit asks for an ECC fetch.
  task automatic drive_integ();
    integ_job_valid = chance(30);
    integ_job = read_job_t'({$urandom, $urandom, $urandom, $urandom});
    integ_slab = rd_slab_t'({$urandom, $urandom});
    integ_beat_valid = chance(80);
    for (int word = 0; word < STRIPE_BYTES / 4; word++) begin
      integ_beat_data[word*32+:32] = $urandom;
    end
    integ_dec_ready = chance(80);
    integ_ecc_ready = chance(30);
    integ_status_ready = chance(70);
  endtask

  // Page-buffer stimulus on lines 0, 1, 8 and 9 of four pages, so reads
  // meet writes of their own line and bank often
  function automatic line_t near_line();
    line_t pick;
    pick = line_t'($urandom_range(1));
    if (chance(50)) begin
      pick = pick + line_t'(LINE_BANKS);
    end
    return pick;
  endfunction

  task automatic drive_pbuf();
    pbuf_read_valid = chance(40);
    pbuf_read_page = 2'($urandom);
    pbuf_read_line = near_line();
    pbuf_read_tag = read_tag_t'($urandom);
    pbuf_write_valid = chance(40);
    pbuf_write_page = 2'($urandom);
    pbuf_write_line = near_line();
    pbuf_write_tag = write_tag_t'($urandom);
    pbuf_write_strb = chance(50) ? '1 : line_mask_t'({$urandom, $urandom});
    if (pbuf_write_strb == '0) begin
      pbuf_write_strb[0] = 1'b1;
    end
  endtask

  // Watched stripes and lines are chosen afresh in every reset
  task automatic pick_watch();
    pbuf_watch_page  = 2'($urandom);
    pbuf_watch_line  = near_line();
    alloc_watch_sub  = sub_t'($urandom_range(1));
    alloc_watch_addr = stripe_addr_t'($urandom_range(95, 16));
    chan_watch_addr  = near_addr();
  endtask

  initial begin
    pick_watch();
    drive_epoch();
    drive_alloc();
    drive_chan();
    drive_host();
    drive_host_write();
    drive_integ();
    drive_hazard();
    drive_pbuf();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      if ((cycle % RESET_INTERVAL) == 0) begin
        rst_n = 1'b0;
        pick_watch();
      end else if (!rst_n) begin
        rst_n = 1'b1;
      end
      drive_epoch();
      drive_alloc();
      drive_chan();
      drive_host();
      drive_host_write();
      drive_integ();
      drive_hazard();
      drive_pbuf();
    end
    $display("watched grants %0d, stripe reads %0d, frees released %0d, read responses %0d",
             grant_count, read_count, release_count, response_count);
    $display("ECC fetches %0d, commits %0d, zero-range steps %0d, write responses %0d",
             fetch_count, commit_count, zero_count, write_response_count);
    $display("page-buffer reads of a written watched line %0d", pbuf_watched_count);
    if ((grant_count == 0) || (read_count == 0) || (release_count == 0) ||
        (response_count == 0) || (fetch_count == 0) || (commit_count == 0) ||
        (zero_count == 0) || (write_response_count == 0) || (pbuf_watched_count == 0)) begin
      $display("FAIL rga_formal_tb: stimulus did not reach the properties");
      $fatal(1);
    end
    $display("PASS rga_formal_tb");
    $finish;
  end

  // Activity counts
  int unsigned grant_count = 0;
  int unsigned read_count = 0;
  int unsigned release_count = 0;
  int unsigned response_count = 0;
  int unsigned write_response_count = 0;
  int unsigned fetch_count = 0;
  int unsigned commit_count = 0;
  int unsigned zero_count = 0;
  int unsigned pbuf_watched_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      grant_count += int'(alloc_harness.own_checker.watch_grant);
      read_count += int'(chan_harness.port_read);
      release_count += int'(epoch_harness.release_fire);
      response_count += int'(host_harness.r_fire);
      write_response_count += int'(host_write_harness.b_fire);
      fetch_count += int'(integ_harness.fetch);
      commit_count += int'(hazard_harness.commit_at_a);
      zero_count += int'(hazard_harness.zero_at_a);
      pbuf_watched_count += int'(pbuf_harness.order_checker.expect_c_q &&
                                 (pbuf_harness.order_checker.expect_mask_c_q != '0));
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL rga_formal_tb: watchdog expired");
    $fatal(1);
  end

endmodule
