// Serialize stage of the page encoder
// We take the slot that select marked ready, push its header and scan its
// buffered beats once in page order. LZ4 and raw pages go through the packer and
// output ring, Deflate pages through the chunk flow, symbol coder and bit packer,
// and an order queue merges both paths back into scan order behind the headers.
module rga_enc_serial
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Slots from the receive and select stages
    input logic [ENC_SLOTS-1:0] slot_ready,
    input page_choice_t [ENC_SLOTS-1:0] slot_choice_q,
    input evict_job_t [ENC_SLOTS-1:0] slot_job_q,
    input line_mask_t [ENC_SLOTS-1:0] slot_poison_q,
    input logic [ENC_SLOTS-1:0][RING_WIDTH-1:0] slot_ring_q,
    output logic [SLOT_WIDTH-1:0] serial_slot_q,
    output logic page_release,
    // Buffer writes of the receive stage
    input logic beat_valid_s1,
    input logic [SLOT_WIDTH-1:0] beat_slot_s1,
    input logic [BEAT_WIDTH-1:0] beat_index_s1,
    input logic [LZC_BYTES_PER_CYCLE*8-1:0] beat_data_s1,
    input lz_lane_t [LANES-1:0] beat_lanes_4k_s1,
    input lz_lane_t [LANES-1:0] beat_lanes_1k_s1,
    input logic [1:0] size_4k_ram_write,
    input logic [1:0][BUFFER_ADDR_WIDTH-1:0] size_4k_ram_addr,
    input seq_record_t [1:0] size_4k_ram_wdata,
    input logic [1:0] size_1k_ram_write,
    input logic [1:0][BUFFER_ADDR_WIDTH-1:0] size_1k_ram_addr,
    input seq_record_t [1:0] size_1k_ram_wdata,
    // Deflate codes, headers and header sizes from rga_enc_huff
    output logic dcode_huff_code_read,
    output code_addr_t dcode_huff_code_addr,
    input code_entries_t huff_dcode_code,
    output logic pack_huff_head_read,
    output head_addr_t pack_huff_head_addr,
    input logic [HEAD_WORD_BITS-1:0] huff_pack_head,
    output logic [RING_WIDTH-1:0] flow_huff_ring,
    output logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] flow_huff_set,
    input logic [HEAD_BITS_WIDTH-1:0] huff_flow_bits,
    input logic huff_flow_written,
    // Page header and chunk bytes to write-side rga_integ
    output logic enc_integ_commit_valid,
    input logic enc_integ_commit_ready,
    output evict_commit_t enc_integ_commit,
    output line_poison_t enc_integ_poison,
    output logic enc_integ_chunk_valid,
    input logic enc_integ_chunk_ready,
    output chunk_beat_t enc_integ_chunk
);

  localparam int unsigned LANE_BITS = $bits(lz_lane_t) * LANES;
  localparam int unsigned DATA_BITS = LZC_BYTES_PER_CYCLE * 8;
  localparam int unsigned RECORD_BITS = $bits(seq_record_t);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned ORDER_DEPTH = 4;

  // Scan control
  logic scan_active_q;
  logic [BEAT_WIDTH-1:0] scan_beat_q;
  rga_mode_e scan_mode_q;
  logic scan_enable;
  page_choice_t serial_choice;
  logic serial_ready;
  logic serial_scans;
  logic head_push_ready;
  logic page_start;
  logic issue;
  logic [BEAT_WIDTH-1:0] issue_beat;
  rga_mode_e issue_mode;
  logic [BUFFER_ADDR_WIDTH-1:0] issue_addr;

  // A Deflate beat also needs a place in the packer's item queue, and the
  // first beat of a chunk needs the chunk's codes in the table
  logic issue_deflate;
  logic issue_chunk_start;
  logic deflate_go;
  logic pack_top_room;
  logic flow_scan_table_ready;
  logic flow_scan_bank;

  function automatic logic mode_deflate(input rga_mode_e mode);
    return (mode == MODE_DEFL_4K) || (mode == MODE_DEFL_1K);
  endfunction

  assign serial_choice = slot_choice_q[serial_slot_q];
  assign serial_ready = slot_ready[serial_slot_q];
  assign serial_scans = !serial_choice.drop && (serial_choice.mode != MODE_ZERO);
  assign issue_beat = scan_active_q ? scan_beat_q : '0;
  assign issue_mode = scan_active_q ? scan_mode_q : serial_choice.mode;
  assign issue_deflate = mode_deflate(issue_mode);
  assign issue_chunk_start = (issue_mode == MODE_DEFL_4K) ? (issue_beat == '0) : (issue_beat[$clog2(
      BEATS_PER_1K
  )-1:0] == '0);
  assign deflate_go = pack_top_room && (!issue_chunk_start || flow_scan_table_ready);
  assign page_start = scan_enable && !scan_active_q && serial_ready &&
      (head_push_ready || serial_choice.drop) &&
      !(serial_scans && issue_deflate && !deflate_go);
  assign issue = scan_active_q ? (scan_enable && (!issue_deflate || deflate_go)) :
      (page_start && serial_scans);
  assign issue_addr = {serial_slot_q, issue_beat};
  assign page_release = (scan_active_q && issue &&
      (scan_beat_q == BEAT_WIDTH'(BEATS_PER_PAGE - 1))) || (page_start && !serial_scans);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_slot_q <= '0;
      scan_active_q <= 1'b0;
      scan_beat_q   <= '0;
      scan_mode_q   <= MODE_ZERO;
    end else begin
      if (page_start && serial_scans) begin
        scan_active_q <= 1'b1;
        scan_beat_q   <= BEAT_WIDTH'(1);
        scan_mode_q   <= serial_choice.mode;
      end else if (scan_active_q && issue) begin
        scan_beat_q <= scan_beat_q + 1'b1;
        if (scan_beat_q == BEAT_WIDTH'(BEATS_PER_PAGE - 1)) begin
          scan_active_q <= 1'b0;
        end
      end
      if (page_release) begin
        serial_slot_q <= next_slot(serial_slot_q);
      end
    end
  end

  // Token buffers, page copy and sequence records
  logic [DATA_BITS-1:0] data_rdata;
  logic [LANE_BITS-1:0] lanes_4k_rdata;
  logic [LANE_BITS-1:0] lanes_1k_rdata;
  logic [1:0][RECORD_BITS-1:0] records_4k_rdata;
  logic [1:0][RECORD_BITS-1:0] records_1k_rdata;
  logic read_4k;
  logic read_1k;

  assign read_4k = issue && ((issue_mode == MODE_LZ4_4K) || (issue_mode == MODE_DEFL_4K));
  assign read_1k = issue && ((issue_mode == MODE_LZ4_1K) || (issue_mode == MODE_DEFL_1K));

  rga_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(DATA_BITS)
  ) page_ram (
      .clk           (clk),
      .ram_read      (issue),
      .ram_read_addr (issue_addr),
      .ram_rdata     (data_rdata),
      .ram_write     (beat_valid_s1),
      .ram_write_addr({beat_slot_s1, beat_index_s1}),
      .ram_wdata     (beat_data_s1)
  );

  rga_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(LANE_BITS)
  ) lanes_4k_ram (
      .clk           (clk),
      .ram_read      (read_4k),
      .ram_read_addr (issue_addr),
      .ram_rdata     (lanes_4k_rdata),
      .ram_write     (beat_valid_s1),
      .ram_write_addr({beat_slot_s1, beat_index_s1}),
      .ram_wdata     (beat_lanes_4k_s1)
  );

  rga_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(LANE_BITS)
  ) lanes_1k_ram (
      .clk           (clk),
      .ram_read      (read_1k),
      .ram_read_addr (issue_addr),
      .ram_rdata     (lanes_1k_rdata),
      .ram_write     (beat_valid_s1),
      .ram_write_addr({beat_slot_s1, beat_index_s1}),
      .ram_wdata     (beat_lanes_1k_s1)
  );

  for (genvar bank = 0; bank < 2; bank++) begin : g_record_bank
    rga_ram_1r1w #(
        .DEPTH(BUFFER_DEPTH),
        .WIDTH(RECORD_BITS)
    ) records_4k_ram (
        .clk           (clk),
        .ram_read      (read_4k),
        .ram_read_addr (issue_addr),
        .ram_rdata     (records_4k_rdata[bank]),
        .ram_write     (size_4k_ram_write[bank]),
        .ram_write_addr(size_4k_ram_addr[bank]),
        .ram_wdata     (size_4k_ram_wdata[bank])
    );

    rga_ram_1r1w #(
        .DEPTH(BUFFER_DEPTH),
        .WIDTH(RECORD_BITS)
    ) records_1k_ram (
        .clk           (clk),
        .ram_read      (read_1k),
        .ram_read_addr (issue_addr),
        .ram_rdata     (records_1k_rdata[bank]),
        .ram_write     (size_1k_ram_write[bank]),
        .ram_write_addr(size_1k_ram_addr[bank]),
        .ram_wdata     (size_1k_ram_wdata[bank])
    );
  end

  // Read stage
  logic scan_valid_s1;
  logic scan_raw_s1;
  logic scan_use_4k_s1;
  logic scan_chunk_first_s1;
  logic scan_page_first_s1;
  byte_flags_t scan_flags_s1;
  logic scan_deflate_s1;
  logic scan_bank_s1;
  logic chunk_bank_q;
  logic deflate_chunk_issue;
  logic issue_4k;
  logic issue_chunk_first;
  logic issue_chunk_last;

  assign issue_4k = (issue_mode == MODE_LZ4_4K) || (issue_mode == MODE_DEFL_4K);
  assign issue_chunk_first = issue_4k ? (issue_beat == '0) : (issue_beat[$clog2(
      BEATS_PER_1K
  )-1:0] == '0);
  assign issue_chunk_last = issue_4k ? (issue_beat == '1) : (issue_beat[$clog2(
      BEATS_PER_1K
  )-1:0] == '1);
  assign deflate_chunk_issue = issue && issue_deflate && issue_chunk_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
    end else if (scan_enable) begin
      scan_valid_s1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      scan_raw_s1              <= (issue_mode == MODE_RAW);
      scan_use_4k_s1           <= issue_4k;
      scan_chunk_first_s1      <= issue_chunk_first;
      scan_page_first_s1       <= (issue_beat == '0);
      scan_flags_s1.chunk_last <= issue_chunk_last;
      scan_flags_s1.page_last  <= (issue_beat == '1);
      scan_deflate_s1          <= issue_deflate;
      scan_bank_s1             <= issue_chunk_start ? flow_scan_bank : chunk_bank_q;
    end
  end

  // Table bank of the Deflate chunk being scanned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_bank_q <= 1'b0;
    end else if (deflate_chunk_issue) begin
      chunk_bank_q <= flow_scan_bank;
    end
  end

  // Serializer lanes and output ring
  logic pack_ring_valid;
  logic [PACKET_BYTES*8-1:0] pack_ring_data;
  logic [PACKET_COUNT_WIDTH-1:0] pack_ring_count;
  byte_flags_t pack_ring_flags;
  logic ring_out_valid;
  logic ring_out_ready;
  chunk_beat_t ring_out_beat;

  rga_enc_pack pack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scan_pack_enable     (scan_enable),
      .scan_pack_valid      (scan_valid_s1 && !scan_deflate_s1),
      .scan_pack_raw        (scan_raw_s1),
      .scan_pack_chunk_first(scan_chunk_first_s1),
      .scan_pack_page_first (scan_page_first_s1),
      .scan_pack_flags      (scan_flags_s1),
      .scan_pack_data       (data_rdata),
      .scan_pack_lanes      (scan_use_4k_s1 ? lanes_4k_rdata : lanes_1k_rdata),
      .scan_pack_records    (scan_use_4k_s1 ? records_4k_rdata : records_1k_rdata),
      .pack_ring_valid      (pack_ring_valid),
      .pack_ring_data       (pack_ring_data),
      .pack_ring_count      (pack_ring_count),
      .pack_ring_flags      (pack_ring_flags)
  );

  // Deflate serializer: chunk flow, symbol coder and packer
  logic flow_dcode_load_valid;
  logic flow_dcode_load_ready;
  deflate_load_t flow_dcode_load;
  logic dcode_flow_load_done;
  logic flow_pack_chunk_valid;
  logic flow_pack_chunk_ready;
  deflate_chunk_t flow_pack_chunk;
  logic dcode_pack_valid;
  deflate_item_t dcode_pack_item;
  logic pack_top_beat_valid;
  logic pack_top_beat_ready;
  chunk_beat_t pack_top_beat;
  rga_mode_e [ENC_SLOTS-1:0] slot_mode;
  logic [ENC_SLOTS-1:0] slot_drop;

  always_comb begin
    for (int slot = 0; slot < ENC_SLOTS; slot++) begin
      slot_mode[slot] = slot_choice_q[slot].mode;
      slot_drop[slot] = slot_choice_q[slot].drop;
    end
  end

  rga_enc_dflow flow (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_flow_ready       (slot_ready),
      .top_flow_mode        (slot_mode),
      .top_flow_drop        (slot_drop),
      .top_flow_ring        (slot_ring_q),
      .top_flow_release     (page_release),
      .top_flow_release_slot(serial_slot_q),
      .flow_huff_ring       (flow_huff_ring),
      .flow_huff_set        (flow_huff_set),
      .huff_flow_written    (huff_flow_written),
      .huff_flow_bits       (huff_flow_bits),
      .flow_dcode_load_valid(flow_dcode_load_valid),
      .flow_dcode_load_ready(flow_dcode_load_ready),
      .flow_dcode_load      (flow_dcode_load),
      .dcode_flow_load_done (dcode_flow_load_done),
      .flow_pack_chunk_valid(flow_pack_chunk_valid),
      .flow_pack_chunk_ready(flow_pack_chunk_ready),
      .flow_pack_chunk      (flow_pack_chunk),
      .scan_flow_chunk_start(deflate_chunk_issue),
      .dcode_flow_chunk_end (dcode_pack_valid && dcode_pack_item.flags.chunk_last),
      .flow_scan_table_ready(flow_scan_table_ready),
      .flow_scan_bank       (flow_scan_bank)
  );

  rga_enc_dcode dcode (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_dcode_load_valid(flow_dcode_load_valid),
      .top_dcode_load_ready(flow_dcode_load_ready),
      .top_dcode_load      (flow_dcode_load),
      .dcode_top_load_done (dcode_flow_load_done),
      .dcode_huff_code_read(dcode_huff_code_read),
      .dcode_huff_code_addr(dcode_huff_code_addr),
      .huff_dcode_code     (huff_dcode_code),
      .scan_dcode_valid    (scan_valid_s1 && scan_enable && scan_deflate_s1),
      .scan_dcode_bank     (scan_bank_s1),
      .scan_dcode_flags    (scan_flags_s1),
      .scan_dcode_data     (data_rdata),
      .scan_dcode_lanes    (scan_use_4k_s1 ? lanes_4k_rdata : lanes_1k_rdata),
      .dcode_pack_valid    (dcode_pack_valid),
      .dcode_pack_item     (dcode_pack_item)
  );

  rga_enc_dpack dpack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_pack_issue      (issue && issue_deflate),
      .pack_top_room       (pack_top_room),
      .dcode_pack_valid    (dcode_pack_valid),
      .dcode_pack_item     (dcode_pack_item),
      .top_pack_chunk_valid(flow_pack_chunk_valid),
      .top_pack_chunk_ready(flow_pack_chunk_ready),
      .top_pack_chunk      (flow_pack_chunk),
      .pack_huff_head_read (pack_huff_head_read),
      .pack_huff_head_addr (pack_huff_head_addr),
      .huff_pack_head      (huff_pack_head),
      .pack_top_beat_valid (pack_top_beat_valid),
      .top_pack_beat_ready (pack_top_beat_ready),
      .pack_top_beat       (pack_top_beat)
  );

  rga_enc_ring ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .pack_ring_valid(pack_ring_valid),
      .pack_ring_data (pack_ring_data),
      .pack_ring_count(pack_ring_count),
      .pack_ring_flags(pack_ring_flags),
      .ring_scan_room (scan_enable),
      .ring_out_valid (ring_out_valid),
      .ring_out_ready (ring_out_ready),
      .ring_out_beat  (ring_out_beat)
  );

  // Header and beat queues
  commit_entry_t head_push;
  commit_entry_t head_out;
  logic head_out_valid;
  logic head_out_ready;
  logic [$clog2(HEAD_DEPTH+1)-1:0] head_count;
  logic beat_out_valid;
  logic beat_out_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] beat_count;
  logic head_sent_q;

  always_comb begin
    head_push.commit.page               = slot_job_q[serial_slot_q].page;
    head_push.commit.frame              = slot_job_q[serial_slot_q].frame;
    head_push.commit.entry              = '0;
    head_push.commit.entry.mode         = serial_choice.mode;
    head_push.commit.entry.seg_log2     = serial_choice.seg_log2;
    head_push.commit.entry.poison       = serial_choice.poison;
    head_push.commit.entry.sub          = serial_choice.sub;
    head_push.commit.entry.start_stripe = serial_choice.start_stripe;
    head_push.commit.entry.slab_class   = serial_choice.slab_class;
    head_push.commit.entry.chunk_len    = serial_choice.chunk_len;
    head_push.poison.mask_valid         = serial_choice.poison;
    head_push.poison.mask               = serial_choice.poison ? slot_poison_q[serial_slot_q] : '0;
  end

  rga_fifo #(
      .DEPTH (HEAD_DEPTH),
      .data_t(commit_entry_t)
  ) head_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (page_start && !serial_choice.drop),
      .in_ready  (head_push_ready),
      .in_data   (head_push),
      .out_valid (head_out_valid),
      .out_ready (head_out_ready),
      .out_data  (head_out),
      .fifo_count(head_count)
  );

  // Pages leave in scan order, each from the path that serialized it
  logic order_push_ready;
  logic order_deflate;
  logic order_valid;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic merge_valid;
  logic merge_ready;
  chunk_beat_t merge_beat;

  rga_fifo #(
      .DEPTH (ORDER_DEPTH),
      .data_t(logic)
  ) order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (page_start && serial_scans),
      .in_ready  (order_push_ready),
      .in_data   (issue_deflate),
      .out_valid (order_valid),
      .out_ready (order_pop),
      .out_data  (order_deflate),
      .fifo_count(order_count)
  );

  assign merge_valid = order_valid && (order_deflate ? pack_top_beat_valid : ring_out_valid);
  assign merge_beat = order_deflate ? pack_top_beat : ring_out_beat;
  assign ring_out_ready = order_valid && !order_deflate && merge_ready;
  assign pack_top_beat_ready = order_valid && order_deflate && merge_ready;
  assign order_pop = merge_valid && merge_ready && merge_beat.page_last;

  rga_fifo #(
      .DEPTH (OUT_DEPTH),
      .data_t(chunk_beat_t)
  ) beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (merge_valid),
      .in_ready  (merge_ready),
      .in_data   (merge_beat),
      .out_valid (beat_out_valid),
      .out_ready (beat_out_ready),
      .out_data  (enc_integ_chunk),
      .fifo_count(beat_count)
  );

  assign enc_integ_commit = head_out.commit;
  assign enc_integ_poison = head_out.poison;

  // A page's beats follow its header, and the next header waits for page_last
  assign enc_integ_commit_valid = head_out_valid && !head_sent_q;
  assign head_out_ready = enc_integ_commit_ready && !head_sent_q;
  assign enc_integ_chunk_valid = beat_out_valid && head_sent_q;
  assign beat_out_ready = enc_integ_chunk_ready && head_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sent_q <= 1'b0;
    end else if (enc_integ_commit_valid && enc_integ_commit_ready) begin
      head_sent_q <= (enc_integ_commit.entry.mode != MODE_ZERO);
    end else if (enc_integ_chunk_valid && enc_integ_chunk_ready && enc_integ_chunk.page_last) begin
      head_sent_q <= 1'b0;
    end
  end

endmodule
