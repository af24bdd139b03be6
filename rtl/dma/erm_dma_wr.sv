// Write channel hub. A completion burst wins the next AW, and write-back and host-write bursts
// take turns round robin. A data burst is granted only while every granted AW owes at most
// WR_AHEAD_BEATS W beats in total, so a completion burst never waits behind more than one
// whole data burst. Completion bursts share one write ID, whose responses return in order, and
// have four of the 16 outstanding writes to themselves. Each data burst takes the lowest free
// of the other twelve IDs, so neither kind waits for a place held by the other. W beats follow
// the AW order, and a write response goes back to the client that owns the burst with the
// retire slot the client gave.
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

  // The AW grant reaches the W select two cycles later, so two beats of overlap keep
  // back-to-back bursts without a gap on W.
  localparam int unsigned WR_AHEAD_BEATS = 2;
  localparam int unsigned DATA_IDS = 12;
  localparam int unsigned CQ_WRITES = AXI_MAX_WRITES - DATA_IDS;
  localparam int unsigned CQ_WRITES_W = $clog2(CQ_WRITES + 1);
  localparam int unsigned CQ_STREAK = 4;
  localparam int unsigned STREAK_W = $clog2(CQ_STREAK + 1);
  localparam int unsigned DATA_ID_W = $clog2(DATA_IDS);

  // owner tables with a power-of-two depth, of which IDs from DATA_IDS on are never written
  localparam int unsigned DATA_TABLE = 2 ** DATA_ID_W;
  localparam logic [WR_ID_W-1:0] CQ_ID = WR_ID_W'(AXI_MAX_WRITES - 1);
  localparam int unsigned WRITES_W = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned PENDING_W = $clog2(AXI_MAX_WRITES * AXI_MAX_BEATS + 1);

  typedef struct packed {
    logic [WR_ID_W-1:0]   id;
    line_addr_t           line;
    logic [AXI_LEN_W-1:0] len;
  } aw_t;

  // the client both encoded, for the W pick, and one-hot, for the client's beat ready
  typedef struct packed {
    wr_client_e            client;
    logic [WR_CLIENTS-1:0] turn;
    logic                  narrow;
  } order_t;

  wr_client_e                    owner_q        [  DATA_TABLE];
  retire_idx_t                   slot_q         [  DATA_TABLE];
  line_addr_t                    line_q         [  DATA_TABLE];
  line_addr_t                    cq_line_q      [RETIRE_DEPTH];
  logic        [   DATA_IDS-1:0] id_free_q;
  logic        [   WRITES_W-1:0] writes_q;
  logic        [CQ_WRITES_W-1:0] cq_writes_q;
  logic        [  PENDING_W-1:0] pending_q;
  retire_idx_t                   cq_resp_idx_q;
  logic                          ready_q;
  logic        [   STREAK_W-1:0] cq_streak_q;

  // data arbitration
  logic        [            1:0] data_req;
  logic        [            1:0] data_gnt;
  logic                          data_gnt_idx;
  logic                          data_gnt_valid;
  logic                          id_found;
  logic        [   DATA_IDS-1:0] id_onehot;
  logic        [  DATA_ID_W-1:0] id_index;
  logic        [   DATA_IDS-1:0] id_set;

  logic                          room;
  logic                          cq_ready;
  logic                          data_ready;
  logic                          cq_yield;
  logic                          cq_issue;
  logic                          data_can_issue;
  logic                          data_issue;
  logic                          issue;
  logic                          aw_reg_ready;
  wr_client_e                    issue_client;
  wr_burst_t                     issue_burst;
  aw_t                           aw_in;
  aw_t                           aw_out;

  logic                          order_ready;
  logic                          order_valid;
  wr_client_e                    order_head;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          order_narrow;
  /* verilator lint_on UNUSEDSIGNAL */
  order_t                        order_in;
  order_t                        order_out;
  logic                          w_sel_valid;
  wr_beat_t                      w_sel;
  logic                          w_reg_ready;
  logic                          w_take;
  wr_beat_t                      w_out;


  logic                          b_valid_q1;
  logic        [    WR_ID_W-1:0] b_id_q1;
  logic        [            1:0] b_resp_q1;
  logic                          b_cq;
  logic        [  DATA_ID_W-1:0] b_data_id;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // AW grant, completion bursts first. After CQ_STREAK of them in a row, a data burst that
  // could go now takes its turn, so a stream of completions cannot hold write-backs back. A
  // completion burst that waits for one of its own places does not hold data bursts.
  assign room = order_ready && aw_reg_ready;
  assign data_req = {aw_valid[WRC_HOST], aw_valid[WRC_WB]};
  assign data_ready = room && id_found && (pending_q <= PENDING_W'(WR_AHEAD_BEATS));
  assign cq_ready = aw_valid[WRC_CQ] && (cq_writes_q != CQ_WRITES_W'(CQ_WRITES));
  assign cq_yield = data_gnt_valid && data_ready && (cq_streak_q == STREAK_W'(CQ_STREAK));
  assign cq_issue = cq_ready && room && !cq_yield;
  assign data_can_issue = data_ready && (!cq_ready || cq_yield);
  assign data_issue = data_gnt_valid && data_can_issue;
  assign issue = cq_issue || data_issue;

  erm_rr_arb #(
      .N(2)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (data_req),
      .gnt_accept(data_issue),
      .gnt       (data_gnt),
      .gnt_idx   (data_gnt_idx),
      .gnt_valid (data_gnt_valid)
  );

  erm_dma_find_first #(
      .N(DATA_IDS)
  ) u_id_first (
      .map   (id_free_q),
      .found (id_found),
      .onehot(id_onehot),
      .index (id_index)
  );

  assign aw_ready[WRC_CQ] = cq_issue;
  assign aw_ready[WRC_WB] = data_can_issue && data_gnt[0];
  assign aw_ready[WRC_HOST] = data_can_issue && data_gnt[1];

  assign issue_client = cq_issue ? WRC_CQ : (data_gnt_idx ? WRC_HOST : WRC_WB);
  assign issue_burst = cq_issue ? aw_burst[WRC_CQ] :
      (data_gnt_idx ? aw_burst[WRC_HOST] : aw_burst[WRC_WB]);

  assign aw_in.id = cq_issue ? CQ_ID : WR_ID_W'(id_index);
  assign aw_in.line = issue_burst.line;
  assign aw_in.len = issue_burst.len;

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

  // burst owners, by data ID or by the completion retire slot
  always_ff @(posedge clk) begin
    if (data_issue) begin
      owner_q[id_index] <= issue_client;
      slot_q[id_index]  <= data_gnt_idx ? aw_idx[WRC_HOST] : aw_idx[WRC_WB];
      line_q[id_index]  <= issue_burst.line;
    end
    if (cq_issue) begin
      cq_line_q[aw_idx[WRC_CQ]] <= issue_burst.line;
    end
  end

  // W in AW order, with the head in flops, because the completion writer's beat ready
  // follows it
  erm_shift_fifo #(
      .data_t(order_t),
      .DEPTH (AXI_MAX_WRITES)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(order_ready),
      .push_data (order_in),
      .pop_valid (order_valid),
      .pop_ready (w_take && w_sel.last),
      .pop_data  (order_out),
      .fill_count()
  );

  assign order_in.client = issue_client;
  assign order_in.turn = WR_CLIENTS'(1) << issue_client;
  assign order_in.narrow = issue_burst.narrow;
  assign order_head = order_out.client;
  assign order_narrow = order_out.narrow;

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

  assign w_ready = (order_valid && w_reg_ready) ? order_out.turn : '0;
  assign w_take  = w_sel_valid && w_reg_ready;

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

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // beats in flight, and writes without their response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      writes_q    <= '0;
      cq_writes_q <= '0;
      cq_streak_q <= '0;
    end else begin
      if (data_issue) begin
        cq_streak_q <= '0;
      end else if (cq_issue && (cq_streak_q != STREAK_W'(CQ_STREAK))) begin
        cq_streak_q <= cq_streak_q + 1'b1;
      end
      pending_q <= pending_q + (issue ? PENDING_W'(issue_burst.len) + 1'b1 : '0) -
          PENDING_W'(w_take);
      writes_q <= writes_q + WRITES_W'(issue) - WRITES_W'(b_valid_q1);
      cq_writes_q <= cq_writes_q + CQ_WRITES_W'(cq_issue) - CQ_WRITES_W'(b_valid_q1 && b_cq);
    end
  end

  // B returns to the owner
  assign m_axi_bready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      b_valid_q1    <= 1'b0;
      cq_resp_idx_q <= '0;
    end else begin
      ready_q    <= 1'b1;
      b_valid_q1 <= m_axi_bvalid && m_axi_bready;
      if (b_valid_q1 && b_cq) begin
        cq_resp_idx_q <= cq_resp_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q1   <= m_axi_bid[WR_ID_W-1:0];
      b_resp_q1 <= m_axi_bresp;
    end
  end

  // completion responses come in issue order, the same order as the client's retire slots
  assign b_cq = (b_id_q1 == CQ_ID);
  assign b_data_id = DATA_ID_W'(b_id_q1);

  always_comb begin
    b_valid = '0;
    if (b_cq) begin
      b_valid[WRC_CQ] = b_valid_q1;
    end else begin
      b_valid[owner_q[b_data_id]] = b_valid_q1;
    end
  end
  assign b_idx = b_cq ? cq_resp_idx_q : slot_q[b_data_id];
  assign b_resp.err = b_resp_q1[1];
  assign b_resp.decerr = b_resp_q1[0];
  assign b_resp.line = b_cq ? cq_line_q[cq_resp_idx_q] : line_q[b_data_id];

  always_comb begin
    id_set = '0;
    if (b_valid_q1 && !b_cq) begin
      id_set[b_data_id] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q <= '1;
    end else begin
      id_free_q <= (id_free_q & ~(data_issue ? id_onehot : '0)) | id_set;
    end
  end

endmodule
