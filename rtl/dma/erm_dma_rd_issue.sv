// AR issuer. Reserved requests are cut into bursts of at most RD_BURST_LINES that stay inside an
// aligned 2 KiB range. Each burst takes its buffer blocks from the free map, one block a cycle,
// pushes them to its client's block queue and then goes out with the lowest free read ID. A
// burst of an aborting context takes its ID and blocks all the same but goes to the R path as
// a synthetic burst instead of AR, so the reader and the done events run as for a real one.
// Bursts are paced to a little more than the R rate.
module erm_dma_rd_issue
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     item_valid,
    output logic     item_ready,
    input  rd_item_t item,

    input erm_ctx_key_t [N_CTX-1:0] ctx_keys,

    // client block queues
    input  qpos_t      [RD_CLIENTS-1:0] block_tail,
    output logic       [RD_CLIENTS-1:0] block_push,
    output rob_block_t                  block_pushed,
    input  logic       [RD_CLIENTS-1:0] release_valid,
    input  rob_block_t [RD_CLIENTS-1:0] release_block,

    // read IDs
    input  logic                       id_release_valid,
    input  logic         [RD_ID_W-1:0] id_release_id,
    output logic                       id_write_valid,
    output logic         [RD_ID_W-1:0] id_write_id,
    output rd_id_entry_t               id_write_entry,
    output logic                       synth_valid,
    input  logic                       synth_ready,
    output synth_burst_t               synth_burst,

    output logic  [ AXI_ID_W-1:0] m_axi_arid,
    output addr_t                 m_axi_araddr,
    output logic  [AXI_LEN_W-1:0] m_axi_arlen,
    output logic  [          2:0] m_axi_arsize,
    output logic  [          1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready
);

  // Host memory may serve the reads that are due in any order, and one that waits there holds
  // back every later line of its client in the reorder buffer. So we keep that queue short and
  // issue 9 lines per 8 cycles on average, counted in eighths of a line, with 64 lines at once.
  localparam int unsigned PACE_GAIN = 9;
  localparam int unsigned PACE_LINE = 8;
  localparam int unsigned PACE_CAP = 64 * PACE_LINE;
  localparam int unsigned PACE_W = $clog2(PACE_CAP + PACE_GAIN + 1);

  typedef struct packed {
    logic [RD_ID_W-1:0]   id;
    line_addr_t           line;
    logic [AXI_LEN_W-1:0] len;
  } ar_t;

  logic                                fifo_valid;
  logic                                fifo_ready;
  rd_item_t                            fifo_item;

  // request being cut
  logic                                cur_valid_q;
  rd_client_e                          cur_client_q;
  ctx_id_t                             cur_owner_q;
  logic                                drop;
  tx_slot_t                            cur_tx_slot_q;
  line_addr_t                          cur_line_q;
  req_lines_t                          cur_left_q;
  logic         [                 2:0] picked_q;
  rob_block_t   [BURST_MAX_BLOCKS-1:0] blocks_q;
  qpos_t                               qpos_q;
  qpos_t                               cur_tail;

  // free maps
  logic         [      ROB_BLOCKS-1:0] block_free_q;
  logic                                next_valid_q;
  rob_block_t                          next_block_q;
  logic         [   AXI_MAX_READS-1:0] id_free_q;

  logic         [    RD_BURST_OFF_W:0] burst_room;
  burst_lines_t                        burst_lines;
  logic         [                 2:0] burst_blocks;
  logic         [     BURST_LINES_W:0] slot_span;
  logic                                burst_last;
  logic                                take;
  logic         [          PACE_W-1:0] pace_credit_q;
  logic         [          PACE_W-1:0] pace_cost;
  logic         [          PACE_W-1:0] pace_next;
  logic                                pace_ok;
  logic                                issue;
  logic                                ar_ready;
  ar_t                                 ar_in;
  ar_t                                 ar_out;

  logic                                block_found;
  logic         [      ROB_BLOCKS-1:0] block_onehot;
  rob_block_t                          block_index;
  logic                                refill;
  logic         [      ROB_BLOCKS-1:0] block_set;
  logic         [      ROB_BLOCKS-1:0] block_clear;

  logic                                id_found;
  logic         [   AXI_MAX_READS-1:0] id_onehot;
  logic         [         RD_ID_W-1:0] id_index;
  logic         [   AXI_MAX_READS-1:0] id_set;

  // unused FIFO counts and outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  erm_fifo #(
      .data_t(rd_item_t),
      .DEPTH (4)
  ) u_items (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(item_valid),
      .push_ready(item_ready),
      .push_data (item),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_ready),
      .pop_data  (fifo_item),
      .fill_count()
  );

  // burst size
  assign burst_room = (RD_BURST_OFF_W + 1)'(RD_BURST_LINES) -
      {1'b0, cur_line_q[RD_BURST_OFF_W-1:0]};
  assign burst_lines = (cur_left_q < REQ_LINES_W'(burst_room)) ? burst_lines_t'(cur_left_q) :
      burst_lines_t'(burst_room);
  assign slot_span = (BURST_LINES_W + 1)'(cur_line_q[ROB_SLOT_W-1:0]) +
      (BURST_LINES_W + 1)'(burst_lines) - 1'b1;
  assign burst_blocks = 3'(slot_span >> ROB_SLOT_W) + 1'b1;
  assign burst_last = (cur_left_q == REQ_LINES_W'(burst_lines));

  // pacing
  assign pace_cost = PACE_W'(burst_lines) * PACE_W'(PACE_LINE);
  assign pace_ok = (pace_credit_q >= pace_cost);
  assign pace_next = pace_credit_q + PACE_W'(PACE_GAIN) - (issue ? pace_cost : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_credit_q <= PACE_W'(PACE_CAP);
    end else begin
      pace_credit_q <= (pace_next > PACE_W'(PACE_CAP)) ? PACE_W'(PACE_CAP) : pace_next;
    end
  end

  // block picking and issue
  assign take = cur_valid_q && (picked_q != burst_blocks) && next_valid_q;
  assign drop = (cur_client_q != RDC_FETCH) && ctx_keys[cur_owner_q].aborting;
  assign issue = cur_valid_q && (picked_q == burst_blocks) && id_found && pace_ok &&
      (drop ? synth_ready : ar_ready);
  assign fifo_ready = !cur_valid_q || (issue && burst_last);

  assign block_push[RDC_FETCH] = take && (cur_client_q == RDC_FETCH);
  assign block_push[RDC_LOAD] = take && (cur_client_q == RDC_LOAD);
  assign block_push[RDC_TX] = take && (cur_client_q == RDC_TX);
  assign cur_tail = (cur_client_q == RDC_LOAD) ? block_tail[RDC_LOAD] :
      (cur_client_q == RDC_TX) ? block_tail[RDC_TX] : block_tail[RDC_FETCH];
  assign block_pushed = next_block_q;

  // lowest free block, held one cycle ahead
  erm_dma_find_first #(
      .N(ROB_BLOCKS)
  ) u_block_first (
      .map   (block_free_q),
      .found (block_found),
      .onehot(block_onehot),
      .index (block_index)
  );

  assign refill = (!next_valid_q || take) && block_found;

  always_comb begin
    block_set = '0;
    for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
      if (release_valid[c]) begin
        block_set[release_block[c]] = 1'b1;
      end
    end
  end
  assign block_clear = refill ? block_onehot : '0;

  // lowest free ID
  erm_dma_find_first #(
      .N(AXI_MAX_READS)
  ) u_id_first (
      .map   (id_free_q),
      .found (id_found),
      .onehot(id_onehot),
      .index (id_index)
  );

  always_comb begin
    id_set = '0;
    if (id_release_valid) begin
      id_set[id_release_id] = 1'b1;
    end
  end

  assign id_write_valid = issue;
  assign id_write_id = id_index;
  assign id_write_entry.client = cur_client_q;
  assign id_write_entry.owner = cur_owner_q;
  assign id_write_entry.line = cur_line_q;
  assign id_write_entry.qpos = qpos_q;
  assign id_write_entry.first_slot = cur_line_q[ROB_SLOT_W-1:0];
  assign id_write_entry.tx_slot = cur_tx_slot_q;
  assign id_write_entry.blocks = blocks_q;

  // request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      picked_q    <= '0;
    end else begin
      if (fifo_valid && fifo_ready) begin
        cur_valid_q <= 1'b1;
      end else if (issue && burst_last) begin
        cur_valid_q <= 1'b0;
      end
      if (issue) begin
        picked_q <= '0;
      end else if (take) begin
        picked_q <= picked_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_valid && fifo_ready) begin
      cur_client_q  <= fifo_item.client;
      cur_owner_q   <= fifo_item.owner;
      cur_tx_slot_q <= fifo_item.tx_slot;
      cur_line_q    <= fifo_item.line;
      cur_left_q    <= fifo_item.lines;
    end else if (issue) begin
      // bursts end inside their range or on its boundary, so only the range number carries
      if (burst_room == (RD_BURST_OFF_W + 1)'(burst_lines)) begin
        cur_line_q <= {cur_line_q[LINE_ADDR_W-1:RD_BURST_OFF_W] + 1'b1, RD_BURST_OFF_W'(0)};
      end else begin
        cur_line_q[RD_BURST_OFF_W-1:0] <= cur_line_q[RD_BURST_OFF_W-1:0] +
            RD_BURST_OFF_W'(burst_lines);
      end
      cur_left_q <= cur_left_q - REQ_LINES_W'(burst_lines);
    end
    if (take) begin
      blocks_q[picked_q[BURST_BLOCK_W-1:0]] <= next_block_q;
      if (picked_q == '0) begin
        qpos_q <= cur_tail;
      end
    end
  end

  // free maps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_free_q <= '1;
      next_valid_q <= 1'b0;
      id_free_q    <= '1;
    end else begin
      block_free_q <= (block_free_q & ~block_clear) | block_set;
      if (refill) begin
        next_valid_q <= 1'b1;
      end else if (take) begin
        next_valid_q <= 1'b0;
      end
      id_free_q <= (id_free_q & ~(issue ? id_onehot : '0)) | id_set;
    end
  end

  always_ff @(posedge clk) begin
    if (refill) begin
      next_block_q <= block_index;
    end
  end

  // AR register
  assign ar_in.id   = id_index;
  assign ar_in.line = cur_line_q;
  assign ar_in.len  = AXI_LEN_W'(burst_lines - 1'b1);

  erm_pipe_reg #(
      .data_t(ar_t)
  ) u_ar_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && !drop),
      .in_ready (ar_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign synth_valid     = issue && drop;
  assign synth_burst.id  = id_index;
  assign synth_burst.len = ar_in.len;

  assign m_axi_arid      = AXI_ID_W'(ar_out.id);
  assign m_axi_araddr    = {ar_out.line, BYTE_OFF_W'(0)};
  assign m_axi_arlen     = ar_out.len;
  assign m_axi_arsize    = AXI_SIZE_LINE;
  assign m_axi_arburst   = AXI_BURST_INCR;

endmodule
