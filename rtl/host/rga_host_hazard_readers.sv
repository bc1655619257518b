// Reader bookkeeping of the hazard table. Every placed read or scrub step
// remembers its slot and generation so that its resolution can be counted
// off without a search, and a resolution that will read a slab registers
// in the current epoch. A failed reader's epoch moves to its poison request
// and is released only when that request has been applied or logged.
module rga_host_hazard_readers
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         top_reader_run,
    input  logic         lane_reader_read_place_h,
    input  reader_t      lane_reader_read_id_h,
    input  slot_t        lane_reader_read_slot_h,
    input  logic         lane_reader_read_generation_h,
    input  logic         lane_reader_scrub_place_h,
    input  slot_t        lane_reader_scrub_slot_h,
    input  logic         lane_reader_scrub_generation_h,
    input  logic         map_haz_resolve_valid_b,
    input  haz_resolve_t map_haz_resolve_b,
    input  logic         map_haz_resolve_valid,
    output logic         haz_map_resolve_ready,
    input  haz_resolve_t map_haz_resolve,
    output logic         reader_slot_done_valid_b,
    output slot_t        reader_slot_done_b,
    output logic         reader_slot_done_generation_b,
    output logic         reader_slot_done_valid_m,
    output slot_t        reader_slot_done_m,
    output logic         reader_slot_done_generation_m,
    input  logic         read_haz_leave_valid,
    input  reader_t      read_haz_leave,
    input  logic         poison_reader_take_h,
    input  reader_t      poison_reader_take_id_h,
    output logic         reader_poison_held_h,
    output epoch_t       reader_poison_epoch_h,
    input  logic         poison_reader_release_valid,
    output logic         poison_reader_release_ready,
    input  epoch_t       poison_reader_release_epoch,
    output logic         reader_alloc_enter,
    input  epoch_t       alloc_reader_epoch,
    output logic         reader_alloc_leave,
    output epoch_t       reader_alloc_leave_epoch,
    output logic         reader_top_scrub,
    output logic         reader_top_busy
);

  slot_t slot_q[READERS];
  logic generation_q[READERS];
  epoch_t epoch_q[READERS];
  logic [READERS-1:0] pending_q;
  logic [READERS-1:0] registered_q;

  logic resolve_fire_b;
  logic resolve_fire_m;
  logic enter_b;
  logic enter_m;
  logic leave_fire;
  logic release_fire;
  logic take_fire;

  // Resolutions
  // The B port is always taken. The MSHR port waits only when both would
  // register in one cycle, because the epoch port takes one reader a cycle.
  assign resolve_fire_b = top_reader_run && map_haz_resolve_valid_b;
  assign haz_map_resolve_ready = top_reader_run &&
      !(map_haz_resolve_valid_b && map_haz_resolve_b.stored);
  assign resolve_fire_m = map_haz_resolve_valid && haz_map_resolve_ready;
  assign enter_b = resolve_fire_b && map_haz_resolve_b.stored;
  assign enter_m = resolve_fire_m && map_haz_resolve.stored;
  assign reader_alloc_enter = enter_b || enter_m;

  assign reader_slot_done_valid_b = resolve_fire_b;
  assign reader_slot_done_b = slot_q[map_haz_resolve_b.reader];
  assign reader_slot_done_generation_b = generation_q[map_haz_resolve_b.reader];
  assign reader_slot_done_valid_m = resolve_fire_m;
  assign reader_slot_done_m = slot_q[map_haz_resolve.reader];
  assign reader_slot_done_generation_m = generation_q[map_haz_resolve.reader];

  // Poison transfer
  // A poison request takes over its reader's registration when it is
  // placed, so the reader's own leave is ignored from then on. The leave
  // may not come in the same cycle, which keeps the op lane off the leave
  // path.
  assign take_fire = poison_reader_take_h && registered_q[poison_reader_take_id_h];
  assign reader_poison_held_h = take_fire;
  assign reader_poison_epoch_h = epoch_q[poison_reader_take_id_h];

  // Leaves
  assign leave_fire = read_haz_leave_valid && registered_q[read_haz_leave];
  assign release_fire = poison_reader_release_valid && !leave_fire;
  assign poison_reader_release_ready = !leave_fire;
  assign reader_alloc_leave = leave_fire || release_fire;
  assign reader_alloc_leave_epoch = leave_fire ? epoch_q[read_haz_leave] :
      poison_reader_release_epoch;

  // Slot and generation of each placed reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < READERS; index++) begin
        slot_q[index] <= '0;
        generation_q[index] <= 1'b0;
      end
    end else begin
      if (lane_reader_read_place_h) begin
        slot_q[lane_reader_read_id_h] <= lane_reader_read_slot_h;
        generation_q[lane_reader_read_id_h] <= lane_reader_read_generation_h;
      end
      if (lane_reader_scrub_place_h) begin
        slot_q[SCRUB_READER] <= lane_reader_scrub_slot_h;
        generation_q[SCRUB_READER] <= lane_reader_scrub_generation_h;
      end
    end
  end

  // Epoch of each registered reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < READERS; index++) begin
        epoch_q[index] <= '0;
      end
    end else begin
      if (enter_b) begin
        epoch_q[map_haz_resolve_b.reader] <= alloc_reader_epoch;
      end
      if (enter_m) begin
        epoch_q[map_haz_resolve.reader] <= alloc_reader_epoch;
      end
    end
  end

  // Pending and registered flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      registered_q <= '0;
    end else begin
      for (int index = 0; index < READERS; index++) begin
        if ((lane_reader_read_place_h && (lane_reader_read_id_h == reader_t'(index))) ||
            (lane_reader_scrub_place_h && (SCRUB_READER == reader_t'(index)))) begin
          pending_q[index] <= 1'b1;
        end else if ((resolve_fire_b && (map_haz_resolve_b.reader == reader_t'(index))) ||
                     (resolve_fire_m && (map_haz_resolve.reader == reader_t'(index)))) begin
          pending_q[index] <= 1'b0;
        end

        if ((enter_b && (map_haz_resolve_b.reader == reader_t'(index))) ||
            (enter_m && (map_haz_resolve.reader == reader_t'(index)))) begin
          registered_q[index] <= 1'b1;
        end else if ((take_fire && (poison_reader_take_id_h == reader_t'(index))) ||
                     (leave_fire && (read_haz_leave == reader_t'(index)))) begin
          registered_q[index] <= 1'b0;
        end
      end
    end
  end

  assign reader_top_scrub = pending_q[SCRUB_READER] || registered_q[SCRUB_READER];
  assign reader_top_busy  = (pending_q != '0) || (registered_q != '0);

endmodule
