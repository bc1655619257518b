// Deflate chunk packer. A chunk goes out as the whole words of its stored
// header, read straight from the header store, followed by the words of a
// bit packer that starts from the header's partial last word and appends the
// beat items. The packer can take two items per cycle, so it catches up on the
// cycles it spends closing a chunk, and the scan issues a Deflate beat only
// against a credit for a place in the item queue.
module rga_enc_dpack
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Credits of the item queue
    input  logic                                top_pack_issue,
    output logic                                pack_top_room,
    // Beat items
    input  logic                                dcode_pack_valid,
    input  deflate_item_t                       dcode_pack_item,
    // Chunks in the order they are coded
    input  logic                                top_pack_chunk_valid,
    output logic                                top_pack_chunk_ready,
    input  deflate_chunk_t                      top_pack_chunk,
    // Header store
    output logic                                pack_huff_head_read,
    output head_addr_t                          pack_huff_head_addr,
    input  logic           [HEAD_WORD_BITS-1:0] huff_pack_head,
    // Chunk bytes
    output logic                                pack_top_beat_valid,
    input  logic                                top_pack_beat_ready,
    output chunk_beat_t                         pack_top_beat
);

  localparam int unsigned ITEM_DEPTH = 16;
  localparam int unsigned ITEM_PTR_WIDTH = 4;
  localparam int unsigned CREDIT_WIDTH = 5;
  localparam int unsigned ACC_BITS = 512;
  localparam int unsigned ACC_COUNT_WIDTH = 10;
  localparam int unsigned WORD_BYTES = HEAD_WORD_BITS / 8;
  localparam int unsigned TAIL_WIDTH = 7;
  localparam int unsigned CHUNK_DEPTH = 4;
  localparam int unsigned SEED_DEPTH = 2;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned HWORD_DEPTH = 4;
  localparam int unsigned BODY_DEPTH = 8;

  typedef struct packed {
    logic [HEAD_WORD_BITS-1:0] bits;
    logic [TAIL_WIDTH-1:0] count;
  } seed_t;

  // Item queue, read two at a time
  deflate_item_t [ITEM_DEPTH-1:0] item_q;
  logic [ITEM_PTR_WIDTH-1:0] item_write_q;
  logic [ITEM_PTR_WIDTH-1:0] item_read_q;
  logic [CREDIT_WIDTH-1:0] item_count_q;
  logic [CREDIT_WIDTH-1:0] credit_q;
  logic [1:0] item_pops;
  deflate_item_t item_first;
  deflate_item_t item_second;

  assign item_first  = item_q[item_read_q];
  assign item_second = item_q[item_read_q+1'b1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_write_q  <= '0;
      item_read_q   <= '0;
      item_count_q  <= '0;
      credit_q      <= CREDIT_WIDTH'(ITEM_DEPTH);
      pack_top_room <= 1'b0;
    end else begin
      if (dcode_pack_valid) begin
        item_write_q <= item_write_q + 1'b1;
      end
      item_read_q <= item_read_q + ITEM_PTR_WIDTH'(item_pops);
      item_count_q <= item_count_q + CREDIT_WIDTH'(dcode_pack_valid) - CREDIT_WIDTH'(item_pops);
      credit_q <= credit_q - CREDIT_WIDTH'(top_pack_issue) + CREDIT_WIDTH'(item_pops);
      pack_top_room <= (credit_q - CREDIT_WIDTH'(top_pack_issue) + CREDIT_WIDTH'(item_pops)) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (dcode_pack_valid) begin
      item_q[item_write_q] <= dcode_pack_item;
    end
  end

  // Chunk queue and header reader: the partial last word (address 0) first,
  // as the packer's seed, then the whole words from address 1
  deflate_chunk_t chunk_head;
  logic chunk_valid;
  logic chunk_pop;
  logic [$clog2(CHUNK_DEPTH+1)-1:0] chunk_count;

  rga_fifo #(
      .DEPTH (CHUNK_DEPTH),
      .data_t(deflate_chunk_t)
  ) chunk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (top_pack_chunk_valid),
      .in_ready  (top_pack_chunk_ready),
      .in_data   (top_pack_chunk),
      .out_valid (chunk_valid),
      .out_ready (chunk_pop),
      .out_data  (chunk_head),
      .fifo_count(chunk_count)
  );

  logic reader_active_q;
  deflate_chunk_t reader_chunk_q;
  logic [HEAD_WORD_WIDTH-1:0] reader_word_q;
  logic [HEAD_WORD_WIDTH-1:0] reader_words;
  logic reader_seed_room;
  logic reader_word_room;
  logic read_seed_r1;
  logic read_word_r1;
  logic [$clog2(SEED_DEPTH+1)-1:0] seed_count;
  logic [$clog2(INFO_DEPTH+1)-1:0] info_count;
  logic [$clog2(HWORD_DEPTH+1)-1:0] hword_count;
  logic seed_push_ready;
  logic info_push_ready;
  logic hword_push_ready;

  assign reader_words = HEAD_WORD_WIDTH'(reader_chunk_q.bits >> 7);
  assign reader_seed_room = (seed_count == '0) && !read_seed_r1 && (info_count < $bits(
      info_count
  )'(INFO_DEPTH - 1));
  assign reader_word_room = ((hword_count + $bits(
      hword_count
  )'(read_word_r1)) < $bits(
      hword_count
  )'(HWORD_DEPTH - 1));
  assign chunk_pop = !reader_active_q && chunk_valid && reader_seed_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_active_q <= 1'b0;
      reader_word_q   <= '0;
      read_seed_r1    <= 1'b0;
      read_word_r1    <= 1'b0;
    end else begin
      read_seed_r1 <= chunk_pop;
      read_word_r1 <= reader_active_q && reader_word_room;
      if (chunk_pop) begin
        reader_active_q <= (HEAD_WORD_WIDTH'(chunk_head.bits >> 7) != '0);
        reader_word_q   <= HEAD_WORD_WIDTH'(1);
      end else if (reader_active_q && reader_word_room) begin
        reader_word_q <= reader_word_q + 1'b1;
        if (reader_word_q == reader_words) begin
          reader_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_pop) begin
      reader_chunk_q <= chunk_head;
    end
  end

  assign pack_huff_head_read = chunk_pop || (reader_active_q && reader_word_room);
  assign pack_huff_head_addr = chunk_pop ?
      '{ring: chunk_head.ring, set: chunk_head.set, word: '0} :
      '{ring: reader_chunk_q.ring, set: reader_chunk_q.set, word: reader_word_q};

  seed_t seed_push;
  seed_t seed_head;
  logic seed_valid;
  logic seed_pop;
  logic [HEAD_WORD_WIDTH-1:0] info_head;
  logic info_valid;
  logic info_pop;
  logic [HEAD_WORD_BITS-1:0] hword_head;
  logic hword_valid;
  logic hword_pop;

  assign seed_push = '{bits: huff_pack_head, count: TAIL_WIDTH'(reader_chunk_q.bits)};

  rga_fifo #(
      .DEPTH (SEED_DEPTH),
      .data_t(seed_t)
  ) seed_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_seed_r1),
      .in_ready  (seed_push_ready),
      .in_data   (seed_push),
      .out_valid (seed_valid),
      .out_ready (seed_pop),
      .out_data  (seed_head),
      .fifo_count(seed_count)
  );

  rga_fifo #(
      .DEPTH (INFO_DEPTH),
      .data_t(logic [HEAD_WORD_WIDTH-1:0])
  ) info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_seed_r1),
      .in_ready  (info_push_ready),
      .in_data   (reader_words),
      .out_valid (info_valid),
      .out_ready (info_pop),
      .out_data  (info_head),
      .fifo_count(info_count)
  );

  rga_fifo #(
      .DEPTH (HWORD_DEPTH),
      .data_t(logic [HEAD_WORD_BITS-1:0])
  ) hword_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_word_r1),
      .in_ready  (hword_push_ready),
      .in_data   (huff_pack_head),
      .out_valid (hword_valid),
      .out_ready (hword_pop),
      .out_data  (hword_head),
      .fifo_count(hword_count)
  );

  // Bit packer
  logic [ACC_BITS-1:0] acc_q;
  logic [ACC_COUNT_WIDTH-1:0] acc_count_q;
  logic acc_open_q;
  logic acc_flush_q;
  logic acc_page_last_q;
  logic body_push_ready;
  logic emit;
  logic emit_last;
  logic [ACC_BITS-1:0] acc_shifted;
  logic [ACC_COUNT_WIDTH-1:0] count_shifted;
  logic take_first;
  logic take_second;
  logic [ACC_COUNT_WIDTH-1:0] count_first;
  logic [ACC_COUNT_WIDTH-1:0] count_both;
  chunk_beat_t body_push;

  assign emit = body_push_ready && ((acc_count_q >= ACC_COUNT_WIDTH'(HEAD_WORD_BITS)) ||
                                    (acc_flush_q && (acc_count_q != '0)));
  assign emit_last = emit && acc_flush_q && (acc_count_q <= ACC_COUNT_WIDTH'(HEAD_WORD_BITS));
  assign acc_shifted = emit ? (acc_q >> HEAD_WORD_BITS) : acc_q;
  assign count_shifted = !emit ? acc_count_q :
      (emit_last ? '0 : acc_count_q - ACC_COUNT_WIDTH'(HEAD_WORD_BITS));
  assign seed_pop = !acc_open_q && !acc_flush_q && (acc_count_q == '0) && seed_valid;

  always_comb begin
    count_first = count_shifted + ACC_COUNT_WIDTH'(item_first.count);
    count_both = count_first + ACC_COUNT_WIDTH'(item_second.count);
    take_first = acc_open_q && !acc_flush_q && (item_count_q != '0) &&
        (count_first <= ACC_COUNT_WIDTH'(ACC_BITS));
    take_second = take_first && !item_first.flags.chunk_last && (item_count_q >= 2) &&
        (count_both <= ACC_COUNT_WIDTH'(ACC_BITS));
    item_pops = 2'(take_first) + 2'(take_second);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_count_q     <= '0;
      acc_open_q      <= 1'b0;
      acc_flush_q     <= 1'b0;
      acc_page_last_q <= 1'b0;
    end else if (seed_pop) begin
      acc_count_q <= ACC_COUNT_WIDTH'(seed_head.count);
      acc_open_q  <= 1'b1;
    end else begin
      acc_count_q <= take_second ? count_both : (take_first ? count_first : count_shifted);
      if (emit_last) begin
        acc_flush_q <= 1'b0;
        acc_open_q  <= 1'b0;
      end
      if ((take_first && item_first.flags.chunk_last) ||
          (take_second && item_second.flags.chunk_last)) begin
        acc_flush_q     <= 1'b1;
        acc_page_last_q <= take_second ? item_second.flags.page_last : item_first.flags.page_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_pop) begin
      acc_q <= ACC_BITS'(seed_head.bits);
    end else begin
      acc_q <= acc_shifted |
          (take_first ? (ACC_BITS'(item_first.bits) << count_shifted) : '0) |
          (take_second ? (ACC_BITS'(item_second.bits) << count_first) : '0);
    end
  end

  // Padding bits above the count are zero, so the last word is cut by bytes
  assign body_push = '{
          data: acc_q[HEAD_WORD_BITS-1:0],
          count: emit_last ? 5'((acc_count_q + 10'd7) >> 3) : 5'(WORD_BYTES),
          chunk_last: emit_last,
          page_last: emit_last && acc_page_last_q
      };

  chunk_beat_t body_head;
  logic body_valid;
  logic body_pop;
  logic [$clog2(BODY_DEPTH+1)-1:0] body_count;

  rga_fifo #(
      .DEPTH (BODY_DEPTH),
      .data_t(chunk_beat_t)
  ) body_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (emit),
      .in_ready  (body_push_ready),
      .in_data   (body_push),
      .out_valid (body_valid),
      .out_ready (body_pop),
      .out_data  (body_head),
      .fifo_count(body_count)
  );

  // Chunk output: header words, then packer words up to chunk_last
  logic out_active_q;
  logic [HEAD_WORD_WIDTH-1:0] out_headers_q;
  logic out_header;

  assign info_pop = !out_active_q && info_valid;
  assign out_header = (out_headers_q != '0);
  assign pack_top_beat_valid = out_active_q && (out_header ? hword_valid : body_valid);
  assign pack_top_beat = out_header ?
      '{data: hword_head, count: 5'(WORD_BYTES), chunk_last: 1'b0, page_last: 1'b0}
      : body_head;
  assign hword_pop = out_active_q && out_header && top_pack_beat_ready;
  assign body_pop = out_active_q && !out_header && top_pack_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q  <= 1'b0;
      out_headers_q <= '0;
    end else if (info_pop) begin
      out_active_q  <= 1'b1;
      out_headers_q <= info_head;
    end else if (pack_top_beat_valid && top_pack_beat_ready) begin
      if (out_header) begin
        out_headers_q <= out_headers_q - 1'b1;
      end else if (body_head.chunk_last) begin
        out_active_q <= 1'b0;
      end
    end
  end

endmodule
