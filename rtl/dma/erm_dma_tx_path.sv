// Host-packet return, realigned to line byte 0 with the last beat flagged. The reader holds a
// packet back until its window is primed, so beats follow back to back. Every beat of a
// request with failed or synthetic data is flagged, and its first beat waits until the
// context shows as dead, so the sequencer never sees the send end before the abort. A payload
// that is dead at its first beat is flagged whole, so no new packet of a dead context starts,
// and a request that died before its reservation comes back as one flagged last beat.
module erm_dma_tx_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     info_push,
    input  logic     info_dead,
    input  realign_t info_realign,
    input  ctx_id_t  info_ctx,
    input  inc_t     info_inc,
    output logic     info_space,

    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,
    input  logic  raw_err,

    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat
);

  typedef struct packed {
    logic     dead;
    ctx_id_t  ctx;
    inc_t     inc;
    realign_t realign;
  } info_t;

  logic           queue_valid;
  logic           queue_ready;
  info_t          queue_head;
  logic           info_valid;
  logic           info_ready;
  info_t          info;
  logic           beat_cur;
  logic           beat_err;
  logic           beat_hold;
  logic           out_ready;
  logic           err_q;
  logic           first_q;
  logic           abort_first;
  logic           dead;
  logic           dead_beat;
  logic           beat_valid;
  logic           beat_ready;
  line_t          beat_data;
  logic           beat_last;
  erm_txrd_beat_t beat;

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
      .push_data ({info_dead, info_ctx, info_inc, info_realign}),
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

  // a dead request has no lines and bypasses the realigner
  logic realign_ready;

  assign dead_beat  = info_valid && info.dead;
  assign info_ready = info.dead ? out_ready : realign_ready;

  erm_dma_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .param_valid(info_valid && !info.dead),
      .param_ready(realign_ready),
      .param      (info.realign),
      .in_valid   (raw_valid),
      .in_ready   (raw_ready),
      .in_data    (raw_data),
      .in_last    (raw_last),
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out_data   (beat_data),
      .out_last   (beat_last),
      .out_cur    (beat_cur)
  );

  assign dead = ctx_work_dead(ctx_keys[info.ctx], info.inc);
  assign abort_first = first_q && dead;
  assign beat_err = err_q || (beat_cur && raw_err) || abort_first;
  assign beat_hold = beat_valid && beat_err && !dead;
  assign beat_ready = out_ready && !beat_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q   <= 1'b0;
      first_q <= 1'b1;
    end else begin
      if (beat_valid && beat_ready && beat_last) begin
        err_q <= 1'b0;
      end else if ((raw_valid && raw_ready && raw_err) ||
                   (beat_valid && beat_ready && abort_first)) begin
        err_q <= 1'b1;
      end
      if (beat_valid && beat_ready) begin
        first_q <= beat_last;
      end
    end
  end

  assign beat.data = beat_data;
  assign beat.last = beat_last || dead_beat;
  assign beat.err  = beat_err || dead_beat;

  erm_pipe_reg #(
      .data_t(erm_txrd_beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((beat_valid && !beat_hold) || dead_beat),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(dma_tx_beat_valid),
      .out_ready(tx_dma_beat_ready),
      .out_data (dma_tx_beat)
  );

endmodule
