// Proof harness for same-page order in the hazard table of rga_host
module rga_formal_hazard
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter  int unsigned SLOTS      = 4,
    parameter  int unsigned PAGE_BITS  = 2,
    parameter  int unsigned TAG_BITS   = 2,
    localparam int unsigned PAGE_COUNT = 1 << PAGE_BITS,
    localparam int unsigned TAG_COUNT  = 1 << TAG_BITS
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            env_read_valid,
    input logic            [PAGE_BITS-1:0] env_read_page,
    input line_t                           env_read_line,
    input logic            [ TAG_BITS-1:0] env_read_tag,
    input logic                            env_write_valid,
    input logic            [PAGE_BITS-1:0] env_write_page,
    input host_write_req_t                 env_write,
    input logic                            env_victim_valid,
    input logic            [PAGE_BITS-1:0] env_victim_page,
    input frame_t                          env_victim_frame,
    input logic                            env_commit_valid,
    input logic            [PAGE_BITS-1:0] env_commit_page,
    input map_entry_t                      env_commit_entry,
    input logic                            env_zero_valid,
    input logic            [PAGE_BITS-1:0] env_zero_page,
    input logic                            env_pbuf_read_ready,
    input logic                            env_map_read_ready,
    input logic                            env_pbuf_op_ready,
    input logic                            env_map_op_ready,
    input logic                            env_frame_ready,
    input logic                            env_resolve_at_b,
    input logic                            env_resolve_pick,
    input logic            [ TAG_BITS-1:0] env_resolve_tag,
    input epoch_t                          env_epoch
);

  typedef logic [TAG_COUNT-1:0] tag_mask_t;
  typedef logic [PAGE_COUNT-1:0] page_mask_t;

  function automatic page_t page_of(input logic [PAGE_BITS-1:0] index);
    return PAGE_WIDTH'(index);
  endfunction

  // Requests toward the table
  logic read_valid;
  host_read_req_t read;
  logic write_valid;
  host_write_req_t write;
  logic victim_valid;
  haz_victim_t victim;
  logic commit_valid;
  evict_commit_t commit;
  logic zero_valid;

  logic read_ready;
  logic write_ready;
  logic victim_ready;
  logic commit_ready;
  logic zero_ready;
  logic zero_done;
  logic read_valid_a;
  haz_read_t read_a;
  logic op_valid_a;
  haz_op_t op_a;
  logic resolve_valid_b;
  haz_resolve_t resolve_b;
  logic resolve_valid;
  logic resolve_ready;
  haz_resolve_t resolve;

  // Environment state: tags in use, evictions and the zero-range step
  tag_mask_t tag_busy_q;
  tag_mask_t tag_parked_q;
  page_mask_t evicting_q;
  page_mask_t committing_q;
  frame_t evict_frame_q[PAGE_COUNT];
  logic zero_busy_q;

  assign read_valid = env_read_valid && !tag_busy_q[env_read_tag];
  assign read.page = page_of(env_read_page);
  assign read.line = env_read_line;
  assign read.tag = read_tag_t'(env_read_tag);

  assign write_valid = env_write_valid;
  always_comb begin
    write = env_write;
    write.page = page_of(env_write_page);
  end

  assign victim_valid = env_victim_valid && !evicting_q[env_victim_page];
  assign victim.kind = VICTIM_EVICT;
  assign victim.page = page_of(env_victim_page);
  assign victim.frame = env_victim_frame;

  assign commit_valid = env_commit_valid && evicting_q[env_commit_page] &&
      !committing_q[env_commit_page];
  assign commit.page = page_of(env_commit_page);
  assign commit.frame = evict_frame_q[env_commit_page];
  assign commit.entry = env_commit_entry;

  assign zero_valid = env_zero_valid && !zero_busy_q;

  // Unit under proof
  rga_host_hazard #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_haz_read_valid(read_valid),
      .haz_host_read_ready(read_ready),
      .host_haz_read(read),
      .host_haz_write_valid(write_valid),
      .haz_host_write_ready(write_ready),
      .host_haz_write(write),
      .pbuf_haz_victim_valid(victim_valid),
      .haz_pbuf_victim_ready(victim_ready),
      .pbuf_haz_victim(victim),
      .pbuf_haz_withdraw_valid(1'b0),
      .haz_pbuf_withdraw_ready(),
      .pbuf_haz_withdraw('0),
      .pbuf_haz_fill_done_valid(1'b0),
      .haz_pbuf_fill_done_ready(),
      .pbuf_haz_fill_done('0),
      .commit_haz_valid(commit_valid),
      .haz_commit_ready(commit_ready),
      .commit_haz(commit),
      .csr_haz_zero_valid(zero_valid),
      .haz_csr_zero_ready(zero_ready),
      .csr_haz_zero_page(page_of(env_zero_page)),
      .haz_csr_zero_done(zero_done),
      .integ_haz_poison_valid(1'b0),
      .haz_integ_poison_ready(),
      .integ_haz_poison('0),
      .chan_haz_scrub_valid(1'b0),
      .haz_chan_scrub_ready(),
      .chan_haz_scrub_page('0),
      .pbuf_haz_read_ready(env_pbuf_read_ready),
      .map_haz_read_ready(env_map_read_ready),
      .pbuf_haz_op_ready(env_pbuf_op_ready),
      .map_haz_op_ready(env_map_op_ready),
      .pbuf_haz_frame_ready(env_frame_ready),
      .haz_pipe_read_valid_a(read_valid_a),
      .haz_pipe_read_a(read_a),
      .haz_pipe_op_valid_a(op_valid_a),
      .haz_pipe_op_a(op_a),
      .map_haz_resolve_valid_b(resolve_valid_b),
      .map_haz_resolve_b(resolve_b),
      .map_haz_resolve_valid(resolve_valid),
      .haz_map_resolve_ready(resolve_ready),
      .map_haz_resolve(resolve),
      .map_haz_poison_done(1'b0),
      .map_haz_poison_convert(1'b0),
      .read_haz_leave_valid(1'b0),
      .read_haz_leave('0),
      .reader_alloc_enter(),
      .alloc_reader_epoch(env_epoch),
      .reader_alloc_leave(),
      .reader_alloc_leave_epoch(),
      .haz_top_busy()
  );

  // Map stand-in: a read at stage A resolves at B or parks until picked.
  // Nothing is stored, so no reader registers and no leave is needed.
  logic read_place;
  logic write_place;
  logic victim_place;
  logic commit_place;
  logic zero_place;
  logic [TAG_BITS-1:0] tag_a;
  logic [TAG_BITS-1:0] tag_b_q;
  logic resolve_b_q;
  tag_mask_t resolved;

  assign read_place = read_valid && read_ready;
  assign write_place = write_valid && write_ready;
  assign victim_place = victim_valid && victim_ready;
  assign commit_place = commit_valid && commit_ready;
  assign zero_place = zero_valid && zero_ready;
  assign tag_a = read_a.tag[TAG_BITS-1:0];

  assign resolve_valid_b = resolve_b_q;
  assign resolve_b = '{reader: reader_t'(tag_b_q), stored: 1'b0};
  assign resolve_valid = env_resolve_pick && tag_parked_q[env_resolve_tag];
  assign resolve = '{reader: reader_t'(env_resolve_tag), stored: 1'b0};

  always_comb begin
    resolved = '0;
    if (resolve_valid_b) begin
      resolved[tag_b_q] = 1'b1;
    end
    if (resolve_valid && resolve_ready) begin
      resolved[env_resolve_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q   <= '0;
      tag_parked_q <= '0;
      resolve_b_q  <= 1'b0;
      tag_b_q      <= '0;
    end else begin
      resolve_b_q <= read_valid_a && env_resolve_at_b;
      tag_b_q     <= tag_a;
      for (int tag = 0; tag < TAG_COUNT; tag++) begin
        if (read_place && (env_read_tag == TAG_BITS'(tag))) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (resolved[tag]) begin
          tag_busy_q[tag] <= 1'b0;
        end
        if (read_valid_a && !env_resolve_at_b && (tag_a == TAG_BITS'(tag))) begin
          tag_parked_q[tag] <= 1'b1;
        end else if (resolved[tag]) begin
          tag_parked_q[tag] <= 1'b0;
        end
      end
    end
  end

  // Evictions run from the victim to the commit at stage A, and one
  // zero-range step is waiting at a time
  always_ff @(posedge clk) begin
    if (victim_place) begin
      evict_frame_q[env_victim_page] <= env_victim_frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evicting_q   <= '0;
      committing_q <= '0;
      zero_busy_q  <= 1'b0;
    end else begin
      for (int page = 0; page < PAGE_COUNT; page++) begin
        if (victim_place && (env_victim_page == PAGE_BITS'(page))) begin
          evicting_q[page] <= 1'b1;
        end else if (op_valid_a && (op_a.kind == HAZ_OP_EVICT_COMMIT) && (op_a.page == page_of(
                PAGE_BITS'(page)
            ))) begin
          evicting_q[page] <= 1'b0;
        end
        if (commit_place && (env_commit_page == PAGE_BITS'(page))) begin
          committing_q[page] <= 1'b1;
        end else if (op_valid_a && (op_a.kind == HAZ_OP_EVICT_COMMIT) && (op_a.page == page_of(
                PAGE_BITS'(page)
            ))) begin
          committing_q[page] <= 1'b0;
        end
      end
      if (zero_place) begin
        zero_busy_q <= 1'b1;
      end else if (zero_done) begin
        zero_busy_q <= 1'b0;
      end
    end
  end

  // Order checks on every page
  rga_host_hazard_order_checker #(
      .READER_COUNT(TAG_COUNT)
  ) order_checker (
      .clk(clk),
      .rst_n(rst_n),
      .host_haz_read_valid(read_valid),
      .haz_host_read_ready(read_ready),
      .host_haz_read(read),
      .host_haz_write_valid(write_valid),
      .haz_host_write_ready(write_ready),
      .host_haz_write(write),
      .pbuf_haz_victim_valid(victim_valid),
      .haz_pbuf_victim_ready(victim_ready),
      .pbuf_haz_victim(victim),
      .commit_haz_valid(commit_valid),
      .haz_commit_ready(commit_ready),
      .commit_haz(commit),
      .csr_haz_zero_valid(zero_valid),
      .haz_csr_zero_ready(zero_ready),
      .csr_haz_zero_page(page_of(env_zero_page)),
      .integ_haz_poison_valid(1'b0),
      .haz_integ_poison_ready(1'b0),
      .integ_haz_poison('0),
      .chan_haz_scrub_valid(1'b0),
      .haz_chan_scrub_ready(1'b0),
      .chan_haz_scrub_page('0),
      .haz_pipe_read_valid_a(read_valid_a),
      .haz_pipe_read_a(read_a),
      .haz_pipe_op_valid_a(op_valid_a),
      .haz_pipe_op_a(op_a),
      .map_haz_resolve_valid_b(resolve_valid_b),
      .map_haz_resolve_b(resolve_b),
      .map_haz_resolve_valid(resolve_valid),
      .haz_map_resolve_ready(resolve_ready),
      .map_haz_resolve(resolve)
  );

  // A zero-range step runs only with no eviction of its page in flight,
  // from the eviction start at stage A to its commit at stage A
  page_mask_t evict_in_flight_q;
  logic [PAGE_BITS-1:0] zero_page_q;
  logic commit_at_a;
  logic zero_at_a;

  assign commit_at_a = op_valid_a && (op_a.kind == HAZ_OP_EVICT_COMMIT);
  assign zero_at_a   = op_valid_a && (op_a.kind == HAZ_OP_ZERO);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_in_flight_q <= '0;
      zero_page_q <= '0;
    end else begin
      for (int page = 0; page < PAGE_COUNT; page++) begin
        if (op_valid_a && (op_a.kind == HAZ_OP_EVICT_START) && (op_a.page == page_of(
                PAGE_BITS'(page)
            ))) begin
          evict_in_flight_q[page] <= 1'b1;
        end else if (commit_at_a && (op_a.page == page_of(PAGE_BITS'(page)))) begin
          evict_in_flight_q[page] <= 1'b0;
        end
      end
      if (zero_place) begin
        zero_page_q <= env_zero_page;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      zero_without_evict_a : assert (!zero_at_a || !evict_in_flight_q[zero_page_q]);
    end
  end
`else
  zero_without_evict_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_at_a |-> !evict_in_flight_q[zero_page_q]);
`endif

endmodule
