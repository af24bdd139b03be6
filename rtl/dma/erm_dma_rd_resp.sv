// R channel path. Every outstanding read ID remembers its client, the blocks it was given and
// where they sit in the client's block queue. Each beat reaches its line of the reorder buffer
// two cycles after it arrives, and the client's fill level for that block moves on in the
// cycle of the write. Host-packet reads of the buffer win its banks, so a beat whose bank is
// taken waits in a small queue and R is held before that queue can fill. Synthetic bursts of
// aborted contexts pass through the same stages without a buffer write. The first beat of a
// burst answered with SLVERR or DECERR raises one error event, and the last beat frees the ID.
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
    input  logic  [         1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

    input logic                       id_write_valid,
    input logic         [RD_ID_W-1:0] id_write_id,
    input rd_id_entry_t               id_write_entry,

    input  logic         synth_valid,
    output logic         synth_ready,
    input  synth_burst_t synth_burst,

    // banks the host-packet reader asks for in this cycle
    input logic [ROB_BANKS-1:0] tx_bank_req,

    output logic      rob_wr_valid,
    output logic      rob_wr_bank,
    output rob_addr_t rob_wr_addr,
    output line_t     rob_wr_data,

    output logic     [RD_CLIENTS-1:0] fill_valid,
    output qpos_t                     fill_qpos,
    output logic     [  ROB_SLOT_W:0] fill_level,
    output logic                      fill_err,
    output logic                      arrive_valid,
    output tx_slot_t                  arrive_slot,
    output logic                      arrive_err,

    output logic               id_release_valid,
    output logic [RD_ID_W-1:0] id_release_id,

    // first error of a burst
    output logic       err_valid,
    output rd_client_e err_client,
    output ctx_id_t    err_owner,
    output line_addr_t err_line,
    output logic       err_decerr
);

  localparam int unsigned HOLD_DEPTH = 8;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned SYNTH_DEPTH = 4;

  // beat on its way to the buffer, less its line
  typedef struct packed {
    logic               last;
    logic [RD_ID_W-1:0] id;
    rd_client_e         client;
    qpos_t              qpos;
    rob_slot_t          slot;
    rob_block_t         block;
    tx_slot_t           tx_slot;
    logic               err;
    logic               drop;
  } wr_tag_t;

  rd_id_entry_t                                id_table_q       [AXI_MAX_READS];
  logic         [           BURST_LINES_W-1:0] beat_q           [AXI_MAX_READS];
  logic         [           AXI_MAX_READS-1:0] err_seen_q;
  logic                                        ready_q;
  logic                                        room_q;

  // synthetic bursts
  logic                                        synth_head_valid;
  synth_burst_t                                synth_head;
  logic         [               AXI_LEN_W-1:0] synth_beat_q;
  logic                                        synth_last;
  logic                                        synth_fire;
  logic                                        real_fire;
  logic         [   $clog2(SYNTH_DEPTH+1)-1:0] synth_fill;

  logic                                        r_valid_q1;
  logic         [                 RD_ID_W-1:0] r_id_q1;
  line_t                                       r_data_q1;
  logic                                        r_last_q1;
  logic                                        r_err_q1;
  logic                                        r_decerr_q1;
  logic                                        r_drop_q1;

  rd_id_entry_t                                entry;
  logic         [           BURST_LINES_W-1:0] beat;
  logic         [ROB_SLOT_W+BURST_BLOCK_W-1:0] position;
  logic         [           BURST_BLOCK_W-1:0] block_index;
  rob_slot_t                                   slot;
  logic                                        first_err;

  logic                                        w_valid_q2;
  wr_tag_t                                     w_tag_q2;
  line_t                                       w_data_q2;

  // room is kept by holding R, so the push never finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        hold_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        hold_valid;
  wr_tag_t                                     hold_tag;
  line_t                                       hold_data;
  logic         [              HOLD_CNT_W-1:0] hold_fill;
  logic                                        cand_valid;
  wr_tag_t                                     cand;
  line_t                                       cand_data;
  logic                                        cand_go;
  logic         [              HOLD_CNT_W+1:0] committed;

  logic                                        err_valid_q;
  rd_client_e                                  err_client_q;
  ctx_id_t                                     err_owner_q;
  line_addr_t                                  err_line_q;
  logic                                        err_decerr_q;

  // Nothing is lost once R is held, because every beat accepted so far still has a place in
  // the hold queue, counting the two stages and this cycle's beat.
  assign m_axi_rready = ready_q;
  assign real_fire = m_axi_rvalid && m_axi_rready;
  assign committed = (HOLD_CNT_W + 2)'(hold_fill) + (HOLD_CNT_W + 2)'(w_valid_q2) +
      (HOLD_CNT_W + 2)'(r_valid_q1) + (HOLD_CNT_W + 2)'(real_fire || synth_fire);

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(synth_burst_t),
      .DEPTH (SYNTH_DEPTH)
  ) u_synth (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(synth_valid),
      .push_ready(synth_ready),
      .push_data (synth_burst),
      .pop_valid (synth_head_valid),
      .pop_ready (synth_fire && synth_last),
      .pop_data  (synth_head),
      .fill_count(synth_fill)
  );

  // a synthetic beat takes a cycle without a real one, and R is held while one waits
  assign synth_last = (synth_beat_q == synth_head.len);
  assign synth_fire = synth_head_valid && !real_fire && room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_beat_q <= '0;
    end else if (synth_fire) begin
      synth_beat_q <= synth_last ? '0 : synth_beat_q + 1'b1;
    end
  end

  // lookup
  assign entry = id_table_q[r_id_q1];
  assign beat = beat_q[r_id_q1];
  // a burst never runs past its 2 KiB range, so slot and beat stay below 16 together
  assign position = (ROB_SLOT_W + BURST_BLOCK_W)'(entry.first_slot) +
      (ROB_SLOT_W + BURST_BLOCK_W)'(beat);
  assign block_index = position[ROB_SLOT_W+:BURST_BLOCK_W];
  assign slot = position[ROB_SLOT_W-1:0];
  assign first_err = r_valid_q1 && r_err_q1 && !r_drop_q1 && !err_seen_q[r_id_q1];

  // ID table
  always_ff @(posedge clk) begin
    if (id_write_valid) begin
      id_table_q[id_write_id] <= id_write_entry;
    end
  end

  // beat counters and the error seen in each burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < AXI_MAX_READS; i++) begin
        beat_q[i] <= '0;
      end
      err_seen_q <= '0;
    end else if (r_valid_q1) begin
      beat_q[r_id_q1] <= r_last_q1 ? '0 : beat + 1'b1;
      err_seen_q[r_id_q1] <= !r_last_q1 && (err_seen_q[r_id_q1] || first_err);
    end
  end

  // control stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      room_q      <= 1'b0;
      r_valid_q1  <= 1'b0;
      w_valid_q2  <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      room_q      <= (committed < (HOLD_CNT_W + 2)'(HOLD_DEPTH));
      ready_q     <= (committed < (HOLD_CNT_W + 2)'(HOLD_DEPTH)) && (synth_fill == '0);
      r_valid_q1  <= real_fire || synth_fire;
      w_valid_q2  <= r_valid_q1;
      err_valid_q <= first_err;
    end
  end

  // data stages
  always_ff @(posedge clk) begin
    if (real_fire) begin
      r_id_q1     <= m_axi_rid[RD_ID_W-1:0];
      r_data_q1   <= m_axi_rdata;
      r_last_q1   <= m_axi_rlast;
      r_err_q1    <= m_axi_rresp[1];
      r_decerr_q1 <= m_axi_rresp[0];
      r_drop_q1   <= 1'b0;
    end else if (synth_fire) begin
      r_id_q1     <= synth_head.id;
      r_last_q1   <= synth_last;
      r_err_q1    <= 1'b0;
      r_decerr_q1 <= 1'b0;
      r_drop_q1   <= 1'b1;
    end
    if (r_valid_q1) begin
      w_tag_q2.last    <= r_last_q1;
      w_tag_q2.id      <= r_id_q1;
      w_tag_q2.client  <= entry.client;
      w_tag_q2.qpos    <= entry.qpos + QPOS_W'(block_index);
      w_tag_q2.slot    <= slot;
      w_tag_q2.block   <= entry.blocks[block_index];
      w_tag_q2.tx_slot <= entry.tx_slot;
      w_tag_q2.err     <= r_err_q1;
      w_tag_q2.drop    <= r_drop_q1;
      w_data_q2        <= r_data_q1;
    end
    if (first_err) begin
      err_client_q <= entry.client;
      err_owner_q  <= entry.owner;
      err_line_q   <= entry.line;
      err_decerr_q <= r_decerr_q1;
    end
  end

  // Beats wait in order behind one whose bank a host-packet read takes, and the queue is
  // passed by while empty. Its lines sit in a RAM.
  assign cand_valid = hold_valid || w_valid_q2;
  assign cand = hold_valid ? hold_tag : w_tag_q2;
  assign cand_data = hold_valid ? hold_data : w_data_q2;
  assign cand_go = cand_valid && (cand.drop || !tx_bank_req[cand.slot[0]]);

  erm_dma_hold_queue #(
      .tag_t (wr_tag_t),
      .data_t(line_t),
      .DEPTH (HOLD_DEPTH)
  ) u_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_valid_q2 && (hold_valid || !cand_go)),
      .push_ready(hold_push_ready),
      .push_tag  (w_tag_q2),
      .push_data (w_data_q2),
      .pop_valid (hold_valid),
      .pop_ready (cand_go),
      .pop_tag   (hold_tag),
      .pop_data  (hold_data),
      .fill_count(hold_fill)
  );

  // buffer write and arrival
  assign rob_wr_valid = cand_go && !cand.drop;
  assign rob_wr_bank  = cand.slot[0];
  assign rob_wr_addr  = {cand.block, cand.slot[ROB_SLOT_W-1:1]};
  assign rob_wr_data  = cand_data;

  always_comb begin
    fill_valid = '0;
    fill_valid[cand.client] = cand_go;
  end

  assign fill_qpos = cand.qpos;
  assign fill_level = {1'b0, cand.slot} + 1'b1;
  assign fill_err = cand.err || cand.drop;
  assign arrive_valid = cand_go && (cand.client == RDC_TX);
  assign arrive_slot = cand.tx_slot;
  assign arrive_err = cand.err || cand.drop;
  assign id_release_valid = cand_go && cand.last;
  assign id_release_id = cand.id;

  assign err_valid = err_valid_q;
  assign err_client = err_client_q;
  assign err_owner = err_owner_q;
  assign err_line = err_line_q;
  assign err_decerr = err_decerr_q;

endmodule
