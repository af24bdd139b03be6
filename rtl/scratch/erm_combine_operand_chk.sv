// Operand fetch assertions: bounded read-ahead, no read past a receive, queue limits
module erm_combine_operand_chk
  import erm_pkg::*;
#(
    parameter int unsigned OPERAND_LINES = 4,
    localparam int unsigned BEATS_W = $bits(pkt_bytes_t) - BYTE_OFF_W + 1,
    localparam int unsigned COUNT_W = $clog2(OPERAND_LINES + 1),
    localparam int unsigned FLAG_W = $clog2(OPERAND_LINES),
    localparam int unsigned SLICES = DATA_W / 64
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              open,
    input logic                              open_reads,
    input ctx_id_t                           open_ctx,
    input vline_t                            open_vline,
    input logic          [      BEATS_W-1:0] open_beats,
    input logic                              rd_fire,
    input logic                              req_current,
    input erm_scr_addr_t                     cmb_scr_rd_addr,
    input logic          [      COUNT_W-1:0] used_q,
    input logic          [      COUNT_W-1:0] stale_q,
    input logic                              line_push,
    input logic                              line_push_ready,
    input logic                              line_pop,
    input logic                              line_present,
    input logic                              take,
    input logic                              operand_valid,
    input logic                              fresh_q,
    input logic                              held_fresh_q,
    input logic          [       SLICES-1:0] pick_head_q,
    input logic          [       SLICES-1:0] pick_forward_q,
    input logic          [       SLICES-1:0] pick_return_q,
    input logic                              return_forwarded_q,
    input logic          [OPERAND_LINES-1:0] forward_flag_q,
    input logic          [       FLAG_W-1:0] flag_read_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // read-ahead limits
  lines_bounded :
  assert property (used_q <= COUNT_W'(OPERAND_LINES) && stale_q <= used_q);
  no_overflow :
  assert property (line_push |-> line_push_ready);
  no_underflow :
  assert property (line_pop |-> line_present);
  take_needs_operand :
  assert property (take |-> operand_valid);

  // early copies of the operand selects
  fresh_copy :
  assert property (fresh_q == (stale_q == '0));
  held_fresh_copy :
  assert property (held_fresh_q == (line_present && fresh_q));
  forwarded_copy :
  assert property (return_forwarded_q == forward_flag_q[flag_read_q]);
  pick_head_copy :
  assert property (pick_head_q == {SLICES{line_present}});
  pick_forward_copy :
  assert property (pick_forward_q == {SLICES{!line_present && return_forwarded_q}});
  pick_return_copy :
  assert property (pick_return_q == {SLICES{!line_present && !return_forwarded_q}});

  // every read for the open receive is its next line, and none lies past its last beat
  ctx_id_t               recv_ctx_q;
  vline_t                recv_vline_q;
  logic    [BEATS_W-1:0] recv_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_left_q <= '0;
    end else begin
      ctx_id_t               recv_ctx;
      vline_t                recv_vline;
      logic    [BEATS_W-1:0] recv_left;
      recv_ctx   = open ? open_ctx : recv_ctx_q;
      recv_vline = open ? open_vline : recv_vline_q;
      recv_left  = open ? (open_reads ? open_beats : '0) : recv_left_q;
      if (rd_fire && req_current) begin
        if (recv_left == '0 || cmb_scr_rd_addr != erm_scr_addr_t
'{ctx: recv_ctx, vline: recv_vline}
            ) begin
          $error("combine: operand read %0d/%0d outside its receive", cmb_scr_rd_addr.ctx,
                 cmb_scr_rd_addr.vline);
        end
        recv_vline = recv_vline + 1'b1;
        recv_left  = recv_left - 1'b1;
      end
      recv_ctx_q   <= recv_ctx;
      recv_vline_q <= recv_vline;
      recv_left_q  <= recv_left;
    end
  end

endmodule
