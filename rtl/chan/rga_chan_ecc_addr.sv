// Error-path address generation: a codeword range of a slab becomes up to
// two stripe runs, the data stripes that hold the codewords and the ECC
// stripes that hold their check bytes. Division by five is a reciprocal
// multiply (x * 205 >> 10 is exact for x below 1024).
module rga_chan_ecc_addr
  import rga_pkg::*;
  import rga_chan_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          integ_addr_valid,
    output logic          integ_addr_ready,
    input  chan_ecc_req_t integ_addr_req,
    output logic          addr_expand_valid,
    input  logic          addr_expand_ready,
    output chan_range_t   addr_expand_range,
    output chan_ecc_req_t addr_expand_req
);

  localparam int unsigned QUOTIENT_WIDTH = 7;

  typedef logic [QUOTIENT_WIDTH-1:0] quotient_t;

  typedef struct packed {
    chan_ecc_req_t req;
    stripe_count_t data_stripes;
    quotient_t data_first;
    quotient_t data_last;
    quotient_t ecc_first;
    quotient_t ecc_last;
  } ecc_split_t;

  typedef struct packed {
    chan_ecc_req_t req;
    stripe_addr_t  data_addr;
    stripe_count_t data_count;
    stripe_addr_t  ecc_addr;
    stripe_count_t ecc_count;
  } ecc_runs_t;

  logic split_valid_q;
  ecc_split_t split_q;
  logic runs_valid_q;
  ecc_runs_t runs_q;
  logic ecc_phase_q;

  logic split_load;
  logic runs_load;
  logic runs_done;
  ecc_split_t split_d;
  ecc_runs_t runs_d;

  function automatic quotient_t divide_by_five(input logic [9:0] value);
    logic [17:0] product;
    product = {8'd0, value} * 18'd205;
    return product[16:10];
  endfunction

  // Quotients
  always_comb begin
    split_d.req = integ_addr_req;
    split_d.data_stripes = data_stripes(integ_addr_req.codewords);
    split_d.data_first = divide_by_five({1'b0, integ_addr_req.codeword_first, 2'b00});
    split_d.data_last = divide_by_five({1'b0, integ_addr_req.codeword_last, 2'b11});
    split_d.ecc_first = divide_by_five({3'd0, integ_addr_req.codeword_first});
    split_d.ecc_last = divide_by_five({3'd0, integ_addr_req.codeword_last});
  end

  // Stripe runs
  always_comb begin
    runs_d.req = split_q.req;
    runs_d.data_addr = split_q.req.start_stripe + stripe_addr_t'(split_q.data_first);
    runs_d.data_count = split_q.data_last - split_q.data_first + 1'b1;
    runs_d.ecc_addr = split_q.req.start_stripe + stripe_addr_t'(split_q.data_stripes) +
        stripe_addr_t'(split_q.ecc_first);
    runs_d.ecc_count = split_q.ecc_last - split_q.ecc_first + 1'b1;
  end

  // Pipeline control
  assign runs_done = addr_expand_valid && addr_expand_ready &&
      (ecc_phase_q || !runs_q.req.fetch_ecc);
  assign runs_load = split_valid_q && (!runs_valid_q || runs_done);
  assign split_load = integ_addr_valid && integ_addr_ready;
  assign integ_addr_ready = !split_valid_q || runs_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (split_load || runs_load) begin
      split_valid_q <= split_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= '0;
    end else if (split_load) begin
      split_q <= split_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_valid_q <= 1'b0;
    end else if (runs_load || runs_done) begin
      runs_valid_q <= runs_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_q <= '0;
    end else if (runs_load) begin
      runs_q <= runs_d;
    end
  end

  // Data run first, then the ECC run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_phase_q <= 1'b0;
    end else if (runs_load) begin
      ecc_phase_q <= !runs_d.req.fetch_data;
    end else if (addr_expand_valid && addr_expand_ready) begin
      ecc_phase_q <= 1'b1;
    end
  end

  assign addr_expand_valid = runs_valid_q;
  assign addr_expand_req   = runs_q.req;

  always_comb begin
    if (ecc_phase_q) begin
      addr_expand_range.first = runs_q.ecc_addr;
      addr_expand_range.count = runs_q.ecc_count;
      addr_expand_range.job_first = !runs_q.req.fetch_data;
      addr_expand_range.job_last = 1'b1;
    end else begin
      addr_expand_range.first = runs_q.data_addr;
      addr_expand_range.count = runs_q.data_count;
      addr_expand_range.job_first = 1'b1;
      addr_expand_range.job_last = !runs_q.req.fetch_ecc;
    end
  end

endmodule
