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
    input  logic                                    restart_bits_capture,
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
  byte_t [SAVED_BYTES-1:0] capture_d1;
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

  // Beat rotated to the write position, so that every slot takes the byte
  // at its own index modulo the beat
  byte_t [BEAT_BYTES-1:0] beat_rotated;

  always_comb begin
    logic [BEAT_BYTES*8-1:0] rotated;
    rotated = in_bits_data;
    for (int unsigned stage = 0; stage < $clog2(BEAT_BYTES); stage++) begin
      if (write_pos[stage]) begin
        rotated = (BEAT_BYTES * 8)'({rotated, rotated} >> (BEAT_BYTES * 8 - 8 * (1 << stage)));
      end
    end
    beat_rotated = rotated;
  end

  // Saved bytes rotated the same way to the rewind position
  localparam int unsigned REWIND_SPAN = 16;

  byte_t [REWIND_SPAN-1:0] rewind_rotated;

  always_comb begin
    logic [REWIND_SPAN*8-1:0] rotated;
    rotated = (REWIND_SPAN * 8)'(rewind_bytes);
    for (int unsigned stage = 0; stage < $clog2(REWIND_SPAN); stage++) begin
      if (rewind_base[stage]) begin
        rotated = (REWIND_SPAN * 8)'({rotated, rotated} >> (REWIND_SPAN * 8 - 8 * (1 << stage)));
      end
    end
    rewind_rotated = rotated;
  end

  // Ring write. A rewind writes back the bytes saved at the checkpoint,
  // because their slots may hold later bytes by now.
  always_ff @(posedge clk) begin
    if (in_bits_write) begin
      for (int unsigned slot = 0; slot < RING_BYTES; slot++) begin
        logic [RING_INDEX_WIDTH-1:0] offset;
        offset = RING_INDEX_WIDTH'(slot) - RING_INDEX_WIDTH'(write_pos);
        if (7'(offset) < in_bits_count) begin
          ring[slot] <= beat_rotated[slot%BEAT_BYTES];
        end
      end
    end
    if (restart_bits_rewind) begin
      for (int unsigned slot = 0; slot < RING_BYTES; slot++) begin
        logic [RING_INDEX_WIDTH-1:0] offset;
        offset = RING_INDEX_WIDTH'(slot) - rewind_base;
        if (32'(offset) < SAVED_BYTES) begin
          ring[slot] <= rewind_rotated[slot%REWIND_SPAN];
        end
      end
    end
  end

  // Bytes from the checkpoint of each boundary on: the window's bytes, or
  // the chunk's first bytes for a checkpoint in the header prefix. They are
  // taken at every step and kept a cycle later for the step that crossed.
  always_ff @(posedge clk) begin
    if (restart_bits_capture) begin
      for (int unsigned index = 0; index < SAVED_BYTES; index++) begin
        capture_d1[index] <= restart_bits_save_prefix ? ring[index] : window_bytes[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned boundary = 1; boundary < SEGMENTS; boundary++) begin
      if (restart_bits_save[boundary]) begin
        saved[boundary-1] <= capture_d1;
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

  // Window: the two 8-byte ring words that hold the nine bytes from the read
  // byte, then the byte and bit offsets
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned RING_WORDS = RING_BYTES / WORD_BYTES;
  localparam int unsigned WORD_INDEX_WIDTH = $clog2(RING_WORDS);

  logic [WORD_INDEX_WIDTH-1:0] read_word;
  logic [WORD_INDEX_WIDTH-1:0] read_word_next;
  logic [2:0] read_byte_offset;
  byte_t [2*WORD_BYTES-1:0] read_pair;

  assign read_word = bits_read_pos[6+:WORD_INDEX_WIDTH];
  assign read_word_next = read_word + 1'b1;
  assign read_byte_offset = bits_read_pos[5:3];

  always_comb begin
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      read_pair[index] = ring[{read_word, 3'(index)}];
      read_pair[WORD_BYTES+index] = ring[{read_word_next, 3'(index)}];
    end
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      window_bytes[index] = read_pair[4'(read_byte_offset)+4'(index)];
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
