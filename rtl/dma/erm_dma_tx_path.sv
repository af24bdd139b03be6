// Host-packet return. Realigned beats collect in a four-beat queue, and the first beat of a
// packet is offered only once the queue is full or holds the packet's last beat. Beats then
// follow back to back while the packet builder is ready.
module erm_dma_tx_path
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     info_push,
    input  realign_t info_realign,
    output logic     info_space,

    input  logic  raw_valid,
    output logic  raw_ready,
    input  line_t raw_data,
    input  logic  raw_last,

    output logic           dma_tx_beat_valid,
    input  logic           tx_dma_beat_ready,
    output erm_txrd_beat_t dma_tx_beat
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                       info_valid;
  logic                       info_ready;
  realign_t                   info;
  logic                       beat_valid;
  logic                       beat_ready;
  line_t                      beat_data;
  logic                       beat_last;
  logic                       data_ready;
  logic                       flag_ready;
  logic                       data_valid;
  logic                       flag_valid;
  logic     [QUEUE_CNT_W-1:0] queue_count;
  logic     [QUEUE_CNT_W-1:0] lasts_q;
  logic                       streaming_q;
  logic                       pop;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(realign_t),
      .DEPTH (32)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_space),
      .push_data (info_realign),
      .pop_valid (info_valid),
      .pop_ready (info_ready),
      .pop_data  (info),
      .fill_count()
  );

  erm_dma_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .param_valid(info_valid),
      .param_ready(info_ready),
      .param      (info),
      .in_valid   (raw_valid),
      .in_ready   (raw_ready),
      .in_data    (raw_data),
      .in_last    (raw_last),
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out_data   (beat_data),
      .out_last   (beat_last)
  );

  // beat queue, data and last flag kept in step
  erm_fifo #(
      .data_t(line_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid),
      .push_ready(data_ready),
      .push_data (beat_data),
      .pop_valid (data_valid),
      .pop_ready (pop),
      .pop_data  (dma_tx_beat.data),
      .fill_count(queue_count)
  );

  erm_fifo #(
      .data_t(logic),
      .DEPTH (QUEUE_DEPTH)
  ) u_flag (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid),
      .push_ready(flag_ready),
      .push_data (beat_last),
      .pop_valid (flag_valid),
      .pop_ready (pop),
      .pop_data  (dma_tx_beat.last),
      .fill_count()
  );

  assign beat_ready = data_ready && flag_ready;

  // start gate
  assign dma_tx_beat_valid = data_valid && flag_valid &&
      (streaming_q || (queue_count == QUEUE_CNT_W'(QUEUE_DEPTH)) || (lasts_q != '0));
  assign pop = dma_tx_beat_valid && tx_dma_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lasts_q     <= '0;
      streaming_q <= 1'b0;
    end else begin
      lasts_q <= lasts_q + QUEUE_CNT_W'(beat_valid && beat_ready && beat_last) -
          QUEUE_CNT_W'(pop && dma_tx_beat.last);
      if (pop) begin
        streaming_q <= !dma_tx_beat.last;
      end
    end
  end

endmodule
