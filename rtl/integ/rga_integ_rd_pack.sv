// Read-side decoder packer. Pieces of segment data, still at their stripe
// lanes, are shifted down to lane zero and gathered into 64-byte beats for
// the decoder. A beat never mixes two segments, so a segment's tail goes
// out as a short beat with seg_last set, and the next segment waits for it.
module rga_integ_rd_pack
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            split_pack_valid,
    output logic            split_pack_ready,
    input  rd_piece_t       split_pack_piece,
    output logic            pack_dec_valid,
    input  logic            pack_dec_ready,
    output dec_beat_t       pack_dec_beat,
    output rd_route_t       pack_dec_route,
    output logic            pack_progress_valid,
    output logic      [6:0] pack_progress_count,
    output logic            pack_progress_chunk_last
);

  localparam int unsigned PACK_BITS = RD_PACK_BYTES * 8;

  // Piece register
  logic valid_s1;
  logic ready_s1;
  rd_piece_t piece_s1;
  stripe_data_t keep_s1;

  // Aligned piece
  logic valid_s2;
  logic ready_s2;
  stripe_data_t data_s2;
  logic [STRIPE_LANE_WIDTH-1:0] count_s2;
  seg_index_t seg_s2;
  logic seg_end_s2;
  logic chunk_end_s2;
  rd_route_t route_s2;

  // Accumulator
  logic [PACK_BITS-1:0] acc_q;
  logic [RD_PACK_FILL_WIDTH-1:0] fill_q;
  logic pend_end_q;
  logic pend_chunk_end_q;
  seg_index_t seg_q;
  rd_route_t route_q;

  logic full_beat;
  logic [RD_PACK_FILL_WIDTH-1:0] out_count;
  logic last_beat;
  logic transfer;
  logic [RD_PACK_FILL_WIDTH-1:0] fill_after;
  logic [PACK_BITS-1:0] acc_after;
  logic pend_after;
  logic take;

  assign ready_s1 = !valid_s1 || ready_s2;
  assign split_pack_ready = ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ready_s1) begin
      valid_s1 <= split_pack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s1 && split_pack_valid) begin
      piece_s1 <= split_pack_piece;
    end
  end

  // Shift to lane zero
  always_comb begin
    for (int lane = 0; lane < STRIPE_BYTES; lane++) begin
      keep_s1[lane*8+:8] = (STRIPE_LANE_WIDTH'(lane) < piece_s1.count) ? 8'hff : 8'h00;
    end
  end

  assign ready_s2 = !valid_s2 || take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (ready_s2) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s2 && valid_s1) begin
      data_s2      <= (piece_s1.data >> (8 * piece_s1.lo)) & keep_s1;
      count_s2     <= piece_s1.count;
      seg_s2       <= piece_s1.seg;
      seg_end_s2   <= piece_s1.seg_end;
      chunk_end_s2 <= piece_s1.chunk_end;
      route_s2     <= piece_s1.route;
    end
  end

  // Beat out
  assign full_beat = (fill_q >= RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));
  assign out_count = full_beat ? RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES) : fill_q;
  assign last_beat = pend_end_q && (fill_q <= RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));
  assign pack_dec_valid = full_beat || (pend_end_q && (fill_q != '0));
  assign transfer = pack_dec_valid && pack_dec_ready;

  assign pack_dec_beat.data = acc_q[DEC_BUS_BYTES*8-1:0];
  assign pack_dec_beat.count = 7'(out_count);
  assign pack_dec_beat.seg = seg_q;
  assign pack_dec_beat.seg_last = last_beat;
  assign pack_dec_beat.chunk_last = last_beat && pend_chunk_end_q;
  assign pack_dec_beat.restart = 1'b0;
  assign pack_dec_route = route_q;

  assign pack_progress_valid = transfer;
  assign pack_progress_count = 7'(out_count);
  assign pack_progress_chunk_last = last_beat && pend_chunk_end_q;

  // Room for the next piece once this cycle's beat has left
  assign fill_after = transfer ? fill_q - out_count : fill_q;
  assign acc_after = transfer ? acc_q >> (DEC_BUS_BYTES * 8) : acc_q;
  assign pend_after = pend_end_q && !(transfer && last_beat);
  assign take = valid_s2 && !pend_after && (fill_after < RD_PACK_FILL_WIDTH'(DEC_BUS_BYTES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q            <= '0;
      fill_q           <= '0;
      pend_end_q       <= 1'b0;
      pend_chunk_end_q <= 1'b0;
      seg_q            <= '0;
      route_q          <= '0;
    end else if (take) begin
      acc_q            <= acc_after | (PACK_BITS'(data_s2) << (8 * fill_after));
      fill_q           <= fill_after + RD_PACK_FILL_WIDTH'(count_s2);
      pend_end_q       <= seg_end_s2;
      pend_chunk_end_q <= chunk_end_s2;
      seg_q            <= seg_s2;
      route_q          <= route_s2;
    end else if (transfer) begin
      acc_q      <= acc_after;
      fill_q     <= fill_after;
      pend_end_q <= pend_after;
    end
  end

endmodule
