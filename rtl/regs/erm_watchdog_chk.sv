// Assertions on the watchdog's expiry handshake
module erm_watchdog_chk
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    wd_seq_expire_valid,
    input ctx_id_t wd_seq_expire_ctx,
    input logic    seq_wd_expire_ready,

    input logic                visit_expire,
    input ctx_id_t             visit_ctx_q1,
    input logic    [N_CTX-1:0] active_q
);

  a_expire_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wd_seq_expire_valid && !seq_wd_expire_ready |=>
      wd_seq_expire_valid && $stable(
      wd_seq_expire_ctx
  ));

  // an expiry is only raised for a running context and never overwrites one
  a_expire_active :
  assert property (@(posedge clk) disable iff (!rst_n) visit_expire |-> active_q[visit_ctx_q1]);
  a_expire_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_expire |-> !wd_seq_expire_valid || seq_wd_expire_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (!wd_seq_expire_valid);
    end
  end

endmodule
