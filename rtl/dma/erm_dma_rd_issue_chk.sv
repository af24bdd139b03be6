// Assertions of the AR issuer: a read ID and a buffer block serve one burst at a time
module erm_dma_rd_issue_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          id_write_valid,
    input logic         [   RD_ID_W-1:0] id_write_id,
    input logic                          id_release_valid,
    input logic         [   RD_ID_W-1:0] id_release_id,
    input logic                          m_axi_arvalid,
    input logic                          m_axi_arready,
    input logic         [  AXI_ID_W-1:0] m_axi_arid,
    input logic                          synth_valid,
    input logic                          synth_ready,
    input synth_burst_t                  synth_burst,
    input logic         [RD_CLIENTS-1:0] block_push,
    input rob_block_t                    block_pushed,
    input logic         [RD_CLIENTS-1:0] release_valid,
    input rob_block_t   [RD_CLIENTS-1:0] release_block
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic ar_fire;
  assign ar_fire = m_axi_arvalid && m_axi_arready;

  // IDs taken by a burst, IDs on the bus, and blocks held by a client
  logic [AXI_MAX_READS-1:0] id_issued_q;
  logic [AXI_MAX_READS-1:0] id_on_bus_q;
  logic [AXI_MAX_READS-1:0] id_synth_q;
  logic [   ROB_BLOCKS-1:0] block_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_issued_q  <= '0;
      id_on_bus_q  <= '0;
      id_synth_q   <= '0;
      block_held_q <= '0;
    end else begin
      if (id_write_valid) begin
        id_issued_q[id_write_id] <= 1'b1;
      end
      if (ar_fire) begin
        id_on_bus_q[m_axi_arid[RD_ID_W-1:0]] <= 1'b1;
      end
      if (synth_valid && synth_ready) begin
        id_synth_q[synth_burst.id] <= 1'b1;
      end
      if (id_release_valid) begin
        id_issued_q[id_release_id] <= 1'b0;
        id_on_bus_q[id_release_id] <= 1'b0;
        id_synth_q[id_release_id]  <= 1'b0;
      end
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) begin
          block_held_q[release_block[c]] <= 1'b0;
        end
      end
      if (block_push != '0) begin
        block_held_q[block_pushed] <= 1'b1;
      end
    end
  end

  // IDs
  a_id_free_at_issue :
  assert property (id_write_valid |-> !id_issued_q[id_write_id]);

  a_id_once_on_bus :
  assert property (ar_fire |-> id_issued_q[m_axi_arid[RD_ID_W-1:0]] &&
      !id_on_bus_q[m_axi_arid[RD_ID_W-1:0]]);

  a_id_width :
  assert property (m_axi_arvalid |-> m_axi_arid[AXI_ID_W-1:RD_ID_W] == '0);

  // a burst of an aborting context goes to the R path instead of the bus, with the ID it
  // takes in the same cycle
  a_synth_not_on_bus :
  assert property (synth_valid && synth_ready |-> id_write_valid &&
      id_write_id == synth_burst.id && !id_on_bus_q[synth_burst.id] &&
      !id_synth_q[synth_burst.id]);

  a_release_on_bus :
  assert property (id_release_valid |-> id_on_bus_q[id_release_id] || id_synth_q[id_release_id]);

  // blocks
  a_block_one_client :
  assert property ($onehot0(block_push));

  a_block_free_at_push :
  assert property (block_push != '0 |-> !block_held_q[block_pushed]);

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client
    a_release_held :
    assert property (release_valid[c] |-> block_held_q[release_block[c]]);
  end

endmodule
