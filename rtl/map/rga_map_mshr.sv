// Miss handling of the map cache: MSHRs, their waiter lists and the replay of waiters
//
// A request that misses at stage B takes the lowest free MSHR, and later
// requests of the same line link behind it as waiters. The fetched line (from
// the walker or the write-back buffer) waits in the line RAM until its
// install passes the pipeline, and then the waiters are read back one per
// cycle for replay through stage A, in arrival order.
module rga_map_mshr
  import rga_pkg::*;
  import rga_map_pkg::*;
#(
    parameter int unsigned SUBS = 4,
    localparam int unsigned SUB_BITS = $clog2(SUBS),
    localparam int unsigned MSHR_COUNT_WIDTH = $clog2(MAP_MSHRS + 1),
    localparam int unsigned WAITER_COUNT_WIDTH = $clog2(MAP_WAITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Free slots for the request at stage B
    output mshr_t mshr_map_free_mshr,
    input  logic  map_mshr_request_in_b,
    output logic  mshr_map_credit,

    // Stage B: a new MSHR, or a waiter behind an existing one
    input logic         map_mshr_alloc_b,
    input logic         map_mshr_alloc_walk_b,
    input logic         map_mshr_alloc_wb_b,
    input line_number_t map_mshr_line_b,
    input logic         map_mshr_attach_b,
    input mshr_t        map_mshr_attach_index_b,
    input map_req_t     map_mshr_req_b,

    // MSHR state
    output logic         [  MAP_MSHRS-1:0] mshr_map_valid_q,
    output line_number_t [  MAP_MSHRS-1:0] mshr_map_line_q,
    output logic         [  MAP_MSHRS-1:0] mshr_map_walk_q,
    output logic         [  MAP_MSHRS-1:0] mshr_map_dirty_q,
    output logic         [MAP_WAITERS-1:0] mshr_map_waiter_valid_q,
    input  logic         [  MAP_MSHRS-1:0] walk_mshr_issued,

    // Fetched lines: a copy from the write-back buffer at stage C, or a walker fill
    input  logic      map_mshr_copy_c,
    input  mshr_t     map_mshr_copy_index_c,
    input  map_line_t map_mshr_copy_line_c,
    input  logic      walk_mshr_fill_valid,
    output logic      mshr_walk_fill_ready,
    input  mshr_t     walk_mshr_fill_mshr,
    input  map_line_t walk_mshr_fill_line,
    input  logic      walk_mshr_fill_error,
    output logic      mshr_map_line_write,
    output mshr_t     mshr_map_line_write_mshr,

    // Installs, in the order their lines arrived
    output logic         mshr_map_install_valid,
    output mshr_t        mshr_map_install_mshr,
    output line_number_t mshr_map_install_line,
    input  logic         map_mshr_install_go,
    output map_line_t    mshr_map_install_words,

    // Replay, started by the install at stage D
    input  logic     map_mshr_replay_start,
    input  mshr_t    map_mshr_replay_mshr,
    input  logic     map_mshr_replay_go,
    output logic     mshr_map_replay_active_q,
    output logic     mshr_map_replay_payload_q,
    output map_req_t mshr_map_replay_req,

    // Uncorrectable map-table stripes
    output logic       map_csr_error_valid,
    output map_error_t map_csr_error
);

  waiter_t [MAP_MSHRS-1:0] head_q;
  waiter_t [MAP_MSHRS-1:0] tail_q;
  waiter_t [MAP_WAITERS-1:0] next_q;
  waiter_t free_waiter;

  // Free slots, lowest first
  always_comb begin
    mshr_map_free_mshr = '0;
    free_waiter = '0;
    for (int mshr = MAP_MSHRS - 1; mshr >= 0; mshr--) begin
      if (!mshr_map_valid_q[mshr]) begin
        mshr_map_free_mshr = mshr_t'(mshr);
      end
    end
    for (int waiter = MAP_WAITERS - 1; waiter >= 0; waiter--) begin
      if (!mshr_map_waiter_valid_q[waiter]) begin
        free_waiter = waiter_t'(waiter);
      end
    end
  end

  logic [  MSHR_COUNT_WIDTH-1:0] mshr_free_count;
  logic [WAITER_COUNT_WIDTH-1:0] waiter_free_count;

  assign mshr_free_count = MSHR_COUNT_WIDTH'($countones(~mshr_map_valid_q));
  assign waiter_free_count = WAITER_COUNT_WIDTH'($countones(~mshr_map_waiter_valid_q));
  assign mshr_map_credit = (mshr_free_count > MSHR_COUNT_WIDTH'(map_mshr_request_in_b)) &&
      (waiter_free_count > WAITER_COUNT_WIDTH'(map_mshr_request_in_b));

  // Fetched lines wait here for their install
  map_line_t line_wdata;

  assign mshr_walk_fill_ready = !map_mshr_copy_c;
  assign mshr_map_line_write = map_mshr_copy_c || walk_mshr_fill_valid;
  assign mshr_map_line_write_mshr = map_mshr_copy_c ? map_mshr_copy_index_c : walk_mshr_fill_mshr;
  assign line_wdata = map_mshr_copy_c ? map_mshr_copy_line_c : walk_mshr_fill_line;

  rga_fifo #(
      .DEPTH (MAP_MSHRS),
      .data_t(mshr_t)
  ) install_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mshr_map_line_write),
      .in_ready  (),
      .in_data   (mshr_map_line_write_mshr),
      .out_valid (mshr_map_install_valid),
      .out_ready (map_mshr_install_go),
      .out_data  (mshr_map_install_mshr),
      .fifo_count()
  );

  assign mshr_map_install_line = mshr_map_line_q[mshr_map_install_mshr];

  rga_ram_1r1w #(
      .DEPTH(MAP_MSHRS),
      .WIDTH(MAP_LINE_BITS)
  ) line_ram (
      .clk           (clk),
      .ram_read      (map_mshr_install_go),
      .ram_read_addr (mshr_map_install_mshr),
      .ram_rdata     (mshr_map_install_words),
      .ram_write     (mshr_map_line_write),
      .ram_write_addr(mshr_map_line_write_mshr),
      .ram_wdata     (line_wdata)
  );

  // Waiting requests
  logic    waiter_alloc;
  logic    waiter_read;
  waiter_t waiter_read_index;
  mshr_t   replay_mshr_q;
  waiter_t replay_waiter_q;
  logic    replay_last;

  assign waiter_alloc = map_mshr_alloc_b || map_mshr_attach_b;

  rga_ram_1r1w #(
      .DEPTH(MAP_WAITERS),
      .WIDTH($bits(map_req_t))
  ) waiter_ram (
      .clk           (clk),
      .ram_read      (waiter_read),
      .ram_read_addr (waiter_read_index),
      .ram_rdata     (mshr_map_replay_req),
      .ram_write     (waiter_alloc),
      .ram_write_addr(free_waiter),
      .ram_wdata     (map_mshr_req_b)
  );

  // Replay engine
  assign replay_last = (replay_waiter_q == tail_q[replay_mshr_q]);
  assign waiter_read = map_mshr_replay_start || (map_mshr_replay_go && !replay_last);
  assign waiter_read_index = map_mshr_replay_start ? head_q[map_mshr_replay_mshr] :
      next_q[replay_waiter_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_map_replay_active_q  <= 1'b0;
      mshr_map_replay_payload_q <= 1'b0;
      replay_mshr_q             <= '0;
      replay_waiter_q           <= '0;
    end else if (map_mshr_replay_start) begin
      mshr_map_replay_active_q  <= 1'b1;
      mshr_map_replay_payload_q <= 1'b1;
      replay_mshr_q             <= map_mshr_replay_mshr;
      replay_waiter_q           <= head_q[map_mshr_replay_mshr];
    end else if (map_mshr_replay_go) begin
      if (replay_last) begin
        mshr_map_replay_active_q  <= 1'b0;
        mshr_map_replay_payload_q <= 1'b0;
      end else begin
        replay_waiter_q <= next_q[replay_waiter_q];
      end
    end
  end

  // MSHRs and waiter lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_map_valid_q        <= '0;
      mshr_map_walk_q         <= '0;
      mshr_map_dirty_q        <= '0;
      mshr_map_waiter_valid_q <= '0;
    end else begin
      mshr_map_walk_q <= mshr_map_walk_q & ~walk_mshr_issued;
      if (map_mshr_alloc_b) begin
        mshr_map_valid_q[mshr_map_free_mshr] <= 1'b1;
        mshr_map_walk_q[mshr_map_free_mshr]  <= map_mshr_alloc_walk_b;
        mshr_map_dirty_q[mshr_map_free_mshr] <= map_mshr_alloc_wb_b;
      end
      if (walk_mshr_fill_valid && mshr_walk_fill_ready) begin
        mshr_map_dirty_q[walk_mshr_fill_mshr] <= walk_mshr_fill_error;
      end
      if (waiter_alloc) begin
        mshr_map_waiter_valid_q[free_waiter] <= 1'b1;
      end
      if (map_mshr_replay_go) begin
        mshr_map_waiter_valid_q[replay_waiter_q] <= 1'b0;
        if (replay_last) begin
          mshr_map_valid_q[replay_mshr_q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_map_line_q <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      next_q          <= '0;
    end else begin
      if (map_mshr_alloc_b) begin
        mshr_map_line_q[mshr_map_free_mshr] <= map_mshr_line_b;
        head_q[mshr_map_free_mshr]          <= free_waiter;
        tail_q[mshr_map_free_mshr]          <= free_waiter;
      end
      if (map_mshr_attach_b) begin
        tail_q[map_mshr_attach_index_b]         <= free_waiter;
        next_q[tail_q[map_mshr_attach_index_b]] <= free_waiter;
      end
    end
  end

  // Error log
  logic fill_error_take;

  assign fill_error_take = walk_mshr_fill_valid && mshr_walk_fill_ready && walk_mshr_fill_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_csr_error_valid <= 1'b0;
    end else begin
      map_csr_error_valid <= fill_error_take;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_error_take) begin
      map_csr_error.sub  <= sub_t'(mshr_map_line_q[walk_mshr_fill_mshr][SUB_BITS-1:0]);
      map_csr_error.addr <= stripe_addr_t'(mshr_map_line_q[walk_mshr_fill_mshr]) >> SUB_BITS;
    end
  end

endmodule
