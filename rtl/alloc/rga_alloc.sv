// Slab allocator. Each (subchannel, class) pair keeps a small free stack in
// RAM, backed by a free list in DRAM whose nodes sit in listed slabs, and
// fresh space comes from a bump pointer per subchannel. Requests are served
// one at a time, which is far above the eviction rate, and frees reach the
// stacks only after the epoch unit has seen their readers drain. Nodes are
// written with RS check bytes and checked on refill, and a node that stays
// uncorrectable after a second read ends its list.
module rga_alloc
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_alloc_pkg::*;
  import rga_integ_pkg::rs_request_t;
  import rga_integ_pkg::rs_result_t;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels,
    localparam int unsigned SUB_INDEX_WIDTH = (SUBS > 1) ? $clog2(SUBS) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Slab requests from the encoders
    input  logic                       enc_alloc_req_valid,
    output logic                       enc_alloc_req_ready,
    input  slab_req_t                  enc_alloc_req,
    output logic                       alloc_enc_grant_valid,
    input  logic                       alloc_enc_grant_ready,
    output slab_grant_t                alloc_enc_grant,
    // Deferred frees from eviction commits and zero-range steps
    input  logic                       commit_alloc_free_valid,
    output logic                       commit_alloc_free_ready,
    input  slab_free_t                 commit_alloc_free,
    // Readers of slab locations
    input  logic                       reader_alloc_enter,
    output epoch_t                     alloc_reader_epoch,
    input  logic                       reader_alloc_leave,
    input  epoch_t                     reader_alloc_leave_epoch,
    // Free-list stripes through each subchannel
    output logic            [SUBS-1:0] alloc_chan_read_valid,
    input  logic            [SUBS-1:0] alloc_chan_read_ready,
    output chan_meta_read_t [SUBS-1:0] alloc_chan_read,
    input  logic            [SUBS-1:0] chan_alloc_rsp_valid,
    output logic            [SUBS-1:0] chan_alloc_rsp_ready,
    input  chan_meta_rsp_t  [SUBS-1:0] chan_alloc_rsp,
    output logic            [SUBS-1:0] alloc_chan_write_valid,
    input  logic            [SUBS-1:0] alloc_chan_write_ready,
    output stripe_write_t   [SUBS-1:0] alloc_chan_write,
    // Registers
    input  logic                       csr_alloc_init,
    input  stripe_addr_t    [SUBS-1:0] csr_alloc_base,
    input  stripe_addr_t    [SUBS-1:0] csr_alloc_limit,
    input  free_count_t                csr_alloc_low_water,
    output logic                       alloc_csr_busy,
    output free_count_t     [SUBS-1:0] alloc_csr_free_stripes,
    output logic                       alloc_csr_capacity_low,
    output logic                       alloc_csr_node_valid,
    output node_event_t                alloc_csr_node,
    output logic                       alloc_csr_list_error,
    // Shared RS decoder
    output logic                       alloc_rsdec_valid,
    input  logic                       rsdec_alloc_ready,
    output rs_request_t                alloc_rsdec_request,
    input  logic                       rsdec_alloc_valid,
    input  rs_result_t                 rsdec_alloc_result
);

  localparam int unsigned CLASSES = RAW_CLASS + 1;
  localparam int unsigned CLASS_INDEX_WIDTH = $clog2(CLASS_SLOTS);
  localparam int unsigned HEAD_DEPTH = SUBS * CLASS_SLOTS;
  localparam int unsigned STACK_RAM_DEPTH = HEAD_DEPTH * STACK_DEPTH;
  localparam int unsigned HEAD_ADDR_WIDTH = $clog2(HEAD_DEPTH);
  localparam int unsigned STACK_ADDR_WIDTH = $clog2(STACK_RAM_DEPTH);
  localparam int unsigned STEP_WIDTH = NODE_COUNT_WIDTH + 1;

  typedef logic [SUB_INDEX_WIDTH-1:0] sub_index_t;
  typedef logic [STEP_WIDTH-1:0] step_t;

  alloc_state_e state_q;
  stack_count_t count_q[SUBS][CLASSES];
  logic [CLASSES-1:0] listed_q[SUBS];
  stripe_addr_t bump_q[SUBS];
  free_count_t free_q[SUBS];
  stripe_addr_t area_q[SUBS];
  stripe_addr_t area_seen_q[SUBS];
  stripe_addr_t raise_q[SUBS];
  logic area_open_q;
  free_count_t free_gain[SUBS];
  free_count_t free_loss[SUBS];
  logic bump_pending_q;
  logic loss_pending_q;
  sub_index_t turn_q;
  logic init_pending_q;
  logic list_error_q;
  logic capacity_low_q;

  // Operation in progress
  sub_index_t sub_q;
  slab_class_t class_q;
  stripe_addr_t slab_q;
  logic [SUBS-1:0] cached_q;
  logic [SUBS-1:0] room_q;
  logic [SUBS-1:0] listed_any_q;
  stack_count_t class_count_q[SUBS];
  slab_grant_t grant_q;
  alloc_node_t node_q;
  step_t step_q;
  logic refill_for_req_q;
  logic refill_valid_q;
  sub_index_t refill_sub_q;
  slab_class_t refill_class_q;
  logic retry_q;
  logic node_bad;
  logic node_fixed;
  logic node_failed;
  alloc_node_t node_fix;
  logic node_device_valid;
  logic [rga_integ_pkg::DEVICE_WIDTH-1:0] node_device;
  logic node_invalid;
  logic node_event;
  logic node_event_valid_q;
  node_event_t node_event_q;
  logic [rga_integ_pkg::CHECK_BITS-1:0] node_check;

  // Epochs
  logic release_valid;
  logic release_ready;
  slab_free_t release_slab;
  logic epoch_empty;

  // RAM ports
  logic stack_read;
  logic [STACK_ADDR_WIDTH-1:0] stack_read_addr;
  stripe_addr_t stack_rdata;
  logic stack_write;
  logic [STACK_ADDR_WIDTH-1:0] stack_write_addr;
  stripe_addr_t stack_wdata;
  logic head_read;
  logic [HEAD_ADDR_WIDTH-1:0] head_read_addr;
  stripe_addr_t head_rdata;
  logic head_write;
  logic [HEAD_ADDR_WIDTH-1:0] head_write_addr;
  stripe_addr_t head_wdata;

  // Picks
  logic pick_found;
  sub_index_t pick_sub;
  logic pick_cached;
  logic list_found;
  sub_index_t list_sub;
  stack_count_t current_count;
  logic current_listed;
  alloc_node_t node_rsp;

  function automatic logic [HEAD_ADDR_WIDTH-1:0] head_index(input sub_index_t sub,
                                                            input slab_class_t slab_class);
    return HEAD_ADDR_WIDTH'({sub, slab_class[CLASS_INDEX_WIDTH-1:0]});
  endfunction

  function automatic logic [STACK_ADDR_WIDTH-1:0] stack_index(
      input sub_index_t sub, input slab_class_t slab_class,
      input logic [STACK_INDEX_WIDTH-1:0] slot);
    return STACK_ADDR_WIDTH'({sub, slab_class[CLASS_INDEX_WIDTH-1:0], slot});
  endfunction

  rga_alloc_epoch epoch (
      .clk(clk),
      .rst_n(rst_n),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .commit_alloc_free_valid(commit_alloc_free_valid),
      .commit_alloc_free_ready(commit_alloc_free_ready),
      .commit_alloc_free(commit_alloc_free),
      .epoch_alloc_release_valid(release_valid),
      .epoch_alloc_release_ready(release_ready),
      .epoch_alloc_release(release_slab),
      .alloc_epoch_clear(state_q == ALLOC_INIT),
      .epoch_alloc_empty(epoch_empty)
  );

  rga_ram_1r1w #(
      .DEPTH(STACK_RAM_DEPTH),
      .WIDTH(STRIPE_ADDR_WIDTH)
  ) stack_ram (
      .clk(clk),
      .ram_read(stack_read),
      .ram_read_addr(stack_read_addr),
      .ram_rdata(stack_rdata),
      .ram_write(stack_write),
      .ram_write_addr(stack_write_addr),
      .ram_wdata(stack_wdata)
  );

  rga_ram_1r1w #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH(STRIPE_ADDR_WIDTH)
  ) head_ram (
      .clk(clk),
      .ram_read(head_read),
      .ram_read_addr(head_read_addr),
      .ram_rdata(head_rdata),
      .ram_write(head_write),
      .ram_write_addr(head_write_addr),
      .ram_wdata(head_wdata)
  );

  assign current_count = count_q[sub_q][class_q];
  assign current_listed = listed_q[sub_q][class_q];
  assign node_rsp = alloc_node_t'(chan_alloc_rsp[sub_q].data);

  // Subchannel choice: first in turn order with a cached slab or bump room,
  // then first with a listed slab
  always_comb begin
    sub_index_t candidate;
    pick_found = 1'b0;
    pick_sub = '0;
    pick_cached = 1'b0;
    list_found = 1'b0;
    list_sub = '0;
    for (int step = 0; step < SUBS; step++) begin
      candidate = sub_index_t'((int'(turn_q) + step) % SUBS);
      if (!pick_found && (cached_q[candidate] || room_q[candidate])) begin
        pick_found = 1'b1;
        pick_sub = candidate;
        pick_cached = cached_q[candidate];
      end
      if (!list_found && listed_any_q[candidate]) begin
        list_found = 1'b1;
        list_sub   = candidate;
      end
    end
  end

  // RAM access per state
  always_comb begin
    stack_read = 1'b0;
    stack_read_addr = '0;
    stack_write = 1'b0;
    stack_write_addr = '0;
    stack_wdata = '0;
    head_read = 1'b0;
    head_read_addr = head_index(sub_q, class_q);
    head_write = 1'b0;
    head_write_addr = head_index(sub_q, class_q);
    head_wdata = '0;
    case (state_q)
      ALLOC_PICK: begin
        stack_read = pick_found && pick_cached;
        stack_read_addr =
            stack_index(pick_sub, class_q, STACK_INDEX_WIDTH'(class_count_q[pick_sub] - 1'b1));
      end
      ALLOC_RELEASE: begin
        stack_write = (current_count != STACK_COUNT_WIDTH'(STACK_DEPTH));
        stack_write_addr = stack_index(sub_q, class_q, STACK_INDEX_WIDTH'(current_count));
        stack_wdata = slab_q;
        head_read = (current_count == STACK_COUNT_WIDTH'(STACK_DEPTH));
      end
      ALLOC_SPILL_POP: begin
        stack_read = (step_q < step_t'(NODE_SLABS));
        stack_read_addr = stack_index(sub_q, class_q, STACK_INDEX_WIDTH'(current_count - 1'b1));
      end
      ALLOC_SPILL_WRITE: begin
        head_write = alloc_chan_write_ready[sub_q];
        head_wdata = slab_q;
      end
      ALLOC_REFILL_HEAD: begin
        head_read = 1'b1;
      end
      ALLOC_REFILL_LINK: begin
        head_write = 1'b1;
        head_wdata = node_q.next;
      end
      ALLOC_REFILL_PUSH: begin
        stack_write = 1'b1;
        stack_write_addr = stack_index(sub_q, class_q, STACK_INDEX_WIDTH'(current_count));
        stack_wdata = (step_q == '0) ? slab_q : node_q.slabs[step_q-1'b1];
      end
      default: begin
      end
    endcase
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ALLOC_INIT;
      sub_q <= '0;
      class_q <= '0;
      slab_q <= '0;
      cached_q <= '0;
      room_q <= '0;
      listed_any_q <= '0;
      for (int sub = 0; sub < SUBS; sub++) begin
        class_count_q[sub] <= '0;
      end
      grant_q <= '0;
      node_q <= '0;
      step_q <= '0;
      refill_for_req_q <= 1'b0;
      refill_valid_q <= 1'b0;
      refill_sub_q <= '0;
      refill_class_q <= '0;
      turn_q <= '0;
      list_error_q <= 1'b0;
      retry_q <= 1'b0;
    end else begin
      case (state_q)
        ALLOC_IDLE: begin
          if (init_pending_q) begin
            state_q <= ALLOC_INIT;
          end else if (release_valid) begin
            sub_q   <= sub_index_t'(release_slab.sub);
            class_q <= release_slab.slab_class;
            slab_q  <= release_slab.start_stripe;
            state_q <= ALLOC_RELEASE;
          end else if (refill_valid_q) begin
            sub_q <= refill_sub_q;
            class_q <= refill_class_q;
            refill_valid_q <= 1'b0;
            refill_for_req_q <= 1'b0;
            state_q <= ALLOC_REFILL_HEAD;
          end else if (enc_alloc_req_valid) begin
            class_q <= enc_alloc_req.slab_class;
            state_q <= ALLOC_CHECK;
          end
        end

        ALLOC_CHECK: begin
          for (int sub = 0; sub < SUBS; sub++) begin
            cached_q[sub] <= (count_q[sub][class_q] != '0);
            class_count_q[sub] <= count_q[sub][class_q];
            room_q[sub] <= ({1'b0, bump_q[sub]} + {26'd0, class_q}) <= {1'b0, csr_alloc_limit[sub]};
            listed_any_q[sub] <= listed_q[sub][class_q];
          end
          state_q <= ALLOC_PICK;
        end

        ALLOC_PICK: begin
          if (pick_found) begin
            sub_q <= pick_sub;
            turn_q <= (pick_sub == sub_index_t'(SUBS - 1)) ? '0 : pick_sub + 1'b1;
            grant_q <= '{
                granted: 1'b1,
                sub: sub_t'(pick_sub),
                start_stripe: bump_q[pick_sub],
                slab_class: class_q
            };
            state_q <= pick_cached ? ALLOC_GRANT_READ : ALLOC_GRANT;
            if (pick_cached && (class_count_q[pick_sub] == STACK_COUNT_WIDTH'(1)) &&
                listed_q[pick_sub][class_q] && !refill_valid_q) begin
              refill_valid_q <= 1'b1;
              refill_sub_q   <= pick_sub;
              refill_class_q <= class_q;
            end
          end else if (list_found) begin
            sub_q <= list_sub;
            refill_for_req_q <= 1'b1;
            state_q <= ALLOC_REFILL_HEAD;
          end else begin
            grant_q <= '{granted: 1'b0, sub: '0, start_stripe: '0, slab_class: class_q};
            state_q <= ALLOC_GRANT;
          end
        end

        ALLOC_GRANT_READ: begin
          grant_q.start_stripe <= stack_rdata;
          state_q <= ALLOC_GRANT;
        end

        ALLOC_GRANT: begin
          if (alloc_enc_grant_ready) begin
            state_q <= ALLOC_IDLE;
          end
        end

        ALLOC_RELEASE: begin
          step_q <= '0;
          state_q <= (current_count == STACK_COUNT_WIDTH'(STACK_DEPTH)) ? ALLOC_SPILL_POP : ALLOC_IDLE;
          node_q <= '0;
        end

        // The stack is full: the freed slab becomes a list node naming
        // NODE_SLABS slabs popped from the stack
        ALLOC_SPILL_POP: begin
          if (step_q == '0) begin
            node_q.next <= head_rdata;
            node_q.next_valid <= current_listed;
          end else begin
            node_q.slabs[step_q-1'b1] <= stack_rdata;
          end
          node_q.count <= NODE_COUNT_WIDTH'(NODE_SLABS);
          node_q.magic <= NODE_MAGIC;
          step_q <= step_q + 1'b1;
          if (step_q == step_t'(NODE_SLABS)) begin
            state_q <= ALLOC_SPILL_WRITE;
          end
        end

        ALLOC_SPILL_WRITE: begin
          if (alloc_chan_write_ready[sub_q]) begin
            state_q <= ALLOC_IDLE;
          end
        end

        // Refill only into an empty stack, which has room for a whole node
        ALLOC_REFILL_HEAD: begin
          if ((current_count != '0) || !current_listed) begin
            state_q <= refill_for_req_q ? ALLOC_CHECK : ALLOC_IDLE;
          end else begin
            state_q <= ALLOC_REFILL_READ;
          end
        end

        ALLOC_REFILL_READ: begin
          if (!retry_q) begin
            slab_q <= head_rdata;
          end
          if (alloc_chan_read_valid[sub_q] && alloc_chan_read_ready[sub_q]) begin
            state_q <= ALLOC_REFILL_WAIT;
          end
        end

        ALLOC_REFILL_WAIT: begin
          if (chan_alloc_rsp_valid[sub_q]) begin
            node_q  <= node_rsp;
            state_q <= ALLOC_REFILL_VERIFY;
          end
        end

        ALLOC_REFILL_VERIFY: begin
          state_q <= node_bad ? ALLOC_REFILL_FIX : ALLOC_REFILL_LINK;
        end

        // A node the decoder cannot fix is read once more, and if it fails
        // again its list ends here
        ALLOC_REFILL_FIX: begin
          if (node_fixed) begin
            node_q  <= node_fix;
            state_q <= ALLOC_REFILL_LINK;
          end else if (node_failed && !retry_q) begin
            retry_q <= 1'b1;
            state_q <= ALLOC_REFILL_READ;
          end else if (node_failed) begin
            retry_q <= 1'b0;
            list_error_q <= 1'b1;
            state_q <= refill_for_req_q ? ALLOC_CHECK : ALLOC_IDLE;
          end
        end

        ALLOC_REFILL_LINK: begin
          retry_q <= 1'b0;
          step_q  <= '0;
          if (node_invalid) begin
            list_error_q <= 1'b1;
            node_q.count <= '0;
          end
          state_q <= ALLOC_REFILL_PUSH;
        end

        ALLOC_REFILL_PUSH: begin
          step_q <= step_q + 1'b1;
          if (step_q == {1'b0, node_q.count}) begin
            state_q <= refill_for_req_q ? ALLOC_CHECK : ALLOC_IDLE;
          end
        end

        ALLOC_INIT: begin
          refill_valid_q <= 1'b0;
          retry_q <= 1'b0;
          list_error_q <= 1'b0;
          if (epoch_empty && !init_pending_q) begin
            state_q <= ALLOC_IDLE;
          end
        end

        default: begin
          state_q <= ALLOC_INIT;
        end
      endcase
    end
  end

  // Stack counts and list flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        for (int slab_class = 0; slab_class < CLASSES; slab_class++) begin
          count_q[sub][slab_class] <= '0;
        end
        listed_q[sub] <= '0;
      end
    end else if (state_q == ALLOC_INIT) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        for (int slab_class = 0; slab_class < CLASSES; slab_class++) begin
          count_q[sub][slab_class] <= '0;
        end
        listed_q[sub] <= '0;
      end
    end else begin
      case (state_q)
        ALLOC_PICK: begin
          if (pick_found && pick_cached) begin
            count_q[pick_sub][class_q] <= class_count_q[pick_sub] - 1'b1;
          end
        end
        ALLOC_RELEASE: begin
          if (current_count != STACK_COUNT_WIDTH'(STACK_DEPTH)) begin
            count_q[sub_q][class_q] <= current_count + 1'b1;
          end
        end
        ALLOC_SPILL_POP: begin
          if (step_q < step_t'(NODE_SLABS)) begin
            count_q[sub_q][class_q] <= current_count - 1'b1;
          end
        end
        ALLOC_SPILL_WRITE: begin
          if (alloc_chan_write_ready[sub_q]) begin
            listed_q[sub_q][class_q] <= 1'b1;
          end
        end
        ALLOC_REFILL_FIX: begin
          if (node_failed && retry_q) begin
            listed_q[sub_q][class_q] <= 1'b0;
          end
        end
        ALLOC_REFILL_LINK: begin
          listed_q[sub_q][class_q] <= node_q.next_valid && (node_q.magic == NODE_MAGIC);
        end
        ALLOC_REFILL_PUSH: begin
          count_q[sub_q][class_q] <= current_count + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // Bump pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        bump_q[sub] <= '0;
      end
    end else if (state_q == ALLOC_INIT) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        bump_q[sub] <= csr_alloc_base[sub];
      end
    end else if (bump_pending_q) begin
      bump_q[sub_q] <= bump_q[sub_q] + stripe_addr_t'(class_q);
    end
  end

  // The bump pointer and the free counter of a grant move one cycle after
  // the pick, to keep the subchannel choice off the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_pending_q <= 1'b0;
      loss_pending_q <= 1'b0;
    end else begin
      bump_pending_q <= (state_q == ALLOC_PICK) && pick_found && !pick_cached;
      loss_pending_q <= (state_q == ALLOC_PICK) && pick_found;
    end
  end

  // Slab area sizes
  // The area is registered first, so that the raise step below keeps a
  // single compare and subtract. A limit at or below the base gives 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        area_q[sub] <= '0;
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        area_q[sub] <= (csr_alloc_limit[sub] > csr_alloc_base[sub]) ?
            csr_alloc_limit[sub] - csr_alloc_base[sub] : '0;
      end
    end
  end

  // Area growth after init, added to the free count one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        area_seen_q[sub] <= '0;
        raise_q[sub] <= '0;
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (state_q == ALLOC_INIT) begin
          area_seen_q[sub] <= area_q[sub];
          raise_q[sub] <= '0;
        end else if (area_q[sub] > area_seen_q[sub]) begin
          area_seen_q[sub] <= area_q[sub];
          raise_q[sub] <= area_q[sub] - area_seen_q[sub];
        end else begin
          raise_q[sub] <= '0;
        end
      end
    end
  end

  // The init that follows reset is the allocator's own and leaves the
  // counters at 0. They start with the first init command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      area_open_q <= 1'b0;
    end else if (csr_alloc_init) begin
      area_open_q <= 1'b1;
    end
  end

  // Free-stripe counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        free_q[sub] <= '0;
      end
    end else if (area_open_q) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (state_q == ALLOC_INIT) begin
          free_q[sub] <= {1'b0, area_q[sub]};
        end else begin
          free_q[sub] <= free_q[sub] + {1'b0, raise_q[sub]} + free_gain[sub] - free_loss[sub];
        end
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      free_gain[sub] = ((state_q == ALLOC_RELEASE) && (sub_q == sub_index_t'(sub))) ?
          free_count_t'(class_q) : '0;
      free_loss[sub] = (loss_pending_q && (sub_q == sub_index_t'(sub))) ?
          free_count_t'(class_q) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pending_q <= 1'b1;
    end else if (csr_alloc_init) begin
      init_pending_q <= 1'b1;
    end else if (state_q == ALLOC_INIT) begin
      init_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_low_q <= 1'b0;
    end else begin
      capacity_low_q <= 1'b0;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (free_q[sub] < csr_alloc_low_water) begin
          capacity_low_q <= 1'b1;
        end
      end
    end
  end

  // Outputs
  assign enc_alloc_req_ready = (state_q == ALLOC_GRANT) && alloc_enc_grant_ready;
  assign alloc_enc_grant_valid = (state_q == ALLOC_GRANT);
  assign alloc_enc_grant = grant_q;
  assign release_ready = (state_q == ALLOC_IDLE) && !init_pending_q;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      alloc_chan_read_valid[sub] = (state_q == ALLOC_REFILL_READ) && (sub_q == sub_index_t'(sub));
      alloc_chan_read[sub] = '{id: '0, addr: retry_q ? slab_q : head_rdata};
      chan_alloc_rsp_ready[sub] = (state_q == ALLOC_REFILL_WAIT) && (sub_q == sub_index_t'(sub));
      alloc_chan_write_valid[sub] = (state_q == ALLOC_SPILL_WRITE) && (sub_q == sub_index_t'(sub));
      alloc_chan_write[sub] = '{
          kind: JOB_FREELIST_WRITE,
          addr: slab_q,
          data: {node_check, node_q[rga_integ_pkg::CODEWORD_BITS-1:0]},
          last: 1'b1
      };
      alloc_csr_free_stripes[sub] = free_q[sub];
    end
  end

  assign alloc_csr_busy = (state_q == ALLOC_INIT) || init_pending_q;
  assign alloc_csr_capacity_low = capacity_low_q;
  assign alloc_csr_list_error = list_error_q;

  // Node events for the error log
  // A node with good check bytes but a bad marker or count is reported as
  // uncorrectable too, since its list ends the same way.
  assign node_invalid = (node_q.magic != NODE_MAGIC) ||
      (node_q.count > NODE_COUNT_WIDTH'(NODE_SLABS));
  assign node_event = ((state_q == ALLOC_REFILL_FIX) && (node_fixed || (node_failed && retry_q))) ||
      ((state_q == ALLOC_REFILL_LINK) && node_invalid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_event_valid_q <= 1'b0;
    end else begin
      node_event_valid_q <= node_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_event_q <= '0;
    end else if (node_event) begin
      node_event_q <= '{
          uncorrectable: !node_fixed,
          device_valid: node_fixed && node_device_valid,
          device: node_device,
          sub: sub_t'(sub_q),
          stripe: slab_q
      };
    end
  end

  assign alloc_csr_node_valid = node_event_valid_q;
  assign alloc_csr_node = node_event_q;

  // Node check bytes and refill check
  rga_alloc_node node_checker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_node             (node_q),
      .node_alloc_check       (node_check),
      .alloc_node_verify      (state_q == ALLOC_REFILL_VERIFY),
      .node_alloc_bad         (node_bad),
      .node_alloc_fixed       (node_fixed),
      .node_alloc_failed      (node_failed),
      .node_alloc_fix         (node_fix),
      .node_alloc_device_valid(node_device_valid),
      .node_alloc_device      (node_device),
      .node_rsdec_valid       (alloc_rsdec_valid),
      .rsdec_node_ready       (rsdec_alloc_ready),
      .node_rsdec_request     (alloc_rsdec_request),
      .rsdec_node_valid       (rsdec_alloc_valid),
      .rsdec_node_result      (rsdec_alloc_result)
  );

endmodule
