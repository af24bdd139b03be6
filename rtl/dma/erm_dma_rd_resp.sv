// R channel path. Every outstanding read ID remembers its client, the blocks it was given and
// where they sit in the client's block queue. Each beat is written to its line of the reorder
// buffer two cycles after it arrives, and the client's fill level for that block moves on in
// the same cycle. The last beat of a burst frees the ID.
module erm_dma_rd_resp
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // IDs above AXI_MAX_READS - 1 are never issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_t                m_axi_rdata,
    // Host read errors have no report path, so the returned data is delivered as is.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [         1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

    input logic                       id_write_valid,
    input logic         [RD_ID_W-1:0] id_write_id,
    input rd_id_entry_t               id_write_entry,

    output logic      rob_wr_valid,
    output logic      rob_wr_bank,
    output rob_addr_t rob_wr_addr,
    output line_t     rob_wr_data,

    output logic     [RD_CLIENTS-1:0] fill_valid,
    output qpos_t                     fill_qpos,
    output logic     [  ROB_SLOT_W:0] fill_level,
    output logic                      arrive_valid,
    output tx_slot_t                  arrive_slot,

    output logic               id_release_valid,
    output logic [RD_ID_W-1:0] id_release_id
);

  rd_id_entry_t                     id_table_q   [AXI_MAX_READS];
  logic         [BURST_LINES_W-1:0] beat_q       [AXI_MAX_READS];
  logic                             ready_q;

  logic                             r_valid_q1;
  logic         [      RD_ID_W-1:0] r_id_q1;
  line_t                            r_data_q1;
  logic                             r_last_q1;

  rd_id_entry_t                     entry;
  logic         [BURST_LINES_W-1:0] beat;
  logic         [BURST_LINES_W-2:0] position;
  logic         [              1:0] block_index;
  rob_slot_t                        slot;

  logic                             w_valid_q2;
  logic                             w_last_q2;
  logic         [      RD_ID_W-1:0] w_id_q2;
  rd_client_e                       w_client_q2;
  qpos_t                            w_qpos_q2;
  rob_slot_t                        w_slot_q2;
  rob_block_t                       w_block_q2;
  tx_slot_t                         w_tx_slot_q2;
  line_t                            w_data_q2;

  // R never stalls once out of reset, because every read had its lines reserved.
  assign m_axi_rready = ready_q;

  // lookup
  assign entry = id_table_q[r_id_q1];
  assign beat = beat_q[r_id_q1];
  // a burst never runs past its 4 KiB page, so slot and beat stay below 32 together
  assign position = (BURST_LINES_W - 1)'(entry.first_slot) + (BURST_LINES_W - 1)'(beat);
  assign block_index = position[ROB_SLOT_W+:2];
  assign slot = position[ROB_SLOT_W-1:0];

  // ID table
  always_ff @(posedge clk) begin
    if (id_write_valid) begin
      id_table_q[id_write_id] <= id_write_entry;
    end
  end

  // beat counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < AXI_MAX_READS; i++) begin
        beat_q[i] <= '0;
      end
    end else if (r_valid_q1) begin
      beat_q[r_id_q1] <= r_last_q1 ? '0 : beat + 1'b1;
    end
  end

  // control stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      r_valid_q1 <= 1'b0;
      w_valid_q2 <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      r_valid_q1 <= m_axi_rvalid && m_axi_rready;
      w_valid_q2 <= r_valid_q1;
    end
  end

  // data stages
  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id_q1   <= m_axi_rid[RD_ID_W-1:0];
      r_data_q1 <= m_axi_rdata;
      r_last_q1 <= m_axi_rlast;
    end
    if (r_valid_q1) begin
      w_last_q2    <= r_last_q1;
      w_id_q2      <= r_id_q1;
      w_client_q2  <= entry.client;
      w_qpos_q2    <= entry.qpos + QPOS_W'(block_index);
      w_slot_q2    <= slot;
      w_block_q2   <= entry.blocks[block_index];
      w_tx_slot_q2 <= entry.tx_slot;
      w_data_q2    <= r_data_q1;
    end
  end

  // buffer write and arrival
  assign rob_wr_valid = w_valid_q2;
  assign rob_wr_bank  = w_slot_q2[0];
  assign rob_wr_addr  = {w_block_q2, w_slot_q2[ROB_SLOT_W-1:1]};
  assign rob_wr_data  = w_data_q2;

  always_comb begin
    fill_valid = '0;
    fill_valid[w_client_q2] = w_valid_q2;
  end

  assign fill_qpos = w_qpos_q2;
  assign fill_level = {1'b0, w_slot_q2} + 1'b1;
  assign arrive_valid = w_valid_q2 && (w_client_q2 == RDC_TX);
  assign arrive_slot = w_tx_slot_q2;
  assign id_release_valid = w_valid_q2 && w_last_q2;
  assign id_release_id = w_id_q2;

endmodule
