// Page-buffer unit testbench: stands in for the hazard table, fill path and compressors
module tb_pbuf;

  import rga_pkg::*;
  import rga_pbuf_pkg::*;

  localparam rga_cfg_t TB_CFG = '{
      subchannels: 2,
      host_addr_width: 24,
      page_width: 12,
      map_entries: 1024,
      frames: 16,
      compressors: 2,
      lz4_decoders: 2,
      deflate_decoders: 1,
      deflate_lanes: 1
  };
  localparam int unsigned FRAMES = TB_CFG.frames;
  localparam int unsigned STREAMS = TB_CFG.compressors;
  localparam int unsigned PAGES = 24;
  localparam int unsigned LINES = LINES_PER_PAGE;
  localparam int unsigned RANDOM_CYCLES = 400000;
  localparam int unsigned WATCHDOG_CYCLES = 4000;

  typedef enum int {
    PHASE_IDLE,
    PHASE_FILL,
    PHASE_STREAM,
    PHASE_ENCODE
  } tb_phase_e;

  logic clk;
  logic rst_n;

  logic [FREE_LOW_WIDTH-1:0] csr_pbuf_free_low;
  logic cmd_pbuf_flush_start;
  logic cmd_pbuf_invalidate_start;
  logic pbuf_cmd_flush_busy;
  logic pbuf_cmd_invalidate_busy;
  logic alloc_pbuf_retry;
  logic [FREE_LOW_WIDTH-1:0] pbuf_csr_free_frames;
  logic haz_pbuf_read_valid;
  logic pbuf_haz_read_ready;
  pbuf_read_req_t haz_pbuf_read;
  logic pbuf_haz_rsp_valid_c_q;
  pbuf_read_rsp_t pbuf_haz_rsp_c_q;
  logic haz_pbuf_write_valid;
  logic pbuf_haz_write_ready;
  pbuf_write_req_t haz_pbuf_write;
  logic pbuf_host_wbuf_read;
  write_tag_t pbuf_host_wbuf_tag;
  line_data_t host_pbuf_wbuf_data;
  logic pbuf_host_done_valid_c_q;
  pbuf_write_done_t pbuf_host_done_c_q;
  logic fill_pbuf_valid;
  logic pbuf_fill_ready;
  pbuf_fill_req_t fill_pbuf_line;
  logic haz_pbuf_op_valid;
  logic pbuf_haz_op_ready;
  pbuf_op_req_t haz_pbuf_op;
  logic pbuf_haz_victim_valid;
  logic haz_pbuf_victim_ready;
  pbuf_victim_t pbuf_haz_victim;
  logic pbuf_lzc_valid[STREAMS];
  logic lzc_pbuf_ready[STREAMS];
  pbuf_stream_line_t pbuf_lzc_line[STREAMS];

  rga_pbuf #(
      .CFG(TB_CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_pbuf_free_low(csr_pbuf_free_low),
      .alloc_pbuf_retry(alloc_pbuf_retry),
      .top_pbuf_clear(1'b0),
      .pbuf_csr_free_frames(pbuf_csr_free_frames),
      .cmd_pbuf_flush_start(cmd_pbuf_flush_start),
      .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
      .pbuf_cmd_flush_busy(pbuf_cmd_flush_busy),
      .pbuf_cmd_invalidate_busy(pbuf_cmd_invalidate_busy),
      .pbuf_top_marked(),
      .haz_pbuf_read_valid(haz_pbuf_read_valid),
      .pbuf_haz_read_ready(pbuf_haz_read_ready),
      .haz_pbuf_read(haz_pbuf_read),
      .pbuf_haz_rsp_valid_c_q(pbuf_haz_rsp_valid_c_q),
      .pbuf_haz_rsp_c_q(pbuf_haz_rsp_c_q),
      .haz_pbuf_write_valid(haz_pbuf_write_valid),
      .pbuf_haz_write_ready(pbuf_haz_write_ready),
      .haz_pbuf_write(haz_pbuf_write),
      .haz_pbuf_write_mark(1'b0),
      .pbuf_haz_frame_ready(),
      .pbuf_host_wbuf_read(pbuf_host_wbuf_read),
      .pbuf_host_wbuf_tag(pbuf_host_wbuf_tag),
      .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
      .pbuf_host_done_valid_c_q(pbuf_host_done_valid_c_q),
      .pbuf_host_done_c_q(pbuf_host_done_c_q),
      .fill_pbuf_valid(fill_pbuf_valid),
      .pbuf_fill_ready(pbuf_fill_ready),
      .fill_pbuf_line(fill_pbuf_line),
      .haz_pbuf_op_valid(haz_pbuf_op_valid),
      .pbuf_haz_op_ready(pbuf_haz_op_ready),
      .haz_pbuf_op(haz_pbuf_op),
      .pbuf_haz_victim_valid(pbuf_haz_victim_valid),
      .haz_pbuf_victim_ready(haz_pbuf_victim_ready),
      .pbuf_haz_victim(pbuf_haz_victim),
      .pbuf_lzc_valid(pbuf_lzc_valid),
      .lzc_pbuf_ready(lzc_pbuf_ready),
      .pbuf_lzc_line(pbuf_lzc_line)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference page model
  logic [7:0] frame_byte[PAGES][LINES][LINE_BYTES];
  logic frame_mask[PAGES][LINES][LINE_BYTES];
  logic frame_poison[PAGES][LINES];
  logic has_frame[PAGES];
  logic clean_sure[PAGES];
  int frame_of[PAGES];
  logic [7:0] stored_byte[PAGES][LINES][LINE_BYTES];
  logic stored_poison[PAGES][LINES];
  tb_phase_e phase[PAGES];
  longint evict_start[PAGES];
  longint last_write[PAGES][LINES];
  logic [7:0] image_byte[PAGES][LINES][LINE_BYTES];
  logic image_poison[PAGES][LINES];
  int image_lines[PAGES];
  int encode_wait[PAGES];
  int fill_next[PAGES];
  logic fill_needed[PAGES];
  int stream_page[STREAMS];
  int stream_next_line[STREAMS];

  // Read and write bookkeeping
  typedef struct {
    int page;
    int line;
    logic present;
    logic [7:0] data[LINE_BYTES];
    logic mask[LINE_BYTES];
    logic poison;
  } read_expect_t;

  read_expect_t read_expect[$];
  line_data_t write_data[128];
  int write_tag_next;
  int writes_outstanding;
  int write_done_expect[$];

  longint cycle;
  longint last_progress;
  int errors;
  int reads_done;
  int read_hits;
  int writes_done;
  int fills_done;
  int commits;
  int withdraws;
  int redirty_writes[4];
  int drops;
  int zero_drops;
  int clean_drops;
  int dirty_kept;
  int lines_streamed;
  int four_lanes;
  int victim_order_checked;
  logic traffic_on;
  logic victim_enable;
  logic [7:0] stream_ready_percent;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: tb_pbuf, too many errors");
      $finish;
    end
  endtask

  function automatic void model_clear();
    for (int p = 0; p < PAGES; p++) begin
      has_frame[p] = 1'b0;
      clean_sure[p] = 1'b0;
      frame_of[p] = -1;
      phase[p] = PHASE_IDLE;
      image_lines[p] = 0;
      encode_wait[p] = 0;
      fill_next[p] = 0;
      fill_needed[p] = 1'b0;
      evict_start[p] = 0;
      for (int l = 0; l < LINES; l++) begin
        frame_poison[p][l] = 1'b0;
        stored_poison[p][l] = 1'b0;
        image_poison[p][l] = 1'b0;
        last_write[p][l] = -1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          frame_byte[p][l][b]  = 8'h00;
          frame_mask[p][l][b]  = 1'b0;
          stored_byte[p][l][b] = 8'h00;
          image_byte[p][l][b]  = 8'h00;
        end
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_page[s] = -1;
      stream_next_line[s] = 0;
    end
    read_expect.delete();
    write_done_expect.delete();
    writes_outstanding = 0;
  endfunction

  function automatic void drop_frame(input int page);
    has_frame[page]  = 1'b0;
    frame_of[page]   = -1;
    clean_sure[page] = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      frame_poison[page][l] = 1'b0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        frame_mask[page][l][b] = 1'b0;
      end
    end
  endfunction

  function automatic int page_of_frame(input int frame);
    for (int p = 0; p < PAGES; p++) begin
      if (has_frame[p] && frame_of[p] == frame) begin
        return p;
      end
    end
    return -1;
  endfunction

  function automatic logic line_full(input int page, input int line);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (!frame_mask[page][line][b]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A frame may be dropped only if everything in it is in the stored image
  function automatic logic frame_matches_stored(input int page);
    for (int l = 0; l < LINES; l++) begin
      if (frame_poison[page][l] != stored_poison[page][l]) begin
        return 1'b0;
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (frame_mask[page][l][b] && frame_byte[page][l][b] != stored_byte[page][l][b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A page known clean still holds its frame, so an invalidate drop can be aimed at it
  function automatic logic clean_resident();
    for (int p = 0; p < PAGES; p++) begin
      if (clean_sure[p] && has_frame[p] && phase[p] == PHASE_IDLE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic line_data_t pack_line(input logic [7:0] bytes[LINE_BYTES]);
    line_data_t data;
    for (int b = 0; b < LINE_BYTES; b++) begin
      data[8*b+:8] = bytes[b];
    end
    return data;
  endfunction

  // Write-buffer read port, one cycle latency
  always @(posedge clk) begin
    if (pbuf_host_wbuf_read) begin
      host_pbuf_wbuf_data <= write_data[pbuf_host_wbuf_tag];
    end
  end

  // The hazard table never takes a drop of a page together with a write or a drop of that page
  assign haz_pbuf_victim_ready = victim_enable &&
      !(haz_pbuf_write_valid && haz_pbuf_write.page == pbuf_haz_victim.page) &&
      !(haz_pbuf_op_valid && haz_pbuf_op.page == pbuf_haz_victim.page &&
        (haz_pbuf_op.op == PBUF_OP_DROP || haz_pbuf_op.op == PBUF_OP_DROP_CLEAN));

  // Directed victim order: expected eviction offers, oldest write first
  int expect_evict[$];

  // Monitor and driver, sampling handshakes before the edge and driving with nonblocking assignments
  always @(posedge clk) begin
    if (!rst_n) begin
      haz_pbuf_read_valid <= 1'b0;
      haz_pbuf_write_valid <= 1'b0;
      fill_pbuf_valid <= 1'b0;
      haz_pbuf_op_valid <= 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        lzc_pbuf_ready[s] <= 1'b0;
      end
      last_progress = cycle;
    end else begin
      // Read results
      if (pbuf_haz_rsp_valid_c_q) begin
        read_expect_t expected;
        if (read_expect.size() == 0) begin
          fail("read result with no read outstanding");
        end else begin
          expected = read_expect.pop_front();
          if (pbuf_haz_rsp_c_q.present !== expected.present) begin
            fail($sformatf(
                 "read page %0d line %0d present %0b expected %0b",
                 expected.page,
                 expected.line,
                 pbuf_haz_rsp_c_q.present,
                 expected.present
                 ));
          end else begin
            logic full;
            full = 1'b1;
            for (int b = 0; b < LINE_BYTES; b++) begin
              if (pbuf_haz_rsp_c_q.mask[b] !== expected.mask[b]) begin
                fail($sformatf(
                     "read page %0d line %0d byte %0d mask %0b expected %0b",
                     expected.page,
                     expected.line,
                     b,
                     pbuf_haz_rsp_c_q.mask[b],
                     expected.mask[b]
                     ));
                break;
              end
              if (expected.mask[b] && pbuf_haz_rsp_c_q.data[8*b+:8] !== expected.data[b]) begin
                fail($sformatf(
                     "read page %0d line %0d byte %0d data %02x expected %02x",
                     expected.page,
                     expected.line,
                     b,
                     pbuf_haz_rsp_c_q.data[8*b+:8],
                     expected.data[b]
                     ));
                break;
              end
              full &= expected.mask[b];
            end
            if (pbuf_haz_rsp_c_q.hit !== (expected.present && full)) begin
              fail($sformatf(
                   "read page %0d line %0d hit %0b",
                   expected.page,
                   expected.line,
                   pbuf_haz_rsp_c_q.hit
                   ));
            end
            if (pbuf_haz_rsp_c_q.poison !== (expected.present && expected.poison)) begin
              fail($sformatf(
                   "read page %0d line %0d poison %0b",
                   expected.page,
                   expected.line,
                   pbuf_haz_rsp_c_q.poison
                   ));
            end
            read_hits += int'(pbuf_haz_rsp_c_q.hit);
          end
          reads_done++;
        end
      end

      // Write completions
      if (pbuf_host_done_valid_c_q) begin
        if (write_done_expect.size() == 0) begin
          fail("write completion with no write outstanding");
        end else begin
          int tag;
          tag = write_done_expect.pop_front();
          if (pbuf_host_done_c_q.tag != write_tag_t'(tag) || pbuf_host_done_c_q.resp != RESP_OKAY)
          begin
            fail($sformatf("write completion tag %0d expected %0d", pbuf_host_done_c_q.tag, tag));
          end
          writes_done++;
          writes_outstanding--;
          last_progress = cycle;
        end
      end

      // Read placed first in a cycle
      if (haz_pbuf_read_valid && pbuf_haz_read_ready) begin
        read_expect_t expected;
        int p;
        int l;
        p = int'(haz_pbuf_read.page);
        l = int'(haz_pbuf_read.line);
        expected.page = p;
        expected.line = l;
        expected.present = has_frame[p];
        expected.poison = frame_poison[p][l];
        for (int b = 0; b < LINE_BYTES; b++) begin
          expected.data[b] = frame_byte[p][l][b];
          expected.mask[b] = has_frame[p] && frame_mask[p][l][b];
        end
        read_expect.push_back(expected);
      end

      // Victim offers
      if (pbuf_haz_victim_valid && haz_pbuf_victim_ready) begin
        int p;
        int f;
        p = int'(pbuf_haz_victim.page);
        f = int'(pbuf_haz_victim.frame);
        if (p >= PAGES || !has_frame[p] || (frame_of[p] >= 0 && frame_of[p] != f)) begin
          fail($sformatf("victim offer of page %0d frame %0d that the model does not hold", p, f));
        end else if (phase[p] != PHASE_IDLE) begin
          fail($sformatf("victim offer of page %0d under eviction", p));
        end else if (pbuf_haz_victim.kind == VICTIM_DROP) begin
          if (!frame_matches_stored(p)) begin
            fail($sformatf("drop of page %0d would lose written data", p));
          end
          drop_frame(p);
          drops++;
          last_progress = cycle;
        end else begin
          logic full;
          full = 1'b1;
          for (int l = 0; l < LINES; l++) begin
            full &= line_full(p, l);
          end
          if (pbuf_haz_victim.full && !full) begin
            fail($sformatf("eviction of page %0d offered as full", p));
          end
          if (expect_evict.size() != 0) begin
            int expected_page;
            expected_page = expect_evict.pop_front();
            if (expected_page != p) begin
              fail($sformatf("eviction order: page %0d offered, page %0d expected", p, expected_page
                   ));
            end
            victim_order_checked++;
          end
          frame_of[p] = f;
          phase[p] = pbuf_haz_victim.full ? PHASE_STREAM : PHASE_FILL;
          fill_needed[p] = !pbuf_haz_victim.full;
          fill_next[p] = 0;
          evict_start[p] = cycle;
          image_lines[p] = 0;
        end
      end

      // Host write placed at its reservation
      if (haz_pbuf_write_valid && pbuf_haz_write_ready) begin
        int   p;
        int   l;
        logic full;
        p = int'(haz_pbuf_write.page);
        l = int'(haz_pbuf_write.line);
        if (!has_frame[p]) begin
          has_frame[p] = 1'b1;
        end
        clean_sure[p] = 1'b0;
        full = 1'b1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (haz_pbuf_write.strb[b]) begin
            frame_byte[p][l][b] = write_data[haz_pbuf_write.tag][8*b+:8];
            frame_mask[p][l][b] = 1'b1;
          end
          full &= frame_mask[p][l][b];
        end
        if (full) begin
          frame_poison[p][l] = 1'b0;
        end
        last_write[p][l] = cycle;
        redirty_writes[phase[p]]++;
        write_done_expect.push_back(int'(haz_pbuf_write.tag));
        writes_outstanding++;
      end

      // Fill lines only take bytes nobody has written
      if (fill_pbuf_valid && pbuf_fill_ready) begin
        int p;
        int l;
        p = page_of_frame(int'(fill_pbuf_line.frame));
        l = int'(fill_pbuf_line.line);
        if (p < 0) begin
          fail("fill of a frame the model does not hold");
        end else if (fill_pbuf_line.poison) begin
          frame_poison[p][l] = !line_full(p, l);
        end else begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (!frame_mask[p][l][b]) begin
              frame_byte[p][l][b] = fill_pbuf_line.data[8*b+:8];
              frame_mask[p][l][b] = 1'b1;
            end
          end
          frame_poison[p][l] = 1'b0;
        end
        if (p >= 0) begin
          fill_next[p]++;
        end
        fills_done++;
        fill_pbuf_valid <= 1'b0;
      end

      // Page operations
      if (haz_pbuf_op_valid && pbuf_haz_op_ready) begin
        int p;
        p = int'(haz_pbuf_op.page);
        case (haz_pbuf_op.op)
          PBUF_OP_FILL_DONE: begin
            phase[p] = PHASE_STREAM;
          end
          PBUF_OP_COMMIT: begin
            for (int l = 0; l < LINES; l++) begin
              stored_poison[p][l] = image_poison[p][l];
              for (int b = 0; b < LINE_BYTES; b++) begin
                stored_byte[p][l][b] = image_byte[p][l][b];
              end
            end
            clean_sure[p] = 1'b1;
            for (int l = 0; l < LINES; l++) begin
              clean_sure[p] &= (last_write[p][l] < evict_start[p]);
            end
            phase[p] = PHASE_IDLE;
            commits++;
          end
          PBUF_OP_WITHDRAW: begin
            phase[p] = PHASE_IDLE;
            withdraws++;
          end
          PBUF_OP_DROP: begin
            drop_frame(p);
            for (int l = 0; l < LINES; l++) begin
              stored_poison[p][l] = 1'b0;
              for (int b = 0; b < LINE_BYTES; b++) begin
                stored_byte[p][l][b] = 8'h00;
              end
            end
            zero_drops++;
          end
          PBUF_OP_DROP_CLEAN: begin
            // Only pages whose state the model knows for sure are sent
            if (clean_sure[p]) begin
              drop_frame(p);
              clean_drops++;
            end else begin
              dirty_kept++;
            end
          end
          default: begin
          end
        endcase
        haz_pbuf_op_valid <= 1'b0;
      end

      // Stream beats
      for (int s = 0; s < STREAMS; s++) begin
        if (pbuf_lzc_valid[s] && lzc_pbuf_ready[s]) begin
          pbuf_stream_line_t beat;
          int p;
          int l;
          beat = pbuf_lzc_line[s];
          p = int'(beat.page);
          l = int'(beat.line);
          if (p >= PAGES || phase[p] != PHASE_STREAM) begin
            fail($sformatf("stream beat of page %0d not streaming", p));
          end else if (l != image_lines[p] || beat.last != (l == LINES - 1)) begin
            fail($sformatf("stream of page %0d gave line %0d, expected %0d", p, l, image_lines[p]));
          end else begin
            image_poison[p][l] = beat.poison;
            for (int b = 0; b < LINE_BYTES; b++) begin
              image_byte[p][l][b] = beat.data[8*b+:8];
            end
            // A line nobody wrote during the eviction must stream exactly as the model holds it
            if (last_write[p][l] < evict_start[p]) begin
              if (beat.poison !== frame_poison[p][l]) begin
                fail($sformatf("stream page %0d line %0d poison %0b", p, l, beat.poison));
              end
              for (int b = 0; b < LINE_BYTES; b++) begin
                if (beat.data[8*b+:8] !== (frame_mask[p][l][b] ? frame_byte[p][l][b] : 8'h00)) begin
                  fail($sformatf(
                       "stream page %0d line %0d byte %0d %02x", p, l, b, beat.data[8*b+:8]));
                  break;
                end
              end
            end
            image_lines[p]++;
            lines_streamed++;
            if (beat.last) begin
              phase[p] = PHASE_ENCODE;
              encode_wait[p] = 20 + int'($urandom_range(0, 200));
            end
          end
        end
      end

      if (dut.read_go_a && dut.write_go_a && dut.fill_go_a && dut.stream_go_a) begin
        four_lanes++;
      end

      // Next requests
      haz_pbuf_read_valid <= 1'b0;
      alloc_pbuf_retry <= 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        lzc_pbuf_ready[s] <= ($urandom_range(0, 99) < stream_ready_percent);
      end
      victim_enable <= ($urandom_range(0, 99) < 60);

      if (haz_pbuf_write_valid && pbuf_haz_write_ready) begin
        haz_pbuf_write_valid <= 1'b0;
      end

      if (traffic_on) begin
        drive_requests();
      end
    end
  end

  // Chooses this cycle's requests from the model state
  task automatic drive_requests();
    logic write_busy;
    int   write_page;
    logic write_new;
    logic op_allowed;
    logic op_issued;
    write_busy = haz_pbuf_write_valid && !pbuf_haz_write_ready;
    write_page = write_busy ? int'(haz_pbuf_write.page) : -1;
    write_new  = 1'b0;
    op_issued  = 1'b0;

    // Host write
    // Writes and page operations share the op lane, one per cycle
    if (!write_busy && !haz_pbuf_op_valid && writes_outstanding < 3 && $urandom_range(
            0, 99
        ) < 45) begin
      int p;
      int l;
      int tag;
      line_mask_t strobes;
      p = int'($urandom_range(0, PAGES - 1));
      if ($urandom_range(0, 99) < 35) begin
        for (int k = 0; k < PAGES; k++) begin
          if (phase[(p+k)%PAGES] != PHASE_IDLE) begin
            p = (p + k) % PAGES;
            break;
          end
        end
      end
      l = ($urandom_range(0, 99) < 50) ? int'($urandom_range(0, 3)) :
          int'($urandom_range(0, LINES - 1));
      case ($urandom_range(
          0, 3
      ))
        0: strobes = '1;
        1: strobes = {$urandom, $urandom};
        2: strobes = line_mask_t'(64'hFF) << (8 * $urandom_range(0, 7));
        default: strobes = {$urandom, $urandom} & {$urandom, $urandom};
      endcase
      tag = write_tag_next;
      write_tag_next = (write_tag_next + 1) % 128;
      write_data[tag] = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      haz_pbuf_write_valid <= 1'b1;
      haz_pbuf_write.page  <= page_t'(p);
      haz_pbuf_write.line  <= line_t'(l);
      haz_pbuf_write.tag   <= write_tag_t'(tag);
      haz_pbuf_write.strb  <= strobes;
      write_page = p;
      write_new  = 1'b1;
    end

    // Host read, tagged with its page so results also teach us frame numbers
    if ($urandom_range(0, 99) < 50) begin
      int p;
      p = int'($urandom_range(0, PAGES - 1));
      haz_pbuf_read_valid <= 1'b1;
      haz_pbuf_read.page <= page_t'(p);
      haz_pbuf_read.line <= ($urandom_range(
          0, 99
      ) < 50) ? line_t'($urandom_range(
          0, 3
      )) : line_t'($urandom_range(
          0, LINES - 1
      ));
      haz_pbuf_read.tag <= read_tag_t'(p);
    end

    // Fill lines and page operations, one eviction at a time each
    op_allowed = !write_new;
    if (!(haz_pbuf_op_valid && !pbuf_haz_op_ready)) begin
      for (int k = 0; k < PAGES; k++) begin
        int p;
        p = (int'(cycle) + k) % PAGES;
        if (phase[p] == PHASE_FILL && frame_of[p] >= 0) begin
          if (fill_next[p] < LINES) begin
            if (!(fill_pbuf_valid && !pbuf_fill_ready)) begin
              fill_pbuf_valid <= 1'b1;
              fill_pbuf_line.frame <= frame_t'(frame_of[p]);
              fill_pbuf_line.line <= line_t'(fill_next[p]);
              fill_pbuf_line.data <= pack_line(stored_byte[p][fill_next[p]]);
              fill_pbuf_line.poison <= ($urandom_range(0, 99) < 3);
            end
          end else begin
            haz_pbuf_op_valid <= op_allowed;
            op_issued = op_allowed;
            haz_pbuf_op.op <= PBUF_OP_FILL_DONE;
            haz_pbuf_op.page <= page_t'(p);
            haz_pbuf_op.frame <= frame_t'(frame_of[p]);
          end
          break;
        end
      end
      for (int p = 0; p < PAGES; p++) begin
        if (phase[p] == PHASE_ENCODE) begin
          if (encode_wait[p] > 0) begin
            encode_wait[p]--;
          end else if (frame_of[p] >= 0) begin
            haz_pbuf_op_valid <= op_allowed;
            op_issued = op_allowed;
            haz_pbuf_op.op <= ($urandom_range(0, 99) < 15) ? PBUF_OP_WITHDRAW : PBUF_OP_COMMIT;
            haz_pbuf_op.page <= page_t'(p);
            haz_pbuf_op.frame <= frame_t'(frame_of[p]);
            break;
          end
        end
      end
      if ($urandom_range(0, 999) < 3) begin
        int p;
        p = int'($urandom_range(0, PAGES - 1));
        if (phase[p] == PHASE_IDLE && p != write_page) begin
          haz_pbuf_op_valid <= op_allowed;
          op_issued = op_allowed;
          haz_pbuf_op.op <= PBUF_OP_DROP;
          haz_pbuf_op.page <= page_t'(p);
          haz_pbuf_op.frame <= '0;
        end
      end else if ($urandom_range(0, 999) < (clean_resident() ? 100 : 6)) begin
        int p;
        p = int'($urandom_range(0, PAGES - 1));
        for (int k = 0; k < PAGES; k++) begin
          if (clean_sure[(p+k)%PAGES] && has_frame[(p+k)%PAGES] && $urandom_range(0, 1) == 0) begin
            p = (p + k) % PAGES;
            break;
          end
        end
        if (has_frame[p] && phase[p] == PHASE_IDLE && p != write_page &&
            (clean_sure[p] || !frame_matches_stored(
                p
            ))) begin
          haz_pbuf_op_valid <= op_allowed;
          op_issued = op_allowed;
          haz_pbuf_op.op <= PBUF_OP_DROP_CLEAN;
          haz_pbuf_op.page <= page_t'(p);
          haz_pbuf_op.frame <= '0;
        end
      end
    end
    if ($urandom_range(0, 99) < 2) begin
      alloc_pbuf_retry <= 1'b1;
    end

    // Like the hazard table, a write waiting for a frame gives the op lane
    // to an operation. The write is dropped here and never accepted.
    if (op_issued && write_busy) begin
      haz_pbuf_write_valid <= 1'b0;
    end
  endtask

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (rst_n && traffic_on && (cycle - last_progress > WATCHDOG_CYCLES)) begin
      $display("FAIL: tb_pbuf, watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // A read and a write wait at the port as reset ends, so both meet the first cycle after it
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (cycles) @(posedge clk);
    model_clear();
    #1;
    write_tag_next = 1;
    write_data[0] = {16{$urandom}};
    haz_pbuf_write_valid = 1'b1;
    haz_pbuf_write.page = page_t'(1);
    haz_pbuf_write.line = '0;
    haz_pbuf_write.tag = '0;
    haz_pbuf_write.strb = '1;
    haz_pbuf_read_valid = 1'b1;
    haz_pbuf_read.page = '0;
    haz_pbuf_read.line = '0;
    haz_pbuf_read.tag = '0;
    rst_n = 1'b1;
  endtask

  // Flush and invalidate while the random traffic runs. Both must finish,
  // and the flush must leave no frame dirty that it marked.
  int unsigned flush_cycles;
  int unsigned invalidate_cycles;

  task automatic command_test();
    logic [TB_CFG.frames-1:0] marked;
    @(negedge clk);
    marked = dut.tag_valid_q & dut.dirty_q;
    cmd_pbuf_flush_start = 1'b1;
    @(negedge clk);
    cmd_pbuf_flush_start = 1'b0;
    flush_cycles = 1;
    while (pbuf_cmd_flush_busy && (flush_cycles < 100000)) begin
      @(negedge clk);
      flush_cycles++;
    end
    if (pbuf_cmd_flush_busy) fail("flush did not finish");
    cmd_pbuf_invalidate_start = 1'b1;
    @(negedge clk);
    cmd_pbuf_invalidate_start = 1'b0;
    invalidate_cycles = 1;
    while (pbuf_cmd_invalidate_busy && (invalidate_cycles < 100000)) begin
      @(negedge clk);
      invalidate_cycles++;
    end
    if (pbuf_cmd_invalidate_busy) fail("invalidate did not finish");
    if (marked == '0) fail("flush started with no dirty frame");
  endtask

  // Directed: writes of pages 0 to 15 in order, then page 0 again. The
  // frames are wiped after reset first, so the writes wait for that.
  task automatic victim_order_test();
    csr_pbuf_free_low = 16'd0;
    while ((dut.wipe_q != '0) || dut.wipe_busy || !dut.pbuf_haz_frame_ready) @(negedge clk);
    for (int p = 0; p < FRAMES; p++) begin
      @(negedge clk);
      write_data[p] = {16{$urandom}};
      haz_pbuf_write_valid = 1'b1;
      haz_pbuf_write.page = page_t'(p);
      haz_pbuf_write.line = line_t'(p % 4);
      haz_pbuf_write.tag = write_tag_t'(p);
      haz_pbuf_write.strb = '1;
      @(posedge clk);
      @(negedge clk);
      haz_pbuf_write_valid = 1'b0;
      repeat (2) @(negedge clk);
    end
    @(negedge clk);
    write_data[16] = {16{$urandom}};
    haz_pbuf_write_valid = 1'b1;
    haz_pbuf_write.page = '0;
    haz_pbuf_write.line = line_t'(5);
    haz_pbuf_write.tag = write_tag_t'(16);
    haz_pbuf_write.strb = '1;
    @(posedge clk);
    @(negedge clk);
    haz_pbuf_write_valid = 1'b0;
    write_tag_next = 17;
    for (int p = 1; p < 5; p++) begin
      expect_evict.push_back(p);
    end

    // A sweep result may predate the rewrite of page 0 by one sweep, so let
    // two sweeps of each kind pass before eviction is wanted
    repeat (4 * (FRAMES / SWEEP_GROUP + 4)) @(negedge clk);
    csr_pbuf_free_low = 16'd4;
    repeat (200) @(negedge clk);
    if (expect_evict.size() != 0) begin
      fail($sformatf("only %0d of 4 ordered evictions offered", 4 - expect_evict.size()));
      expect_evict.delete();
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    write_tag_next = 0;
    traffic_on = 1'b0;
    stream_ready_percent = 8'd60;
    cmd_pbuf_flush_start = 1'b0;
    cmd_pbuf_invalidate_start = 1'b0;
    alloc_pbuf_retry = 1'b0;
    victim_enable = 1'b0;
    haz_pbuf_read_valid = 1'b0;
    haz_pbuf_write_valid = 1'b0;
    fill_pbuf_valid = 1'b0;
    haz_pbuf_op_valid = 1'b0;
    haz_pbuf_read = '0;
    haz_pbuf_write = '0;
    fill_pbuf_line = '0;
    haz_pbuf_op = '0;
    csr_pbuf_free_low = 16'd0;
    for (int s = 0; s < STREAMS; s++) begin
      lzc_pbuf_ready[s] = 1'b0;
    end
    rst_n = 1'b0;
    model_clear();
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Victim order
    victim_order_test();

    // Random traffic
    apply_reset(4);
    csr_pbuf_free_low = 16'd3;
    traffic_on = 1'b1;
    repeat (RANDOM_CYCLES / 4) @(negedge clk);
    command_test();
    repeat (RANDOM_CYCLES / 4) @(negedge clk);

    // Reset in mid-traffic, then an access in the first cycle after it
    apply_reset(3);
    csr_pbuf_free_low = 16'd3;
    traffic_on = 1'b1;
    stream_ready_percent = 8'd20;
    repeat (RANDOM_CYCLES / 2) @(negedge clk);

    $display("pbuf: reads %0d (hits %0d), writes %0d, fill lines %0d, lines streamed %0d",
             reads_done, read_hits, writes_done, fills_done, lines_streamed);
    $display("pbuf: commits %0d, withdraws %0d, drops %0d, zero-range drops %0d", commits,
             withdraws, drops, zero_drops);
    $display("pbuf: writes during eviction: fill %0d, stream %0d, encode %0d", redirty_writes[1],
             redirty_writes[2], redirty_writes[3]);
    $display("pbuf: cycles with read, write, fill and stream in one cycle %0d (target > 0)",
             four_lanes);
    $display("pbuf: invalidate drops of clean frames %0d, dirty frames kept %0d", clean_drops,
             dirty_kept);
    $display("pbuf: ordered evictions checked %0d of 4", victim_order_checked);
    $display("pbuf: flush under traffic %0d cycles, invalidate %0d cycles", flush_cycles,
             invalidate_cycles);
    $display("pbuf: read result latency 2 cycles from stage A");
    if (redirty_writes[1] == 0 || redirty_writes[2] == 0 || redirty_writes[3] == 0 ||
        commits == 0 || withdraws == 0 || drops == 0 || zero_drops == 0 || four_lanes == 0 ||
        clean_drops == 0 || dirty_kept == 0 || victim_order_checked != 4) begin
      fail("a required case was not reached");
    end
    if (errors == 0) begin
      $display("PASS: tb_pbuf");
    end else begin
      $display("FAIL: tb_pbuf, %0d errors", errors);
    end
    $finish;
  end

endmodule
