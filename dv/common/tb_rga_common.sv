// Shared building blocks: FIFO against a queue model, stripe-count formula
module tb_rga_common;
  import rga_pkg::*;

  localparam int unsigned DEPTH = 5;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [31:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [31:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] fifo_count;

  int unsigned errors;
  int unsigned cycles;
  int unsigned pushed;
  int unsigned popped;
  logic [31:0] expected[$];

  rga_fifo #(
      .DEPTH (DEPTH),
      .data_t(logic [31:0])
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .fifo_count(fifo_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired");
      $fatal(1);
    end
  end

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $display("FAIL: pop from an empty model at cycle %0d", cycles);
          errors++;
        end else begin
          if (out_data !== expected[0]) begin
            $display("FAIL: data %h, expected %h", out_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        popped++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushed++;
      end
    end
  end

  task automatic traffic(input int unsigned count, input int unsigned push_percent,
                         input int unsigned pop_percent);
    repeat (count) begin
      @(negedge clk);
      in_valid  = ($urandom_range(99) < push_percent);
      in_data   = $urandom;
      out_ready = ($urandom_range(99) < pop_percent);
    end
  endtask

  task automatic check_formula();
    int unsigned data_expected;
    int unsigned ecc_expected;
    for (int unsigned codewords = 1; codewords <= RAW_CODEWORDS; codewords++) begin
      data_expected = (CODEWORD_DATA_BYTES * codewords + STRIPE_BYTES - 1) / STRIPE_BYTES;
      ecc_expected  = (CODEWORD_CHECK_BYTES * codewords + STRIPE_BYTES - 1) / STRIPE_BYTES;
      if (data_stripes(
              7'(codewords)
          ) != 7'(data_expected) || ecc_stripes(
              7'(codewords)
          ) != 7'(ecc_expected)) begin
        $display("FAIL: stripe count for %0d codewords: %0d+%0d, expected %0d+%0d", codewords,
                 data_stripes(7'(codewords)), ecc_stripes(7'(codewords)), data_expected,
                 ecc_expected);
        errors++;
      end
    end
    if (data_stripes(7'(RAW_CODEWORDS)) + ecc_stripes(7'(RAW_CODEWORDS)) != 7'(RAW_CLASS)) begin
      $display("FAIL: raw page is not class %0d", RAW_CLASS);
      errors++;
    end
  endtask

  initial begin
    void'($urandom(32'h5eed_0001));
    errors = 0;
    cycles = 0;
    pushed = 0;
    popped = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_formula();

    // Balanced, filling and draining phases
    traffic(2000, 50, 50);
    traffic(500, 90, 20);
    traffic(500, 20, 90);

    // Reset in mid-traffic, then an access in the first cycle after it
    traffic(100, 80, 30);
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    @(negedge clk);
    rst_n = 1'b1;
    traffic(2000, 60, 60);

    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 2) @(negedge clk);
    if (expected.size() != 0) begin
      $display("FAIL: %0d entries left in the model", expected.size());
      errors++;
    end
    $display("fifo: %0d pushed, %0d popped", pushed, popped);
    if (errors == 0) begin
      $display("PASS: tb_rga_common");
      $finish;
    end else begin
      $display("FAIL: tb_rga_common, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
