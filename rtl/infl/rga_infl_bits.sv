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
  byte_t [RING_BYTES-1:0] ring_next;

  always_comb begin
    ring_next = ring;
    for (int unsigned slot = 0; slot < RING_BYTES; slot++) begin
      logic [RING_INDEX_WIDTH-1:0] write_offset;
      logic [RING_INDEX_WIDTH-1:0] rewind_offset;
      write_offset  = RING_INDEX_WIDTH'(slot) - RING_INDEX_WIDTH'(write_pos);
      rewind_offset = RING_INDEX_WIDTH'(slot) - rewind_base;
      if (in_bits_write && (7'(write_offset) < in_bits_count)) begin
        ring_next[slot] = beat_rotated[slot%BEAT_BYTES];
      end
      if (restart_bits_rewind && (32'(rewind_offset) < SAVED_BYTES)) begin
        ring_next[slot] = rewind_rotated[slot%REWIND_SPAN];
      end
    end
  end

  always_ff @(posedge clk) begin
    ring <= ring_next;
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

  // Positions and segment ends. The read position is the fetched byte plus
  // the bit offset, and only the offset takes the consumed bits, so the
  // decode loop ends in a 7-bit add.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos <= '0;
      bits_ended <= 1'b0;
      bits_seg_end_valid <= '0;
      bits_seg_end_pos <= '0;
    end else if (job_bits_clear) begin
      write_pos <= '0;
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
      if (restart_bits_rewind) begin
        write_pos  <= rewind_write_pos;
        bits_ended <= 1'b0;
        for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
          if (seg >= 32'(restart_bits_seg)) begin
            bits_seg_end_valid[seg] <= 1'b0;
          end
        end
      end
    end
  end

  // Fetch: the 17 bytes from the read byte on, taken from the ring as it is
  // after this cycle's writes. The next cycle's window is then the fetched
  // bytes shifted by a registered bit offset of at most 7 plus one step, and
  // no ring select sits in the decode loop.
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned RING_WORDS = RING_BYTES / WORD_BYTES;
  localparam int unsigned WORD_INDEX_WIDTH = $clog2(RING_WORDS);
  localparam int unsigned FETCH_BYTES = 2 * WORD_BYTES + 1;
  localparam int unsigned FETCH_WORDS = 3;
  localparam int unsigned OFFSET_WIDTH = 7;

  typedef logic [OFFSET_WIDTH-1:0] offset_t;

  byte_pos_t fetch_base;
  offset_t fetch_offset;
  byte_t [FETCH_BYTES-1:0] fetch_bytes;
  bit_pos_t fetch_pos;
  byte_t [FETCH_WORDS*WORD_BYTES-1:0] fetch_words;
  logic [WORD_INDEX_WIDTH-1:0] fetch_word;

  assign bits_read_pos = {fetch_base, 3'b000} + bit_pos_t'(fetch_offset);

  always_comb begin
    fetch_pos = bits_read_pos;
    if (restart_bits_rewind) begin
      fetch_pos = restart_bits_read_pos;
    end else if (job_bits_clear) begin
      fetch_pos = '0;
    end
    fetch_word = fetch_pos[6+:WORD_INDEX_WIDTH];
    for (int unsigned word = 0; word < FETCH_WORDS; word++) begin
      logic [WORD_INDEX_WIDTH-1:0] index;
      index = fetch_word + WORD_INDEX_WIDTH'(word);
      for (int unsigned position = 0; position < WORD_BYTES; position++) begin
        fetch_words[word*WORD_BYTES+position] = ring_next[{index, 3'(position)}];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_base   <= '0;
      fetch_offset <= '0;
    end else begin
      fetch_base <= fetch_pos[BIT_POS_WIDTH-1:3];
      if (restart_bits_rewind || job_bits_clear) begin
        fetch_offset <= offset_t'(fetch_pos[2:0]);
      end else begin
        fetch_offset <= offset_t'(fetch_pos[2:0]) + offset_t'(decode_bits_consume);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < FETCH_BYTES; index++) begin
      fetch_bytes[index] <= fetch_words[32'(fetch_pos[5:3])+index];
    end
  end

  // Window and the bytes from the read byte on
  always_comb begin
    bits_window = window_t'((FETCH_BYTES * 8)'(fetch_bytes >> fetch_offset));
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      window_bytes[index] = fetch_bytes[32'(fetch_offset[OFFSET_WIDTH-1:3])+index];
    end
  end

endmodule
