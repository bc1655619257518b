// Same-page order at the ports of the hazard table: an eviction commit,
// zero-range step or poison request reaches stage A only after every read
// of its page placed before it has resolved, nothing of a page is placed
// while its zero-range step waits, and no eviction starts while a
// zero-range step or poison request of its page is at stage A to C. A read may be accepted before it
// is placed, so reads are taken from stage A, a cycle after their placement,
// and the engine placements are looked at a cycle late to match.
module rga_host_hazard_order_checker
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter  int unsigned READER_COUNT = READERS,
    localparam int unsigned ENGINES      = 3
) (
    // A checker reads only some fields of each port struct
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            clk,
    input logic            rst_n,
    input logic            host_haz_read_valid,
    input logic            haz_host_read_ready,
    input host_read_req_t  host_haz_read,
    input logic            host_haz_write_valid,
    input logic            haz_host_write_ready,
    input host_write_req_t host_haz_write,
    input logic            pbuf_haz_victim_valid,
    input logic            haz_pbuf_victim_ready,
    input haz_victim_t     pbuf_haz_victim,
    input logic            commit_haz_valid,
    input logic            haz_commit_ready,
    input evict_commit_t   commit_haz,
    input logic            csr_haz_zero_valid,
    input logic            haz_csr_zero_ready,
    input page_t           csr_haz_zero_page,
    input logic            integ_haz_poison_valid,
    input logic            haz_integ_poison_ready,
    input haz_poison_req_t integ_haz_poison,
    input logic            chan_haz_scrub_valid,
    input logic            haz_chan_scrub_ready,
    input page_t           chan_haz_scrub_page,
    input logic            haz_pipe_read_valid_a,
    input haz_read_t       haz_pipe_read_a,
    input logic            haz_pipe_op_valid_a,
    input haz_op_t         haz_pipe_op_a,
    input logic            map_haz_resolve_valid_b,
    input haz_resolve_t    map_haz_resolve_b,
    input logic            map_haz_resolve_valid,
    input logic            haz_map_resolve_ready,
    input haz_resolve_t    map_haz_resolve
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [READER_COUNT-1:0] reader_mask_t;

  localparam int unsigned COMMIT = 0;
  localparam int unsigned ZERO = 1;
  localparam int unsigned POISON = 2;

  // Placements at H and resolutions from rga_map. Names ending in _h are
  // placements of the cycle before.
  logic read_place;
  page_t read_page;
  read_tag_t read_tag;
  logic scrub_place;
  logic [ENGINES-1:0] engine_place;
  page_t engine_page[ENGINES];
  logic scrub_place_h;
  page_t scrub_page_h;
  logic [ENGINES-1:0] engine_place_h;
  page_t engine_page_h[ENGINES];
  logic [ENGINES-1:0] engine_at_a;
  reader_mask_t resolved;
  reader_mask_t unresolved_now;
  reader_mask_t unresolved_q;
  page_t reader_page_q[READER_COUNT];

  assign read_place = haz_pipe_read_valid_a;
  assign read_page = haz_pipe_read_a.page;
  assign read_tag = haz_pipe_read_a.tag;
  assign scrub_place = chan_haz_scrub_valid && haz_chan_scrub_ready;
  assign engine_place = {
    integ_haz_poison_valid && haz_integ_poison_ready,
    csr_haz_zero_valid && haz_csr_zero_ready,
    commit_haz_valid && haz_commit_ready
  };
  assign engine_page[COMMIT] = commit_haz.page;
  assign engine_page[ZERO] = csr_haz_zero_page;
  assign engine_page[POISON] = integ_haz_poison.page;
  assign engine_at_a = {
    haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_POISON),
    haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_ZERO),
    haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_EVICT_COMMIT)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_place_h  <= 1'b0;
      engine_place_h <= '0;
    end else begin
      scrub_place_h  <= scrub_place;
      engine_place_h <= engine_place;
    end
  end

  always_ff @(posedge clk) begin
    scrub_page_h <= chan_haz_scrub_page;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_page_h[engine] <= engine_page[engine];
    end
  end

  always_comb begin
    resolved = '0;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      if ((map_haz_resolve_valid_b && (map_haz_resolve_b.reader == reader_t'(reader))) ||
          (map_haz_resolve_valid && haz_map_resolve_ready &&
           (map_haz_resolve.reader == reader_t'(reader)))) begin
        resolved[reader] = 1'b1;
      end
    end
  end

  // A read placed in the cycle of an engine's placement is ahead of it
  always_comb begin
    unresolved_now = unresolved_q & ~resolved;
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      if (read_place && (reader_t'(read_tag) == reader_t'(reader))) begin
        unresolved_now[reader] = 1'b1;
      end
      if (scrub_place_h && (reader_t'(reader) == SCRUB_READER)) begin
        unresolved_now[reader] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int reader = 0; reader < READER_COUNT; reader++) begin
      if (read_place && (reader_t'(read_tag) == reader_t'(reader))) begin
        reader_page_q[reader] <= read_page;
      end else if (scrub_place_h && (reader_t'(reader) == SCRUB_READER)) begin
        reader_page_q[reader] <= scrub_page_h;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unresolved_q <= '0;
    end else begin
      unresolved_q <= unresolved_now;
    end
  end

  // Reads each engine waits for, one engine of each kind in flight
  reader_mask_t before_q[ENGINES];
  reader_mask_t before_now[ENGINES];
  logic [ENGINES-1:0] waiting_q;
  page_t zero_page_q;
  logic zero_read_watch_q;
  page_t zero_read_page_q;
  logic zero_late;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      before_now[engine] = before_q[engine] & ~resolved;
      if (engine_place_h[engine]) begin
        before_now[engine] = '0;
        for (int reader = 0; reader < READER_COUNT; reader++) begin
          if (read_place && (reader_t'(read_tag) == reader_t'(reader))) begin
            before_now[engine][reader] = (read_page == engine_page_h[engine]);
          end else if (scrub_place_h && (reader_t'(reader) == SCRUB_READER)) begin
            before_now[engine][reader] = (scrub_page_h == engine_page_h[engine]);
          end else begin
            before_now[engine][reader] = unresolved_now[reader] &&
                (reader_page_q[reader] == engine_page_h[engine]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        before_q[engine] <= '0;
      end
      waiting_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        before_q[engine] <= before_now[engine];
        if (engine_place[engine]) begin
          waiting_q[engine] <= 1'b1;
        end else if (engine_at_a[engine]) begin
          waiting_q[engine] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_place[ZERO]) begin
      zero_page_q <= csr_haz_zero_page;
    end
  end

  // The zero-range step leaves H a cycle before it shows at stage A, so a
  // request placed in that cycle is already behind it. Reads are seen at
  // stage A, so their check uses the state of the cycle before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_read_watch_q <= 1'b0;
    end else begin
      zero_read_watch_q <= waiting_q[ZERO] && !engine_at_a[ZERO];
    end
  end

  always_ff @(posedge clk) begin
    zero_read_page_q <= zero_page_q;
  end

  assign zero_late = (zero_read_watch_q && read_place && (read_page == zero_read_page_q)) ||
      (waiting_q[ZERO] && !engine_at_a[ZERO] && (
      (host_haz_write_valid && haz_host_write_ready && (host_haz_write.page == zero_page_q)) ||
      (pbuf_haz_victim_valid && haz_pbuf_victim_ready && (pbuf_haz_victim.page == zero_page_q)) ||
      (scrub_place && (chan_haz_scrub_page == zero_page_q))));

  // Zero-range steps and poison requests at stage A in the last three
  // cycles, for eviction starts
  logic frame_at_a;
  logic [2:0] frame_at_a_q;
  page_t frame_page_q[3];
  logic evict_place;
  logic evict_early;
  logic evict_after_step;

  assign frame_at_a = engine_at_a[ZERO] || engine_at_a[POISON];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_at_a_q <= '0;
    end else begin
      frame_at_a_q <= {frame_at_a_q[1:0], frame_at_a};
    end
  end

  always_ff @(posedge clk) begin
    frame_page_q[0] <= haz_pipe_op_a.page;
    frame_page_q[1] <= frame_page_q[0];
    frame_page_q[2] <= frame_page_q[1];
  end

  assign evict_place = pbuf_haz_victim_valid && haz_pbuf_victim_ready &&
      (pbuf_haz_victim.kind == VICTIM_EVICT);
  assign evict_early = evict_place && (
      (frame_at_a && (haz_pipe_op_a.page == pbuf_haz_victim.page)) ||
      (frame_at_a_q[0] && (frame_page_q[0] == pbuf_haz_victim.page)) ||
      (frame_at_a_q[1] && (frame_page_q[1] == pbuf_haz_victim.page)));
  assign evict_after_step = evict_place && frame_at_a_q[2] &&
      (frame_page_q[2] == pbuf_haz_victim.page);

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      evict_after_frame_ops_a : assert (!evict_early);
      commit_after_reads_a : assert (!engine_at_a[COMMIT] || (before_q[COMMIT] == '0));
      zero_after_reads_a : assert (!engine_at_a[ZERO] || (before_q[ZERO] == '0));
      poison_after_reads_a : assert (!engine_at_a[POISON] || (before_q[POISON] == '0));
      zero_holds_page_a : assert (!zero_late);
    end
  end

  // The depth must reach a commit and a zero-range step that each waited
  // for an earlier read of the page
  logic [ENGINES-1:0] waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        waited_q[engine] <= waited_q[engine] || (before_q[engine] != '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      commit_waited_c : cover (engine_at_a[COMMIT] && waited_q[COMMIT]);
      zero_waited_c : cover (engine_at_a[ZERO] && waited_q[ZERO]);
      evict_after_step_c : cover (evict_after_step);
    end
  end
`else
  commit_after_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_at_a[COMMIT] |-> before_q[COMMIT] == '0);

  zero_after_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n) engine_at_a[ZERO] |-> before_q[ZERO] == '0);

  poison_after_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_at_a[POISON] |-> before_q[POISON] == '0);

  zero_holds_page_a :
  assert property (@(posedge clk) disable iff (!rst_n) !zero_late);

  evict_after_frame_ops_a :
  assert property (@(posedge clk) disable iff (!rst_n) !evict_early);

  evict_after_step_c :
  cover property (@(posedge clk) disable iff (!rst_n) evict_after_step);
`endif

endmodule
