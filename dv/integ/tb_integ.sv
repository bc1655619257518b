// Integrity unit testbench: CRC and RS blocks, write side, read side
module tb_integ;

  import rga_pkg::*;
  import rga_integ_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  string folder;
  string test_name;
  int out_file;
  bit done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_integ: watchdog expired after %0d cycles", cycle);
    end
  end

  // CRC block
  logic crc_valid;
  logic [CHUNK_BEAT_BITS-1:0] crc_data;
  logic [CHUNK_COUNT_WIDTH-1:0] crc_count;
  logic crc_first;
  logic crc_last;
  logic crc_out_valid;
  logic [31:0] crc_out;

  rga_integ_crc crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_valid),
      .in_data(crc_data),
      .in_count(crc_count),
      .in_first(crc_first),
      .in_last(crc_last),
      .out_valid(crc_out_valid),
      .out_crc(crc_out)
  );

  // RS encoder block
  logic rs_in_valid;
  logic rs_in_ready;
  logic [CODEWORD_BITS-1:0] rs_in_message;
  logic rs_out_valid;
  logic rs_out_ready;
  logic [CODEWORD_BITS-1:0] rs_out_message;
  logic [CHECK_BITS-1:0] rs_out_check;
  logic [15:0] rs_out_side;

  rga_integ_rsenc #(
      .side_t(logic [15:0])
  ) rsenc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rs_in_valid),
      .in_ready(rs_in_ready),
      .in_message(rs_in_message),
      .in_side(16'h0),
      .out_valid(rs_out_valid),
      .out_ready(rs_out_ready),
      .out_message(rs_out_message),
      .out_check(rs_out_check),
      .out_side(rs_out_side)
  );

  // Write side
  logic wr_commit_valid;
  logic wr_commit_ready;
  evict_commit_t wr_commit;
  wr_poison_t wr_poison;
  logic wr_chunk_valid;
  logic wr_chunk_ready;
  chunk_beat_t wr_chunk;
  logic wr_out_valid;
  logic wr_out_ready;
  stripe_write_t wr_out;
  sub_t wr_out_sub;

  rga_integ_wr wr (
      .clk(clk),
      .rst_n(rst_n),
      .enc_integ_commit_valid(wr_commit_valid),
      .enc_integ_commit_ready(wr_commit_ready),
      .enc_integ_commit(wr_commit),
      .enc_integ_poison(wr_poison),
      .enc_integ_chunk_valid(wr_chunk_valid),
      .enc_integ_chunk_ready(wr_chunk_ready),
      .enc_integ_chunk(wr_chunk),
      .integ_chan_write_valid(wr_out_valid),
      .integ_chan_write_ready(wr_out_ready),
      .integ_chan_write(wr_out),
      .integ_chan_write_sub(wr_out_sub)
  );


  // Read side
  logic rd_job_valid;
  logic rd_job_ready;
  read_job_t rd_job;
  rd_slab_t rd_slab;
  logic rd_beat_valid;
  logic rd_beat_ready;
  stripe_beat_t rd_beat;
  logic rd_credit;
  logic rd_dec_valid;
  logic rd_dec_ready;
  dec_beat_t rd_dec;
  rd_route_t rd_dec_route;
  logic rd_verdict_valid;
  seg_verdict_t rd_verdict;
  rd_route_t rd_verdict_route;
  logic rd_ecc_valid;
  logic rd_ecc_ready;
  ecc_fetch_t rd_ecc;
  logic rd_status_valid;
  logic rd_status_ready;
  rd_status_t rd_status;
  logic rd_log_valid;
  crc_log_t rd_log;
  logic [15:0] rd_fail_count;

  rga_integ_rd #(
      .SUB(3'd5)
  ) rd (
      .clk(clk),
      .rst_n(rst_n),
      .chan_integ_job_valid(rd_job_valid),
      .chan_integ_job_ready(rd_job_ready),
      .chan_integ_job(rd_job),
      .chan_integ_slab(rd_slab),
      .chan_integ_pass('0),
      .chan_integ_beat_valid(rd_beat_valid),
      .chan_integ_beat_ready(rd_beat_ready),
      .chan_integ_beat(rd_beat),
      .integ_chan_credit(rd_credit),
      .integ_dec_beat_valid(rd_dec_valid),
      .integ_dec_beat_ready(rd_dec_ready),
      .integ_dec_beat(rd_dec),
      .integ_dec_beat_route(rd_dec_route),
      .integ_dec_verdict_valid(rd_verdict_valid),
      .integ_dec_verdict(rd_verdict),
      .integ_dec_verdict_route(rd_verdict_route),
      .integ_chan_ecc_valid(rd_ecc_valid),
      .integ_chan_ecc_ready(rd_ecc_ready),
      .integ_chan_ecc(rd_ecc),
      .integ_dispatch_status_valid(rd_status_valid),
      .integ_dispatch_status_ready(rd_status_ready),
      .integ_dispatch_status(rd_status),
      .integ_csr_log_valid(rd_log_valid),
      .integ_csr_log(rd_log),
      .integ_csr_crc_fail_count(rd_fail_count)
  );

  // A slab of its own for every job, so the ECC requests show whose slab they carry
  assign rd_slab.start_stripe = rd_job.first_stripe - stripe_addr_t'(rd_job.tag);
  assign rd_slab.slab_class   = slab_class_t'(rd_job.tag ^ 8'h55);

  // RS decoder
  logic dec_in_valid;
  logic [RS_SYMBOLS*8-1:0] dec_in_codeword;
  logic [RS_GROUP_WIDTH-1:0] dec_in_group;
  logic dec_in_erase;
  logic [DEVICE_WIDTH-1:0] dec_in_device;
  logic [31:0] dec_in_side;
  logic dec_out_valid;
  logic [CODEWORD_BITS-1:0] dec_out_data;
  rs_status_e dec_out_status;
  logic [RS_COUNT_WIDTH-1:0] dec_out_count;
  logic dec_out_device_valid;
  logic [DEVICE_WIDTH-1:0] dec_out_device;
  logic [31:0] dec_out_side;

  rga_integ_rsdec #(
      .side_t(logic [31:0])
  ) rsdec (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_in_valid),
      .in_codeword(dec_in_codeword),
      .in_group(dec_in_group),
      .in_erase(dec_in_erase),
      .in_device(dec_in_device),
      .in_side(dec_in_side),
      .out_valid(dec_out_valid),
      .out_data(dec_out_data),
      .out_status(dec_out_status),
      .out_count(dec_out_count),
      .out_device_valid(dec_out_device_valid),
      .out_device(dec_out_device),
      .out_side(dec_out_side)
  );

  // Case file reading
  int case_file;

  function automatic int read_hex();
    int value;
    int status;
    status = $fscanf(case_file, "%h", value);
    if (status != 1) begin
      $fatal(1, "tb_integ: case file ended early");
    end
    return value;
  endfunction

  function automatic logic [31:0] read_hex32();
    logic [31:0] value;
    int status;
    status = $fscanf(case_file, "%h", value);
    if (status != 1) begin
      $fatal(1, "tb_integ: case file ended early");
    end
    return value;
  endfunction

  function automatic logic [63:0] read_hex64();
    logic [63:0] value;
    int status;
    status = $fscanf(case_file, "%h", value);
    if (status != 1) begin
      $fatal(1, "tb_integ: case file ended early");
    end
    return value;
  endfunction

  // ------------------------------------------------------------ CRC and RS
  byte unsigned crc_bytes[$];
  int crc_lengths[$];
  logic [CODEWORD_BITS-1:0] rs_words[$];
  int crc_results;
  int rs_results;
  int crc_sent;
  int crc_cursor;
  int crc_left;
  int rs_sent;

  task automatic load_blocks();
    int count;
    case_file = $fopen({folder, "/crc_cases.txt"}, "r");
    count = read_hex();
    for (int index = 0; index < count; index++) begin
      int length;
      length = read_hex();
      crc_lengths.push_back(length);
      for (int position = 0; position < length; position++) begin
        crc_bytes.push_back(byte'(read_hex()));
      end
    end
    $fclose(case_file);
    case_file = $fopen({folder, "/rs_cases.txt"}, "r");
    count = read_hex();
    for (int index = 0; index < count; index++) begin
      logic [CODEWORD_BITS-1:0] word;
      for (int position = 0; position < CODEWORD_DATA_BYTES; position++) begin
        word[position*8+:8] = 8'(read_hex());
      end
      rs_words.push_back(word);
    end
    $fclose(case_file);
  endtask

  // CRC pieces of 0..16 bytes with random gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid <= 1'b0;
    end else if (test_name == "blocks") begin
      crc_valid <= 1'b0;
      if (crc_sent < crc_lengths.size() && ($urandom_range(3) != 0)) begin
        int piece;
        if (crc_left < 0) begin
          crc_left = crc_lengths[crc_sent];
        end
        piece = $urandom_range(16);
        if ($urandom_range(3) == 0) piece = 16;
        if (piece > crc_left) piece = crc_left;
        crc_valid <= 1'b1;
        crc_first <= (crc_left == crc_lengths[crc_sent]);
        crc_count <= CHUNK_COUNT_WIDTH'(piece);
        crc_data  <= {$urandom, $urandom, $urandom, $urandom};
        for (int lane = 0; lane < piece; lane++) begin
          crc_data[lane*8+:8] <= crc_bytes[crc_cursor+lane];
        end
        crc_cursor = crc_cursor + piece;
        crc_left   = crc_left - piece;
        crc_last <= (crc_left == 0);
        if (crc_left == 0) begin
          crc_sent = crc_sent + 1;
          crc_left = -1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (test_name == "blocks" && crc_out_valid) begin
      $fdisplay(out_file, "%h", crc_out);
      crc_results <= crc_results + 1;
    end
  end

  // RS messages with random valid and ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_in_valid  <= 1'b0;
      rs_out_ready <= 1'b0;
    end else if (test_name == "blocks") begin
      if (rs_in_valid && rs_in_ready) begin
        rs_sent = rs_sent + 1;
      end
      if (!rs_in_valid || rs_in_ready) begin
        rs_in_valid <= (rs_sent < rs_words.size()) && ($urandom_range(3) != 0);
        if (rs_sent < rs_words.size()) begin
          rs_in_message <= rs_words[rs_sent];
        end
      end
      rs_out_ready <= ($urandom_range(3) != 0);
    end
  end

  int rs_file;
  always @(posedge clk) begin
    if (test_name == "blocks" && rs_out_valid && rs_out_ready) begin
      $fdisplay(rs_file, "%h %h", rs_out_message, rs_out_check);
      rs_results <= rs_results + 1;
    end
  end

  // ------------------------------------------------------------ write side
  typedef struct {
    int mode;
    int seg_log2;
    int sub;
    logic [31:0] start;
    int slab;
    int lengths[4];
    bit mask_valid;
    logic [63:0] mask;
    int byte_base;
  } wr_page_t;

  wr_page_t wr_pages[$];
  byte unsigned wr_bytes[$];
  int wr_fast_from;
  int wr_stored_index[$];
  int wr_page;
  int wr_chunk_index;
  int wr_chunk_left;
  int wr_cursor;
  bit wr_in_beats;
  int wr_completed;
  bit wr_fast;
  longint unsigned wr_page_start[int];
  longint unsigned wr_last_end;
  int wr_reset_page;

  task automatic load_wr();
    int count;
    int fast;
    case_file = $fopen({folder, "/wr_cases.txt"}, "r");
    count = read_hex();
    fast = read_hex();
    wr_fast_from = count - fast;
    for (int index = 0; index < count; index++) begin
      wr_page_t page;
      int chunks;
      page.mode = read_hex();
      page.seg_log2 = read_hex();
      page.sub = read_hex();
      page.start = read_hex32();
      page.slab = read_hex();
      for (int chunk = 0; chunk < 4; chunk++) page.lengths[chunk] = read_hex();
      page.mask_valid = read_hex() != 0;
      page.mask = read_hex64();
      page.byte_base = wr_bytes.size();
      chunks = (page.mode == MODE_ZERO) ? 0 :
          (page.mode == MODE_LZ4_4K || page.mode == MODE_DEFL_4K) ? 1 : 4;
      for (int chunk = 0; chunk < chunks; chunk++) begin
        for (int position = 0; position < page.lengths[chunk]; position++) begin
          wr_bytes.push_back(byte'(read_hex()));
        end
      end
      if (page.mode != MODE_ZERO) wr_stored_index.push_back(index);
      wr_pages.push_back(page);
    end
    $fclose(case_file);
  endtask

  function automatic int wr_chunks(int page);
    if (wr_pages[page].mode == MODE_ZERO) return 0;
    if (wr_pages[page].mode == MODE_LZ4_4K || wr_pages[page].mode == MODE_DEFL_4K) return 1;
    return 4;
  endfunction

  function automatic evict_commit_t wr_header(int page);
    evict_commit_t header;
    header = '0;
    header.page = PAGE_WIDTH'(page);
    header.entry.mode = rga_mode_e'(wr_pages[page].mode);
    header.entry.seg_log2 = 2'(wr_pages[page].seg_log2);
    header.entry.sub = 3'(wr_pages[page].sub);
    header.entry.start_stripe = wr_pages[page].start;
    header.entry.slab_class = 7'(wr_pages[page].slab);
    for (int chunk = 0; chunk < 4; chunk++) begin
      header.entry.chunk_len[chunk] = 13'(wr_pages[page].lengths[chunk]);
    end
    return header;
  endfunction

  // Next beat of the current chunk, or the next page's header
  task automatic wr_prepare();
    wr_fast = (wr_page >= wr_fast_from);
    if (wr_page >= wr_pages.size()) begin
      wr_commit_valid <= 1'b0;
      wr_chunk_valid  <= 1'b0;
    end else if (!wr_in_beats) begin
      wr_chunk_valid <= 1'b0;
      wr_commit_valid <= wr_fast || ($urandom_range(3) != 0);
      wr_commit <= wr_header(wr_page);
      wr_poison.mask_valid <= wr_pages[wr_page].mask_valid;
      wr_poison.mask <= wr_pages[wr_page].mask;
    end else begin
      int count;
      count = wr_fast ? 16 : (($urandom_range(2) == 0) ? $urandom_range(1, 16) : 16);
      if (count > wr_chunk_left) count = wr_chunk_left;
      wr_commit_valid <= 1'b0;
      wr_chunk_valid  <= wr_fast || ($urandom_range(4) != 0);
      wr_chunk.data   <= {$urandom, $urandom, $urandom, $urandom};
      for (int lane = 0; lane < count; lane++) begin
        wr_chunk.data[lane*8+:8] <= wr_bytes[wr_cursor+lane];
      end
      wr_chunk.count <= 5'(count);
      wr_chunk.chunk_last <= (count == wr_chunk_left);
      wr_chunk.page_last <= (count == wr_chunk_left) && (wr_chunk_index == wr_chunks(wr_page) - 1);
    end
  endtask

  task automatic wr_start_page();
    wr_in_beats = (wr_chunks(wr_page) != 0);
    wr_chunk_index = 0;
    wr_cursor = wr_pages[wr_page].byte_base;
    wr_chunk_left = wr_pages[wr_page].lengths[0];
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_commit_valid <= 1'b0;
      wr_chunk_valid  <= 1'b0;
      if (test_name == "wr" && wr_pages.size() != 0) begin
        // Start again from the first page whose last stripe was not seen
        wr_page = (wr_completed < wr_stored_index.size()) ?
            wr_stored_index[wr_completed] : wr_pages.size();
        wr_in_beats = 1'b0;
        // Offer the next header while in reset, so it goes in on the first edge after
        if (wr_page < wr_pages.size()) begin
          wr_commit_valid <= 1'b1;
          wr_commit <= wr_header(wr_page);
          wr_poison.mask_valid <= wr_pages[wr_page].mask_valid;
          wr_poison.mask <= wr_pages[wr_page].mask;
        end
      end
    end else if (test_name == "wr") begin
      if (wr_commit_valid && wr_commit_ready) begin
        wr_page_start[wr_page] = cycle;
        wr_start_page();
        if (!wr_in_beats) wr_page = wr_page + 1;
        wr_prepare();
      end else if (wr_chunk_valid && wr_chunk_ready) begin
        wr_cursor = wr_cursor + int'(wr_chunk.count);
        wr_chunk_left = wr_chunk_left - int'(wr_chunk.count);
        if (wr_chunk_left == 0) begin
          wr_chunk_index = wr_chunk_index + 1;
          if (wr_chunk_index == wr_chunks(wr_page)) begin
            wr_in_beats = 1'b0;
            wr_page = wr_page + 1;
          end else begin
            wr_chunk_left = wr_pages[wr_page].lengths[wr_chunk_index];
          end
        end
        wr_prepare();
      end else if (!(wr_commit_valid || wr_chunk_valid)) begin
        wr_prepare();
      end
      wr_out_ready <= wr_fast || ($urandom_range(3) != 0);
    end
  end

  always @(posedge clk) begin
    if (test_name == "wr" && rst_n && wr_out_valid && wr_out_ready) begin
      $fdisplay(out_file, "W %h %h %h %h %h", wr_out_sub, wr_out.addr, wr_out.last, wr_out.kind,
                wr_out.data);
      if (wr_out.last) begin
        if (wr_fast && wr_completed < wr_stored_index.size() &&
            wr_stored_index[wr_completed] >= wr_fast_from) begin
          $fdisplay(out_file, "M %h %0d %0d", wr_pages[wr_stored_index[wr_completed]].mode,
                    cycle - wr_page_start[wr_stored_index[wr_completed]] + 1, cycle - wr_last_end);
        end
        wr_completed <= wr_completed + 1;
        wr_last_end  <= cycle;
      end
    end
  end


  // ------------------------------------------------------------ read side
  typedef struct {
    read_job_t job;
    int stripe_base;
    int segments;
  } rd_case_t;

  rd_case_t rd_cases[$];
  stripe_data_t rd_stripes[$];
  int rd_fast_from;
  int rd_job_next;
  int rd_beat_job;
  int rd_beat_index;
  int rd_credits;
  int rd_verdicts[int];
  bit rd_status_seen[int];
  bit rd_chunk_seen[int];
  int rd_complete;
  bit rd_fast;
  longint unsigned rd_fast_first;
  longint unsigned rd_fast_last;
  int rd_fast_beats;
  int rd_fast_bytes;
  read_tag_t rd_log_tag;

  task automatic load_rd();
    int count;
    int fast;
    case_file = $fopen({folder, "/rd_cases.txt"}, "r");
    count = read_hex();
    fast = read_hex();
    rd_fast_from = count - fast;
    for (int index = 0; index < count; index++) begin
      rd_case_t entry;
      entry.job = '0;
      entry.job.kind = job_kind_e'(read_hex());
      entry.job.tag = 8'(read_hex());
      entry.job.decoder = 4'(read_hex());
      entry.job.decoder_deflate = 1'(read_hex());
      entry.job.first_stripe = read_hex32();
      entry.job.stripe_count = 7'(read_hex());
      entry.job.first_offset = 7'(read_hex());
      entry.job.skip_bytes = 13'(read_hex());
      entry.job.chunk_len = 13'(read_hex());
      entry.job.seg_log2 = 2'(read_hex());
      entry.job.seg_first = 13'(read_hex());
      entry.segments = (1 << entry.job.seg_log2) - int'(entry.job.seg_first);
      entry.stripe_base = rd_stripes.size();
      for (int stripe = 0; stripe < int'(entry.job.stripe_count); stripe++) begin
        stripe_data_t data;
        for (int position = 0; position < STRIPE_BYTES; position++) begin
          data[position*8+:8] = 8'(read_hex());
        end
        rd_stripes.push_back(data);
      end
      rd_cases.push_back(entry);
    end
    $fclose(case_file);
  endtask

  function automatic bit rd_job_done(int index);
    int tag;
    tag = int'(rd_cases[index].job.tag);
    return rd_status_seen.exists(
        tag
    ) && rd_chunk_seen.exists(
        tag
    ) && rd_verdicts.exists(
        tag
    ) && rd_verdicts[tag] == rd_cases[index].segments;
  endfunction

  // Jobs and beats, beats only against returned credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_job_valid  <= 1'b0;
      rd_beat_valid <= 1'b0;
      if (test_name == "rd" && rd_cases.size() != 0) begin
        rd_credits  = RD_BEAT_CREDITS;
        rd_complete = 0;
        while (rd_complete < rd_cases.size() && rd_job_done(
            rd_complete
        )) begin
          rd_complete++;
        end
        for (int index = rd_complete; index < rd_cases.size(); index++) begin
          rd_verdicts.delete(int'(rd_cases[index].job.tag));
          rd_status_seen.delete(int'(rd_cases[index].job.tag));
          rd_chunk_seen.delete(int'(rd_cases[index].job.tag));
        end
        rd_job_next   = rd_complete;
        rd_beat_job   = rd_complete;
        rd_beat_index = 0;
        if (rd_job_next < rd_cases.size()) begin
          rd_job_valid <= 1'b1;
          rd_job <= rd_cases[rd_job_next].job;
        end
      end
    end else if (test_name == "rd") begin
      rd_fast = (rd_beat_job >= rd_fast_from);
      if (rd_job_valid && rd_job_ready) begin
        rd_job_next++;
      end
      if (!rd_job_valid || rd_job_ready) begin
        rd_job_valid <= (rd_job_next < rd_cases.size()) && (rd_fast || $urandom_range(3) != 0);
        if (rd_job_next < rd_cases.size()) rd_job <= rd_cases[rd_job_next].job;
      end
      if (rd_credit) rd_credits++;
      if (rd_beat_valid && !rd_beat_ready) begin
        $fatal(1, "tb_integ: read side refused a beat sent against a credit");
      end
      rd_beat_valid <= 1'b0;
      if (rd_beat_job < rd_cases.size() && rd_credits > 0 && (rd_fast || $urandom_range(
              4
          ) != 0)) begin
        rd_beat_valid <= 1'b1;
        rd_beat.data  <= rd_stripes[rd_cases[rd_beat_job].stripe_base+rd_beat_index];
        rd_beat.first <= (rd_beat_index == 0);
        rd_beat.last  <= (rd_beat_index == int'(rd_cases[rd_beat_job].job.stripe_count) - 1);
        rd_credits--;
        if (rd_fast) begin
          if (rd_fast_beats == 0) rd_fast_first = cycle;
          rd_fast_beats++;
        end
        if (rd_beat_index == int'(rd_cases[rd_beat_job].job.stripe_count) - 1) begin
          rd_beat_index = 0;
          rd_beat_job++;
        end else begin
          rd_beat_index++;
        end
      end
      rd_dec_ready <= rd_fast || ($urandom_range(3) != 0);
      rd_ecc_ready <= ($urandom_range(2) != 0);
      rd_status_ready <= rd_fast || ($urandom_range(2) != 0);
    end
  end

  always @(posedge clk) begin
    if (test_name == "rd" && rst_n) begin
      if (rd_dec_valid && rd_dec_ready) begin
        $fdisplay(out_file, "D %h %h %h %h %h %h", rd_dec_route.tag, rd_dec.seg, rd_dec.seg_last,
                  rd_dec.chunk_last, rd_dec.count, rd_dec.data);
        if (rd_dec.chunk_last) rd_chunk_seen[int'(rd_dec_route.tag)] = 1'b1;
        if (rd_fast) begin
          rd_fast_bytes += int'(rd_dec.count);
          rd_fast_last = cycle;
        end
      end
      if (rd_verdict_valid) begin
        $fdisplay(out_file, "V %h %h %h", rd_verdict_route.tag, rd_verdict.seg, rd_verdict.pass);
        if (!rd_verdicts.exists(int'(rd_verdict_route.tag))) begin
          rd_verdicts[int'(rd_verdict_route.tag)] = 0;
        end
        rd_verdicts[int'(rd_verdict_route.tag)]++;
      end
      if (rd_ecc_valid && rd_ecc_ready) begin
        $fdisplay(out_file, "E %h %h %h %h %h %h %h", rd_ecc.tag, rd_ecc.seg, rd_ecc.seg_stripe,
                  rd_ecc.seg_lane, rd_ecc.seg_bytes, rd_ecc.slab.start_stripe,
                  rd_ecc.slab.slab_class);
      end
      if (rd_status_valid && rd_status_ready) begin
        $fdisplay(out_file, "S %h %h", rd_status.tag, rd_status.error);
        rd_status_seen[int'(rd_status.tag)] = 1'b1;
      end
      if (rd_log_valid) begin
        $fdisplay(out_file, "L %h %h %h", rd_log_tag, rd_log.stripe, rd_log.seg);
      end
      // The log entry leaves a cycle after the check, so keep the job's tag
      rd_log_tag <= rd.check_meta.tag;
      while (rd_complete < rd_cases.size() && rd_job_done(
          rd_complete
      )) begin
        $fdisplay(out_file, "C %h", rd_cases[rd_complete].job.tag);
        rd_complete++;
      end
    end
  end

  // ------------------------------------------------------------ RS decoder
  typedef struct {
    logic [RS_SYMBOLS*8-1:0] codeword;
    int group;
    bit erase;
    int device;
  } rsdec_case_t;

  rsdec_case_t dec_cases[$];
  int dec_sent;
  int dec_received;
  longint unsigned dec_sent_cycle[int];
  longint unsigned dec_latency;

  task automatic load_rsdec();
    int count;
    case_file = $fopen({folder, "/rsdec_cases.txt"}, "r");
    count = read_hex();
    for (int index = 0; index < count; index++) begin
      rsdec_case_t entry;
      entry.group  = read_hex();
      entry.erase  = read_hex() != 0;
      entry.device = read_hex();
      for (int position = 0; position < RS_SYMBOLS; position++) begin
        entry.codeword[position*8+:8] = 8'(read_hex());
      end
      dec_cases.push_back(entry);
    end
    $fclose(case_file);
  endtask

  // Back-to-back for the first half, random gaps after that
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_in_valid <= 1'b0;
      // Codewords in the pipeline are lost with the reset, so send them again
      dec_sent = dec_received;
    end else if (test_name == "rsdec") begin
      dec_in_valid <= 1'b0;
      if (dec_sent < dec_cases.size() && (dec_sent < dec_cases.size() / 2 || $urandom_range(
              2
          ) != 0)) begin
        dec_in_valid <= 1'b1;
        dec_in_codeword <= dec_cases[dec_sent].codeword;
        dec_in_group <= RS_GROUP_WIDTH'(dec_cases[dec_sent].group);
        dec_in_erase <= dec_cases[dec_sent].erase;
        dec_in_device <= DEVICE_WIDTH'(dec_cases[dec_sent].device);
        dec_in_side <= dec_sent;
        dec_sent_cycle[dec_sent] = cycle + 1;
        dec_sent++;
      end
    end
  end

  always @(posedge clk) begin
    if (test_name == "rsdec" && rst_n && dec_out_valid) begin
      if (dec_out_side != dec_received) begin
        $fatal(1, "tb_integ: decoder result %0d out of order", dec_out_side);
      end
      if (cycle - dec_sent_cycle[dec_received] > dec_latency) begin
        dec_latency = cycle - dec_sent_cycle[dec_received];
      end
      $fdisplay(out_file, "O %h %h %h %h %h %h", dec_out_side, dec_out_status, dec_out_count,
                dec_out_device_valid, dec_out_device, dec_out_data);
      dec_received <= dec_received + 1;
    end
  end

  // ------------------------------------------------------------ segment correction
  // Three correction blocks and a codeword stream share one decoder. The fix
  // and fixrate runs use the first block alone. The share run deals the
  // segments over all three and streams the decoder cases through the fourth
  // requester at the same time.
  localparam int unsigned FIX_BLOCKS = 3;
  localparam int unsigned SHARE_USERS = FIX_BLOCKS + 1;
  localparam int unsigned SHARE_STREAM = 0;

  typedef struct {
    fix_req_t req;
    int first_word;
  } fix_case_t;

  fix_case_t fix_cases[$];
  logic [RS_SYMBOLS*8-1:0] fix_words[$];
  int fix_done;
  bit fix_tight;
  bit share_run;
  int fix_blocks_used;

  logic [SHARE_USERS-1:0] user_rsdec_valid;
  logic [SHARE_USERS-1:0] rsdec_user_ready;
  rs_request_t [SHARE_USERS-1:0] user_rsdec_request;
  logic [SHARE_USERS-1:0] rsdec_user_valid;
  rs_result_t rsdec_user_result;

  rga_integ_rsdec_share #(
      .REQUESTERS(SHARE_USERS),
      .PASS_CODEWORDS(RS_PASS_CODEWORDS)
  ) share (
      .clk(clk),
      .rst_n(rst_n),
      .user_rsdec_valid(user_rsdec_valid),
      .rsdec_user_ready(rsdec_user_ready),
      .user_rsdec_request(user_rsdec_request),
      .rsdec_user_valid(rsdec_user_valid),
      .rsdec_user_result(rsdec_user_result)
  );

  task automatic load_fix();
    int count;
    case_file = $fopen({folder, "/fix_cases.txt"}, "r");
    count = read_hex();
    for (int index = 0; index < count; index++) begin
      fix_case_t entry;
      entry.req.codewords = fix_index_t'(read_hex());
      entry.req.seg_lane = CODEWORD_LANE_WIDTH'(read_hex());
      entry.req.last_unit = '0;
      entry.req.unit_bytes = '0;
      entry.req.unit_bytes[0] = chunk_len_t'(read_hex());
      entry.req.group = RS_GROUP_WIDTH'(read_hex());
      entry.req.erase_valid = read_hex() != 0;
      entry.req.erase_device = DEVICE_WIDTH'(read_hex());
      entry.req.preview = 1'b0;
      entry.req.last_unit = fix_unit_t'(read_hex());
      for (int unit = 1; unit < FIX_UNITS; unit++) begin
        entry.req.unit_bytes[unit] = chunk_len_t'(read_hex());
      end
      entry.first_word = fix_words.size();
      for (int word = 0; word < int'(entry.req.codewords); word++) begin
        logic [RS_SYMBOLS*8-1:0] value;
        for (int position = 0; position < RS_SYMBOLS; position++) begin
          value[position*8+:8] = 8'(read_hex());
        end
        fix_words.push_back(value);
      end
      fix_cases.push_back(entry);
    end
    $fclose(case_file);
  endtask

  for (genvar block = 0; block < FIX_BLOCKS; block++) begin : gen_fix
    logic fix_req_valid;
    logic fix_req_ready;
    fix_req_t fix_req;
    logic fix_word_valid;
    logic fix_word_ready;
    logic [RS_SYMBOLS*8-1:0] fix_word;
    logic fix_beat_valid;
    logic fix_beat_ready;
    fix_beat_t fix_beat;

    rga_integ_fix fix (
        .clk(clk),
        .rst_n(rst_n),
        .path_fix_req_valid(fix_req_valid),
        .path_fix_req_ready(fix_req_ready),
        .path_fix_req(fix_req),
        .path_fix_codeword_valid(fix_word_valid),
        .path_fix_codeword_ready(fix_word_ready),
        .path_fix_codeword(fix_word),
        .fix_path_beat_valid(fix_beat_valid),
        .fix_path_beat_ready(fix_beat_ready),
        .fix_path_beat(fix_beat),
        .fix_rsdec_valid(user_rsdec_valid[block+1]),
        .rsdec_fix_ready(rsdec_user_ready[block+1]),
        .fix_rsdec_request(user_rsdec_request[block+1]),
        .rsdec_fix_valid(rsdec_user_valid[block+1]),
        .rsdec_fix_result(rsdec_user_result)
    );

    // Segments block, block + blocks used, and so on, in order
    int sent;
    int done;
    int current;
    int words_left;
    int word_next;
    bit busy;
    longint unsigned start;

    function automatic int case_index(int ordinal);
      return block + ordinal * fix_blocks_used;
    endfunction

    // Codewords with random gaps, results with random backpressure. A reset
    // drops the segment in progress, which is sent again. The fixrate run
    // sends codewords back to back into a ready sink, to time the block.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fix_req_valid  <= 1'b0;
        fix_word_valid <= 1'b0;
        sent = done;
        words_left = 0;
        busy = 1'b0;
      end else if ((test_name == "fix" || test_name == "fixrate" || share_run) &&
                   block < fix_blocks_used) begin
        if (fix_req_valid && fix_req_ready) begin
          fix_req_valid <= 1'b0;
        end
        if (!fix_req_valid && !busy && case_index(sent) < fix_cases.size()) begin
          current = case_index(sent);
          fix_req_valid <= 1'b1;
          fix_req <= fix_cases[current].req;
          word_next = fix_cases[current].first_word;
          words_left = int'(fix_cases[current].req.codewords);
          start = cycle;
          busy = 1'b1;
          sent++;
        end
        if (fix_word_valid && fix_word_ready) begin
          words_left--;
          word_next++;
        end
        if (!fix_word_valid || fix_word_ready) begin
          fix_word_valid <= (words_left > 0) && (fix_tight || $urandom_range(3) != 0);
          if (words_left > 0) begin
            fix_word <= fix_words[word_next];
          end
        end
        fix_beat_ready <= fix_tight || $urandom_range(3) != 0;
      end else begin
        fix_req_valid  <= 1'b0;
        fix_word_valid <= 1'b0;
        fix_beat_ready <= 1'b1;
      end
    end

    always @(posedge clk) begin
      if (rst_n && fix_beat_valid && fix_beat_ready && block < fix_blocks_used) begin
        $fdisplay(out_file, "F %0d %h %h %h %h %h", case_index(done), fix_beat.corrected,
                  fix_beat.device, fix_beat.fixed_codewords, fix_beat.last, fix_beat.data);
        if (fix_beat.last) begin
          $fdisplay(out_file, "T %0d %0d", case_index(done), cycle - start);
          done = done + 1;
          busy = 1'b0;
        end
      end
    end
  end

  assign fix_done = gen_fix[0].done + gen_fix[1].done + gen_fix[2].done;

  // Decoder cases through the stream requester, back to back
  int stream_sent;
  int stream_received;
  longint unsigned stream_taken_cycle[int];
  longint unsigned stream_latency;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_rsdec_valid[SHARE_STREAM] <= 1'b0;
    end else if (share_run) begin
      if (user_rsdec_valid[SHARE_STREAM] && rsdec_user_ready[SHARE_STREAM]) begin
        stream_taken_cycle[stream_sent] = cycle;
        stream_sent++;
      end
      if (!user_rsdec_valid[SHARE_STREAM] || rsdec_user_ready[SHARE_STREAM]) begin
        user_rsdec_valid[SHARE_STREAM] <= stream_sent < dec_cases.size();
        if (stream_sent < dec_cases.size()) begin
          user_rsdec_request[SHARE_STREAM].codeword <= dec_cases[stream_sent].codeword;
          user_rsdec_request[SHARE_STREAM].group <= RS_GROUP_WIDTH'(dec_cases[stream_sent].group);
          user_rsdec_request[SHARE_STREAM].erase <= dec_cases[stream_sent].erase;
          user_rsdec_request[SHARE_STREAM].device <= DEVICE_WIDTH'(dec_cases[stream_sent].device);
          user_rsdec_request[SHARE_STREAM].tag <= rs_tag_t'(stream_sent);
        end
      end
    end else begin
      user_rsdec_valid[SHARE_STREAM] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (share_run && rst_n && rsdec_user_valid[SHARE_STREAM]) begin
      if (rsdec_user_result.tag != rs_tag_t'(stream_received)) begin
        $fatal(1, "tb_integ: shared decoder result %0d out of order", rsdec_user_result.tag);
      end
      if (cycle - stream_taken_cycle[stream_received] > stream_latency) begin
        stream_latency = cycle - stream_taken_cycle[stream_received];
      end
      $fdisplay(out_file, "O %h %h %h %h %h %h", stream_received, rsdec_user_result.status,
                rsdec_user_result.count, rsdec_user_result.device_valid, rsdec_user_result.device,
                rsdec_user_result.data);
      stream_received <= stream_received + 1;
    end
  end

  // Longest wait of each requester's slot for the grant
  longint unsigned share_wait[SHARE_USERS];
  longint unsigned share_wait_worst[SHARE_USERS];

  always @(posedge clk) begin
    for (int user = 0; user < SHARE_USERS; user++) begin
      if (!rst_n || !share.slot_valid_q[user] || share.slot_grant[user]) begin
        share_wait[user] = 0;
      end else begin
        share_wait[user]++;
        if (share_wait[user] > share_wait_worst[user]) share_wait_worst[user] = share_wait[user];
      end
    end
  end

  // ------------------------------------------------------------ sequencing
  task automatic pulse_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    crc_left = -1;
    if (!$value$plusargs("dir=%s", folder)) folder = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "blocks";
    out_file = $fopen({folder, "/", test_name == "blocks" ? "crc" : test_name, "_out.txt"}, "w");
    if (test_name == "blocks") begin
      rs_file = $fopen({folder, "/rs_out.txt"}, "w");
      load_blocks();
    end else if (test_name == "wr") begin
      load_wr();
      wr_page = 0;
      wr_in_beats = 1'b0;
    end else if (test_name == "rd") begin
      load_rd();
    end else if (test_name == "rsdec") begin
      load_rsdec();
    end else if (test_name == "fix" || test_name == "fixrate") begin
      fix_tight = (test_name == "fixrate");
      fix_blocks_used = 1;
      load_fix();
    end else if (test_name == "share") begin
      share_run = 1'b1;
      fix_blocks_used = FIX_BLOCKS;
      load_rsdec();
      load_fix();
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (test_name == "blocks") begin
      wait (crc_results == crc_lengths.size() && rs_results == rs_words.size());
      $fclose(rs_file);
    end else if (test_name == "wr") begin
      // Reset in the middle of a page, then carry on from the first unfinished page
      wait (wr_completed == 9 && wr_in_beats);
      repeat ($urandom_range(1, 30)) @(posedge clk);
      $fdisplay(out_file, "R");
      pulse_reset(3);
      wait (wr_completed == wr_stored_index.size());
      repeat (20) @(posedge clk);
    end else if (test_name == "rd") begin
      wait (rd_complete == 40);
      repeat ($urandom_range(1, 40)) @(posedge clk);
      $fdisplay(out_file, "R");
      pulse_reset(3);
      wait (rd_complete == rd_cases.size());
      repeat (20) @(posedge clk);
      $fdisplay(out_file, "T %0d %0d %0d", rd_fast_beats, rd_fast_bytes,
                rd_fast_last - rd_fast_first + 1);
    end else if (test_name == "rsdec") begin
      wait (dec_received == 300);
      repeat (5) @(posedge clk);
      pulse_reset(2);
      wait (dec_received == dec_cases.size());
      $fdisplay(out_file, "T %0d", dec_latency);
    end else if (test_name == "fix") begin
      wait (fix_done == 20);
      repeat ($urandom_range(1, 30)) @(posedge clk);
      $fdisplay(out_file, "R");
      pulse_reset(2);
      wait (fix_done == fix_cases.size());
      repeat (5) @(posedge clk);
    end else if (test_name == "fixrate") begin
      wait (fix_done == fix_cases.size());
      repeat (5) @(posedge clk);
    end else if (test_name == "share") begin
      wait (fix_done == fix_cases.size() && stream_received == dec_cases.size());
      repeat (5) @(posedge clk);
      $fdisplay(out_file, "L %0d", stream_latency);
      for (int user = 0; user < SHARE_USERS; user++) begin
        $fdisplay(out_file, "W %0d %0d", user, share_wait_worst[user]);
      end
    end
    $fclose(out_file);
    $display("tb_integ: %s finished after %0d cycles", test_name, cycle);
    $finish;
  end

endmodule
