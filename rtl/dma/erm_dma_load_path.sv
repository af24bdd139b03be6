// Load return, writing realigned lines to consecutive scratch lines with a done event once
// scratch has acknowledged the last one. The last line of a load with failed data waits until
// its context shows as dead, so the sequencer never sees that done before the abort. Lines of a
// dead load are thrown away in the output register and behind it. Scratch acknowledges every
// line handed to it, written or dropped, so a small queue follows the lines in scratch in order,
// and a load ends at the acknowledgement of the last line it handed over, or at its dropped last
// line. The done event is left out for a load that is dead by then.
module erm_dma_load_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      info_push,
    input  load_tag_t info_load,
    input  realign_t  info_realign,
    output logic      info_space,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,
    input  logic  raw_err,

    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,

    output logic        dma_scr_wr_valid,
    input  logic        scr_dma_wr_ready,
    output erm_scr_wr_t dma_scr_wr,
    output inc_t        dma_scr_wr_inc,
    output widen_t      dma_scr_wr_widen,
    input  logic        scr_dma_wr_done,

    output logic          dma_seq_load_done_valid,
    output erm_dma_done_t dma_seq_load_done,

    // the end of every started load, with or without its done event
    output logic    end_valid,
    output ctx_id_t end_ctx
);

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned ACK_W = $clog2(TRACK_DEPTH + 1);

  typedef struct packed {
    load_tag_t load;
    realign_t  realign;
  } info_t;

  typedef struct packed {
    logic          last;
    inc_t          inc;
    erm_dma_done_t done;
    erm_scr_wr_t   wr;
    widen_t        widen;
  } out_t;

  // a line in scratch's load queue, or a dropped last line
  typedef struct packed {
    logic          written;
    logic          last;
    inc_t          inc;
    erm_dma_done_t done;
  } track_t;

  logic queue_valid;

  logic queue_ready;

  info_t queue_head;

  logic info_valid;
  logic info_ready;
  info_t info;
  logic line_valid;
  logic line_ready;
  line_t line_data;
  logic line_last;
  vline_t line_index_q;
  out_t out_in;
  out_t out_q;
  logic done_valid_q;
  erm_dma_done_t done_q;
  logic line_cur;
  logic line_err;
  logic line_hold;
  logic line_discard;
  logic out_ready;
  logic err_q;
  logic line_dead;
  logic out_valid;
  logic out_dead_q;
  logic out_dead;
  logic out_drop;
  logic out_take;
  logic offered_q;
  logic track_space;
  logic track_push;
  track_t track_in;
  logic track_valid;
  logic track_pop;
  track_t track_head;
  logic [ACK_W-1:0] acks_q;
  logic ack_take;
  logic end_valid_q;
  ctx_id_t end_ctx_q;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(info_t),
      .DEPTH (32)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_space),
      .push_data ({info_load, info_realign}),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_head),
      .fill_count()
  );

  // the settings come from a register, off the rotator's select path
  erm_pipe_reg #(
      .data_t(info_t)
  ) u_info_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .in_data  (queue_head),
      .out_valid(info_valid),
      .out_ready(info_ready),
      .out_data (info)
  );

  erm_dma_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .param_valid(info_valid),
      .param_ready(info_ready),
      .param      (info.realign),
      .in_valid   (raw_valid),
      .in_ready   (raw_ready),
      .in_data    (raw_data),
      .in_last    (raw_last),
      .out_valid  (line_valid),
      .out_ready  (line_ready),
      .out_data   (line_data),
      .out_last   (line_last),
      .out_cur    (line_cur)
  );

  // failed data of the request so far
  assign line_err = err_q || (line_cur && raw_err);
  assign line_dead = ctx_work_dead(ctx_keys[info.load.ctx], info.load.inc);
  assign line_hold = line_valid && line_last && line_err && !line_dead;
  assign line_discard = line_dead && !out_valid && (track_space || !line_last);
  assign line_ready = line_discard || (!line_dead && out_ready && !line_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (line_valid && line_ready && line_last) begin
      err_q <= 1'b0;
    end else if (raw_valid && raw_ready && raw_err) begin
      err_q <= 1'b1;
    end
  end

  // scratch line
  assign out_in.last = line_last;
  assign out_in.inc = info.load.inc;
  assign out_in.done.ctx = info.load.ctx;
  assign out_in.done.pair = info.load.pair;
  assign out_in.wr.addr.ctx = info.load.ctx;
  assign out_in.wr.addr.vline = info.load.vline + (is_fp8(
      info.load.widen.dtype
  ) ? (line_index_q << 2) : line_index_q);
  assign out_in.wr.data = line_data;
  assign out_in.widen.dtype = info.load.widen.dtype;
  assign out_in.widen.last_quarter = line_last ? info.load.widen.last_quarter : 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_index_q <= '0;
    end else if (line_valid && line_ready) begin
      line_index_q <= line_last ? '0 : line_index_q + 1'b1;
    end
  end

  erm_pipe_reg #(
      .data_t(out_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_valid && !line_hold && !line_dead),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(out_take),
      .out_data (out_q)
  );

  // A dead line leaves the output register without waiting for scratch, and only a dropped
  // last line needs a place in the queue behind. A line already offered stays offered, and
  // scratch drops it at the head of its queue instead. The key lookup is registered, so the
  // scratch write valid leaves flops. A line that dies in the register, or in its skid entry,
  // can be offered for one cycle more, and scratch drops it by its own check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dead_q <= 1'b0;
    end else if (out_take || !out_valid) begin
      out_dead_q <= 1'b0;
    end else begin
      out_dead_q <= ctx_work_dead(ctx_keys[out_q.done.ctx], out_q.inc);
    end
  end

  assign out_dead = out_dead_q && !offered_q;
  assign out_drop = out_valid && out_dead && (track_space || !out_q.last);
  assign out_take = out_drop || (scr_dma_wr_ready && track_space && !out_dead);

  assign dma_scr_wr_valid = out_valid && track_space && !out_dead;
  assign dma_scr_wr = out_q.wr;
  assign dma_scr_wr_widen = out_q.widen;
  assign dma_scr_wr_inc = out_q.inc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= dma_scr_wr_valid && !scr_dma_wr_ready;
    end
  end

  // Lines in scratch, in order. A dropped last line never meets a handed one in the same
  // cycle, because lines behind the output register are dropped only while it is empty.
  assign track_push = (dma_scr_wr_valid && scr_dma_wr_ready) || (out_drop && out_q.last) ||
      (line_valid && line_discard && line_last);
  assign track_in.written = dma_scr_wr_valid && scr_dma_wr_ready;
  assign track_in.last = (track_in.written || out_drop) ? out_q.last : 1'b1;
  assign track_in.inc = (track_in.written || out_drop) ? out_q.inc : info.load.inc;
  assign track_in.done = (track_in.written || out_drop) ? out_q.done : out_in.done;

  erm_fifo #(
      .data_t(track_t),
      .DEPTH (TRACK_DEPTH)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(track_push),
      .push_ready(track_space),
      .push_data (track_in),
      .pop_valid (track_valid),
      .pop_ready (track_pop),
      .pop_data  (track_head),
      .fill_count()
  );

  // acknowledgements are counted first, so a dropped line at the head never loses one
  assign ack_take  = track_valid && track_head.written && (acks_q != '0);
  assign track_pop = ack_take || (track_valid && !track_head.written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_q <= '0;
    end else begin
      acks_q <= acks_q + ACK_W'(scr_dma_wr_done) - ACK_W'(ack_take);
    end
  end

  // done after the last acknowledgement, the load's end one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      end_valid_q  <= 1'b0;
    end else begin
      done_valid_q <= track_pop && track_head.last && !ctx_work_dead(
          ctx_keys[track_head.done.ctx], track_head.inc
      );
      end_valid_q <= track_pop && track_head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (track_pop && track_head.last) begin
      done_q    <= track_head.done;
      end_ctx_q <= track_head.done.ctx;
    end
  end

  assign dma_seq_load_done_valid = done_valid_q;
  assign dma_seq_load_done = done_q;
  assign end_valid = end_valid_q;
  assign end_ctx = end_ctx_q;

endmodule
