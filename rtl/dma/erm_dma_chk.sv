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
    input rob_addr_t                   response_rob_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    input line_t                         m_axi_rdata,
    input logic                          issue_response_id_write_valid,
    input logic         [   RD_ID_W-1:0] issue_response_id_write_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_id_entry_t                  issue_response_id_write_entry,
    input rd_item_t                      request_issue_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          response_issue_id_release_valid,
    input logic         [   RD_ID_W-1:0] response_issue_id_release_id,
    input logic         [RD_CLIENTS-1:0] request_reader_grant,
    input logic         [RD_CLIENTS-1:0] reader_path_valid,
    input logic         [RD_CLIENTS-1:0] path_reader_ready,
    input line_t        [RD_CLIENTS-1:0] reader_path_data,
    input logic         [RD_CLIENTS-1:0] reader_path_last,
    input logic         [RD_CLIENTS-1:0] reader_path_err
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
  // completion entries share the last write ID, with several outstanding
  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awid) < AXI_MAX_WRITES && (!write_busy_q[m_axi_awid[WR_ID_W-1:0]] ||
      32'(m_axi_awid) == AXI_MAX_WRITES - 1));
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

  // A read ID is taken at issue and given back by the R path once the last beat of its burst,
  // real or synthetic, has passed. In between it names exactly one burst on the bus.
  logic [AXI_MAX_READS-1:0] id_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_held_q <= '0;
    end else begin
      if (response_issue_id_release_valid) begin
        id_held_q[response_issue_id_release_id] <= 1'b0;
      end
      if (issue_response_id_write_valid) begin
        id_held_q[issue_response_id_write_id] <= 1'b1;
      end
    end
  end

  a_id_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_response_id_write_valid |-> !id_held_q[issue_response_id_write_id]);
  a_ar_id_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> id_held_q[m_axi_arid[RD_ID_W-1:0]]);
  a_id_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_issue_id_release_valid |-> id_held_q[response_issue_id_release_id] &&
      !read_busy_q[response_issue_id_release_id]);

  // Each reader hands out its client's lines in request order. R beats are kept by client and
  // line address, because bursts of different IDs come back in any order, and every line that
  // leaves a reader without an error flag must carry the data of a beat of that line. Any kept
  // beat of the line may match, because beats of a burst that ended in an error or of a dropped
  // request never leave a reader and stay behind under the same key.
  typedef struct {
    line_addr_t line;
    req_lines_t lines;
  } expect_t;

  expect_t                    expect_q    [   RD_CLIENTS]   [$];
  req_lines_t                 expect_pos_q[   RD_CLIENTS];
  line_t                      beat_data_q [longint unsigned][$];
  rd_client_e                 id_client_q [AXI_MAX_READS];
  line_addr_t                 id_line_q   [AXI_MAX_READS];
  logic       [AXI_LEN_W-1:0] id_beat_q   [AXI_MAX_READS];

  function automatic longint unsigned beat_key(int unsigned client, line_addr_t line);
    return {2'(client), 62'(line)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        expect_q[c].delete();
        expect_pos_q[c] <= '0;
      end
      beat_data_q.delete();
      for (int unsigned i = 0; i < AXI_MAX_READS; i++) begin
        id_beat_q[i] <= '0;
      end
    end else begin
      if (issue_response_id_write_valid) begin
        id_client_q[issue_response_id_write_id] <= issue_response_id_write_entry.client;
        id_line_q[issue_response_id_write_id]   <= issue_response_id_write_entry.line;
        id_beat_q[issue_response_id_write_id]   <= '0;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        logic [RD_ID_W-1:0] id;
        longint unsigned key;
        id  = m_axi_rid[RD_ID_W-1:0];
        key = beat_key(id_client_q[id], id_line_q[id] + LINE_ADDR_W'(id_beat_q[id]));
        beat_data_q[key].push_back(m_axi_rdata);
        id_beat_q[id] <= id_beat_q[id] + 1'b1;
      end
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        if (request_reader_grant[c]) begin
          expect_t request;
          request.line  = request_issue_item.line;
          request.lines = request_issue_item.lines;
          expect_q[c].push_back(request);
        end
        if (reader_path_valid[c] && path_reader_ready[c]) begin
          a_read_requested :
          assert (expect_q[c].size() != 0)
          else $error("client %0d line out without a request", c);
          if (expect_q[c].size() != 0) begin
            line_addr_t line;
            longint unsigned key;
            logic found;
            int match;
            line  = expect_q[c][0].line + LINE_ADDR_W'(expect_pos_q[c]);
            key   = beat_key(c, line);
            found = beat_data_q.exists(key) && beat_data_q[key].size() != 0;
            match = -1;
            if (found) begin
              for (int i = 0; i < beat_data_q[key].size(); i++) begin
                if (match < 0 && beat_data_q[key][i] == reader_path_data[c]) begin
                  match = i;
                end
              end
            end
            a_read_last :
            assert (reader_path_last[c] == (expect_pos_q[c] == expect_q[c][0].lines - 1'b1))
            else
              $error(
                  "client %0d line %0d of %0d out with last %0b",
                  c,
                  expect_pos_q[c],
                  expect_q[c][0].lines,
                  reader_path_last[c]
              );
            if (!reader_path_err[c]) begin
              a_read_data :
              assert (match >= 0)
              else $error("client %0d line 0x%0h out with data of another line", c, line);
            end
            if (match >= 0) begin
              beat_data_q[key].delete(match);
              if (beat_data_q[key].size() == 0) begin
                beat_data_q.delete(key);
              end
            end else if (found) begin
              void'(beat_data_q[key].pop_front());
              if (beat_data_q[key].size() == 0) begin
                beat_data_q.delete(key);
              end
            end
            if (reader_path_last[c]) begin
              void'(expect_q[c].pop_front());
              expect_pos_q[c] <= '0;
            end else begin
              expect_pos_q[c] <= expect_pos_q[c] + 1'b1;
            end
          end
        end
      end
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
