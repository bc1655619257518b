// APB4 register master
module rga_top_apb_master
  import rga_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic apb_psel,
    output logic apb_penable,
    output logic apb_pwrite,
    output logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    output logic [APB_DATA_WIDTH-1:0] apb_pwdata,
    output logic [3:0] apb_pstrb,
    output logic [2:0] apb_pprot,
    input logic apb_pready,
    input logic [APB_DATA_WIDTH-1:0] apb_prdata,
    input logic apb_pslverr
);

  localparam int unsigned MAX_WAIT_STATES = 2;

  int unsigned errors = 0;
  int unsigned longest_wait = 0;

  initial begin
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= '0;
    apb_pwdata <= '0;
    apb_pstrb <= '0;
    apb_pprot <= '0;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input logic write, input logic [APB_ADDR_WIDTH-1:0] addr,
                          input logic [APB_DATA_WIDTH-1:0] wdata, input logic [3:0] strobe,
                          output logic [APB_DATA_WIDTH-1:0] rdata, output logic slverr);
    int unsigned waits;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : 32'($urandom());
    apb_pstrb <= write ? strobe : 4'b0000;
    apb_pprot <= 3'($urandom());
    @(posedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
      waits++;
    end
    if (waits > longest_wait) longest_wait = waits;
    if (waits > MAX_WAIT_STATES) begin
      errors++;
      $display("FAIL: apb access to %h took %0d wait states", addr, waits);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;

    // A deselect and the next setup in one time step can be applied out of
    // order (seen in Verilator 5.052), so we leave an idle cycle between them
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    @(posedge clk);
  endtask

  // Register accesses from the tests queue up here and one process runs
  // them, which keeps the testbench build small
  class apb_request;
    logic write;
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [APB_DATA_WIDTH-1:0] data;
    logic slverr;
    bit done;
  endclass

  apb_request requests[$];

  initial begin
    apb_request request;
    forever begin
      while (requests.size() == 0) @(posedge clk);
      request = requests.pop_front();
      transfer(request.write, request.addr, request.data, request.write ? 4'b1111 : 4'b0000,
               request.data, request.slverr);
      request.done = 1'b1;
    end
  end

  task automatic access (input logic write, input logic [APB_ADDR_WIDTH-1:0] addr,
                         inout logic [APB_DATA_WIDTH-1:0] data, output logic slverr);
    apb_request request;
    request = new();
    request.write = write;
    request.addr = addr;
    request.data = data;
    requests.push_back(request);
    while (!request.done) @(posedge clk);
    data   = request.data;
    slverr = request.slverr;
  endtask

  task automatic write(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [APB_DATA_WIDTH-1:0] data,
                       output logic slverr);
    logic [APB_DATA_WIDTH-1:0] value;
    value = data;
    access (1'b1, addr, value, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_WIDTH-1:0] addr, output logic [APB_DATA_WIDTH-1:0] data,
                      output logic slverr);
    logic [APB_DATA_WIDTH-1:0] value;
    value = '0;
    access (1'b0, addr, value, slverr);
    data = value;
  endtask

  // A read that starts in the calling cycle, for the first cycle after reset
  task automatic read_now(input logic [APB_ADDR_WIDTH-1:0] addr,
                          output logic [APB_DATA_WIDTH-1:0] data, output logic slverr);
    transfer(1'b0, addr, '0, 4'b0000, data, slverr);
  endtask

  task automatic write_now(input logic [APB_ADDR_WIDTH-1:0] addr,
                           input logic [APB_DATA_WIDTH-1:0] data, output logic slverr);
    logic [APB_DATA_WIDTH-1:0] unused;
    transfer(1'b1, addr, data, 4'b1111, unused, slverr);
  endtask

  // Accesses that must succeed
  task automatic write_ok(input logic [APB_ADDR_WIDTH-1:0] addr,
                          input logic [APB_DATA_WIDTH-1:0] data);
    logic slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("FAIL: apb write of %h to %h refused", data, addr);
    end
  endtask

  task automatic read_ok(input logic [APB_ADDR_WIDTH-1:0] addr,
                         output logic [APB_DATA_WIDTH-1:0] data);
    logic slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $display("FAIL: apb read of %h refused", addr);
    end
  endtask

endmodule
