// Poison requests of the memory side. Each subchannel's error path raises at
// most one request at a time, named by the job's ticket. We keep the host
// tag, kind and fill frame of every accepted job by ticket, look a request's
// job up while the ticket is still held, and keep the result in a slot per
// subchannel until the front end takes it. A fill's request is taken from
// its error path at the lookup. A host read's request is taken only in the
// cycle the front end takes ours, so the read's error line cannot leave
// before the hazard table holds the request.
module rga_top_memory_poison
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG  = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Jobs accepted from the front end, with their tickets
    input  logic                     jobs_poison_accept,
    input  ticket_t                  jobs_poison_ticket,
    input  read_tag_t                jobs_poison_tag,
    input  rga_lzd_pkg::lzd_kind_e   jobs_poison_kind,
    input  frame_t                   jobs_poison_frame,
    // Requests of the error paths
    input  logic                     ecc_top_poison_valid  [SUBS],
    output logic                     top_ecc_poison_ready  [SUBS],
    input  ecc_poison_t              ecc_top_poison        [SUBS],
    // Toward the front end
    output logic                     mem_front_poison_valid,
    input  logic                     front_mem_poison_ready,
    output rga_top_pkg::top_poison_t mem_front_poison,
    output logic                     poison_top_idle
);

  localparam int unsigned SUB_INDEX_WIDTH = (SUBS > 1) ? $clog2(SUBS) : 1;

  // Host side of a job
  typedef struct packed {
    read_tag_t tag;
    rga_lzd_pkg::lzd_kind_e kind;
    frame_t frame;
  } job_owner_t;

  // Lookup
  logic [SUBS-1:0] lookup_request;
  logic [SUBS-1:0] lookup_grant;
  logic lookup_go;
  logic [SUB_INDEX_WIDTH-1:0] lookup_sub;
  ecc_poison_t lookup_in;
  logic lookup_valid_q;
  logic [SUB_INDEX_WIDTH-1:0] lookup_sub_q;
  stripe_addr_t lookup_start_q;
  job_owner_t owner_in;
  job_owner_t owner_r;

  // Slots and the front-end port
  logic [SUBS-1:0] slot_claimed_q;
  logic [SUBS-1:0] slot_full_q;
  logic [SUBS-1:0] slot_read_q;
  rga_top_pkg::top_poison_t slot_q[SUBS];
  logic [SUBS-1:0] offer_request;
  logic [SUBS-1:0] offer_grant;
  logic offer_go;
  logic [SUB_INDEX_WIDTH-1:0] offer_sub;
  logic [SUB_INDEX_WIDTH-1:0] offer_sub_q;
  logic taken;

  // Owners by ticket
  assign owner_in.tag   = jobs_poison_tag;
  assign owner_in.kind  = jobs_poison_kind;
  assign owner_in.frame = jobs_poison_frame;

  rga_ram_1r1w #(
      .DEPTH(TICKETS),
      .WIDTH($bits(job_owner_t))
  ) owners (
      .clk           (clk),
      .ram_read      (lookup_go),
      .ram_read_addr (ticket_t'(lookup_in.tag)),
      .ram_rdata     (owner_r),
      .ram_write     (jobs_poison_accept),
      .ram_write_addr(jobs_poison_ticket),
      .ram_wdata     (owner_in)
  );

  // One lookup a cycle, for a subchannel whose slot is free
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      lookup_request[sub] = ecc_top_poison_valid[sub] && !slot_claimed_q[sub];
    end
  end

  rga_top_memory_arb #(
      .REQUESTERS(SUBS)
  ) lookup_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_request(lookup_request),
      .arb_advance(1'b1),
      .arb_grant(lookup_grant)
  );

  assign lookup_go = (lookup_request != '0);

  always_comb begin
    lookup_sub = '0;
    lookup_in  = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (lookup_grant[sub]) begin
        lookup_sub = SUB_INDEX_WIDTH'(sub);
        lookup_in  = ecc_top_poison[sub];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_sub_q   <= '0;
      lookup_start_q <= '0;
    end else begin
      lookup_valid_q <= lookup_go;
      if (lookup_go) begin
        lookup_sub_q   <= lookup_sub;
        lookup_start_q <= lookup_in.start_stripe;
      end
    end
  end

  // Slots. A slot is claimed at its lookup and full a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_claimed_q <= '0;
      slot_full_q    <= '0;
      slot_read_q    <= '0;
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (lookup_go && (lookup_sub == SUB_INDEX_WIDTH'(sub))) begin
          slot_claimed_q[sub] <= 1'b1;
          slot_read_q[sub]    <= lookup_in.read;
        end else if (taken && (offer_sub_q == SUB_INDEX_WIDTH'(sub))) begin
          slot_claimed_q[sub] <= 1'b0;
        end
        if (lookup_valid_q && (lookup_sub_q == SUB_INDEX_WIDTH'(sub))) begin
          slot_full_q[sub] <= 1'b1;
        end else if (taken && (offer_sub_q == SUB_INDEX_WIDTH'(sub))) begin
          slot_full_q[sub] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        slot_q[sub] <= '0;
      end
    end else if (lookup_valid_q) begin
      slot_q[lookup_sub_q].tag          <= owner_r.tag;
      slot_q[lookup_sub_q].kind         <= owner_r.kind;
      slot_q[lookup_sub_q].frame        <= owner_r.frame;
      slot_q[lookup_sub_q].sub          <= sub_t'(lookup_sub_q);
      slot_q[lookup_sub_q].start_stripe <= lookup_start_q;
    end
  end

  // One slot offered to the front end at a time
  assign offer_request = slot_full_q;

  rga_top_memory_arb #(
      .REQUESTERS(SUBS)
  ) offer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_request(offer_request),
      .arb_advance(offer_go),
      .arb_grant(offer_grant)
  );

  assign offer_go = !mem_front_poison_valid && (offer_request != '0);
  assign taken = mem_front_poison_valid && front_mem_poison_ready;

  always_comb begin
    offer_sub = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (offer_grant[sub]) begin
        offer_sub = SUB_INDEX_WIDTH'(sub);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_front_poison_valid <= 1'b0;
      offer_sub_q <= '0;
    end else if (offer_go) begin
      mem_front_poison_valid <= 1'b1;
      offer_sub_q <= offer_sub;
    end else if (taken) begin
      mem_front_poison_valid <= 1'b0;
    end
  end

  assign mem_front_poison = slot_q[offer_sub_q];

  // A fill's request leaves its error path at the lookup, a host read's
  // when the front end takes it
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      top_ecc_poison_ready[sub] = lookup_go && (lookup_sub == SUB_INDEX_WIDTH'(sub)) &&
          !lookup_in.read;
      if (taken && (offer_sub_q == SUB_INDEX_WIDTH'(sub)) && slot_read_q[sub]) begin
        top_ecc_poison_ready[sub] = 1'b1;
      end
    end
  end

  assign poison_top_idle = (slot_claimed_q == '0) && !lookup_valid_q;

endmodule
