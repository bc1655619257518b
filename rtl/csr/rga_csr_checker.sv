// Register block checks: APB completion, command handshake, interrupt level
module rga_csr_checker
  import rga_csr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pready,
    input logic                      apb_pslverr,
    input logic     [          31:0] apb_prdata,
    input logic                      irq,
    input logic                      csr_cmd_valid,
    input logic                      cmd_csr_ready,
    input csr_cmd_t                  csr_cmd,
    input logic                      cmd_csr_done,
    input logic                      busy_q,
    input logic     [INT_EVENTS-1:0] int_raw_q,
    input logic     [INT_EVENTS-1:0] int_enable_q
);

  // APB completion
  pready_only_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  one_wait_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_pready);

  pready_one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  error_data_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_prdata == '0);

  pslverr_with_pready_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // Command handshake
  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_cmd_valid && !cmd_csr_ready |=> csr_cmd_valid && $stable(
      csr_cmd
  ));

  cmd_valid_while_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cmd_valid |-> busy_q);

  cmd_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cmd_valid |-> $onehot(csr_cmd.kind));

  done_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_csr_done |-> busy_q && !csr_cmd_valid);

  // Interrupt level
  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((int_raw_q & int_enable_q) != '0));

endmodule
