// Write channel hub. The three write clients get AW bursts round robin, each with the lowest
// free write ID, and W beats then follow the AW order. A write response goes back to the
// client that owns the ID, with the retire slot the client gave for that burst and the
// burst's address and response.
module erm_dma_wr
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic  [ AXI_ID_W-1:0] m_axi_awid,
    output addr_t                 m_axi_awaddr,
    output logic  [AXI_LEN_W-1:0] m_axi_awlen,
    output logic  [          2:0] m_axi_awsize,
    output logic  [          1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output line_t                 m_axi_wdata,
    output keep_t                 m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    // IDs above AXI_MAX_WRITES - 1 are never issued
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [ AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [          1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    input  logic        [WR_CLIENTS-1:0] aw_valid,
    input  wr_burst_t   [WR_CLIENTS-1:0] aw_burst,
    input  retire_idx_t [WR_CLIENTS-1:0] aw_idx,
    output logic        [WR_CLIENTS-1:0] aw_ready,

    input  logic     [WR_CLIENTS-1:0] w_valid,
    input  wr_beat_t [WR_CLIENTS-1:0] w_beat,
    output logic     [WR_CLIENTS-1:0] w_ready,

    output logic        [WR_CLIENTS-1:0] b_valid,
    output retire_idx_t                  b_idx,
    output wr_resp_t                     b_resp
);

  typedef struct packed {
    logic [WR_ID_W-1:0]   id;
    line_addr_t           line;
    logic [AXI_LEN_W-1:0] len;
  } aw_t;

  wr_client_e                           owner_q      [AXI_MAX_WRITES];
  retire_idx_t                          slot_q       [AXI_MAX_WRITES];
  line_addr_t                           line_q       [AXI_MAX_WRITES];
  logic        [    AXI_MAX_WRITES-1:0] id_free_q;
  logic                                 ready_q;

  logic        [        WR_CLIENTS-1:0] arb_gnt;
  logic        [$clog2(WR_CLIENTS)-1:0] arb_idx;
  logic                                 arb_valid;
  logic                                 can_issue;
  logic                                 issue;
  logic                                 aw_reg_ready;
  wr_client_e                           arb_client;
  wr_burst_t                            arb_burst;
  retire_idx_t                          arb_slot;
  aw_t                                  aw_in;
  aw_t                                  aw_out;

  logic                                 id_found;
  logic        [    AXI_MAX_WRITES-1:0] id_onehot;
  logic        [           WR_ID_W-1:0] id_index;
  logic        [    AXI_MAX_WRITES-1:0] id_set;

  logic                                 order_ready;
  logic                                 order_valid;
  wr_client_e                           order_head;
  logic                                 w_sel_valid;
  wr_beat_t                             w_sel;
  logic                                 w_reg_ready;
  wr_beat_t                             w_out;

  logic                                 b_valid_q1;
  logic        [           WR_ID_W-1:0] b_id_q1;
  logic        [                   1:0] b_resp_q1;

  // AW arbitration
  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_rr_arb #(
      .N(WR_CLIENTS)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (aw_valid),
      .gnt_accept(issue),
      .gnt       (arb_gnt),
      .gnt_idx   (arb_idx),
      .gnt_valid (arb_valid)
  );

  erm_dma_find_first #(
      .N(AXI_MAX_WRITES)
  ) u_id_first (
      .map   (id_free_q),
      .found (id_found),
      .onehot(id_onehot),
      .index (id_index)
  );

  assign can_issue = id_found && order_ready && aw_reg_ready;
  assign issue = arb_valid && can_issue;
  assign aw_ready = can_issue ? arb_gnt : '0;

  assign aw_in.id = id_index;
  assign arb_client = wr_client_e'(arb_idx);
  assign arb_burst = (arb_client == WRC_HOST) ? aw_burst[WRC_HOST] :
      (arb_client == WRC_CQ) ? aw_burst[WRC_CQ] : aw_burst[WRC_WB];
  assign arb_slot = (arb_client == WRC_HOST) ? aw_idx[WRC_HOST] :
      (arb_client == WRC_CQ) ? aw_idx[WRC_CQ] : aw_idx[WRC_WB];
  assign aw_in.line = arb_burst.line;
  assign aw_in.len = arb_burst.len;

  erm_pipe_reg #(
      .data_t(aw_t)
  ) u_aw_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (aw_reg_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid    = AXI_ID_W'(aw_out.id);
  assign m_axi_awaddr  = {aw_out.line, BYTE_OFF_W'(0)};
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awsize  = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;

  // ID owners
  always_ff @(posedge clk) begin
    if (issue) begin
      owner_q[id_index] <= arb_client;
      slot_q[id_index]  <= arb_slot;
      line_q[id_index]  <= arb_burst.line;
    end
  end

  // W in AW order
  erm_fifo #(
      .data_t(wr_client_e),
      .DEPTH (AXI_MAX_WRITES)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(order_ready),
      .push_data (arb_client),
      .pop_valid (order_valid),
      .pop_ready (w_sel_valid && w_reg_ready && w_sel.last),
      .pop_data  (order_head),
      .fill_count()
  );

  always_comb begin
    w_sel_valid = order_valid && w_valid[WRC_WB];
    w_sel = w_beat[WRC_WB];
    if (order_head == WRC_HOST) begin
      w_sel_valid = order_valid && w_valid[WRC_HOST];
      w_sel = w_beat[WRC_HOST];
    end else if (order_head == WRC_CQ) begin
      w_sel_valid = order_valid && w_valid[WRC_CQ];
      w_sel = w_beat[WRC_CQ];
    end
  end

  assign w_ready[WRC_WB]   = order_valid && w_reg_ready && (order_head == WRC_WB);
  assign w_ready[WRC_HOST] = order_valid && w_reg_ready && (order_head == WRC_HOST);
  assign w_ready[WRC_CQ]   = order_valid && w_reg_ready && (order_head == WRC_CQ);

  erm_pipe_reg #(
      .data_t(wr_beat_t)
  ) u_w_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_sel_valid),
      .in_ready (w_reg_ready),
      .in_data  (w_sel),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

  // B returns to the owner
  assign m_axi_bready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      b_valid_q1 <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      b_valid_q1 <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q1   <= m_axi_bid[WR_ID_W-1:0];
      b_resp_q1 <= m_axi_bresp;
    end
  end

  always_comb begin
    b_valid = '0;
    b_valid[owner_q[b_id_q1]] = b_valid_q1;
  end
  assign b_idx = slot_q[b_id_q1];
  assign b_resp.err = b_resp_q1[1];
  assign b_resp.decerr = b_resp_q1[0];
  assign b_resp.line = line_q[b_id_q1];

  always_comb begin
    id_set = '0;
    if (b_valid_q1) begin
      id_set[b_id_q1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q <= '1;
    end else begin
      id_free_q <= (id_free_q & ~(issue ? id_onehot : '0)) | id_set;
    end
  end

endmodule
