// Serializer output ring: variable-size packets in, 16-byte chunk beats out
// Packets are written at the write count and beats are read from the read count,
// both kept modulo twice the ring size so that a full ring and an empty one differ.
// A chunk end is queued as the write count after its last byte, and a beat carries
// 16 bytes unless the oldest queued chunk end falls inside it. The scan pipeline runs
// only while the ring has room for a full packet and one more chunk end, and that
// flag is registered to keep the ring off the pipeline enable path.
module rga_enc_ring
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pack_ring_valid,
    input  logic        [    PACKET_BYTES*8-1:0] pack_ring_data,
    input  logic        [PACKET_COUNT_WIDTH-1:0] pack_ring_count,
    input  byte_flags_t                          pack_ring_flags,
    output logic                                 ring_scan_room,
    output logic                                 ring_out_valid,
    input  logic                                 ring_out_ready,
    output chunk_beat_t                          ring_out_beat
);

  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_COUNT_WIDTH = $clog2(END_DEPTH + 1);

  typedef struct packed {
    logic [RING_FILL_WIDTH-1:0] end_count;
    logic page_last;
  } chunk_end_t;

  logic [RING_BYTES-1:0][7:0] ring_data_q;
  logic [RING_FILL_WIDTH-1:0] write_count_q;
  logic [RING_FILL_WIDTH-1:0] read_count_q;
  logic [RING_FILL_WIDTH-1:0] fill;
  logic [RING_FILL_WIDTH-1:0] write_count_next;
  logic push;
  logic pop;

  assign push = ring_scan_room && pack_ring_valid;
  assign fill = write_count_q - read_count_q;
  assign write_count_next = write_count_q + RING_FILL_WIDTH'(pack_ring_count);

  // Packet insert
  always_ff @(posedge clk) begin
    for (int index = 0; index < RING_BYTES; index++) begin
      logic [RING_PTR_WIDTH-1:0] position;
      position = RING_PTR_WIDTH'(index) - write_count_q[RING_PTR_WIDTH-1:0];
      if (push && (RING_FILL_WIDTH'(position) < RING_FILL_WIDTH'(pack_ring_count))) begin
        ring_data_q[index] <= pack_ring_data[8*position[PACKET_COUNT_WIDTH-2:0]+:8];
      end
    end
  end

  // Chunk ends
  logic end_push;
  logic end_pop;
  logic end_in_ready;
  logic end_valid;
  chunk_end_t end_in;
  chunk_end_t end_head;
  logic [END_COUNT_WIDTH-1:0] end_count;
  logic [END_COUNT_WIDTH-1:0] end_count_next;

  assign end_push = push && pack_ring_flags.chunk_last;
  assign end_in.end_count = write_count_next;
  assign end_in.page_last = pack_ring_flags.page_last;

  rga_fifo #(
      .DEPTH (END_DEPTH),
      .data_t(chunk_end_t)
  ) end_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (end_push),
      .in_ready  (end_in_ready),
      .in_data   (end_in),
      .out_valid (end_valid),
      .out_ready (end_pop),
      .out_data  (end_head),
      .fifo_count(end_count)
  );

  // Output beat
  logic [RING_FILL_WIDTH-1:0] end_distance;
  logic end_inside;
  logic [OUT_COUNT_WIDTH-1:0] beat_count;

  assign end_distance = end_head.end_count - read_count_q;
  assign end_inside = end_valid && (end_distance <= RING_FILL_WIDTH'(OUT_BEAT_BYTES));
  assign beat_count = end_inside ? OUT_COUNT_WIDTH'(end_distance) :
      OUT_COUNT_WIDTH'(OUT_BEAT_BYTES);
  assign ring_out_valid = end_valid || (fill >= RING_FILL_WIDTH'(OUT_BEAT_BYTES));
  assign pop = ring_out_valid && ring_out_ready;
  assign end_pop = pop && end_inside;

  always_comb begin
    ring_out_beat.data = '0;
    for (int index = 0; index < OUT_BEAT_BYTES; index++) begin
      if (OUT_COUNT_WIDTH'(index) < beat_count) begin
        ring_out_beat.data[8*index+:8] =
            ring_data_q[read_count_q[RING_PTR_WIDTH-1:0]+RING_PTR_WIDTH'(index)];
      end
    end
    ring_out_beat.count = beat_count;
    ring_out_beat.chunk_last = end_inside;
    ring_out_beat.page_last = end_inside && end_head.page_last;
  end

  // Counts and room
  logic [RING_FILL_WIDTH-1:0] fill_next;

  always_comb begin
    fill_next = fill;
    if (push) begin
      fill_next = fill_next + RING_FILL_WIDTH'(pack_ring_count);
    end
    if (pop) begin
      fill_next = fill_next - RING_FILL_WIDTH'(beat_count);
    end
    end_count_next = end_count + END_COUNT_WIDTH'(end_push) - END_COUNT_WIDTH'(end_pop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q  <= '0;
      read_count_q   <= '0;
      ring_scan_room <= 1'b0;
    end else begin
      if (push) begin
        write_count_q <= write_count_next;
      end
      if (pop) begin
        read_count_q <= read_count_q + RING_FILL_WIDTH'(beat_count);
      end
      ring_scan_room <= (fill_next <= RING_FILL_WIDTH'(RING_BYTES - PACKET_BYTES)) &&
          (end_count_next < END_COUNT_WIDTH'(END_DEPTH));
    end
  end

endmodule
