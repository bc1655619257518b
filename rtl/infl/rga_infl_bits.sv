// Deflate input ring: chunk bytes in, a 64-bit window at the read position out
module rga_infl_bits
  import rga_infl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    job_bits_clear,
    input  logic                                    in_bits_write,
    input  logic     [rga_pkg::DEC_BUS_BYTES*8-1:0] in_bits_data,
    input  logic     [                         6:0] in_bits_count,
    input  seg_t                                    in_bits_seg,
    input  logic                                    in_bits_seg_last,
    input  logic                                    in_bits_chunk_last,
    input  logic     [                         6:0] decode_bits_consume,
    input  logic     [                SEGMENTS-1:0] restart_bits_save,
    input  logic                                    restart_bits_save_prefix,
    input  logic                                    restart_bits_rewind,
    input  seg_t                                    restart_bits_seg,
    input  bit_pos_t                                restart_bits_read_pos,
    output window_t                                 bits_window,
    output bit_pos_t                                bits_read_pos,
    output bit_pos_t                                bits_avail,
    output logic                                    bits_room,
    output logic                                    bits_ended,
    output logic     [                SEGMENTS-1:0] bits_seg_end_valid,
    output bit_pos_t [                SEGMENTS-1:0] bits_seg_end_pos
);

  byte_t [RING_BYTES-1:0] ring;
  byte_pos_t write_pos;
  byte_pos_t write_next;
  byte_pos_t used_bytes;
  bit_pos_t write_bit_pos;
  byte_t [WINDOW_BYTES-1:0] window_bytes;
  logic [WINDOW_BITS+6:0] window_wide;
  byte_t [SAVED_BYTES-1:0] saved[SEGMENTS-1];
  byte_t [SAVED_BYTES-1:0] rewind_bytes;
  byte_pos_t rewind_write_pos;
  logic [RING_INDEX_WIDTH-1:0] rewind_base;

  assign rewind_write_pos = byte_pos_t'(bits_seg_end_pos[restart_bits_seg-1'b1] >> 3);
  assign rewind_base = restart_bits_read_pos[RING_INDEX_WIDTH+2:3];
  assign rewind_bytes = saved[restart_bits_seg-1'b1];

  assign write_next = write_pos + byte_pos_t'(in_bits_count);
  assign write_bit_pos = {write_pos, 3'b000};
  assign used_bytes = write_pos - byte_pos_t'(bits_read_pos >> 3);
  assign bits_room = used_bytes <= byte_pos_t'(RING_BYTES - BEAT_BYTES);
  assign bits_avail = write_bit_pos - bits_read_pos;

  // Ring write. A rewind writes back the bytes saved at the checkpoint,
  // because their slots may hold later bytes by now.
  always_ff @(posedge clk) begin
    if (in_bits_write) begin
      for (int unsigned slot = 0; slot < RING_BYTES; slot++) begin
        logic [RING_INDEX_WIDTH-1:0] offset;
        offset = RING_INDEX_WIDTH'(slot) - RING_INDEX_WIDTH'(write_pos);
        if (7'(offset) < in_bits_count) begin
          ring[slot] <= in_bits_data[8*offset[5:0]+:8];
        end
      end
    end
    if (restart_bits_rewind) begin
      for (int unsigned slot = 0; slot < RING_BYTES; slot++) begin
        logic [RING_INDEX_WIDTH-1:0] offset;
        offset = RING_INDEX_WIDTH'(slot) - rewind_base;
        if (32'(offset) < SAVED_BYTES) begin
          ring[slot] <= rewind_bytes[offset[3:0]];
        end
      end
    end
  end

  // Bytes from the checkpoint of each boundary on: the window's bytes, or
  // the chunk's first bytes for a checkpoint in the header prefix
  always_ff @(posedge clk) begin
    for (int unsigned boundary = 1; boundary < SEGMENTS; boundary++) begin
      if (restart_bits_save[boundary]) begin
        for (int unsigned index = 0; index < SAVED_BYTES; index++) begin
          saved[boundary-1][index] <= restart_bits_save_prefix ? ring[index] : window_bytes[index];
        end
      end
    end
  end

  // Positions and segment ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos <= '0;
      bits_read_pos <= '0;
      bits_ended <= 1'b0;
      bits_seg_end_valid <= '0;
      bits_seg_end_pos <= '0;
    end else if (job_bits_clear) begin
      write_pos <= '0;
      bits_read_pos <= '0;
      bits_ended <= 1'b0;
      bits_seg_end_valid <= '0;
      bits_seg_end_pos <= '0;
    end else begin
      if (in_bits_write) begin
        write_pos <= write_next;
        if (in_bits_chunk_last) begin
          bits_ended <= 1'b1;
        end
        if (in_bits_seg_last || in_bits_chunk_last) begin
          bits_seg_end_valid[in_bits_seg] <= 1'b1;
          bits_seg_end_pos[in_bits_seg]   <= {write_next, 3'b000};
        end
      end
      if (decode_bits_consume != '0) begin
        bits_read_pos <= bits_read_pos + bit_pos_t'(decode_bits_consume);
      end
      if (restart_bits_rewind) begin
        write_pos <= rewind_write_pos;
        bits_read_pos <= restart_bits_read_pos;
        bits_ended <= 1'b0;
        for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
          if (seg >= 32'(restart_bits_seg)) begin
            bits_seg_end_valid[seg] <= 1'b0;
          end
        end
      end
    end
  end

  // Window: nine bytes from the read byte, then the bit offset
  always_comb begin
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      window_bytes[index] = ring[RING_INDEX_WIDTH'(bits_read_pos[BIT_POS_WIDTH-1:3]) +
                                 RING_INDEX_WIDTH'(index)];
    end
    window_wide = {window_bytes[WINDOW_BYTES-1][6:0], window_bytes[WINDOW_BYTES-2:0]};
    bits_window = window_wide[WINDOW_BITS-1:0];
    for (int unsigned offset = 1; offset < 8; offset++) begin
      if (bits_read_pos[2:0] == 3'(offset)) begin
        bits_window = window_wide[offset+:WINDOW_BITS];
      end
    end
  end

endmodule
