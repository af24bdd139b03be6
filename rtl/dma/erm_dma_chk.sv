// Assertions of the DMA engine ports and reorder-buffer ownership
module erm_dma_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [ AXI_ID_W-1:0] m_axi_awid,
    input addr_t                 m_axi_awaddr,
    input logic  [AXI_LEN_W-1:0] m_axi_awlen,
    input logic  [          2:0] m_axi_awsize,
    input logic  [          1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input line_t                 m_axi_wdata,
    input keep_t                 m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    // the top ID bits are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [ AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic  [ AXI_ID_W-1:0] m_axi_arid,
    input addr_t                 m_axi_araddr,
    input logic  [AXI_LEN_W-1:0] m_axi_arlen,
    input logic  [          2:0] m_axi_arsize,
    input logic  [          1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [ AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    input logic             sq_dma_fetch_valid,
    input logic             dma_sq_fetch_ready,
    input erm_fetch_req_t   sq_dma_fetch,
    input logic             dma_sq_beat_valid,
    input logic             sq_dma_beat_ready,
    input erm_fetch_beat_t  dma_sq_beat,
    input logic             seq_dma_load_valid,
    input logic             dma_seq_load_ready,
    input erm_load_req_t    seq_dma_load,
    input logic             dma_scr_wr_valid,
    input logic             scr_dma_wr_ready,
    input erm_scr_wr_t      dma_scr_wr,
    input logic             seq_dma_wb_valid,
    input logic             dma_seq_wb_ready,
    input erm_wb_req_t      seq_dma_wb,
    input logic             dma_scr_rd_valid,
    input logic             scr_dma_rd_ready,
    input erm_scr_addr_t    dma_scr_rd_addr,
    input logic             tx_dma_rd_valid,
    input logic             dma_tx_rd_ready,
    input erm_txrd_req_t    tx_dma_rd,
    input logic             dma_tx_beat_valid,
    input logic             tx_dma_beat_ready,
    input erm_txrd_beat_t   dma_tx_beat,
    input logic             cmb_dma_hostwr_valid,
    input logic             dma_cmb_hostwr_ready,
    input erm_hostwr_beat_t cmb_dma_hostwr,
    input logic             cq_dma_wr_valid,
    input logic             dma_cq_wr_ready,
    input erm_cplwr_req_t   cq_dma_wr,

    input logic       [RD_CLIENTS-1:0] issue_reader_block_push,
    input rob_block_t                  issue_reader_block,
    input logic       [RD_CLIENTS-1:0] reader_all_release_valid,
    input rob_block_t [RD_CLIENTS-1:0] reader_issue_release_block,
    input logic                        response_rob_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rob_addr_t                   response_rob_wr_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned MAX_BYTES = 16384;

  logic        [    ROB_BLOCKS-1:0] owned_q;
  rd_client_e                       owner_q      [ROB_BLOCKS];
  logic        [ AXI_MAX_READS-1:0] read_busy_q;
  logic        [AXI_MAX_WRITES-1:0] write_busy_q;
  int unsigned                      reads_q;
  int unsigned                      writes_q;

  // AXI handshakes
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // bursts: line beats, INCR, up to 32 beats, inside one 4 KiB page
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == AXI_SIZE_LINE && m_axi_arburst == AXI_BURST_INCR &&
      32'(m_axi_arlen) < AXI_MAX_BEATS && m_axi_araddr[BYTE_OFF_W-1:0] == '0 &&
      13'(m_axi_araddr[11:0]) + 13'((32'(m_axi_arlen) + 1) * LINE_BYTES) <= 13'(HOST_PAGE_BYTES));
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == AXI_SIZE_LINE && m_axi_awburst == AXI_BURST_INCR &&
      32'(m_axi_awlen) < AXI_MAX_BEATS && m_axi_awaddr[BYTE_OFF_W-1:0] == '0 &&
      13'(m_axi_awaddr[11:0]) + 13'((32'(m_axi_awlen) + 1) * LINE_BYTES) <= 13'(HOST_PAGE_BYTES));

  // one ID per outstanding burst, and the outstanding limits
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 32'(m_axi_arid) < AXI_MAX_READS && !read_busy_q[m_axi_arid[RD_ID_W-1:0]]);
  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awid) < AXI_MAX_WRITES && !write_busy_q[m_axi_awid[WR_ID_W-1:0]]);
  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= AXI_MAX_READS);
  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= AXI_MAX_WRITES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
      reads_q      <= 0;
      writes_q     <= 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_busy_q[m_axi_arid[RD_ID_W-1:0]] <= 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        read_busy_q[m_axi_rid[RD_ID_W-1:0]] <= 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_busy_q[m_axi_awid[WR_ID_W-1:0]] <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        write_busy_q[m_axi_bid[WR_ID_W-1:0]] <= 1'b0;
      end
      reads_q <= reads_q + 32'(m_axi_arvalid && m_axi_arready) -
          32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_q <= writes_q + 32'(m_axi_awvalid && m_axi_awready) -
          32'(m_axi_bvalid && m_axi_bready);
    end
  end

  // client handshakes, in both directions
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_dma_fetch_valid && !dma_sq_fetch_ready |=> sq_dma_fetch_valid && $stable(
      sq_dma_fetch
  ));
  a_sq_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_sq_beat_valid && !sq_dma_beat_ready |=> dma_sq_beat_valid && $stable(
      dma_sq_beat
  ));
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_load_valid && !dma_seq_load_ready |=> seq_dma_load_valid && $stable(
      seq_dma_load
  ));
  a_scr_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_scr_wr_valid && !scr_dma_wr_ready |=> dma_scr_wr_valid && $stable(
      dma_scr_wr
  ));
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_wb_valid && !dma_seq_wb_ready |=> seq_dma_wb_valid && $stable(
      seq_dma_wb
  ));
  a_scr_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_scr_rd_valid && !scr_dma_rd_ready |=> dma_scr_rd_valid && $stable(
      dma_scr_rd_addr
  ));
  a_txrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_dma_rd_valid && !dma_tx_rd_ready |=> tx_dma_rd_valid && $stable(
      tx_dma_rd
  ));
  a_tx_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tx_beat_valid && !tx_dma_beat_ready |=> dma_tx_beat_valid && $stable(
      dma_tx_beat
  ));
  a_hostwr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmb_dma_hostwr_valid && !dma_cmb_hostwr_ready |=>
      cmb_dma_hostwr_valid && $stable(
      cmb_dma_hostwr
  ));
  a_cq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_valid && !dma_cq_wr_ready |=> cq_dma_wr_valid && $stable(
      cq_dma_wr
  ));

  // request sizes the engine is built for
  a_fetch_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_dma_fetch_valid |-> sq_dma_fetch.addr[5:0] == '0 && sq_dma_fetch.bytes[5:0] == '0 &&
      sq_dma_fetch.bytes != '0 && 32'(sq_dma_fetch.bytes) <= SQ_BATCH_BYTES);
  a_load_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_load_valid |-> seq_dma_load.bytes != '0 && 32'(seq_dma_load.bytes) <= MAX_BYTES);
  a_txrd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_dma_rd_valid |-> tx_dma_rd.bytes != '0 && 32'(tx_dma_rd.bytes) <= MAX_BYTES);
  a_wb_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_wb_valid |-> seq_dma_wb.bytes != '0 && 32'(seq_dma_wb.bytes) <= MAX_BYTES);
  a_cq_align :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_dma_wr_valid |-> cq_dma_wr.addr[3:0] == '0);

  // every buffer block has at most one owner, and R data lands only in owned blocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        if (reader_all_release_valid[c]) begin
          a_release_owned :
          assert (owned_q[reader_issue_release_block[c]] &&
                  owner_q[reader_issue_release_block[c]] == rd_client_e'(c))
          else
            $error(
                "block %0d released by client %0d without owning it",
                reader_issue_release_block[c],
                c
            );
          owned_q[reader_issue_release_block[c]] <= 1'b0;
        end
      end
      if (issue_reader_block_push != '0) begin
        a_take_free :
        assert (!owned_q[issue_reader_block] && $onehot(issue_reader_block_push))
        else $error("block %0d taken while owned", issue_reader_block);
        owned_q[issue_reader_block] <= 1'b1;
        for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
          if (issue_reader_block_push[c]) begin
            owner_q[issue_reader_block] <= rd_client_e'(c);
          end
        end
      end
      if (response_rob_wr_valid) begin
        a_write_owned :
        assert (owned_q[response_rob_wr_addr[ROB_BANK_ADDR_W-1-:ROB_BLOCK_W]])
        else
          $error(
              "R data written to free block %0d",
              response_rob_wr_addr[ROB_BANK_ADDR_W-1-:ROB_BLOCK_W]
          );
      end
    end
  end

endmodule
