// Deflate literal lookup: the bytes of a decoded literal pair from its code
// lengths and ranks
//
// The rank pass writes, for each group of 16 literals, the count of every
// length before the group and the group's own lengths into RAMs. A literal of
// length l and rank r lies in the last group whose count of l is at most r.
// We find that group by a binary search, one RAM read per group bit, and then
// the literal among the group's lengths. Each literal of the pair has its own
// RAM copies, so an entry leaves five cycles after it came in. Every RAM has
// two banks, one for the decoding job and one for the next job's rank pass.
module rga_infl_literal
  import rga_infl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  job_literal_clear,
    input  logic                                  header_literal_bank,
    input  logic                                  header_literal_write,
    input  logic        [LITERAL_GROUP_WIDTH-1:0] header_literal_group,
    input  code_len_t   [    RANK_GROUP_SIZE-1:0] header_literal_lengths,
    input  count_t      [        MAX_CODE_BITS:1] header_literal_counts,
    input  logic                                  decode_literal_bank,
    input  logic                                  decode_literal_valid_d1,
    input  infl_entry_t                           decode_literal_entry_d1,
    input  code_slot_t  [                    1:0] decode_literal_code_d1,
    output logic                                  literal_queue_push,
    output infl_entry_t                           literal_queue_entry,
    output logic                                  literal_busy
);

  localparam int unsigned SEARCH_STAGES = LITERAL_GROUP_WIDTH;
  localparam int unsigned PAIR = 2;
  localparam int unsigned COUNTS_WIDTH = MAX_CODE_BITS * COUNT_WIDTH;
  localparam int unsigned GROUP_LENGTHS_WIDTH = RANK_GROUP_SIZE * CODE_LEN_WIDTH;
  localparam int unsigned MEMBER_WIDTH = $clog2(RANK_GROUP_SIZE);

  typedef logic [LITERAL_GROUP_WIDTH-1:0] group_t;

  localparam int unsigned BANKED_GROUPS = 2 * LITERAL_GROUPS;

  // One literal on its way through the search: the group found so far, with
  // the bit under test set, and the count of its length earlier that group
  typedef struct packed {
    code_slot_t code;
    group_t group;
    count_t base;
  } search_t;

  typedef search_t [PAIR-1:0] pair_t;

  // Count of one length earlier a group, from a RAM word
  function automatic count_t count_of(input logic [COUNTS_WIDTH-1:0] word, input code_len_t len);
    count_t count;
    count = '0;
    for (int unsigned length = 1; length <= MAX_CODE_BITS; length++) begin
      if (len == code_len_t'(length)) begin
        count = word[(length-1)*COUNT_WIDTH+:COUNT_WIDTH];
      end
    end
    return count;
  endfunction

  // Register s holds the search after s probes. Its probe's counts arrive
  // with it, and the decision on them gives the resolved search.
  logic [SEARCH_STAGES+1:0] stage_valid;
  infl_entry_t stage_entry[SEARCH_STAGES+2];
  pair_t stage_search[SEARCH_STAGES+2];
  pair_t resolved[SEARCH_STAGES+1];
  logic [COUNTS_WIDTH-1:0] counts_data[SEARCH_STAGES][PAIR];
  logic [GROUP_LENGTHS_WIDTH-1:0] lengths_data[PAIR];

  assign stage_valid[0] = decode_literal_valid_d1;
  assign stage_entry[0] = decode_literal_entry_d1;

  always_comb begin
    for (int unsigned slot = 0; slot < PAIR; slot++) begin
      stage_search[0][slot].code  = decode_literal_code_d1[slot];
      stage_search[0][slot].group = '0;
      stage_search[0][slot].base  = '0;
    end
    resolved[0] = stage_search[0];
  end

  for (genvar stage = 0; stage < SEARCH_STAGES; stage++) begin : g_search
    localparam int unsigned GROUP_BIT = SEARCH_STAGES - 1 - stage;

    pair_t probe;

    always_comb begin
      probe = resolved[stage];
      for (int unsigned slot = 0; slot < PAIR; slot++) begin
        probe[slot].group = resolved[stage][slot].group | group_t'(1 << GROUP_BIT);
      end
    end

    for (genvar slot = 0; slot < PAIR; slot++) begin : g_literal
      rga_ram_1r1w #(
          .DEPTH(BANKED_GROUPS),
          .WIDTH(COUNTS_WIDTH)
      ) counts (
          .clk(clk),
          .ram_read(stage_valid[stage]),
          .ram_read_addr({decode_literal_bank, probe[slot].group}),
          .ram_rdata(counts_data[stage][slot]),
          .ram_write(header_literal_write),
          .ram_write_addr({header_literal_bank, header_literal_group}),
          .ram_wdata(header_literal_counts)
      );
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        stage_entry[stage+1]  <= stage_entry[stage];
        stage_search[stage+1] <= probe;
      end
    end

    // The probe bit is dropped when the count there is past the rank
    always_comb begin
      resolved[stage+1] = stage_search[stage+1];
      for (int unsigned slot = 0; slot < PAIR; slot++) begin
        count_t count;
        count = count_of(counts_data[stage][slot], stage_search[stage+1][slot].code.len);
        if (count > count_t'(stage_search[stage+1][slot].code.rank)) begin
          resolved[stage+1][slot].group =
              stage_search[stage+1][slot].group & ~group_t'(1 << GROUP_BIT);
        end else begin
          resolved[stage+1][slot].base = count;
        end
      end
    end
  end

  // Group lengths
  for (genvar slot = 0; slot < PAIR; slot++) begin : g_lengths
    rga_ram_1r1w #(
        .DEPTH(BANKED_GROUPS),
        .WIDTH(GROUP_LENGTHS_WIDTH)
    ) lengths (
        .clk(clk),
        .ram_read(stage_valid[SEARCH_STAGES]),
        .ram_read_addr({decode_literal_bank, resolved[SEARCH_STAGES][slot].group}),
        .ram_rdata(lengths_data[slot]),
        .ram_write(header_literal_write),
        .ram_write_addr({header_literal_bank, header_literal_group}),
        .ram_wdata(header_literal_lengths)
    );
  end

  always_ff @(posedge clk) begin
    if (stage_valid[SEARCH_STAGES]) begin
      stage_entry[SEARCH_STAGES+1]  <= stage_entry[SEARCH_STAGES];
      stage_search[SEARCH_STAGES+1] <= resolved[SEARCH_STAGES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[SEARCH_STAGES+1:1] <= '0;
    end else if (job_literal_clear) begin
      stage_valid[SEARCH_STAGES+1:1] <= '0;
    end else begin
      stage_valid[SEARCH_STAGES+1:1] <= stage_valid[SEARCH_STAGES:0];
    end
  end

  // The literal is the member of the group with the rank's offset among the
  // members of its length
  function automatic logic [MEMBER_WIDTH-1:0] member_of(input logic [GROUP_LENGTHS_WIDTH-1:0] word,
                                                        input code_len_t len, input count_t offset);
    logic [  MEMBER_WIDTH:0] earlier;
    logic [MEMBER_WIDTH-1:0] member;
    earlier = '0;
    member  = '0;
    for (int unsigned index = 0; index < RANK_GROUP_SIZE; index++) begin
      if (word[index*CODE_LEN_WIDTH+:CODE_LEN_WIDTH] == len) begin
        if (count_t'(earlier) == offset) begin
          member = member | MEMBER_WIDTH'(index);
        end
        earlier = earlier + 1'b1;
      end
    end
    return member;
  endfunction

  always_comb begin
    literal_queue_push  = stage_valid[SEARCH_STAGES+1];
    literal_queue_entry = stage_entry[SEARCH_STAGES+1];
    for (int unsigned slot = 0; slot < PAIR; slot++) begin
      search_t found;
      found = stage_search[SEARCH_STAGES+1][slot];
      literal_queue_entry.literal[slot] = {
        found.group,
        member_of(lengths_data[slot], found.code.len, count_t'(found.code.rank) - found.base)
      };
    end
  end

  assign literal_busy = stage_valid[SEARCH_STAGES+1:1] != '0;

endmodule
