// End-to-end destroy time of every context of a destroyed communicator, from the later of the
// destroy and the last AXI response of the communicator's bursts to the last beat of the
// burst that carries the context's completion entry on AXI W. The entry is followed by its
// queue and slot through the completion writer, and its burst in order through the write hub.
// With +destroy_stages the stage times of every destroyed context are printed.
module erm_top_destroy_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
#(
    parameter int unsigned DESTROY_BOUND_CYCLES = 512,
    parameter int unsigned WRITER_CYCLES = 80
) (
    input logic clk,
    input logic rst_n,

    input erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys,
    input logic [N_CTX-1:0] dma_seq_ctx_busy,
    input logic comm_all_destroy_valid,
    input comm_id_t comm_all_destroy_comm,
    input cq_id_t ctx_cq[N_CTX],
    input logic [N_CQ-1:0] cq_seq_ready,

    // AXI responses and the context each belongs to
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic wb_aw_valid,
    input ctx_id_t wb_aw_ctx,
    input logic hostwr_aw_valid,
    input ctx_id_t hostwr_aw_ctx,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input rd_id_entry_t read_ids[AXI_MAX_READS],
    input logic wb_resp_valid,
    input ctx_id_t wb_resp_ctx,
    input logic hostwr_resp_valid,
    input ctx_id_t hostwr_resp_ctx,

    // host and transport stalls
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axis_tx_tvalid,
    input logic m_axis_tx_tready,

    // completion accepted for writing, and whether it is a context's
    input logic    accept_write,
    input cq_id_t  accept_cq,
    input ring_idx_t accept_slot,
    input logic    cpl_ctx_valid,
    input ctx_id_t cpl_ctx,

    // completion writer: all four places of completion bursts held, and the hand-off
    input logic places_full,
    input logic cq_dma_wr_valid,
    input logic dma_cq_wr_ready,
    input cq_id_t handed_cq,
    input ring_idx_t handed_slot,
    input logic [5:0] handed_count,

    // write hub: completion beat into the W register, and the AXI W handshake
    input logic cq_beat_take,
    input logic w_reg_take,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast
);

  localparam int unsigned TIME_W = 16;
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int unsigned STAGE_ENTRIES = 32;
  localparam int unsigned STAGE_POS_W = $clog2(STAGE_ENTRIES);

  typedef logic [TIME_W-1:0] time_t;

  typedef struct packed {
    logic    aborted;
    ctx_id_t ctx;
    time_t   abort_at;
    time_t   start;
    time_t   busy_end;
    time_t   elapsed;
    time_t   posted;
    time_t   posted_counted;
  } track_t;

  time_t now_q;
  time_t counted_q;
  logic [N_CTX-1:0] running_q;
  logic [N_CTX-1:0] finished_q;
  time_t timer_q[N_CTX];
  time_t abort_q[N_CTX];
  time_t start_q[N_CTX];
  time_t busy_end_q[N_CTX];
  comm_id_t comm_q[N_CTX];
  logic [7:0] bursts_out_q[N_CTX];
  logic [N_CTX-1:0] out_any;
  rd_id_entry_t issue_id;
  logic read_issue;
  logic stages;
  logic stalled;
  logic read_resp;
  rd_id_entry_t read_id;

  // entries by queue and slot from acceptance, then bursts from the hand-off to W
  track_t writer_q[N_CQ][STAGE_ENTRIES];
  track_t hub_q[TRACK_DEPTH][STAGE_ENTRIES];
  int unsigned hub_count_q[TRACK_DEPTH];
  time_t hub_handed_q[TRACK_DEPTH];
  logic [TRACK_W:0] hub_head_q;
  logic [TRACK_W:0] hub_tail_q;

  track_t accepted;
  logic handed;
  logic cq_w_fire;
  logic cq_w_last;
  logic [TRACK_W-1:0] head;

  initial stages = $test$plusargs("destroy_stages");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // stalls of the host or the transport do not count
  assign stalled = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      (m_axis_tx_tvalid && !m_axis_tx_tready);
  assign read_id = read_ids[m_axi_rid[RD_ID_W-1:0]];
  assign read_resp = m_axi_rvalid && m_axi_rready && m_axi_rlast && (read_id.client != RDC_FETCH);
  assign issue_id = read_ids[m_axi_arid[RD_ID_W-1:0]];
  assign read_issue = m_axi_arvalid && m_axi_arready && (issue_id.client != RDC_FETCH);

  // AXI bursts of each context between their address handshake and their last response
  for (genvar c = 0; c < N_CTX; c++) begin : g_out
    logic [1:0] up;
    logic [1:0] down;

    assign up = 2'(read_issue && (issue_id.owner == ctx_id_t'(c))) +
        2'(wb_aw_valid && (wb_aw_ctx == ctx_id_t'(c))) +
        2'(hostwr_aw_valid && (hostwr_aw_ctx == ctx_id_t'(c)));
    assign down = 2'(read_resp && (read_id.owner == ctx_id_t'(c))) +
        2'(wb_resp_valid && (wb_resp_ctx == ctx_id_t'(c))) +
        2'(hostwr_resp_valid && (hostwr_resp_ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bursts_out_q[c] <= '0;
      end else begin
        bursts_out_q[c] <= bursts_out_q[c] + 8'(up) - 8'(down);
      end
    end
  end

  // a context waits while any context of its communicator has a burst out
  always_comb begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      out_any[c] = 1'b0;
      for (int unsigned o = 0; o < N_CTX; o++) begin
        if ((bursts_out_q[o] != '0) && (comm_q[o] == comm_q[c])) begin
          out_any[c] = 1'b1;
        end
      end
    end
  end

  // Communicator of every slot's last key, so that a response that comes after its context's
  // key was cleared still counts for the other contexts of the communicator.
  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      if (seq_rx_ctx_keys[c].valid) begin
        comm_q[c] <= seq_rx_ctx_keys[c].comm;
      end
    end
  end

  // Per-context clock. It starts at the destroy, stays at 0 while a context of the same
  // communicator has an AXI burst out, and leaves out stalls and cycles in which the completion
  // waits for room in its queue.
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic destroyed;
    logic posted;

    assign destroyed = seq_rx_ctx_keys[c].valid && comm_all_destroy_valid &&
        (seq_rx_ctx_keys[c].comm == comm_all_destroy_comm);
    assign posted = accept_write && cpl_ctx_valid && (cpl_ctx == ctx_id_t'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running_q[c]  <= 1'b0;
        finished_q[c] <= 1'b0;
        timer_q[c]    <= '0;
      end else if (posted) begin
        running_q[c]  <= 1'b0;
        finished_q[c] <= 1'b1;
      end else if (!seq_rx_ctx_keys[c].valid) begin
        running_q[c]  <= 1'b0;
        finished_q[c] <= 1'b0;
      end else if (destroyed && !running_q[c] && !finished_q[c]) begin
        running_q[c] <= 1'b1;
        timer_q[c] <= '0;
        abort_q[c] <= now_q;
        start_q[c] <= now_q;
        busy_end_q[c] <= now_q;
      end else if (running_q[c]) begin
        if (dma_seq_ctx_busy[c]) begin
          busy_end_q[c] <= now_q + 1'b1;
        end
        if (out_any[c]) begin
          timer_q[c] <= '0;
          start_q[c] <= now_q + 1'b1;
        end else if (!stalled && cq_seq_ready[ctx_cq[c]] && (timer_q[c] != '1)) begin
          timer_q[c] <= timer_q[c] + 1'b1;
        end
      end
    end

    // a completion that never comes is caught while it is still awaited
    a_destroy_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      running_q[c] |-> timer_q[c] != TIME_W'(DESTROY_BOUND_CYCLES + 1))
    else
      $error(
          "context %0d: no abort completion %0d cycles after its destroy", c, DESTROY_BOUND_CYCLES
      );
  end

  // Host stalls and cycles in which all four places of completion bursts are held do not count
  // from the acceptance on, as the specification's host assumptions rule them out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= '0;
    end else if (!stalled && !places_full) begin
      counted_q <= counted_q + 1'b1;
    end
  end

  // entries accepted for writing
  assign accepted.aborted = cpl_ctx_valid && running_q[cpl_ctx];
  assign accepted.ctx = cpl_ctx;
  assign accepted.abort_at = abort_q[cpl_ctx];
  assign accepted.start = start_q[cpl_ctx];
  assign accepted.busy_end = busy_end_q[cpl_ctx];
  assign accepted.elapsed = timer_q[cpl_ctx];
  assign accepted.posted = now_q;
  assign accepted.posted_counted = counted_q;
  assign handed = cq_dma_wr_valid && dma_cq_wr_ready;
  assign head = hub_head_q[TRACK_W-1:0];

  // The staging RAM holds at most 32 entries of a queue, so slot bits 4:0 name an entry from
  // its acceptance to its hand-off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hub_head_q <= '0;
      hub_tail_q <= '0;
    end else begin
      if (accept_write) begin
        writer_q[accept_cq][accept_slot[STAGE_POS_W-1:0]] <= accepted;
      end
      if (handed) begin
        for (int unsigned i = 0; i < STAGE_ENTRIES; i++) begin
          logic [STAGE_POS_W-1:0] index;
          index = STAGE_POS_W'(handed_slot) + STAGE_POS_W'(i);
          hub_q[hub_tail_q[TRACK_W-1:0]][i] <= writer_q[handed_cq][index];
        end
        hub_count_q[hub_tail_q[TRACK_W-1:0]] <= 32'(handed_count);
        hub_handed_q[hub_tail_q[TRACK_W-1:0]] <= now_q;
        hub_tail_q <= hub_tail_q + 1'b1;
      end
      if (cq_w_last) begin
        hub_head_q <= hub_head_q + 1'b1;
      end
    end
  end

  a_hub_track_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hub_tail_q - hub_head_q) <= (TRACK_W + 1)'(TRACK_DEPTH));
  a_hub_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) cq_w_fire |-> hub_head_q != hub_tail_q);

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

  assign cq_w_last = cq_w_fire && m_axi_wlast;

  // The bound, from the abort or the last response to the last beat of the entry's burst on
  // W, and the completion writer's stage from the acceptance to that beat.
  always @(posedge clk) begin
    if (rst_n && cq_w_last) begin
      for (int unsigned i = 0; i < hub_count_q[head]; i++) begin
        track_t entry;
        time_t total;
        time_t writer;
        entry = hub_q[head][i];
        writer = counted_q - entry.posted_counted;
        total = entry.elapsed + writer;
        if (entry.aborted) begin
          a_destroy_bound :
          assert (total <= TIME_W'(DESTROY_BOUND_CYCLES))
          else
            $error(
                "context %0d: abort entry on W %0d cycles after the destroy or the last AXI response of its communicator, bound %0d",
                entry.ctx,
                total,
                DESTROY_BOUND_CYCLES
            );
          a_writer_stage :
          assert (writer <= TIME_W'(WRITER_CYCLES))
          else
            $error(
                "context %0d: abort entry on W %0d cycles after the completion writer took it, bound %0d",
                entry.ctx,
                writer,
                WRITER_CYCLES
            );
          if (stages) begin
            $display(
                "DESTROY_STAGES ctx %0d: destroy at %0d, clock from %0d, busy until %0d, completion +%0d, hand-off +%0d, W +%0d, total %0d, burst of %0d",
                entry.ctx, entry.abort_at, entry.start, entry.busy_end, entry.posted - entry.start,
                hub_handed_q[head] - entry.start, now_q - entry.start, total, hub_count_q[head]);
          end
        end
      end
    end
  end

endmodule
