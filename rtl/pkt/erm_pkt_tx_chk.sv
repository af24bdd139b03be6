// Packet builder assertions
module erm_pkt_tx_chk
  import erm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input line_t               m_axis_tx_tdata,
    input keep_t               m_axis_tx_tkeep,
    input logic                m_axis_tx_tlast,
    input handle_t             m_axis_tx_tuser,
    input logic                m_axis_tx_tvalid,
    input logic                m_axis_tx_tready,
    input logic                tx_scr_rd_valid,
    input logic                scr_tx_rd_ready,
    input erm_scr_addr_t       tx_scr_rd_addr,
    input logic                scr_tx_rd_data_valid,
    input logic                tx_dma_rd_valid,
    input logic                dma_tx_rd_ready,
    input erm_txrd_req_t       tx_dma_rd,
    input logic                payload_push_ready,
    input logic                start_send,
    input logic                ctl_valid,
    input logic                host_stamp_ok,
    input logic                local_stamp_ok,
    input logic                host_first,
    input logic                host_ready,
    input logic                pick_host,
    input logic                head_valid,
    // only the size and source of the head send are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_send_t           head_send,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                payload_valid,
    input send_src_e           packet_src_q,
    input logic                host_dead,
    input logic                local_dead,
    input logic          [8:0] discard_q,
    input logic                uxp_tx_host_send_valid,
    // only the source and size of a released send are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_send_t           uxp_tx_host_send,
    input erm_send_t           uxp_tx_local_send,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                uxp_tx_local_send_valid,
    input logic                tx_uxp_local_send_ready
);

  logic first_q;
  logic data_open_q;
  logic read_fire;

  // Assertions sample the reset synchronously, which lint would read as a mixed reset net.
  /* verilator lint_off SYNCASYNCNET */

  // handshakes
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid &&
        $stable(
      {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser}
  ));

  a_scratch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_scr_rd_valid && !scr_tx_rd_ready |=> tx_scr_rd_valid && $stable(
      tx_scr_rd_addr
  ));

  a_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_dma_rd_valid && !dma_tx_rd_ready |=> tx_dma_rd_valid && $stable(
      tx_dma_rd
  ));

  // read data always finds room
  a_payload_room :
  assert property (@(posedge clk) disable iff (!rst_n) scr_tx_rd_data_valid |-> payload_push_ready);

  // The start rule counts a read in flight as a queued line.
  assign read_fire = tx_scr_rd_valid && scr_tx_rd_ready;

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) scr_tx_rd_data_valid == $past(
      read_fire, SCRATCH_RD_LAT
  ));

  // start rules
  a_control_first :
  assert property (@(posedge clk) disable iff (!rst_n) start_send |-> !ctl_valid);

  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_send |-> (pick_host ? host_stamp_ok : local_stamp_ok));

  a_older_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_send && !pick_host && host_first |-> !host_ready);

  // dead sends never start, and only lines read ahead for them are thrown away
  a_dead_not_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_send |-> !(pick_host ? host_dead : local_dead));

  a_discard_bound :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q <= 9'd128);

  a_payload_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && (head_send.bytes != '0) |-> head_send.src != SRC_NONE);

  // A scratch send waits until its whole payload is read, so a larger one would never start.
  a_payload_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> head_send.bytes <= pkt_bytes_t'(1 << (CHUNK_BYTES_W - 1)));

  a_scratch_line_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_send && !pick_host && (head_send.bytes != '0) |-> payload_valid);

  // Once the header of a data packet is out, its payload beats follow on consecutive cycles
  // while the transport is ready, whether they come from the host or from scratch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q     <= 1'b1;
      data_open_q <= 1'b0;
    end else if (m_axis_tx_tvalid && m_axis_tx_tready) begin
      first_q <= m_axis_tx_tlast;
      if (first_q) begin
        data_open_q <= !m_axis_tx_tlast && (m_axis_tx_tdata[7:0] == 8'(PKT_DATA));
      end else if (m_axis_tx_tlast) begin
        data_open_q <= 1'b0;
      end
    end
  end

  a_payload_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) data_open_q |-> m_axis_tx_tvalid);

  // each release path brings its own kind of send
  a_host_path_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_host_send_valid |-> uxp_tx_host_send.src == SRC_HOST && uxp_tx_host_send.bytes != '0);

  a_local_path_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_local_send_valid |-> !(uxp_tx_local_send.src == SRC_HOST &&
        uxp_tx_local_send.bytes != '0));

  // A local send waits only for room in the local queue, never for the host queue's.
  a_local_never_waits_for_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    uxp_tx_local_send_valid && (u_sendq.local_count != 4'(u_sendq.DEPTH)) &&
        (u_sendq.local_fetch_count != 4'(u_sendq.DEPTH)) |-> tx_uxp_local_send_ready);

  // no transfer in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tx_tvalid && !tx_scr_rd_valid &&
      !tx_dma_rd_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule
