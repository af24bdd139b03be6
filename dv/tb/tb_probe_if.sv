// Engine internals that the bandwidth accounting samples, driven from tb_top
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface tb_probe_if (
    input logic clk,
    input logic rst_n
);
  // packet builder
  logic tx_in_packet;
  logic tx_packet_host;
  logic tx_payload_valid;
  logic tx_host_beat_valid;
  logic tx_head_valid;
  logic tx_head_host;
  logic tx_head_empty;
  logic tx_stamp_ok;
  logic tx_head_ready;
  logic tx_ctl_valid;
  logic tx_out_push;
  logic tx_start_send;
  logic tx_local_valid;
  int unsigned tx_queued;

  // scratch ports: combine and store writes, load writes and refusals, read port A
  logic scr_cmb_write;
  logic scr_load_write;
  logic scr_load_refused;
  logic scr_cmb_read;
  logic scr_dma_read;
  logic scr_dma_read_refused;
  logic scr_tx_read;

  // host payload grants in the DMA engine, and resends waiting out the holdoff
  logic dma_tx_grant;
  logic uxp_resend_waiting;

  // destroy waits: a drain beat waiting while a receive holds the combine path or host beats
  // wait for the DMA engine, and an allocation paused by a free
  logic uxp_drain_waiting;
  logic uxp_path_held;
  logic cmb_host_pending;
  logic scr_alloc_paused;

  // sequencer: units in flight and buffers they hold, over every context
  int unsigned seq_units;
  int unsigned seq_buffers;

  // sequencer: unit starts and ends
  logic seq_start;
  int unsigned seq_start_ctx;
  int unsigned seq_start_base;
  int unsigned seq_start_chunk;
  logic seq_free;
  int unsigned seq_free_ctx;
  logic [31:0] seq_free_buf_mask;

  // scheduler slot updates
  logic seq_event;
  int unsigned seq_event_kind;
  int unsigned seq_event_ctx;
  int unsigned seq_event_chunk;
  int unsigned seq_phase_old;
  int unsigned seq_phase_new;
  int unsigned seq_step_old;
  int unsigned seq_step_new;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
