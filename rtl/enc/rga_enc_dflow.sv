// Deflate chunk flow of the serializer. We walk the buffer slots in page
// order and, for every chunk of a Deflate page, load its stored codes into
// the coder's idle table bank and queue its header for the packer. Two banks
// let a chunk load while the one before it is coded, and the scan starts a
// chunk only once its bank holds its codes.
module rga_enc_dflow
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Buffer slots after the select stage
    input  logic           [      ENC_SLOTS-1:0]                 top_flow_ready,
    input  rga_mode_e      [      ENC_SLOTS-1:0]                 top_flow_mode,
    input  logic           [      ENC_SLOTS-1:0]                 top_flow_drop,
    input  logic           [      ENC_SLOTS-1:0][RING_WIDTH-1:0] top_flow_ring,
    input  logic                                                 top_flow_release,
    input  logic           [     SLOT_WIDTH-1:0]                 top_flow_release_slot,
    // Stored headers
    output logic           [     RING_WIDTH-1:0]                 flow_huff_ring,
    output logic           [ HIST_SET_WIDTH-1:0]                 flow_huff_set,
    input  logic                                                 huff_flow_written,
    input  logic           [HEAD_BITS_WIDTH-1:0]                 huff_flow_bits,
    // Table loads and chunk headers
    output logic                                                 flow_dcode_load_valid,
    input  logic                                                 flow_dcode_load_ready,
    output deflate_load_t                                        flow_dcode_load,
    input  logic                                                 dcode_flow_load_done,
    output logic                                                 flow_pack_chunk_valid,
    input  logic                                                 flow_pack_chunk_ready,
    output deflate_chunk_t                                       flow_pack_chunk,
    // Chunks of the scan
    input  logic                                                 scan_flow_chunk_start,
    input  logic                                                 dcode_flow_chunk_end,
    output logic                                                 flow_scan_table_ready,
    output logic                                                 flow_scan_bank
);

  localparam int unsigned COUNT_WIDTH = 3;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  // Chunk counters: loads issued and finished, chunks started and coded
  count_t loads_issued_q;
  count_t loads_done_q;
  count_t chunks_started_q;
  count_t chunks_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_issued_q   <= '0;
      loads_done_q     <= '0;
      chunks_started_q <= '0;
      chunks_done_q    <= '0;
    end else begin
      if (flow_dcode_load_valid && flow_dcode_load_ready) begin
        loads_issued_q <= loads_issued_q + 1'b1;
      end
      if (dcode_flow_load_done) begin
        loads_done_q <= loads_done_q + 1'b1;
      end
      if (scan_flow_chunk_start) begin
        chunks_started_q <= chunks_started_q + 1'b1;
      end
      if (dcode_flow_chunk_end) begin
        chunks_done_q <= chunks_done_q + 1'b1;
      end
    end
  end

  assign flow_scan_table_ready = (loads_done_q != chunks_started_q);
  assign flow_scan_bank = chunks_started_q[0];

  // Loader walk over the slots
  logic [SLOT_WIDTH-1:0] load_slot_q;
  logic [1:0] load_chunk_q;
  logic [ENC_SLOTS-1:0] slot_done_q;
  rga_mode_e load_mode;
  logic load_here;
  logic load_deflate;
  logic load_last_chunk;
  logic load_bank_free;
  logic load_issue;
  logic load_skip;

  assign load_mode = top_flow_mode[load_slot_q];
  assign load_here = top_flow_ready[load_slot_q] && !slot_done_q[load_slot_q];
  assign load_deflate = !top_flow_drop[load_slot_q] &&
      ((load_mode == MODE_DEFL_4K) || (load_mode == MODE_DEFL_1K));
  assign load_last_chunk = (load_mode == MODE_DEFL_4K) || (load_chunk_q == 2'd3);
  assign load_bank_free = ((loads_issued_q - chunks_done_q) < count_t'(2));

  assign flow_huff_ring = top_flow_ring[load_slot_q];
  assign flow_huff_set = (load_mode == MODE_DEFL_4K) ? '0 : HIST_SET_WIDTH'(load_chunk_q) + 1'b1;

  assign load_skip = load_here && !load_deflate;
  assign load_issue = load_here && load_deflate && load_bank_free && huff_flow_written &&
      flow_dcode_load_ready && flow_pack_chunk_ready;

  assign flow_dcode_load_valid = load_issue;
  assign flow_dcode_load = '{ring: flow_huff_ring, set: flow_huff_set, bank: loads_issued_q[0]};
  assign flow_pack_chunk_valid = load_issue;
  assign flow_pack_chunk = '{ring: flow_huff_ring, set: flow_huff_set, bits: huff_flow_bits};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_slot_q  <= '0;
      load_chunk_q <= '0;
      slot_done_q  <= '0;
    end else begin
      if (load_skip || (load_issue && load_last_chunk)) begin
        load_slot_q  <= next_slot(load_slot_q);
        load_chunk_q <= '0;
      end else if (load_issue) begin
        load_chunk_q <= load_chunk_q + 1'b1;
      end
      // A slot is walked once per page; its release makes it due again
      for (int slot = 0; slot < ENC_SLOTS; slot++) begin
        if (top_flow_release && (top_flow_release_slot == SLOT_WIDTH'(slot))) begin
          slot_done_q[slot] <= 1'b0;
        end else if ((load_skip || (load_issue && load_last_chunk)) &&
                     (load_slot_q == SLOT_WIDTH'(slot))) begin
          slot_done_q[slot] <= 1'b1;
        end
      end
    end
  end

endmodule
