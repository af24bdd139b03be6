// Bank arbitration assertions: one access a bank a cycle
module erm_scratch_banks_chk
  import erm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] rd_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] rd_forward,       // only port B's is needed
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0] rd_bank     [3],
    input logic       a_takes_bank,
    input logic [2:0] a_bank,
    input logic       wr_valid_q2,
    input logic [2:0] wr_bank_q2,
    input logic       ld_fire,
    input logic [2:0] ld_bank
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // one access a bank
  port_a_one_client :
  assert property (!(rd_fire[0] && rd_fire[1]));
  port_a_off_write_bank :
  assert property (a_takes_bank && wr_valid_q2 |-> a_bank != wr_bank_q2);
  port_b_off_write_bank :
  assert property (rd_fire[2] && !rd_forward[2] && wr_valid_q2 |-> rd_bank[2] != wr_bank_q2);
  ports_on_different_banks :
  assert property (rd_fire[2] && !rd_forward[2] && a_takes_bank |-> rd_bank[2] != a_bank);

  // the load write only takes a bank that nothing else uses
  load_off_write_bank :
  assert property (ld_fire && wr_valid_q2 |-> ld_bank != wr_bank_q2);
  load_off_port_a_bank :
  assert property (ld_fire && a_takes_bank |-> ld_bank != a_bank);
  load_off_port_b_bank :
  assert property (ld_fire && rd_fire[2] && !rd_forward[2] |-> ld_bank != rd_bank[2]);

endmodule
