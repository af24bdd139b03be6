// Control packet intake: three sources share one queue in round-robin order
module erm_pkt_tx_arb
  import erm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic         uxp_tx_ctl_valid,
    output logic         tx_uxp_ctl_ready,
    input  erm_ctl_pkt_t uxp_tx_ctl,
    input  logic         rx_tx_ctl_valid,
    output logic         tx_rx_ctl_ready,
    input  erm_ctl_pkt_t rx_tx_ctl,
    input  logic         seq_tx_ctl_valid,
    output logic         tx_seq_ctl_ready,
    input  erm_ctl_pkt_t seq_tx_ctl,

    output logic         ctl_valid,
    input  logic         ctl_pop,
    output erm_ctl_pkt_t ctl_pkt,
    output logic         ctl_from_uxp
);

  localparam int unsigned N_SOURCES = 3;
  localparam int unsigned SOURCE_UXP = 0;
  localparam int unsigned SOURCE_RX = 1;
  localparam int unsigned SOURCE_SEQ = 2;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic         from_uxp;
    erm_ctl_pkt_t pkt;
  } ctl_entry_t;

  logic [N_SOURCES-1:0] request;
  logic [N_SOURCES-1:0] grant;
  logic [$clog2(N_SOURCES)-1:0] grant_idx;
  logic grant_valid;
  logic push_ready;
  ctl_entry_t push_entry;
  ctl_entry_t pop_entry;
  logic [FILL_W-1:0] fill;
  logic unused_fill;

  assign request[SOURCE_UXP] = uxp_tx_ctl_valid;
  assign request[SOURCE_RX]  = rx_tx_ctl_valid;
  assign request[SOURCE_SEQ] = seq_tx_ctl_valid;

  erm_rr_arb #(
      .N(N_SOURCES)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (request),
      .gnt_accept(push_ready),
      .gnt       (grant),
      .gnt_idx   (grant_idx),
      .gnt_valid (grant_valid)
  );

  assign tx_uxp_ctl_ready = grant[SOURCE_UXP] && push_ready;
  assign tx_rx_ctl_ready  = grant[SOURCE_RX] && push_ready;
  assign tx_seq_ctl_ready = grant[SOURCE_SEQ] && push_ready;

  always_comb begin
    push_entry.from_uxp = grant[SOURCE_UXP];
    case (grant_idx)
      2'(SOURCE_UXP): push_entry.pkt = uxp_tx_ctl;
      2'(SOURCE_RX): push_entry.pkt = rx_tx_ctl;
      default: push_entry.pkt = seq_tx_ctl;
    endcase
  end

  erm_fifo #(
      .data_t(ctl_entry_t),
      .DEPTH (DEPTH)
  ) u_ctl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (ctl_valid),
      .pop_ready (ctl_pop),
      .pop_data  (pop_entry),
      .fill_count(fill)
  );

  assign ctl_pkt = pop_entry.pkt;
  assign ctl_from_uxp = pop_entry.from_uxp;
  assign unused_fill = ^fill;

endmodule
