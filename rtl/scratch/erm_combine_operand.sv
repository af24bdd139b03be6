// Own-operand fetch for the combine path. An announce of a combining receive starts reading its
// operand lines on scratch port A in the same cycle, and up to OPERAND_LINES lines are read ahead
// of the payload beats that take them, never past the receive's last beat. A new announce or a
// drain ends the receive, and lines still owed to it are dropped as they come back. A read of a
// line that an earlier combine is still computing waits for its write, and a read in the cycle
// of that write takes the written line instead of the old one that scratch returns.
module erm_combine_operand
  import erm_pkg::*;
#(
    parameter int unsigned OPERAND_LINES = 4,
    localparam int unsigned PENDING = ALU_STAGES - 1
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

    // lines still in the ALU, and the line written in this cycle
    input logic          [PENDING-1:0] pending_valid,
    input erm_scr_addr_t               pending_addr    [PENDING],
    input logic                        alu_write_valid,
    input erm_scr_addr_t               alu_write_addr,
    input logic                        side_write_valid,
    input erm_scr_addr_t               side_write_addr,
    input line_t                       write_data,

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

  // write hazards of the next request
  erm_scr_addr_t next_addr;
  logic          next_pending;
  logic          next_written;
  logic          forward_busy_q;

  assign next_addr = open ?
      '{ctx: open_ctx, vline: open_vline} :
      '{ctx: issue_ctx_q, vline: issue_vline_q};

  always_comb begin
    next_pending = 1'b0;
    for (int unsigned i = 0; i < PENDING; i++) begin
      if (pending_valid[i] && (pending_addr[i] == next_addr)) begin
        next_pending = 1'b1;
      end
    end
  end

  // Each source of the write is compared apart, because the ALU's valid also
  // steers the whole write line and reaches its address mux late.
  assign next_written = (alu_write_valid && (alu_write_addr == next_addr)) ||
      (side_write_valid && (side_write_addr == next_addr));

  // A request that was not taken is offered again unchanged, even when a new receive has begun
  // meanwhile. Its line then counts as stale. A new request is raised only once no line in the
  // ALU is going to its address, and at most one read at a time waits for a forwarded line.
  always_comb begin
    if (hold_q) begin
      cmb_scr_rd_valid = 1'b1;
      cmb_scr_rd_addr  = hold_addr_q;
      req_current      = hold_current_q && !open;
    end else begin
      cmb_scr_rd_valid = (open ? (open_reads && (open_beats != '0)) : (issue_left_q != '0)) &&
          credit && !next_pending && !(next_written && forward_busy_q);
      cmb_scr_rd_addr = next_addr;
      req_current = 1'b1;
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

  // forwarded lines
  localparam int unsigned FLAG_W = $clog2(OPERAND_LINES);

  logic                      forward_fire;
  line_t                     forward_line_q;
  logic  [OPERAND_LINES-1:0] forward_flag_q;
  logic  [OPERAND_LINES-1:0] forward_flag_next;
  logic  [       FLAG_W-1:0] flag_write_q;
  logic  [       FLAG_W-1:0] flag_read_q;
  logic  [       FLAG_W-1:0] flag_read_next;
  logic                      return_forwarded_q;
  line_t                     return_line;

  assign forward_fire = rd_fire && !hold_q && next_written;
  assign return_line  = return_forwarded_q ? forward_line_q : scr_cmb_rd_data;

  // The flag of the next returning line is looked up a cycle early, because its
  // select fans out to every bit of both ALU operands.
  always_comb begin
    forward_flag_next = forward_flag_q;
    if (rd_fire) begin
      forward_flag_next[flag_write_q] = forward_fire;
    end
  end

  assign flag_read_next = flag_read_q + FLAG_W'(scr_cmb_rd_data_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_busy_q     <= 1'b0;
      forward_flag_q     <= '0;
      flag_write_q       <= '0;
      flag_read_q        <= '0;
      return_forwarded_q <= 1'b0;
    end else begin
      return_forwarded_q <= forward_flag_next[flag_read_next];
      if (rd_fire) begin
        forward_flag_q[flag_write_q] <= forward_fire;
        flag_write_q <= flag_write_q + 1'b1;
      end
      if (scr_cmb_rd_data_valid) begin
        flag_read_q <= flag_read_next;
      end
      if (forward_fire) begin
        forward_busy_q <= 1'b1;
      end else if (scr_cmb_rd_data_valid && return_forwarded_q) begin
        forward_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (forward_fire) begin
      forward_line_q <= write_data;
    end
  end

  // Returned lines queue in request order. The oldest stale_q of the lines owed belong to ended
  // receives and leave from the front without being taken.
  logic   line_push;
  logic   line_pop;
  logic   line_present;
  line_t  line_head;
  count_t line_count;
  logic   lines_held_next;
  logic   fresh_next;
  logic   fresh_q;
  logic   held_fresh_q;
  // each 64-bit slice of the operand has its own copy of the select
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned SLICES = DATA_W / SLICE_W;

  logic [SLICES-1:0] pick_head_q;
  logic [SLICES-1:0] pick_forward_q;
  logic [SLICES-1:0] pick_return_q;
  logic front_valid;
  logic front_stale;
  logic front_leave;
  count_t used_next;
  count_t stale_next;

  // The queue holds at most the lines owed, so it cannot overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic line_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign front_valid = line_present || scr_cmb_rd_data_valid;
  assign front_stale = stale_q != '0;
  assign front_leave = front_valid && (front_stale || take);
  assign line_pop = line_present && front_leave;
  assign line_push = scr_cmb_rd_data_valid && (line_present || !front_leave);
  assign used_next = used_q + count_t'(rd_fire) - count_t'(front_leave);

  // Operand valid and the operand select are set up a cycle early in flops of
  // their own, so the ALU ports start a gate or two after flops. The valid's
  // flops stay apart from the select's, which fan out to every operand bit.
  assign operand_valid = held_fresh_q || (fresh_q && scr_cmb_rd_data_valid);
  always_comb begin
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      operand[slice*SLICE_W+:SLICE_W] =
          (line_head[slice*SLICE_W+:SLICE_W] & {SLICE_W{pick_head_q[slice]}}) |
          (forward_line_q[slice*SLICE_W+:SLICE_W] & {SLICE_W{pick_forward_q[slice]}}) |
          (scr_cmb_rd_data[slice*SLICE_W+:SLICE_W] & {SLICE_W{pick_return_q[slice]}});
    end
  end

  erm_shift_fifo #(
      .data_t(line_t),
      .DEPTH (OPERAND_LINES)
  ) u_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(line_push),
      .push_ready(line_push_ready),
      .push_data (return_line),
      .pop_valid (line_present),
      .pop_ready (line_pop),
      .pop_data  (line_head),
      .fill_count(line_count)
  );

  always_comb begin
    if (open) begin
      stale_next = used_next - count_t'(advance);
    end else begin
      stale_next = stale_q - count_t'(front_leave && front_stale) +
          count_t'(rd_fire && !req_current);
    end
  end

  assign fresh_next = (stale_next == '0);
  assign lines_held_next = (line_count + count_t'(line_push) - count_t'(line_pop)) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q         <= '0;
      stale_q        <= '0;
      fresh_q        <= 1'b1;
      held_fresh_q   <= 1'b0;
      pick_head_q    <= '0;
      pick_forward_q <= '0;
      pick_return_q  <= '1;
    end else begin
      used_q         <= used_next;
      stale_q        <= stale_next;
      fresh_q        <= fresh_next;
      held_fresh_q   <= lines_held_next && fresh_next;
      pick_head_q    <= {SLICES{lines_held_next}};
      pick_forward_q <= {SLICES{!lines_held_next && forward_flag_next[flag_read_next]}};
      pick_return_q  <= {SLICES{!lines_held_next && !forward_flag_next[flag_read_next]}};
    end
  end

endmodule
