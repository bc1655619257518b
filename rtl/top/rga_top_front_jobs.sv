// Job path toward the memory cluster. Host reads and fill chunks share the
// builder, reads first because their map results cannot wait. Built read
// jobs queue by read tag (never more than the read trackers), fill jobs in a
// short queue that is credited before a fill enters the builder, and the two
// queues take turns at the port.
module rga_top_front_jobs
  import rga_pkg::*;
  import rga_top_pkg::*;
  import rga_top_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  deadline_t      top_jobs_time,
    input  logic           read_jobs_valid,
    input  front_job_src_t read_jobs,
    input  deadline_t      read_jobs_stamp,
    input  logic           evict_jobs_valid,
    output logic           jobs_evict_ready,
    input  front_job_src_t evict_jobs,

    output logic          front_mem_read_valid,
    input  logic          mem_front_read_ready,
    output top_read_req_t front_mem_read,

    output logic jobs_top_idle
);

  localparam int unsigned FILL_COUNT_WIDTH = $clog2(FILL_JOB_DEPTH + 1);
  localparam int unsigned READ_COUNT_WIDTH = $clog2(HOST_QUEUE_DEPTH + 1);

  typedef logic [FILL_COUNT_WIDTH-1:0] fill_count_t;

  // Builder input
  logic build_valid;
  front_job_src_t build_src;
  logic built_valid;
  logic built_fill;
  top_read_req_t built_job;
  fill_count_t fill_owed_q;
  fill_count_t fill_count;
  logic fill_enter;
  logic fill_pop;
  logic build_busy;

  assign jobs_evict_ready = !read_jobs_valid &&
      ((fill_owed_q + fill_count) < fill_count_t'(FILL_JOB_DEPTH));
  assign fill_enter = evict_jobs_valid && jobs_evict_ready;
  assign build_valid = read_jobs_valid || fill_enter;
  assign build_src = read_jobs_valid ? read_jobs : evict_jobs;

  // Stamps join a cycle later: a read's from its RAM, a fill's from the clock
  logic fill_1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_1_q <= 1'b0;
    end else begin
      fill_1_q <= !read_jobs_valid;
    end
  end

  rga_top_front_build builder (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_build_valid(build_valid),
      .src_build      (build_src),
      .src_build_stamp(fill_1_q ? top_jobs_time : read_jobs_stamp),
      .build_job_valid(built_valid),
      .build_job_fill (built_fill),
      .build_job      (built_job),
      .build_top_busy (build_busy)
  );

  // Fills inside the builder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_owed_q <= '0;
    end else if (fill_enter != (built_valid && built_fill)) begin
      fill_owed_q <= fill_enter ? fill_owed_q + 1'b1 : fill_owed_q - 1'b1;
    end
  end

  // Queues
  logic read_valid;
  logic read_pop;
  top_read_req_t read_job;
  logic [READ_COUNT_WIDTH-1:0] read_count;
  logic fill_valid;
  top_read_req_t fill_job;

  rga_top_front_ramq #(
      .DEPTH (HOST_QUEUE_DEPTH),
      .data_t(top_read_req_t)
  ) read_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (built_valid && !built_fill),
      .in_ready   (),
      .in_data    (built_job),
      .out_valid  (read_valid),
      .out_ready  (read_pop),
      .out_data   (read_job),
      .queue_count(read_count)
  );

  rga_fifo #(
      .DEPTH (FILL_JOB_DEPTH),
      .data_t(top_read_req_t)
  ) fill_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (built_valid && built_fill),
      .in_ready  (),
      .in_data   (built_job),
      .out_valid (fill_valid),
      .out_ready (fill_pop),
      .out_data  (fill_job),
      .fifo_count(fill_count)
  );

  // Port turns
  // The choice is kept while a job waits at the port, so its payload stays.
  logic prefer_fill_q;
  logic held_q;
  logic held_fill_q;
  logic take_fill;
  logic send;

  assign take_fill = held_q ? held_fill_q : (fill_valid && (prefer_fill_q || !read_valid));
  assign front_mem_read_valid = take_fill ? fill_valid : read_valid;
  assign front_mem_read = take_fill ? fill_job : read_job;
  assign send = front_mem_read_valid && mem_front_read_ready;
  assign read_pop = send && !take_fill;
  assign fill_pop = send && take_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_fill_q <= 1'b0;
      held_q <= 1'b0;
      held_fill_q <= 1'b0;
    end else begin
      held_q <= front_mem_read_valid && !mem_front_read_ready;
      held_fill_q <= take_fill;
      if (send) begin
        prefer_fill_q <= !take_fill;
      end
    end
  end

  assign jobs_top_idle = (fill_owed_q == '0) && (fill_count == '0) && (read_count == '0) &&
      !build_busy;

endmodule
