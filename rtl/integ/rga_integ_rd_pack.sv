// Read-side decoder packer. Each splitter cycle hands over one stripe with up
// to two data parts, the tail of one segment and the head of the next. We
// shift both to lane zero and append them to two accumulators that take
// segments in turn, so one can drain a segment's short tail beat while the
// other already gathers the next segment. A beat never mixes two segments.
module rga_integ_rd_pack
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            split_pack_valid,
    output logic            split_pack_ready,
    input  rd_split_t       split_pack_split,
    output logic            pack_dec_valid,
    input  logic            pack_dec_ready,
    output dec_beat_t       pack_dec_beat,
    output rd_route_t       pack_dec_route,
    output logic            pack_progress_valid,
    output logic      [6:0] pack_progress_count,
    output logic            pack_progress_chunk_last
);

  localparam int unsigned PACK_BITS = RD_PACK_BYTES * 8;
  localparam int unsigned ACCS = 2;

  typedef struct packed {
    logic [RD_PACK_FILL_WIDTH-1:0] fill;
    logic seg_end;
    logic chunk_end;
    seg_index_t seg;
    rd_route_t route;
  } acc_state_t;

  typedef struct packed {
    logic [STRIPE_LANE_WIDTH-1:0] count;
    seg_index_t seg;
    logic seg_end;
    logic chunk_end;
  } aligned_part_t;

  // Split queue
  logic split_valid;
  logic split_pop;
  rd_split_t split;
  stripe_data_t first_keep;
  stripe_data_t second_keep;

  // Aligned parts
  logic valid_s2;
  logic ready_s2;
  stripe_data_t first_data_s2;
  stripe_data_t second_data_s2;
  aligned_part_t first_s2;
  aligned_part_t second_s2;
  rd_route_t route_s2;

  // Accumulators
  logic [ACCS-1:0][PACK_BITS-1:0] acc_data_q;
  acc_state_t [ACCS-1:0] acc_q;
  logic in_sel_q;
  logic out_sel_q;

  logic [DEC_BUS_BYTES*8-1:0] head_data;
  acc_state_t head;
  logic full_beat;
  logic [RD_PACK_FILL_WIDTH-1:0] out_count;
  logic last_beat;
  logic transfer;

  logic [ACCS-1:0] drain;
  logic [ACCS-1:0][RD_PACK_FILL_WIDTH-1:0] fill_after;
  logic [ACCS-1:0][PACK_BITS-1:0] data_after;
  logic [ACCS-1:0] end_after;
  logic [ACCS-1:0] room;
  logic first_valid;
  logic second_valid;
  logic first_target;
  logic second_target;
  logic take;
  logic [ACCS-1:0] append;
  logic [ACCS-1:0] append_second;
  logic [ACCS-1:0][PACK_BITS-1:0] keep_below;

  rga_fifo #(
      .DEPTH (RD_SPLIT_DEPTH),
      .data_t(rd_split_t)
  ) split_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(split_pack_valid),
      .in_ready(split_pack_ready),
      .in_data(split_pack_split),
      .out_valid(split_valid),
      .out_ready(split_pop),
      .out_data(split),
      .fifo_count()
  );

  // Shift both parts to lane zero
  always_comb begin
    for (int lane = 0; lane < STRIPE_BYTES; lane++) begin
      first_keep[lane*8+:8]  = (STRIPE_LANE_WIDTH'(lane) < split.first.count) ? 8'hff : 8'h00;
      second_keep[lane*8+:8] = (STRIPE_LANE_WIDTH'(lane) < split.second.count) ? 8'hff : 8'h00;
    end
  end

  assign ready_s2  = !valid_s2 || take;
  assign split_pop = ready_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (ready_s2) begin
      valid_s2 <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s2 && split_valid) begin
      first_data_s2 <= (split.data >> (8 * split.first.lo)) & first_keep;
      second_data_s2 <= (split.data >> (8 * split.second.lo)) & second_keep;
      first_s2 <= '{
          count: split.first.count,
          seg: split.first.seg,
          seg_end: split.first.seg_end,
          chunk_end: split.first.chunk_end
      };
      second_s2 <= '{
          count: split.second.count,
          seg: split.second.seg,
          seg_end: split.second.seg_end,
          chunk_end: split.second.chunk_end
      };
      route_s2 <= split.route;
    end
  end

  // Beat out of the head accumulator
  assign head_data = acc_data_q[out_sel_q][DEC_BUS_BYTES*8-1:0];
  assign head = acc_q[out_sel_q];
  assign full_beat = (head.fill >= RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));
  assign out_count = full_beat ? RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES) : head.fill;
  assign last_beat = head.seg_end && (head.fill <= RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));
  assign pack_dec_valid = full_beat || (head.seg_end && (head.fill != '0));
  assign transfer = pack_dec_valid && pack_dec_ready;

  assign pack_dec_beat.data = head_data;
  assign pack_dec_beat.count = 7'(out_count);
  assign pack_dec_beat.seg = head.seg;
  assign pack_dec_beat.seg_last = last_beat;
  assign pack_dec_beat.chunk_last = last_beat && head.chunk_end;
  assign pack_dec_beat.restart = 1'b0;
  assign pack_dec_route = head.route;

  assign pack_progress_valid = transfer;
  assign pack_progress_count = 7'(out_count);
  assign pack_progress_chunk_last = last_beat && head.chunk_end;

  // Accumulator state once this cycle's beat has left
  always_comb begin
    for (int index = 0; index < ACCS; index++) begin
      drain[index] = transfer && (out_sel_q == 1'(index));
      fill_after[index] = drain[index] ? acc_q[index].fill - out_count : acc_q[index].fill;
      data_after[index] = drain[index] ? acc_data_q[index] >> (DEC_BUS_BYTES * 8) :
          acc_data_q[index];
      end_after[index] = acc_q[index].seg_end && !(drain[index] && last_beat);
      room[index] = !end_after[index] && (fill_after[index] <= RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));
      for (int lane = 0; lane < RD_PACK_BYTES; lane++) begin
        keep_below[index][lane*8+:8] = (RD_PACK_FILL_WIDTH'(lane) < fill_after[index]) ? 8'hff :
            8'h00;
      end
    end
  end

  // The second part goes to the other accumulator when the first part ends
  // its segment, and an accumulator takes a new segment only once empty
  assign first_valid = (first_s2.count != '0);
  assign second_valid = (second_s2.count != '0);
  assign first_target = in_sel_q;
  assign second_target = in_sel_q ^ (first_valid && first_s2.seg_end);
  assign take = valid_s2 && (!first_valid || room[first_target]) &&
      (!second_valid || room[second_target]);

  always_comb begin
    for (int index = 0; index < ACCS; index++) begin
      append_second[index] = second_valid && (second_target == 1'(index)) &&
          !(first_valid && (first_target == 1'(index)));
      append[index] = take && ((first_valid && (first_target == 1'(index))) ||
                               append_second[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q     <= '0;
      in_sel_q  <= 1'b0;
      out_sel_q <= 1'b0;
    end else begin
      for (int index = 0; index < ACCS; index++) begin
        if (append[index]) begin
          acc_q[index].fill <= fill_after[index] +
              RD_PACK_FILL_WIDTH'(append_second[index] ? second_s2.count : first_s2.count);
          acc_q[index].seg_end <= append_second[index] ? second_s2.seg_end : first_s2.seg_end;
          acc_q[index].chunk_end <= append_second[index] ? second_s2.chunk_end : first_s2.chunk_end;
          acc_q[index].seg <= append_second[index] ? second_s2.seg : first_s2.seg;
          acc_q[index].route <= route_s2;
        end else if (drain[index]) begin
          acc_q[index].fill    <= fill_after[index];
          acc_q[index].seg_end <= end_after[index];
        end
      end
      if (take) begin
        in_sel_q <= in_sel_q ^ (first_valid && first_s2.seg_end) ^
            (second_valid && second_s2.seg_end);
      end
      if (transfer && last_beat) begin
        out_sel_q <= !out_sel_q;
      end
    end
  end

  // Bytes past the fill level are masked off, so stale data never leaks
  always_ff @(posedge clk) begin
    for (int index = 0; index < ACCS; index++) begin
      if (append[index]) begin
        acc_data_q[index] <= (data_after[index] & keep_below[index]) |
            (PACK_BITS'(append_second[index] ? second_data_s2 : first_data_s2) <<
             (8 * fill_after[index]));
      end else if (drain[index]) begin
        acc_data_q[index] <= data_after[index];
      end
    end
  end

endmodule
