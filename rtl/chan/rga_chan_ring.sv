// Return ring for one read class. Slots are taken in issue order and the
// slot index is the stripe tag, so responses that come back out of order
// land in place and leave in issue order, which is stripe order per job.
// A slot is handed back once its beat has been read out of the RAM.
module rga_chan_ring
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned JOBS = 4,
    parameter type job_t = logic [7:0],
    localparam int unsigned SLOT_WIDTH = $clog2(SLOTS),
    localparam int unsigned COUNT_WIDTH = $clog2(SLOTS + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           arb_ring_job_valid,
    output logic                           arb_ring_job_ready,
    input  job_t                           arb_ring_job,
    output logic                           ring_arb_slot_free,
    output logic         [ SLOT_WIDTH-1:0] ring_arb_slot,
    input  logic                           arb_ring_take,
    input  logic                           arb_ring_first,
    input  logic                           arb_ring_last,
    input  logic                           port_ring_rsp_valid,
    input  logic         [ SLOT_WIDTH-1:0] port_ring_rsp_slot,
    input  stripe_data_t                   port_ring_rsp_data,
    output logic                           ring_out_valid,
    input  logic                           ring_out_ready,
    output stripe_beat_t                   ring_out_beat,
    output job_t                           ring_out_job,
    output logic                           ring_out_whole,
    output logic         [COUNT_WIDTH-1:0] ring_used
);

  localparam int unsigned OUT_DEPTH = 3;

  typedef struct packed {
    stripe_beat_t beat;
    job_t job;
  } ring_beat_t;

  logic [SLOT_WIDTH-1:0] tail_q;
  logic [SLOT_WIDTH-1:0] read_q;
  logic [COUNT_WIDTH-1:0] used_q;
  logic [SLOTS-1:0] arrived_q;
  logic [SLOTS-1:0] first_q;
  logic [SLOTS-1:0] last_q;
  logic read_pending_q;
  logic first_read_q;
  logic last_read_q;
  job_t job_read_q;

  logic ram_read;
  stripe_data_t ram_rdata;
  logic job_out_valid;
  job_t job_head;
  logic [1:0] out_count;
  logic out_in_ready;
  ring_beat_t out_in;
  ring_beat_t out_head;

  // Slot allocation
  assign ring_arb_slot_free = (used_q != COUNT_WIDTH'(SLOTS));
  assign ring_arb_slot = tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (arb_ring_take) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (arb_ring_take != ram_read) begin
      used_q <= arb_ring_take ? used_q + 1'b1 : used_q - 1'b1;
    end
  end

  // Per-slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      last_q  <= '0;
    end else if (arb_ring_take) begin
      first_q[tail_q] <= arb_ring_first;
      last_q[tail_q]  <= arb_ring_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (port_ring_rsp_valid && (port_ring_rsp_slot == SLOT_WIDTH'(slot))) begin
          arrived_q[slot] <= 1'b1;
        end else if (ram_read && (read_q == SLOT_WIDTH'(slot))) begin
          arrived_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Beat storage
  rga_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(STRIPE_BITS)
  ) beat_ram (
      .clk(clk),
      .ram_read(ram_read),
      .ram_read_addr(read_q),
      .ram_rdata(ram_rdata),
      .ram_write(port_ring_rsp_valid),
      .ram_write_addr(port_ring_rsp_slot),
      .ram_wdata(port_ring_rsp_data)
  );

  // Jobs in issue order
  rga_fifo #(
      .DEPTH (JOBS),
      .data_t(job_t)
  ) job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arb_ring_job_valid),
      .in_ready(arb_ring_job_ready),
      .in_data(arb_ring_job),
      .out_valid(job_out_valid),
      .out_ready(ram_read && last_q[read_q]),
      .out_data(job_head),
      .fifo_count()
  );

  // Read-out, one beat per cycle while the output has room
  assign ram_read = (used_q != '0) && arrived_q[read_q] && job_out_valid &&
      (({1'b0, out_count} + 3'(read_pending_q)) < 3'(OUT_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (ram_read) begin
      read_q <= read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_read_q <= 1'b0;
      last_read_q  <= 1'b0;
      job_read_q   <= '0;
    end else if (ram_read) begin
      first_read_q <= first_q[read_q];
      last_read_q  <= last_q[read_q];
      job_read_q   <= job_head;
    end
  end

  assign out_in.beat.data = ram_rdata;
  assign out_in.beat.first = first_read_q;
  assign out_in.beat.last = last_read_q;
  assign out_in.job = job_read_q;

  rga_fifo #(
      .DEPTH (OUT_DEPTH),
      .data_t(ring_beat_t)
  ) out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending_q),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .out_valid(ring_out_valid),
      .out_ready(ring_out_ready),
      .out_data(out_head),
      .fifo_count(out_count)
  );

  assign ring_out_beat = out_head.beat;
  assign ring_out_job  = out_head.job;

  // Whole job at the output: either its last beat has left the RAM already,
  // or every slot from the read pointer up to its last one has arrived. The
  // first holds while any last beat waits behind the RAM, because the first
  // of them belongs to the job at the output. The second is registered and
  // is only used when the first is false, so the read pointer was inside
  // that job in the cycle before.
  localparam int unsigned LAST_COUNT_WIDTH = $clog2(OUT_DEPTH + 2);

  logic [LAST_COUNT_WIDTH-1:0] lasts_out_q;
  logic last_read;
  logic last_leave;
  logic [2*SLOTS-1:0] arrived_twice;
  logic [2*SLOTS-1:0] last_twice;
  logic [SLOTS-1:0] arrived_from_read;
  logic [SLOTS-1:0] last_from_read;
  logic [SLOTS-1:0] arrived_run;
  logic job_arrived_q;

  assign last_read  = ram_read && last_q[read_q];
  assign last_leave = ring_out_valid && ring_out_ready && out_head.beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lasts_out_q <= '0;
    end else if (last_read != last_leave) begin
      lasts_out_q <= last_read ? lasts_out_q + 1'b1 : lasts_out_q - 1'b1;
    end
  end

  // Slots rotated to start at the read pointer, and the run of arrived
  // slots from there
  assign arrived_twice = {arrived_q, arrived_q};
  assign last_twice = {last_q, last_q};
  assign arrived_from_read = arrived_twice[{1'b0, read_q}+:SLOTS];
  assign last_from_read = last_twice[{1'b0, read_q}+:SLOTS];
  assign arrived_run = arrived_from_read & ~(arrived_from_read + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_arrived_q <= 1'b0;
    end else begin
      job_arrived_q <= |(arrived_run & last_from_read);
    end
  end

  assign ring_out_whole = (lasts_out_q != '0) || job_arrived_q;
  assign ring_used = used_q;

endmodule
