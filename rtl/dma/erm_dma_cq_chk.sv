// Completion hand-off: the last beat of every completion burst reaches its AXI W handshake
// within a fixed number of cycles after the completion writer hands the burst over, not
// counting cycles in which the host stalls AW or W or the burst waits for one of the four
// places of completion bursts to be answered
module erm_dma_cq_chk #(
    parameter int unsigned HANDOFF_CYCLES = 56
) (
    input logic clk,
    input logic rst_n,

    input logic cq_dma_wr_valid,
    input logic dma_cq_wr_ready,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic cap_wait,

    // write hub: a beat into the W register, and whether it is an entry
    input logic w_reg_take,
    input logic cq_beat_take
);

  localparam int unsigned TIME_W = 16;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [TIME_W-1:0] time_t;

  time_t           now_q;
  time_t           stamp_q   [DEPTH];
  logic  [PTR_W:0] head_q;
  logic  [PTR_W:0] tail_q;
  logic            stalled;
  logic            handed;
  logic            cq_w_fire;
  logic            cq_w_last;
  time_t           waited;

  // cycles in which the host holds AW or W, or completions wait for their places, do not count
  assign stalled = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) || cap_wait;
  assign handed = cq_dma_wr_valid && dma_cq_wr_ready;
  assign waited = now_q - stamp_q[head_q[PTR_W-1:0]];
  assign cq_w_last = cq_w_fire && m_axi_wlast;

  // completion beats on W
  erm_dma_cq_beat_track u_beats (
      .clk         (clk),
      .rst_n       (rst_n),
      .w_reg_take  (w_reg_take),
      .cq_beat_take(cq_beat_take),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .cq_w_fire   (cq_w_fire)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q  <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      now_q <= now_q + TIME_W'(!stalled);
      if (handed) begin
        stamp_q[tail_q[PTR_W-1:0]] <= now_q;
        tail_q <= tail_q + 1'b1;
      end
      if (cq_w_last) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  a_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q - head_q) <= (PTR_W + 1)'(DEPTH));
  a_burst_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cq_w_fire |-> head_q != tail_q);
  a_handoff_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_w_last |-> waited <= TIME_W'(HANDOFF_CYCLES))
  else
    $error(
        "completion burst's last beat on W %0d cycles after its hand-off, bound %0d",
        $sampled(
            waited
        ),
        HANDOFF_CYCLES
    );

endmodule
