// Own-operand fetch for the combine path. An announce of a combining receive starts reading its
// operand lines on scratch port A in the same cycle, and up to OPERAND_LINES lines are read ahead
// of the payload beats that take them, never past the receive's last beat. A new announce or a
// drain ends the receive, and lines still owed to it are dropped as they come back.
module erm_combine_operand
  import erm_pkg::*;
#(
    parameter int unsigned OPERAND_LINES = 4
) (
    input logic clk,
    input logic rst_n,

    // receive boundary: announce or drain accepted
    input logic       open,
    input logic       open_reads,
    input ctx_id_t    open_ctx,
    input vline_t     open_vline,
    input pkt_bytes_t open_bytes,

    // operand of the head payload beat
    output logic  operand_valid,
    output line_t operand,
    input  logic  take,

    // scratch read port A
    output logic          cmb_scr_rd_valid,
    input  logic          scr_cmb_rd_ready,
    output erm_scr_addr_t cmb_scr_rd_addr,
    input  logic          scr_cmb_rd_data_valid,
    input  line_t         scr_cmb_rd_data
);

  localparam int unsigned BEATS_W = $bits(pkt_bytes_t) - BYTE_OFF_W + 1;
  localparam int unsigned COUNT_W = $clog2(OPERAND_LINES + 1);

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [COUNT_W-1:0] count_t;

  // lines owed: read and not yet taken or dropped
  count_t used_q;
  count_t stale_q;
  logic   credit;

  assign credit = used_q != count_t'(OPERAND_LINES);

  // read issue
  ctx_id_t       issue_ctx_q;
  vline_t        issue_vline_q;
  beats_t        issue_left_q;
  beats_t        open_beats;
  logic          hold_q;
  erm_scr_addr_t hold_addr_q;
  logic          hold_current_q;
  logic          req_current;
  logic          rd_fire;
  logic          advance;

  assign open_beats = beats_t'(({1'b0, open_bytes} + (BEATS_W + BYTE_OFF_W)'(LINE_BYTES - 1))
                               >> BYTE_OFF_W);

  // A request that was not taken is offered again unchanged, even when a new receive has begun
  // meanwhile. Its line then counts as stale.
  always_comb begin
    if (hold_q) begin
      cmb_scr_rd_valid = 1'b1;
      cmb_scr_rd_addr  = hold_addr_q;
      req_current      = hold_current_q && !open;
    end else if (open) begin
      cmb_scr_rd_valid = open_reads && (open_beats != '0) && credit;
      cmb_scr_rd_addr  = '{ctx: open_ctx, vline: open_vline};
      req_current      = 1'b1;
    end else begin
      cmb_scr_rd_valid = (issue_left_q != '0) && credit;
      cmb_scr_rd_addr  = '{ctx: issue_ctx_q, vline: issue_vline_q};
      req_current      = 1'b1;
    end
  end

  assign rd_fire = cmb_scr_rd_valid && scr_cmb_rd_ready;
  assign advance = rd_fire && req_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q         <= 1'b0;
      hold_current_q <= 1'b0;
      issue_left_q   <= '0;
    end else begin
      hold_q         <= cmb_scr_rd_valid && !scr_cmb_rd_ready;
      hold_current_q <= req_current;
      if (open) begin
        issue_left_q <= (open_reads ? open_beats : '0) - beats_t'(advance);
      end else if (advance) begin
        issue_left_q <= issue_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmb_scr_rd_valid) begin
      hold_addr_q <= cmb_scr_rd_addr;
    end
    if (open) begin
      issue_ctx_q   <= open_ctx;
      issue_vline_q <= open_vline + vline_t'(advance);
    end else if (advance) begin
      issue_vline_q <= issue_vline_q + 1'b1;
    end
  end

  // Returned lines queue in request order. The oldest stale_q of the lines owed belong to ended
  // receives and leave from the front without being taken.
  logic   line_push;
  logic   line_pop;
  logic   line_present;
  line_t  line_head;
  logic   front_valid;
  logic   front_stale;
  logic   front_leave;
  count_t used_next;

  // The queue holds at most the lines owed, so it cannot overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   line_push_ready;
  count_t line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign front_valid   = line_present || scr_cmb_rd_data_valid;
  assign front_stale   = stale_q != '0;
  assign front_leave   = front_valid && (front_stale || take);
  assign line_pop      = line_present && front_leave;
  assign line_push     = scr_cmb_rd_data_valid && (line_present || !front_leave);
  assign operand_valid = front_valid && !front_stale;
  assign operand       = line_present ? line_head : scr_cmb_rd_data;
  assign used_next     = used_q + count_t'(rd_fire) - count_t'(front_leave);

  erm_fifo #(
      .data_t(line_t),
      .DEPTH (OPERAND_LINES)
  ) u_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(line_push),
      .push_ready(line_push_ready),
      .push_data (scr_cmb_rd_data),
      .pop_valid (line_present),
      .pop_ready (line_pop),
      .pop_data  (line_head),
      .fill_count(line_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= '0;
      stale_q <= '0;
    end else begin
      used_q <= used_next;
      if (open) begin
        stale_q <= used_next - count_t'(advance);
      end else begin
        stale_q <= stale_q - count_t'(front_leave && front_stale) +
            count_t'(rd_fire && !req_current);
      end
    end
  end

endmodule
