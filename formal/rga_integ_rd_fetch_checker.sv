// One ECC fetch per CRC failure of read-side rga_integ, in failure order
module rga_integ_rd_fetch_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter  int unsigned EXPECT_DEPTH  = 16,
    parameter  int unsigned FETCH_LATENCY = 4,
    localparam int unsigned EXPECT_WIDTH  = $clog2(EXPECT_DEPTH + 1),
    localparam int unsigned INDEX_WIDTH   = $clog2(EXPECT_DEPTH)
) (
    // A checker reads only some fields of each port struct
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input logic       rst_n,
    input logic       integ_chan_ecc_valid,
    input logic       integ_chan_ecc_ready,
    input ecc_fetch_t integ_chan_ecc,
    input logic       integ_csr_log_valid,
    input crc_log_t   integ_csr_log
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [EXPECT_WIDTH-1:0] expect_count_t;
  typedef logic [INDEX_WIDTH-1:0] expect_index_t;

  typedef struct packed {
    job_kind_e    kind;
    seg_index_t   seg;
    stripe_addr_t stripe;
  } failure_t;

  // Failures waiting for their fetch, in order
  failure_t expect_q[EXPECT_DEPTH];
  expect_index_t expect_head_q;
  expect_index_t expect_tail_q;
  expect_count_t pending_q;
  logic counted;
  failure_t failure;
  failure_t head;
  logic expect_valid;
  logic head_match;
  logic fetch;
  localparam int unsigned WAIT_WIDTH = $clog2(FETCH_LATENCY + 2);

  logic [WAIT_WIDTH-1:0] wait_q;

  assign failure = '{
          kind: integ_csr_log.kind,
          seg: integ_csr_log.seg,
          stripe: integ_csr_log.stripe
      };
  // Only a failure on a host read or a fill asks for a fetch. A failure of
  // a resend or an ECC fetch itself is logged but fetches nothing.
  assign counted = integ_csr_log_valid &&
      ((integ_csr_log.kind == JOB_HOST_READ) || (integ_csr_log.kind == JOB_FILL));
  assign expect_valid = (pending_q != '0) || counted;
  assign head = (pending_q != '0) ? expect_q[expect_head_q] : failure;
  assign head_match = (integ_chan_ecc.kind == head.kind) && (integ_chan_ecc.seg == head.seg) &&
      (integ_chan_ecc.seg_stripe == head.stripe);
  assign fetch = integ_chan_ecc_valid && integ_chan_ecc_ready;

  always_ff @(posedge clk) begin
    if (counted) begin
      expect_q[expect_tail_q] <= failure;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_head_q <= '0;
      expect_tail_q <= '0;
      pending_q     <= '0;
    end else begin
      if (counted) begin
        expect_tail_q <= expect_tail_q + 1'b1;
      end
      if (fetch) begin
        expect_head_q <= expect_head_q + 1'b1;
      end
      pending_q <= pending_q + expect_count_t'(counted) - expect_count_t'(fetch && expect_valid);
    end
  end

  // Cycles a failure has waited with no fetch offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (expect_valid && !integ_chan_ecc_valid) begin
      if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end else begin
      wait_q <= '0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      fetch_has_failure_a : assert (!integ_chan_ecc_valid || expect_valid);
      fetch_matches_a : assert (!integ_chan_ecc_valid || head_match);
      failure_fetched_a : assert (wait_q <= WAIT_WIDTH'(FETCH_LATENCY));
      backlog_bounded_a : assert (pending_q <= expect_count_t'(RD_ECC_DEPTH + 1));
    end
  end

  // The depth must reach a full ECC queue and a fetch taken from it
  always_comb begin
    if (rst_n) begin
      queue_full_c : cover (pending_q == expect_count_t'(RD_ECC_DEPTH));
      fetch_from_full_c : cover (fetch && (pending_q == expect_count_t'(RD_ECC_DEPTH)));
    end
  end
`else
  fetch_has_failure_a :
  assert property (@(posedge clk) disable iff (!rst_n) integ_chan_ecc_valid |-> expect_valid);

  fetch_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) integ_chan_ecc_valid |-> head_match);

  failure_fetched_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_WIDTH'(FETCH_LATENCY));

  backlog_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_q <= expect_count_t'(RD_ECC_DEPTH + 1));
`endif

endmodule
