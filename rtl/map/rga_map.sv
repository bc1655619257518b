// Map cache of 16-byte entries in 16-way sets of four-entry lines, with 32
// MSHRs, a write-back buffer and the walker. Requests run in order through
// stages A (tag read), B (tag compare, miss handling, entry read), C (merge)
// and D (RAM writes and result). A miss parks the request in its line's
// MSHR, and once the line is installed its waiters are replayed through
// stage A, in arrival order and ahead of any new request.
module rga_map
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;
  import rga_integ_pkg::rs_request_t;
  import rga_integ_pkg::rs_result_t;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic clk,
    input logic rst_n,

    // Page-order pipeline
    input  logic        haz_map_req_valid,
    output logic        map_haz_req_ready,
    input  map_req_t    haz_map_req,
    output logic        map_haz_result_valid,
    output map_result_t map_haz_result,
    output logic        map_top_ready,
    input  logic        top_map_clear,
    output logic        map_top_idle,

    // Flush and invalidate scans
    input  logic           top_map_scan_start,
    input  map_scan_mode_e top_map_scan_mode,
    output logic           map_top_scan_busy,

    // Subchannel metadata queues
    output logic             map_chan_read_valid  [SUBS],
    input  logic             map_chan_read_ready  [SUBS],
    output chan_meta_read_t  map_chan_read        [SUBS],
    input  logic             chan_map_rsp_valid   [SUBS],
    output logic             chan_map_rsp_ready   [SUBS],
    input  chan_meta_rsp_t   chan_map_rsp         [SUBS],
    output logic             map_chan_write_valid [SUBS],
    input  logic             map_chan_write_ready [SUBS],
    output stripe_write_t    map_chan_write       [SUBS],
    input  logic             chan_write_done_valid[SUBS],
    input  chan_write_done_t chan_write_done      [SUBS],

    // Shared RS decoder
    output logic        map_rsdec_valid,
    input  logic        rsdec_map_ready,
    output rs_request_t map_rsdec_request,
    input  logic        rsdec_map_valid,
    input  rs_result_t  rsdec_map_result,

    // Corrected and uncorrectable map-table stripes
    output logic       map_csr_corrected,
    output logic       map_csr_error_valid,
    output map_error_t map_csr_error
);

  localparam int unsigned SETS = CFG.map_entries / (MAP_ENTRIES_PER_STRIPE * MAP_WAYS);
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned TAG_WIDTH = CFG.page_width - ENTRY_INDEX_WIDTH - SET_BITS;
  localparam int unsigned DATA_DEPTH = SETS * MAP_WAYS;
  localparam int unsigned DATA_ADDR_WIDTH = SET_BITS + WAY_WIDTH;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [WAY_WIDTH-1:0] way_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } way_tag_t;

  typedef struct packed {
    way_t pointer;
    way_tag_t [MAP_WAYS-1:0] way;
  } tag_word_t;

  // Stage B to C
  typedef struct packed {
    map_source_e source;
    map_req_t    req;
    logic        writes;
    way_t        way;
    logic        pending;
    mshr_t       pending_mshr;
    logic        wb_copy;
    wb_index_t   wb_index;
    mshr_t       install_mshr;
    logic        victim_dirty;
    wb_index_t   victim_wb;
    logic        scan_clean;
    logic        scan_drop;
    tag_word_t   tag_word;
  } op_c_t;

  function automatic line_number_t page_line(input page_t page);
    return page[PAGE_WIDTH-1:ENTRY_INDEX_WIDTH];
  endfunction

  function automatic set_t line_set(input line_number_t line);
    return line[SET_BITS-1:0];
  endfunction

  function automatic tag_t line_tag(input line_number_t line);
    return line[SET_BITS+:TAG_WIDTH];
  endfunction

  // Reset clear of the tag RAM
  logic init_active_q;
  set_t init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_set_q <= '0;
    end else if (top_map_clear) begin
      init_active_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_active_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == set_t'(SETS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign map_top_ready = !init_active_q;

  // Declarations shared across stages
  logic valid_b;
  map_op_b_t op_b;
  logic valid_c;
  op_c_t op_c;
  logic valid_d;

  logic writes_d;
  set_t set_d;
  logic install_d;
  mshr_t install_mshr_d;

  logic [MAP_MSHRS-1:0] mshr_valid_q;
  line_number_t [MAP_MSHRS-1:0] mshr_line_q;
  logic [MAP_MSHRS-1:0] mshr_walk_q;
  logic [MAP_MSHRS-1:0] mshr_dirty_q;
  logic [MAP_WAITERS-1:0] waiter_valid_q;

  logic [MAP_WB_DEPTH-1:0] wb_map_valid;
  logic [MAP_WB_DEPTH-1:0] wb_map_full;
  logic [MAP_WB_DEPTH-1:0] wb_map_ghost;
  line_number_t [MAP_WB_DEPTH-1:0] wb_map_line;
  map_line_t [MAP_WB_DEPTH-1:0] wb_map_data;

  logic replay_active_q;
  logic replay_payload_q;
  map_req_t waiter_rdata;
  map_line_t install_words;

  logic fill_valid;
  logic fill_ready;
  mshr_t fill_mshr;
  map_line_t fill_line;
  logic fill_error;
  logic [MAP_MSHRS-1:0] walk_issued;

  // An op waits in stage A while an op that writes the tag or entry RAM of
  // its set is in B, C or D. We hold it instead of forwarding because the
  // RAMs return the old word on a same-cycle collision.
  function automatic logic set_busy(input set_t set);
    return (valid_b && op_b.writes && (line_set(page_line(op_b.req.page)) == set)) ||
        (valid_c && op_c.writes && (line_set(page_line(op_c.req.page)) == set)) ||
        (valid_d && writes_d && (set_d == set));
  endfunction

  // Install candidate
  logic install_queue_valid;
  mshr_t install_queue_mshr;
  logic install_queue_push;
  mshr_t install_queue_push_mshr;
  logic install_in_flight;
  logic install_go;
  line_number_t install_line;
  assign install_in_flight = (valid_b && (op_b.source == MAP_SOURCE_INSTALL)) ||
      (valid_c && (op_c.source == MAP_SOURCE_INSTALL)) || (valid_d && install_d);
  // A flush op in stage B may take the last free write-back entry
  assign install_go = !init_active_q && !replay_active_q && install_queue_valid &&
      !install_in_flight && !(&wb_map_valid) && !(valid_b && (op_b.source == MAP_SOURCE_SCAN)) &&
      !set_busy(
      line_set(install_line)
  );

  // Request credit, counting the MSHR and waiter slot the request in B may take
  logic request_in_b;
  logic request_credit;
  logic replay_go;

  assign request_in_b = valid_b && (op_b.source == MAP_SOURCE_REQUEST);
  assign replay_go = replay_payload_q && !set_busy(line_set(page_line(waiter_rdata.page)));

  // Scan ops alternate with requests, and take stage A when no request waits
  logic scan_valid;
  set_t scan_set;
  map_scan_mode_e scan_mode;
  logic scan_turn_q;
  logic scan_go;

  assign scan_go = scan_valid && (scan_turn_q || !haz_map_req_valid) && !init_active_q &&
      !replay_active_q && !install_go && !set_busy(
      scan_set
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_turn_q <= 1'b0;
    end else if (scan_go) begin
      scan_turn_q <= 1'b0;
    end else if (scan_valid && haz_map_req_valid && map_haz_req_ready) begin
      scan_turn_q <= 1'b1;
    end
  end

  assign map_haz_req_ready = !init_active_q && !replay_active_q && !install_go && !scan_go &&
      request_credit && !set_busy(
      line_set(page_line(haz_map_req.page))
  );

  // Stage A: pick the op and read its tag word
  logic accept_a;
  map_op_b_t op_a;
  line_number_t line_a;
  logic alloc_b;
  mshr_t alloc_mshr_b;

  assign accept_a = replay_go || install_go || scan_go || (haz_map_req_valid && map_haz_req_ready);

  rga_map_select #(
      .SET_BITS(SET_BITS)
  ) select (
      .map_select_replay_go   (replay_go),
      .map_select_replay_req  (waiter_rdata),
      .map_select_install_go  (install_go),
      .map_select_install_line(install_line),
      .map_select_install_mshr(install_queue_mshr),
      .map_select_scan_go     (scan_go),
      .map_select_scan_set    (scan_set),
      .map_select_scan_mode   (scan_mode),
      .map_select_request     (haz_map_req),
      .map_select_mshr_valid_q(mshr_valid_q),
      .map_select_mshr_line_q (mshr_line_q),
      .map_select_wb_valid    (wb_map_valid),
      .map_select_wb_full     (wb_map_full),
      .map_select_wb_ghost    (wb_map_ghost),
      .map_select_wb_line     (wb_map_line),
      .map_select_alloc_b     (alloc_b),
      .map_select_alloc_mshr_b(alloc_mshr_b),
      .map_select_alloc_line_b(page_line(op_b.req.page)),
      .select_map_op_a        (op_a),
      .select_map_line_a      (line_a)
  );

  logic tag_read;
  set_t tag_read_set;
  logic tag_write;
  set_t tag_write_set;
  tag_word_t tag_wdata;
  tag_word_t tag_rdata;

  assign tag_read = accept_a;
  assign tag_read_set = line_set(line_a);

  rga_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(tag_word_t))
  ) tag_ram (
      .clk           (clk),
      .ram_read      (tag_read),
      .ram_read_addr (tag_read_set),
      .ram_rdata     (tag_rdata),
      .ram_write     (tag_write),
      .ram_write_addr(tag_write_set),
      .ram_wdata     (tag_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= accept_a;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_a) begin
      op_b <= op_a;
    end
  end

  // Stage B: tag compare, miss handling and entry read
  line_number_t line_b;
  tag_t tag_b;
  logic hit_b;
  way_t hit_way_b;
  way_t victim_way_b;
  logic victim_dirty_b;
  logic wb_hit_b;
  logic attach_b;
  logic alloc_walk_b;
  logic alloc_wb_b;
  logic waiter_alloc_b;
  wb_index_t wb_free_b;
  op_c_t op_next_c;
  logic read_data_b;

  assign line_b = page_line(op_b.req.page);
  assign tag_b  = line_tag(line_b);

  // Scan op: the lowest dirty way for a flush, every clean way for an invalidate
  logic scan_b;
  logic scan_flush_b;
  logic [MAP_WAYS-1:0] scan_dirty_b;
  way_t scan_way_b;
  logic scan_found_b;
  logic scan_clean_b;
  logic scan_again_b;

  assign scan_b = valid_b && (op_b.source == MAP_SOURCE_SCAN);
  assign scan_flush_b = scan_b && (op_b.scan_mode == MAP_SCAN_FLUSH);
  assign scan_found_b = (scan_dirty_b != '0);
  assign scan_clean_b = scan_flush_b && scan_found_b && !(&wb_map_valid);
  assign scan_again_b = scan_flush_b &&
      ((scan_found_b && (&wb_map_valid)) || ((scan_dirty_b & (scan_dirty_b - 1'b1)) != '0));

  // Free write-back entry, lowest first
  always_comb begin
    wb_free_b = '0;
    for (int entry = MAP_WB_DEPTH - 1; entry >= 0; entry--) begin
      if (!wb_map_valid[entry]) begin
        wb_free_b = wb_index_t'(entry);
      end
    end
  end

  assign wb_hit_b = op_b.wb_match && wb_map_valid[op_b.wb_match_index] &&
      !wb_map_ghost[op_b.wb_match_index];
  assign attach_b = request_in_b && op_b.mshr_match;
  assign alloc_wb_b = request_in_b && !op_b.mshr_match && !hit_b && wb_hit_b;
  assign alloc_walk_b = request_in_b && !op_b.mshr_match && !hit_b && !wb_hit_b;
  assign alloc_b = alloc_wb_b || alloc_walk_b;
  assign waiter_alloc_b = attach_b || alloc_b;

  logic data_read;
  logic [DATA_ADDR_WIDTH-1:0] data_read_addr;
  logic data_write;
  logic [DATA_ADDR_WIDTH-1:0] data_write_addr;
  map_line_t data_wdata;
  map_line_t data_rdata;

  always_comb begin
    op_next_c = '0;
    op_next_c.source = op_b.source;
    op_next_c.req = op_b.req;
    op_next_c.writes = op_b.writes;
    op_next_c.tag_word = tag_rdata;
    op_next_c.install_mshr = op_b.install_mshr;
    op_next_c.wb_index = op_b.wb_match_index;
    op_next_c.wb_copy = alloc_wb_b;
    op_next_c.pending = waiter_alloc_b;
    op_next_c.pending_mshr = attach_b ? op_b.match_mshr : alloc_mshr_b;
    read_data_b = 1'b1;
    if (op_b.source == MAP_SOURCE_INSTALL) begin
      op_next_c.way = victim_way_b;
      op_next_c.victim_dirty = victim_dirty_b;
      op_next_c.victim_wb = wb_free_b;
    end else if (op_b.source == MAP_SOURCE_SCAN) begin
      read_data_b = scan_clean_b;
      op_next_c.way = scan_way_b;
      op_next_c.victim_dirty = scan_clean_b;
      op_next_c.victim_wb = wb_free_b;
      op_next_c.scan_clean = scan_clean_b;
      op_next_c.scan_drop = (op_b.scan_mode == MAP_SCAN_INVALIDATE);
    end else begin
      read_data_b   = hit_b && !attach_b;
      op_next_c.way = hit_way_b;
    end
  end

  assign data_read = valid_b && read_data_b;
  assign data_read_addr = {line_set(line_b), op_next_c.way};

  rga_ram_1r1w #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(MAP_LINE_BITS)
  ) data_ram (
      .clk           (clk),
      .ram_read      (data_read),
      .ram_read_addr (data_read_addr),
      .ram_rdata     (data_rdata),
      .ram_write     (data_write),
      .ram_write_addr(data_write_addr),
      .ram_wdata     (data_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
    end else begin
      valid_c <= valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) begin
      op_c <= op_next_c;
    end
  end

  // Stage C: entry select and merge
  map_entry_t entry_c;
  logic applied_c;
  logic entry_write_c;
  map_line_t new_words_c;
  logic final_c;
  logic wb_fill_c;

  assign final_c = (op_c.source != MAP_SOURCE_INSTALL) && (op_c.source != MAP_SOURCE_SCAN) && !op_c.pending;

  rga_map_merge merge (
      .map_merge_line_c   (data_rdata),
      .map_merge_op_c(op_c.req.op),
      .map_merge_index_c(op_c.req.page[ENTRY_INDEX_WIDTH-1:0]),
      .map_merge_request_entry_c(op_c.req.entry),
      .map_merge_final_c  (final_c),
      .merge_map_entry_c  (entry_c),
      .merge_map_applied_c(applied_c),
      .merge_map_write_c  (entry_write_c),
      .merge_map_line_c   (new_words_c)
  );

  assign wb_fill_c = valid_c && ((op_c.source == MAP_SOURCE_INSTALL) || (op_c.source == MAP_SOURCE_SCAN)) &&
      op_c.victim_dirty;

  // Stage C to D
  map_result_t result_d;
  logic result_valid_d;
  logic entry_write_d;
  logic [DATA_ADDR_WIDTH-1:0] data_addr_d;
  map_line_t words_d;
  tag_word_t tag_word_d;
  way_t way_d;
  logic install_dirty_d;
  logic scan_d;
  logic scan_clean_d;
  logic scan_drop_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
    end else begin
      valid_d <= valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c) begin
      result_valid_d <= (op_c.source != MAP_SOURCE_INSTALL) && (op_c.source != MAP_SOURCE_SCAN);
      scan_d <= (op_c.source == MAP_SOURCE_SCAN);
      scan_clean_d <= op_c.scan_clean;
      scan_drop_d <= op_c.scan_drop;
      result_d.op <= op_c.req.op;
      result_d.id <= op_c.req.id;
      result_d.page <= op_c.req.page;
      result_d.status <= op_c.pending ? MAP_RESULT_PENDING : MAP_RESULT_FINAL;
      result_d.mshr <= op_c.pending ? op_c.pending_mshr : '0;
      result_d.applied <= final_c && applied_c;
      result_d.entry <= final_c ? entry_c : '0;
      writes_d <= op_c.writes;
      set_d <= line_set(page_line(op_c.req.page));
      install_d <= (op_c.source == MAP_SOURCE_INSTALL);
      install_mshr_d <= op_c.install_mshr;
      install_dirty_d <= mshr_dirty_q[op_c.install_mshr];
      entry_write_d <= entry_write_c;
      data_addr_d <= {line_set(page_line(op_c.req.page)), op_c.way};
      words_d <= new_words_c;
      tag_word_d <= op_c.tag_word;
      way_d <= op_c.way;
    end
  end

  // Way lookup at B and tag word update at D
  tag_word_t tag_next_d;

  rga_map_ways #(
      .TAG_WIDTH(TAG_WIDTH)
  ) ways (
      .map_ways_word_b         (tag_rdata),
      .map_ways_tag_b          (tag_b),
      .ways_map_hit_b          (hit_b),
      .ways_map_hit_way_b      (hit_way_b),
      .ways_map_victim_way_b   (victim_way_b),
      .ways_map_victim_dirty_b (victim_dirty_b),
      .ways_map_dirty_b        (scan_dirty_b),
      .ways_map_dirty_way_b    (scan_way_b),
      .map_ways_word_d         (tag_word_d),
      .map_ways_install_d      (install_d),
      .map_ways_install_dirty_d(install_dirty_d),
      .map_ways_install_tag_d  (line_tag(page_line(result_d.page))),
      .map_ways_scan_d         (scan_d),
      .map_ways_scan_clean_d   (scan_clean_d),
      .map_ways_scan_drop_d    (scan_drop_d),
      .map_ways_way_d          (way_d),
      .ways_map_word_next_d    (tag_next_d)
  );

  // Stage D: RAM writes and result
  assign data_write = valid_d && (install_d || entry_write_d);
  assign data_write_addr = data_addr_d;
  assign data_wdata = install_d ? install_words : words_d;

  assign tag_write = init_active_q || (valid_d && (install_d || entry_write_d || scan_d));
  assign tag_write_set = init_active_q ? init_set_q : set_d;
  assign tag_wdata = init_active_q ? '0 : tag_next_d;

  assign map_haz_result_valid = valid_d && result_valid_d;
  assign map_haz_result = result_d;

  // Miss handling
  rga_map_mshr #(
      .SUBS(SUBS)
  ) miss (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mshr_map_free_mshr       (alloc_mshr_b),
      .map_mshr_request_in_b    (request_in_b),
      .mshr_map_credit          (request_credit),
      .map_mshr_alloc_b         (valid_b && alloc_b),
      .map_mshr_alloc_walk_b    (alloc_walk_b),
      .map_mshr_alloc_wb_b      (alloc_wb_b),
      .map_mshr_line_b          (line_b),
      .map_mshr_attach_b        (valid_b && attach_b),
      .map_mshr_attach_index_b  (op_b.match_mshr),
      .map_mshr_req_b           (op_b.req),
      .mshr_map_valid_q         (mshr_valid_q),
      .mshr_map_line_q          (mshr_line_q),
      .mshr_map_walk_q          (mshr_walk_q),
      .mshr_map_dirty_q         (mshr_dirty_q),
      .mshr_map_waiter_valid_q  (waiter_valid_q),
      .walk_mshr_issued         (walk_issued),
      .map_mshr_copy_c          (valid_c && op_c.wb_copy),
      .map_mshr_copy_index_c    (op_c.pending_mshr),
      .map_mshr_copy_line_c     (wb_map_data[op_c.wb_index]),
      .walk_mshr_fill_valid     (fill_valid),
      .mshr_walk_fill_ready     (fill_ready),
      .walk_mshr_fill_mshr      (fill_mshr),
      .walk_mshr_fill_line      (fill_line),
      .walk_mshr_fill_error     (fill_error),
      .mshr_map_line_write      (install_queue_push),
      .mshr_map_line_write_mshr (install_queue_push_mshr),
      .mshr_map_install_valid   (install_queue_valid),
      .mshr_map_install_mshr    (install_queue_mshr),
      .mshr_map_install_line    (install_line),
      .map_mshr_install_go      (install_go),
      .mshr_map_install_words   (install_words),
      .map_mshr_replay_start    (valid_d && install_d),
      .map_mshr_replay_mshr     (install_mshr_d),
      .map_mshr_replay_go       (replay_go),
      .mshr_map_replay_active_q (replay_active_q),
      .mshr_map_replay_payload_q(replay_payload_q),
      .mshr_map_replay_req      (waiter_rdata),
      .map_csr_error_valid      (map_csr_error_valid),
      .map_csr_error            (map_csr_error)
  );

  // Write-back buffer
  logic wb_reserve_b;
  way_t wb_reserve_way_b;
  line_number_t wb_reserve_line_b;
  logic wb_flush_pending;
  logic scan_wb_mark;
  logic scan_start;

  assign wb_reserve_b = (valid_b && (op_b.source == MAP_SOURCE_INSTALL) && victim_dirty_b) ||
      scan_clean_b;
  assign wb_reserve_way_b = (op_b.source == MAP_SOURCE_SCAN) ? scan_way_b : victim_way_b;
  assign wb_reserve_line_b = line_number_t'({
    tag_rdata.way[wb_reserve_way_b].tag, line_set(line_b)
  });
  assign scan_start = top_map_scan_start && !init_active_q;

  logic wb_write_valid;
  logic wb_write_ready;
  line_number_t wb_write_line;
  map_line_t wb_write_data;

  rga_map_wb #(
      .CFG(CFG)
  ) write_back (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wb_map_valid         (wb_map_valid),
      .wb_map_full          (wb_map_full),
      .wb_map_ghost         (wb_map_ghost),
      .wb_map_line          (wb_map_line),
      .wb_map_data          (wb_map_data),
      .map_wb_reserve       (wb_reserve_b),
      .map_wb_reserve_index (wb_free_b),
      .map_wb_reserve_line  (wb_reserve_line_b),
      .map_wb_fill          (wb_fill_c),
      .map_wb_fill_index    (op_c.victim_wb),
      .map_wb_fill_data     (data_rdata),
      .map_wb_ghost         (valid_b && alloc_wb_b),
      .map_wb_ghost_index   (op_b.wb_match_index),
      .map_wb_flush_start   (scan_start && (top_map_scan_mode == MAP_SCAN_FLUSH)),
      .map_wb_flush_mark    (scan_wb_mark),
      .wb_map_flush_pending (wb_flush_pending),
      .wb_walk_write_valid  (wb_write_valid),
      .walk_wb_write_ready  (wb_write_ready),
      .wb_walk_write_line   (wb_write_line),
      .wb_walk_write_data   (wb_write_data),
      .chan_write_done_valid(chan_write_done_valid),
      .chan_write_done      (chan_write_done)
  );

  // Walker
  rga_map_walker #(
      .CFG(CFG)
  ) walker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_walk_pending    (mshr_walk_q),
      .map_walk_line       (mshr_line_q),
      .walk_map_issued     (walk_issued),
      .walk_map_fill_valid (fill_valid),
      .map_walk_fill_ready (fill_ready),
      .walk_map_fill_mshr  (fill_mshr),
      .walk_map_fill_line  (fill_line),
      .walk_map_fill_error (fill_error),
      .walk_map_corrected  (map_csr_corrected),
      .map_walk_write_valid(wb_write_valid),
      .walk_map_write_ready(wb_write_ready),
      .map_walk_write_line (wb_write_line),
      .map_walk_write_data (wb_write_data),
      .map_chan_read_valid (map_chan_read_valid),
      .map_chan_read_ready (map_chan_read_ready),
      .map_chan_read       (map_chan_read),
      .chan_map_rsp_valid  (chan_map_rsp_valid),
      .chan_map_rsp_ready  (chan_map_rsp_ready),
      .chan_map_rsp        (chan_map_rsp),
      .map_chan_write_valid(map_chan_write_valid),
      .map_chan_write_ready(map_chan_write_ready),
      .map_chan_write      (map_chan_write),
      .walk_rsdec_valid    (map_rsdec_valid),
      .rsdec_walk_ready    (rsdec_map_ready),
      .walk_rsdec_request  (map_rsdec_request),
      .rsdec_walk_valid    (rsdec_map_valid),
      .rsdec_walk_result   (rsdec_map_result)
  );

  // Flush and invalidate scans
  rga_map_scan #(
      .SETS(SETS)
  ) scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .top_scan_start       (scan_start),
      .top_scan_mode        (top_map_scan_mode),
      .scan_top_busy        (map_top_scan_busy),
      .map_scan_mshr_dirty  (mshr_valid_q & mshr_dirty_q),
      .scan_map_valid       (scan_valid),
      .map_scan_go          (scan_go),
      .scan_map_set         (scan_set),
      .scan_map_mode        (scan_mode),
      .map_scan_again       (valid_b && scan_again_b),
      .map_scan_again_set   (line_set(line_b)),
      .map_scan_in_flight   ((valid_c && (op_c.source == MAP_SOURCE_SCAN)) || (valid_d && scan_d)),
      .wb_scan_flush_pending(wb_flush_pending),
      .scan_wb_mark         (scan_wb_mark)
  );

  // Nothing parked, replayed, installed, scanned or waiting for its write-back
  assign map_top_idle = !init_active_q && !valid_b && !valid_c && !valid_d &&
      (mshr_valid_q == '0) && !install_queue_valid && !replay_active_q && (wb_map_valid == '0) &&
      !map_top_scan_busy;

endmodule
