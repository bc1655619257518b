// One decoder pool of the dispatcher. Waiting host reads sit in a small
// slot array whose order matrix names the earliest deadline among the reads
// that can be assigned now; fill chunks queue in arrival order and take a
// decoder only when no read waits and a reserve stays free, except that a
// fill that has waited too long gets one assignment in every FILL_SHARE.
// With QUEUED set, a decoder that runs a read can take a second read, which
// waits while the first one decodes, so the stripe fetch of the second
// overlaps the decode. A queued read holds room for its stripes in its
// subchannel's park buffer until the subchannel gives it back. A job goes
// only to a subchannel whose backlog of this pool's stripes is short.
module rga_chan_dispatch_pool
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter  int unsigned DECODERS     = 2,
    parameter  bit          QUEUED       = 1'b0,
    parameter  int unsigned SUBS         = 2,
    parameter  int unsigned PARK_STRIPES = 208,
    parameter  int unsigned PARK_JOBS    = 4,
    localparam int unsigned SLOT_WIDTH   = $clog2(WAIT_SLOTS),
    localparam int unsigned FREE_WIDTH   = $clog2(DECODERS + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  deadline_t                    disp_pool_now,
    input  logic                         disp_pool_read_valid,
    output logic                         disp_pool_read_ready,
    input  disp_entry_t                  disp_pool_read,
    input  logic                         disp_pool_fill_valid,
    output logic                         disp_pool_fill_ready,
    input  disp_entry_t                  disp_pool_fill,
    input  logic          [DECODERS-1:0] dec_pool_done,
    input  logic          [    SUBS-1:0] disp_pool_sub_ready,
    input  logic          [    SUBS-1:0] disp_pool_park_release,
    input  stripe_count_t [    SUBS-1:0] disp_pool_park_stripes,
    input  logic          [    SUBS-1:0] disp_pool_stripe_valid,
    input  backlog_t                     disp_pool_backlog_limit,
    output logic                         pool_disp_valid,
    input  logic                         pool_disp_ready,
    output disp_entry_t                  pool_disp_entry,
    output decoder_t                     pool_disp_decoder,
    output logic                         pool_disp_queued,
    output logic          [DECODERS-1:0] pool_busy
);

  localparam int unsigned RESERVE = DECODERS / 4;
  localparam int unsigned SUB_INDEX_WIDTH = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam int unsigned SHARE_WIDTH = $clog2(FILL_SHARE);
  localparam int unsigned PARK_WIDTH = $clog2(PARK_STRIPES + 1);
  localparam int unsigned PARK_JOB_WIDTH = $clog2(PARK_JOBS + 1);

  typedef logic [PARK_WIDTH-1:0] park_room_t;
  typedef logic [PARK_JOB_WIDTH-1:0] park_jobs_t;


  logic [WAIT_SLOTS-1:0] slot_valid_q;
  disp_entry_t slot_entry_q[WAIT_SLOTS];
  logic [WAIT_SLOTS-1:0] order_q[WAIT_SLOTS];
  logic [WAIT_SLOTS-1:0] slot_ready;
  logic [WAIT_SLOTS-1:0] arrival_first;
  logic [WAIT_SLOTS-1:0] first_hot;
  logic [WAIT_SLOTS-1:0] second_hot;
  logic [SLOT_WIDTH-1:0] first_index;
  logic [SLOT_WIDTH-1:0] second_index;
  logic first_valid_q;
  logic [SLOT_WIDTH-1:0] first_q;
  logic second_valid_q;
  logic [SLOT_WIDTH-1:0] second_q;
  logic first_live;
  logic second_live;
  logic winner_live;
  logic [SLOT_WIDTH-1:0] winner_slot;
  disp_entry_t winner_entry;
  logic reads_waiting;
  logic [DECODERS-1:0] busy_q;
  logic [DECODERS-1:0] queued_q;
  logic [DECODERS-1:0] fill_busy_q;
  park_room_t park_room_q[SUBS];
  park_jobs_t park_jobs_q[SUBS];
  logic [SUBS-1:0] park_take;
  logic queue_open;
  logic [SUB_INDEX_WIDTH-1:0] read_sub;
  stripe_count_t read_stripes;
  logic [SHARE_WIDTH-1:0] reads_since_fill_q;
  logic starving_q;
  backlog_t backlog_q[SUBS];
  backlog_t backlog_base[SUBS];
  backlog_t backlog_fill[SUBS];
  backlog_t backlog_winner[SUBS];
  backlog_t backlog_input[SUBS];
  logic [SUBS-1:0] sub_go;

  logic read_insert;
  logic bypass;
  logic [SLOT_WIDTH-1:0] insert_slot;
  logic insert_found;
  logic fill_valid;
  disp_entry_t fill_head;
  logic free_found;
  decoder_t free_decoder;
  logic spare_found;
  decoder_t spare_decoder;
  logic read_room;
  decoder_t read_decoder;
  logic [FREE_WIDTH-1:0] free_count;
  logic share_used;
  logic fill_wanted;
  logic take_fill;
  logic take_read;
  logic assign_fire;

  // Wrap-safe order: a is due no later than b
  function automatic logic due_first(input deadline_t a, input deadline_t b);
    deadline_t difference;
    difference = a - b;
    return difference[DEADLINE_WIDTH-1] || (difference == '0);
  endfunction

  // Offers go out only when their subchannel queue takes them in the same
  // cycle, so an offer is never withdrawn. A subchannel also takes a job
  // only while its backlog is short.
  function automatic logic sub_ready(input logic [SUB_INDEX_WIDTH-1:0] sub);
    return sub_go[sub];
  endfunction

  // Backlog per subchannel: stripes of this pool's jobs there that have not
  // left the scheduler. A decoder handed a job behind a long backlog would
  // sit idle until the backlog has gone.
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      sub_go[sub] = disp_pool_sub_ready[sub] && (backlog_q[sub] < disp_pool_backlog_limit);
    end
  end

  // The sums for each job that could be assigned are formed ahead of the
  // assignment, which settles late in the cycle, and only selected by it
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      backlog_base[sub] = backlog_q[sub] - backlog_t'(disp_pool_stripe_valid[sub]);
      backlog_fill[sub] = backlog_base[sub] +
          ((SUB_INDEX_WIDTH'(fill_head.sub) == SUB_INDEX_WIDTH'(sub)) ?
           backlog_t'(fill_head.job.stripe_count) : '0);
      backlog_winner[sub] = backlog_base[sub] +
          ((SUB_INDEX_WIDTH'(winner_entry.sub) == SUB_INDEX_WIDTH'(sub)) ?
           backlog_t'(winner_entry.job.stripe_count) : '0);
      backlog_input[sub] = backlog_base[sub] +
          ((SUB_INDEX_WIDTH'(disp_pool_read.sub) == SUB_INDEX_WIDTH'(sub)) ?
           backlog_t'(disp_pool_read.job.stripe_count) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        backlog_q[sub] <= '0;
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (assign_fire || disp_pool_stripe_valid[sub]) begin
          if (!assign_fire) begin
            backlog_q[sub] <= backlog_base[sub];
          end else if (take_fill) begin
            backlog_q[sub] <= backlog_fill[sub];
          end else if (take_read) begin
            backlog_q[sub] <= backlog_winner[sub];
          end else begin
            backlog_q[sub] <= backlog_input[sub];
          end
        end
      end
    end
  end

  // Free slot for an arriving read
  always_comb begin
    insert_found = 1'b0;
    insert_slot  = '0;
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      if (!insert_found && !slot_valid_q[slot]) begin
        insert_found = 1'b1;
        insert_slot  = SLOT_WIDTH'(slot);
      end
    end
  end

  // A read that finds the pool empty and a decoder free is assigned straight
  // from the input, which saves the slot and both tournament stages. It
  // stays at the input until the subchannel queue takes it.
  assign bypass = disp_pool_read_valid && !reads_waiting && !fill_wanted && read_room && sub_ready(
      SUB_INDEX_WIDTH'(disp_pool_read.sub)
  );
  assign disp_pool_read_ready = insert_found && !(bypass && !pool_disp_ready);
  assign read_insert = disp_pool_read_valid && disp_pool_read_ready && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
        if (read_insert && (insert_slot == SLOT_WIDTH'(slot))) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (assign_fire && take_read && (winner_slot == SLOT_WIDTH'(slot))) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
        slot_entry_q[slot] <= '0;
      end
    end else if (read_insert) begin
      slot_entry_q[insert_slot] <= disp_pool_read;
    end
  end

  // Deadline order. An arriving read is compared with every slot once, and
  // the outcome stays in an order matrix, so the earliest deadline is a
  // plain AND over the matrix with no compare tree. Only the pairs above
  // the diagonal are kept, since the order is antisymmetric. A tie goes to
  // the read that came first.
  function automatic logic slot_before(input int unsigned first, input int unsigned second);
    if (first < second) begin
      return order_q[first][second];
    end
    return !order_q[second][first];
  endfunction

  always_comb begin
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      logic [DEADLINE_WIDTH-1:0] difference;
      difference = disp_pool_read.stamp - slot_entry_q[slot].stamp;
      arrival_first[slot] = difference[DEADLINE_WIDTH-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < WAIT_SLOTS; row++) begin
        order_q[row] <= '0;
      end
    end else if (read_insert) begin
      for (int row = 0; row < WAIT_SLOTS; row++) begin
        for (int column = row + 1; column < WAIT_SLOTS; column++) begin
          if (insert_slot == SLOT_WIDTH'(row)) begin
            order_q[row][column] <= arrival_first[column];
          end else if (insert_slot == SLOT_WIDTH'(column)) begin
            order_q[row][column] <= !arrival_first[row];
          end
        end
      end
    end
  end

  // Earliest and second earliest waiting read that can be assigned,
  // registered. After an assignment the first one has gone in the next
  // cycle, and the second one takes its place, so a pool can assign in every
  // cycle. The choice is then at most one cycle stale: a read that arrived
  // or became ready in the cycle before is not yet seen, and the assignment
  // checks the winner's room again.
  always_comb begin
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      first_hot[slot] = slot_ready[slot];
      for (int other = 0; other < WAIT_SLOTS; other++) begin
        if ((other != slot) && slot_ready[other] && !slot_before(slot, other)) begin
          first_hot[slot] = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      second_hot[slot] = slot_ready[slot] && !first_hot[slot];
      for (int other = 0; other < WAIT_SLOTS; other++) begin
        if ((other != slot) && slot_ready[other] && !first_hot[other] && !slot_before(
                slot, other
            )) begin
          second_hot[slot] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    first_index  = '0;
    second_index = '0;
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      if (first_hot[slot]) begin
        first_index = first_index | SLOT_WIDTH'(slot);
      end
      if (second_hot[slot]) begin
        second_index = second_index | SLOT_WIDTH'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
      first_q <= '0;
      second_valid_q <= 1'b0;
      second_q <= '0;
    end else begin
      first_valid_q <= (first_hot != '0);
      first_q <= first_index;
      second_valid_q <= (second_hot != '0);
      second_q <= second_index;
    end
  end

  assign first_live   = first_valid_q && slot_valid_q[first_q];
  assign second_live  = second_valid_q && slot_valid_q[second_q];
  assign winner_live  = first_live || second_live;
  assign winner_slot  = first_live ? first_q : second_q;
  assign winner_entry = slot_entry_q[winner_slot];

  // Fill chunks in arrival order
  rga_fifo #(
      .DEPTH (FILL_QUEUE_DEPTH),
      .data_t(disp_entry_t)
  ) fill_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(disp_pool_fill_valid),
      .in_ready(disp_pool_fill_ready),
      .in_data(disp_pool_fill),
      .out_valid(fill_valid),
      .out_ready(assign_fire && take_fill),
      .out_data(fill_head),
      .fifo_count()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starving_q <= 1'b0;
    end else begin
      starving_q <= fill_valid && !(assign_fire && take_fill) &&
          ((disp_pool_now - fill_head.stamp) >= deadline_t'(FILL_STARVE_CYCLES));
    end
  end

  // Decoders. A free decoder runs nothing. A spare one runs a read with
  // nothing behind it and can take one more read, but never a fill, and no
  // job waits behind a fill. A host read can pass a fill on the way out of
  // its subchannel, so a read queued behind a fill could wait for a fill
  // that waits for it. A queued read's stripes are parked in its own
  // subchannel until its decoder opens it, so a read is queued only while
  // that park buffer has room for all of its stripes and a job entry, held
  // from the assignment until the subchannel gives them back.
  assign read_sub = SUB_INDEX_WIDTH'(reads_waiting ? winner_entry.sub : disp_pool_read.sub);
  assign read_stripes = reads_waiting ? winner_entry.job.stripe_count :
      disp_pool_read.job.stripe_count;

  function automatic logic park_open(input logic [SUB_INDEX_WIDTH-1:0] sub,
                                     input stripe_count_t stripes);
    return (park_jobs_q[sub] != '0) && (park_room_q[sub] >= park_room_t'(stripes));
  endfunction

  assign queue_open = park_open(read_sub, read_stripes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        park_room_q[sub] <= park_room_t'(PARK_STRIPES);
        park_jobs_q[sub] <= park_jobs_t'(PARK_JOBS);
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (park_take[sub] || disp_pool_park_release[sub]) begin
          park_room_q[sub] <= park_room_q[sub] -
              (park_take[sub] ? park_room_t'(pool_disp_entry.job.stripe_count) : '0) +
              (disp_pool_park_release[sub] ? park_room_t'(disp_pool_park_stripes[sub]) : '0);
          park_jobs_q[sub] <= park_jobs_q[sub] - park_jobs_t'(park_take[sub]) +
              park_jobs_t'(disp_pool_park_release[sub]);
        end
      end
    end
  end

  always_comb begin
    free_found    = 1'b0;
    free_decoder  = '0;
    spare_found   = 1'b0;
    spare_decoder = '0;
    free_count    = '0;
    for (int decoder = 0; decoder < DECODERS; decoder++) begin
      if (!busy_q[decoder]) begin
        free_count = free_count + 1'b1;
        if (!free_found) begin
          free_found   = 1'b1;
          free_decoder = decoder_t'(decoder);
        end
      end else if (QUEUED && !queued_q[decoder] && !fill_busy_q[decoder] && !spare_found) begin
        spare_found   = 1'b1;
        spare_decoder = decoder_t'(decoder);
      end
    end
    read_room    = free_found || (spare_found && queue_open);
    read_decoder = free_found ? free_decoder : spare_decoder;
  end

  // Waiting reads that could take a decoder in this cycle
  always_comb begin
    for (int slot = 0; slot < WAIT_SLOTS; slot++) begin
      slot_ready[slot] = slot_valid_q[slot] && sub_ready(SUB_INDEX_WIDTH'(slot_entry_q[slot].sub))
          && (free_found || (spare_found && park_open(SUB_INDEX_WIDTH'(slot_entry_q[slot].sub),
                                                      slot_entry_q[slot].job.stripe_count)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      queued_q <= '0;
      fill_busy_q <= '0;
    end else begin
      for (int decoder = 0; decoder < DECODERS; decoder++) begin
        if (assign_fire && (pool_disp_decoder == decoder_t'(decoder))) begin
          if (dec_pool_done[decoder]) begin
            fill_busy_q[decoder] <= 1'b0;
          end else if (busy_q[decoder]) begin
            queued_q[decoder] <= 1'b1;
          end else begin
            busy_q[decoder] <= 1'b1;
            fill_busy_q[decoder] <= take_fill;
          end
        end else if (dec_pool_done[decoder]) begin
          if (queued_q[decoder]) begin
            queued_q[decoder] <= 1'b0;
          end else begin
            busy_q[decoder] <= 1'b0;
            fill_busy_q[decoder] <= 1'b0;
          end
        end
      end
    end
  end

  // Choice. A starving fill that has used up its share of reads stops the
  // reads until it has its decoder.
  assign reads_waiting = (slot_valid_q != '0);
  assign share_used = reads_waiting && (reads_since_fill_q == SHARE_WIDTH'(FILL_SHARE - 1));
  assign fill_wanted = fill_valid && ((starving_q && (!reads_waiting || share_used)) ||
      (!reads_waiting && (free_count > FREE_WIDTH'(RESERVE))));
  assign take_fill = fill_wanted && free_found && sub_ready(SUB_INDEX_WIDTH'(fill_head.sub));
  assign take_read = !fill_wanted && winner_live && read_room && sub_ready(
      SUB_INDEX_WIDTH'(winner_entry.sub)
  );
  assign pool_disp_valid = take_fill || take_read || bypass;
  assign pool_disp_entry = take_fill ? fill_head : (take_read ? winner_entry : disp_pool_read);
  assign pool_disp_decoder = take_fill ? free_decoder : read_decoder;
  assign pool_disp_queued = !take_fill && !free_found;
  assign assign_fire = pool_disp_valid && pool_disp_ready;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      park_take[sub] = assign_fire && pool_disp_queued &&
          (SUB_INDEX_WIDTH'(pool_disp_entry.sub) == SUB_INDEX_WIDTH'(sub));
    end
  end
  assign pool_busy = busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_since_fill_q <= '0;
    end else if (assign_fire) begin
      if (take_fill) begin
        reads_since_fill_q <= '0;
      end else if (reads_since_fill_q != SHARE_WIDTH'(FILL_SHARE - 1)) begin
        reads_since_fill_q <= reads_since_fill_q + 1'b1;
      end
    end
  end

endmodule
