// Proof harness for the DMA read issuer: read IDs and reorder-buffer blocks
module erm_dma_rd_issue_prop
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        item_valid,
    input rd_item_t                    item,
    input qpos_t      [RD_CLIENTS-1:0] block_tail,
    input logic       [RD_CLIENTS-1:0] release_valid,
    input rob_block_t [RD_CLIENTS-1:0] release_block,
    input logic                        id_release_valid,
    input logic       [   RD_ID_W-1:0] id_release_id,
    input logic                        m_axi_arready
);

  // only IDs and blocks are checked here
  // verilator lint_off UNUSEDSIGNAL
  logic                          item_ready;
  logic         [RD_CLIENTS-1:0] block_push;
  rob_block_t                    block_pushed;
  logic                          id_write_valid;
  logic         [   RD_ID_W-1:0] id_write_id;
  rd_id_entry_t                  id_write_entry;
  logic         [  AXI_ID_W-1:0] m_axi_arid;
  addr_t                         m_axi_araddr;
  logic         [ AXI_LEN_W-1:0] m_axi_arlen;
  logic         [           2:0] m_axi_arsize;
  logic         [           1:0] m_axi_arburst;
  logic                          m_axi_arvalid;
  // no context aborts here, so no synthetic burst is issued
  logic                          synth_valid;
  synth_burst_t                  synth_burst;
  // verilator lint_on UNUSEDSIGNAL

  erm_dma_rd_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item            (item),
      .ctx_keys        ('0),
      .block_tail      (block_tail),
      .block_push      (block_push),
      .block_pushed    (block_pushed),
      .release_valid   (release_valid),
      .release_block   (release_block),
      .id_release_valid(id_release_valid),
      .id_release_id   (id_release_id),
      .id_write_valid  (id_write_valid),
      .id_write_id     (id_write_id),
      .id_write_entry  (id_write_entry),
      .synth_valid     (synth_valid),
      .synth_ready     (1'b1),
      .synth_burst     (synth_burst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  logic ar_fire;
  assign ar_fire = m_axi_arvalid && m_axi_arready;

  // shadow of IDs and blocks in use
  logic     [AXI_MAX_READS-1:0] id_issued_q;
  logic     [AXI_MAX_READS-1:0] id_on_bus_q;
  logic     [   ROB_BLOCKS-1:0] block_held_q;
  logic                         item_wait_q;
  rd_item_t                     item_held_q;

  // Requester and R path contract. An item holds until taken and asks for at
  // least one line. A client gives back only a block it holds, never one that
  // another client gives back in the same cycle, and the R path gives back an
  // ID only after its burst went out.
  always_comb begin
    if (rst_n) begin
      if (item_wait_q) assume (item_valid && item == item_held_q);
      if (item_valid) assume (item.lines != '0 && item.client != 2'd3);
      if (id_release_valid) assume (id_on_bus_q[id_release_id]);
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) assume (block_held_q[release_block[c]]);
        for (int d = c + 1; d < RD_CLIENTS; d++) begin
          if (release_valid[c] && release_valid[d]) assume (release_block[c] != release_block[d]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_issued_q  <= '0;
      id_on_bus_q  <= '0;
      block_held_q <= '0;
      item_wait_q  <= 1'b0;
      item_held_q  <= '0;
    end else begin
      item_wait_q <= item_valid && !item_ready;
      item_held_q <= item;
      if (id_write_valid) begin
        id_issued_q[id_write_id] <= 1'b1;
      end
      if (ar_fire) begin
        id_on_bus_q[m_axi_arid[RD_ID_W-1:0]] <= 1'b1;
      end
      if (id_release_valid) begin
        id_issued_q[id_release_id] <= 1'b0;
        id_on_bus_q[id_release_id] <= 1'b0;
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
  assert property (@(posedge clk) disable iff (!rst_n) !id_write_valid || !id_issued_q[id_write_id]);

  a_id_free_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ar_fire || (id_issued_q[m_axi_arid[RD_ID_W-1:0]] && !id_on_bus_q[m_axi_arid[RD_ID_W-1:0]]));

  a_id_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_arvalid || m_axi_arid[AXI_ID_W-1:RD_ID_W] == '0);

  // blocks
  a_block_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) (block_push & (block_push - 1'b1)) == '0);

  a_block_free_at_push :
  assert property (@(posedge clk) disable iff (!rst_n) block_push == '0 || !block_held_q[block_pushed]);

  // reachability
  c_all_ids :
  cover property (@(posedge clk) disable iff (!rst_n) id_issued_q == '1 && id_release_valid);

  c_all_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) block_held_q == '1 && block_push == '0 &&
      release_valid != '0);

endmodule
