// Per-mode page, byte and read-miss statistics with high-word capture.
// A map-entry change arrives as the old and the new mode with their chunk
// byte sums. It is registered, turned into a signed delta per mode and
// registered again, so it shows two cycles after its strobe. The completion
// of init clears everything and loads the zero-mode page count.
module rga_csr_stats
  import rga_pkg::*;
  import rga_csr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  csr_stat_event_t                        unit_csr_stat,
    input  logic                                   cmd_csr_init_done,
    input  reg_t                                   csr_stat_host_pages,
    input  logic                                   apb_stat_read,
    input  logic            [MODE_INDEX_WIDTH-1:0] apb_stat_mode,
    input  logic            [                 2:0] apb_stat_word,
    output reg_t                                   stat_apb_rdata
);

  localparam int unsigned DELTA_WIDTH = ENTRY_BYTES_WIDTH + 1;

  typedef enum logic [2:0] {
    WORD_PAGES    = 3'd0,
    WORD_BYTES_LO = 3'd1,
    WORD_BYTES_HI = 3'd2,
    WORD_READS_LO = 3'd3,
    WORD_READS_HI = 3'd4
  } stat_word_e;

  typedef logic [WIDE_COUNT_WIDTH-1:0] wide_t;
  typedef logic [WIDE_HIGH_WIDTH-1:0] high_t;

  csr_stat_event_t event_s1_q;
  logic event_valid_s1_q;
  reg_t [MODES-1:0] pages_q;
  wide_t [MODES-1:0] bytes_q;
  wide_t [MODES-1:0] reads_q;
  high_t [MODES-1:0] bytes_high_q;
  high_t [MODES-1:0] reads_high_q;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1_q <= 1'b0;
    end else begin
      event_valid_s1_q <= unit_csr_stat.entry_valid || unit_csr_stat.read_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s1_q <= '0;
    end else if (unit_csr_stat.entry_valid || unit_csr_stat.read_valid) begin
      event_s1_q <= unit_csr_stat;
    end
  end

  // Per-mode deltas, registered so the wide adders start from flops
  for (genvar m = 0; m < MODES; m++) begin : g_mode
    logic add_entry;
    logic remove_entry;
    logic count_read;
    logic delta_valid;
    logic [DELTA_WIDTH-1:0] bytes_delta;
    logic add_s2_q;
    logic remove_s2_q;
    logic read_s2_q;
    logic [DELTA_WIDTH-1:0] bytes_delta_s2_q;
    reg_t pages_delta;
    logic update;
    logic capture;

    assign add_entry = event_valid_s1_q && event_s1_q.entry_valid &&
        (event_s1_q.new_mode == rga_mode_e'(m));
    assign remove_entry = event_valid_s1_q && event_s1_q.entry_valid &&
        (event_s1_q.old_mode == rga_mode_e'(m));
    assign count_read = event_valid_s1_q && event_s1_q.read_valid &&
        (event_s1_q.read_mode == rga_mode_e'(m));
    assign delta_valid = add_entry || remove_entry || count_read;
    assign bytes_delta = (add_entry ? {1'b0, event_s1_q.new_bytes} : '0) -
        (remove_entry ? {1'b0, event_s1_q.old_bytes} : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        add_s2_q <= 1'b0;
        remove_s2_q <= 1'b0;
        read_s2_q <= 1'b0;
      end else begin
        add_s2_q <= add_entry;
        remove_s2_q <= remove_entry;
        read_s2_q <= count_read;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bytes_delta_s2_q <= '0;
      end else if (delta_valid) begin
        bytes_delta_s2_q <= bytes_delta;
      end
    end

    assign pages_delta = (add_s2_q ? reg_t'(1) : '0) - (remove_s2_q ? reg_t'(1) : '0);
    assign update = cmd_csr_init_done || add_s2_q || remove_s2_q || read_s2_q;
    assign capture = apb_stat_read && (apb_stat_mode == MODE_INDEX_WIDTH'(m));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pages_q[m] <= '0;
        bytes_q[m] <= '0;
        reads_q[m] <= '0;
      end else if (update) begin
        if (cmd_csr_init_done) begin
          pages_q[m] <= (m == 0) ? csr_stat_host_pages : '0;
          bytes_q[m] <= '0;
          reads_q[m] <= '0;
        end else begin
          pages_q[m] <= pages_q[m] + pages_delta;
          if (add_s2_q || remove_s2_q) begin
            bytes_q[m] <= bytes_q[m] + {
              {(WIDE_COUNT_WIDTH - DELTA_WIDTH) {bytes_delta_s2_q[DELTA_WIDTH-1]}}, bytes_delta_s2_q
            };
          end
          reads_q[m] <= reads_q[m] + wide_t'(read_s2_q);
        end
      end
    end

    // Reading a low word keeps its high word for the next read of it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bytes_high_q[m] <= '0;
      end else if (cmd_csr_init_done || (capture && (apb_stat_word == WORD_BYTES_LO))) begin
        bytes_high_q[m] <= cmd_csr_init_done ? '0 : bytes_q[m][WIDE_COUNT_WIDTH-1:REG_WIDTH];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_high_q[m] <= '0;
      end else if (cmd_csr_init_done || (capture && (apb_stat_word == WORD_READS_LO))) begin
        reads_high_q[m] <= cmd_csr_init_done ? '0 : reads_q[m][WIDE_COUNT_WIDTH-1:REG_WIDTH];
      end
    end
  end

  // Read mux, valid for mode indices below MODES only
  always_comb begin
    stat_apb_rdata = '0;
    for (int m = 0; m < MODES; m++) begin
      if (apb_stat_mode == MODE_INDEX_WIDTH'(m)) begin
        case (apb_stat_word)
          WORD_PAGES: stat_apb_rdata = pages_q[m];
          WORD_BYTES_LO: stat_apb_rdata = bytes_q[m][REG_WIDTH-1:0];
          WORD_BYTES_HI: stat_apb_rdata = reg_t'(bytes_high_q[m]);
          WORD_READS_LO: stat_apb_rdata = reads_q[m][REG_WIDTH-1:0];
          WORD_READS_HI: stat_apb_rdata = reg_t'(reads_high_q[m]);
          default: stat_apb_rdata = '0;
        endcase
      end
    end
  end

endmodule
