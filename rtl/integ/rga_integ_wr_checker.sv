// Write-side handshake, layout and stream invariants
module rga_integ_wr_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     enc_integ_commit_valid,
    input logic                                     enc_integ_commit_ready,
    input evict_commit_t                            enc_integ_commit,
    input logic          [  EXPANDED_LEN_WIDTH-1:0] expanded_len,
    input logic                                     enc_integ_chunk_valid,
    input logic                                     enc_integ_chunk_ready,
    input chunk_beat_t                              enc_integ_chunk,
    input logic                                     integ_chan_write_valid,
    input logic                                     integ_chan_write_ready,
    input stripe_write_t                            integ_chan_write,
    input chunk_len_t                               chunk_left_q,
    input logic          [                     4:0] piece_count_data,
    input logic                                     codeword_valid,
    input logic                                     codeword_ready,
    input logic          [CODEWORD_INDEX_WIDTH-1:0] codewords_q,
    input logic          [                     6:0] pack_fill_q,
    input logic          [CODEWORD_INDEX_WIDTH-1:0] codeword_index_q,
    input logic                                     flush_phase
);

  logic [CODEWORD_INDEX_WIDTH-1:0] codewords;
  logic [SLAB_CLASS_WIDTH-1:0] slab_class;

  assign codewords  = CODEWORD_INDEX_WIDTH'((expanded_len + EXPANDED_LEN_WIDTH'(63)) >> 6);
  assign slab_class = data_stripes(codewords) + ecc_stripes(codewords);

  // Handshakes hold until taken
  commit_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_commit_valid && !enc_integ_commit_ready |=>
      enc_integ_commit_valid && $stable(
      enc_integ_commit
  ));

  chunk_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_chunk_valid && !enc_integ_chunk_ready |=>
      enc_integ_chunk_valid && $stable(
      enc_integ_chunk
  ));

  write_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_chan_write_valid && !integ_chan_write_ready |=>
      integ_chan_write_valid && $stable(
      integ_chan_write
  ));

  codeword_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      codeword_valid && !codeword_ready |=> codeword_valid);

  write_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_chan_write_valid |-> integ_chan_write.kind == JOB_EVICT_WRITE);

  // The slab the allocator handed out fits the page exactly
  header_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_commit_valid && enc_integ_commit_ready &&
      enc_integ_commit.entry.mode != MODE_ZERO |->
      codewords <= CODEWORD_INDEX_WIDTH'(MAX_CODEWORDS) &&
      enc_integ_commit.entry.slab_class == slab_class);

  // Chunk beats end exactly where the header says the chunk ends
  chunk_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_chunk_valid && enc_integ_chunk_ready && enc_integ_chunk.chunk_last |->
      chunk_left_q == CHUNK_LEN_WIDTH'(piece_count_data));

  chunk_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_chunk_valid && enc_integ_chunk_ready && !enc_integ_chunk.chunk_last |->
      chunk_left_q > CHUNK_LEN_WIDTH'(piece_count_data));

  // A flush with nothing left follows the page's last codeword
  flush_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_phase && pack_fill_q == '0 |-> codeword_index_q == '0);

  codeword_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      codeword_valid |-> codeword_index_q < codewords_q);

endmodule
