// Proof harness for the AR issuer and the R path with the readers left free: read IDs, and
// where each beat lands in the reorder buffer
module erm_dma_rd_resp_prop
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                      item_valid,
    input rd_item_t                                  item,
    input logic         [     N_CTX-1:0]             ctx_abort,
    input logic         [RD_CLIENTS-1:0]             release_valid,
    input rob_block_t   [RD_CLIENTS-1:0]             release_block,
    input logic         [ ROB_BANKS-1:0]             tx_bank_req,

    // memory: AR backpressure, and the ID, response and timing of each R beat
    input logic                     arready,
    input logic                     pick_valid,
    input logic       [RD_ID_W-1:0] pick_id,
    input logic       [        1:0] pick_resp
);

  // verilator lint_off UNUSEDSIGNAL
  qpos_t        [RD_CLIENTS-1:0]         block_tail;
  line_t                                 rdata;
  logic                                  item_ready;
  logic         [RD_CLIENTS-1:0]         block_push;
  rob_block_t                            block_pushed;
  logic                                  id_release_valid;
  logic         [   RD_ID_W-1:0]         id_release_id;
  logic                                  id_write_valid;
  logic         [   RD_ID_W-1:0]         id_write_id;
  rd_id_entry_t                          id_write_entry;
  logic                                  synth_valid;
  logic                                  synth_ready;
  synth_burst_t                          synth_burst;
  logic         [  AXI_ID_W-1:0]         arid;
  addr_t                                 araddr;
  logic         [ AXI_LEN_W-1:0]         arlen;
  logic         [           2:0]         arsize;
  logic         [           1:0]         arburst;
  logic                                  arvalid;
  logic         [  AXI_ID_W-1:0]         rid;
  logic         [           1:0]         rresp;
  logic                                  rlast;
  logic                                  rvalid;
  logic                                  rready;
  logic                                  rob_wr_valid;
  logic                                  rob_wr_bank;
  rob_addr_t                             rob_wr_addr;
  line_t                                 rob_wr_data;
  logic         [RD_CLIENTS-1:0]         fill_valid;
  qpos_t                                 fill_qpos;
  logic         [  ROB_SLOT_W:0]         fill_level;
  logic                                  fill_err;
  logic                                  arrive_valid;
  tx_slot_t                              arrive_slot;
  logic                                  arrive_err;
  logic                                  err_valid;
  rd_client_e                            err_client;
  ctx_id_t                               err_owner;
  line_addr_t                            err_line;
  logic                                  err_decerr;
  // verilator lint_on UNUSEDSIGNAL

  erm_dma_rd_issue u_rd_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item            (item),
      .ctx_abort       (ctx_abort),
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
      .synth_ready     (synth_ready),
      .synth_burst     (synth_burst),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready)
  );

  erm_dma_rd_resp u_rd_resp (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .id_write_valid  (id_write_valid),
      .id_write_id     (id_write_id),
      .id_write_entry  (id_write_entry),
      .synth_valid     (synth_valid),
      .synth_ready     (synth_ready),
      .synth_burst     (synth_burst),
      .tx_bank_req     (tx_bank_req),
      .rob_wr_valid    (rob_wr_valid),
      .rob_wr_bank     (rob_wr_bank),
      .rob_wr_addr     (rob_wr_addr),
      .rob_wr_data     (rob_wr_data),
      .fill_valid      (fill_valid),
      .fill_qpos       (fill_qpos),
      .fill_level      (fill_level),
      .fill_err        (fill_err),
      .arrive_valid    (arrive_valid),
      .arrive_slot     (arrive_slot),
      .arrive_err      (arrive_err),
      .id_release_valid(id_release_valid),
      .id_release_id   (id_release_id),
      .err_valid       (err_valid),
      .err_client      (err_client),
      .err_owner       (err_owner),
      .err_line        (err_line),
      .err_decerr      (err_decerr)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Memory, as in the read-path harness: one burst per ID, beats of any
  // outstanding ID in any order, a beat held until taken, and the low bits of
  // the line address as data.
  logic [AXI_MAX_READS-1:0] bus_busy_q;
  line_t                    bus_line_q    [AXI_MAX_READS];
  logic [    AXI_LEN_W-1:0] bus_len_q     [AXI_MAX_READS];
  logic [    AXI_LEN_W-1:0] bus_beat_q    [AXI_MAX_READS];
  logic                     r_wait_q;
  logic [      RD_ID_W-1:0] r_wait_id_q;
  logic [              1:0] r_wait_resp_q;
  logic [      RD_ID_W-1:0] r_id;
  logic                     ar_fire;
  logic                     r_fire;

  assign ar_fire = arvalid && arready;
  assign r_id = r_wait_q ? r_wait_id_q : pick_id;
  assign rvalid = r_wait_q || (pick_valid && bus_busy_q[pick_id]);
  assign rid = AXI_ID_W'(r_id);
  assign rresp = r_wait_q ? r_wait_resp_q : pick_resp;
  assign rdata = bus_line_q[r_id] + DATA_W'(bus_beat_q[r_id]);
  assign rlast = (bus_beat_q[r_id] == bus_len_q[r_id]);
  assign r_fire = rvalid && rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_busy_q <= '0;
      r_wait_q   <= 1'b0;
      for (int unsigned i = 0; i < AXI_MAX_READS; i++) begin
        bus_beat_q[i] <= '0;
      end
    end else begin
      r_wait_q      <= rvalid && !rready;
      r_wait_id_q   <= r_id;
      r_wait_resp_q <= rresp;
      if (r_fire) begin
        bus_beat_q[r_id] <= bus_beat_q[r_id] + 1'b1;
        if (rlast) begin
          bus_busy_q[r_id] <= 1'b0;
        end
      end
      if (ar_fire) begin
        bus_busy_q[arid[RD_ID_W-1:0]] <= 1'b1;
        bus_line_q[arid[RD_ID_W-1:0]] <= DATA_W'(araddr[ADDR_W-1:BYTE_OFF_W]);
        bus_len_q[arid[RD_ID_W-1:0]]  <= arlen;
        bus_beat_q[arid[RD_ID_W-1:0]] <= '0;
      end
    end
  end

  // Requester and readers. An item holds until taken and asks for 1 to 40
  // lines. Each reader's block queue counts the blocks pushed to it, and the
  // reader gives its blocks back in the order it got them.
  localparam int unsigned HELD_DEPTH = ROB_BLOCKS;
  localparam int unsigned HELD_W = $clog2(HELD_DEPTH);

  logic       [ROB_BLOCKS-1:0] block_held_q;
  logic                        item_wait_q;
  rd_item_t                    item_held_q;
  qpos_t      [RD_CLIENTS-1:0] tail_q;
  rob_block_t                  held_q        [RD_CLIENTS][HELD_DEPTH];
  logic       [    HELD_W:0]   held_head_q   [RD_CLIENTS];
  logic       [    HELD_W:0]   held_tail_q   [RD_CLIENTS];

  assign block_tail = tail_q;

  always_comb begin
    if (rst_n) begin
      if (item_wait_q) assume (item_valid && item == item_held_q);
      if (item_valid) assume (item.lines != '0 && item.lines <= 8'd40 && item.client != 2'd3);
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) begin
          assume (held_head_q[c] != held_tail_q[c] &&
                  release_block[c] == held_q[c][held_head_q[c][HELD_W-1:0]]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        held_head_q[c] <= '0;
        held_tail_q[c] <= '0;
      end
      tail_q <= '0;
    end else begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) begin
          held_head_q[c] <= held_head_q[c] + 1'b1;
        end
        if (block_push[c]) begin
          held_q[c][held_tail_q[c][HELD_W-1:0]] <= block_pushed;
          held_tail_q[c] <= held_tail_q[c] + 1'b1;
          tail_q[c] <= tail_q[c] + 1'b1;
        end
      end
    end
  end

  // IDs from issue to release, counted on the issuer's side and on the bus
  logic [AXI_MAX_READS-1:0] id_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_used_q    <= '0;
      block_held_q <= '0;
      item_wait_q  <= 1'b0;
      item_held_q  <= '0;
    end else begin
      item_wait_q <= item_valid && !item_ready;
      item_held_q <= item;
      if (id_release_valid) begin
        id_used_q[id_release_id] <= 1'b0;
      end
      if (id_write_valid) begin
        id_used_q[id_write_id] <= 1'b1;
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

`ifdef PLACE
  // Block plan. Each client's items are cut into blocks of eight lines from
  // the line of slot 0, and the blocks pushed to its reader must follow them.
  // Every beat must land in the slot of its line in the block planned for it,
  // in slot order within the block, with a fill event for that block.
  localparam int unsigned PLAN_DEPTH = 8;
  localparam int unsigned PLAN_W = $clog2(PLAN_DEPTH);

  logic       [DATA_W-1:0] plan_line_q  [RD_CLIENTS][PLAN_DEPTH];
  req_lines_t              plan_lines_q [RD_CLIENTS][PLAN_DEPTH];
  logic       [  PLAN_W:0] plan_head_q  [RD_CLIENTS];
  logic       [  PLAN_W:0] plan_tail_q  [RD_CLIENTS];
  req_blocks_t             plan_block_q [RD_CLIENTS];
  logic       [DATA_W-1:0] block_base_q [ROB_BLOCKS];
  logic       [ROB_SLOT_W:0] block_next_q [ROB_BLOCKS];
  rob_slot_t               block_last_q [ROB_BLOCKS];
  qpos_t                   block_qpos_q [ROB_BLOCKS];

  logic       [DATA_W-1:0] head_line    [RD_CLIENTS];
  req_lines_t              head_lines   [RD_CLIENTS];
  req_blocks_t             head_blocks  [RD_CLIENTS];
  rob_slot_t               head_last    [RD_CLIENTS];
  rob_block_t              fill_block   [RD_CLIENTS];
  logic       [    HELD_W:0] fill_offset  [RD_CLIENTS];
  logic       [RD_CLIENTS-1:0] fill_known;
  logic       [ROB_SLOT_W:0] fill_next    [RD_CLIENTS];
  rob_slot_t               fill_last    [RD_CLIENTS];
  rob_block_t              wr_block;
  rob_slot_t               wr_slot;
  logic       [DATA_W-1:0] wr_base;
  logic       [ROB_SLOT_W:0] wr_next;
  logic       [ROB_SLOT_W+REQ_LINES_W:0] head_span [RD_CLIENTS];

  assign wr_block = rob_wr_addr[ROB_BANK_ADDR_W-1-:ROB_BLOCK_W];
  assign wr_slot  = {rob_wr_addr[ROB_SLOT_W-2:0], rob_wr_bank};
  assign wr_base  = block_base_q[wr_block];
  assign wr_next  = block_next_q[wr_block];

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_plan
    assign head_line[c] = plan_line_q[c][plan_head_q[c][PLAN_W-1:0]];
    assign head_lines[c] = plan_lines_q[c][plan_head_q[c][PLAN_W-1:0]];
    assign head_span[c] = (ROB_SLOT_W + REQ_LINES_W + 1)'(head_line[c][ROB_SLOT_W-1:0]) +
        (ROB_SLOT_W + REQ_LINES_W + 1)'(head_lines[c]) - 1'b1;
    assign head_blocks[c] = req_blocks_t'(head_span[c] >> ROB_SLOT_W) + 1'b1;
    assign head_last[c] = head_span[c][ROB_SLOT_W-1:0];
    assign fill_offset[c] = (HELD_W + 1)'(fill_qpos -
        block_qpos_q[held_q[c][held_head_q[c][HELD_W-1:0]]]);
    assign fill_known[c] = (held_head_q[c] != held_tail_q[c]) &&
        (qpos_t'(fill_offset[c]) == fill_qpos -
        block_qpos_q[held_q[c][held_head_q[c][HELD_W-1:0]]]) &&
        (fill_offset[c] < held_tail_q[c] - held_head_q[c]);
    assign fill_block[c] = held_q[c][HELD_W'(held_head_q[c] + fill_offset[c])];
    assign fill_next[c] = block_next_q[fill_block[c]];
    assign fill_last[c] = block_last_q[fill_block[c]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plan_head_q[c]  <= '0;
        plan_tail_q[c]  <= '0;
        plan_block_q[c] <= '0;
      end else begin
        if (item_valid && item_ready && item.client == rd_client_e'(c)) begin
          plan_line_q[c][plan_tail_q[c][PLAN_W-1:0]]  <= DATA_W'(item.line);
          plan_lines_q[c][plan_tail_q[c][PLAN_W-1:0]] <= item.lines;
          plan_tail_q[c] <= plan_tail_q[c] + 1'b1;
        end
        if (block_push[c]) begin
          if (plan_block_q[c] + 1'b1 == head_blocks[c]) begin
            plan_block_q[c] <= '0;
            plan_head_q[c]  <= plan_head_q[c] + 1'b1;
          end else begin
            plan_block_q[c] <= plan_block_q[c] + 1'b1;
          end
        end
      end
    end

    a_push_planned :
    assert property (@(posedge clk) disable iff (!rst_n)
        !block_push[c] || plan_head_q[c] != plan_tail_q[c]);

    a_fill_known :
    assert property (@(posedge clk) disable iff (!rst_n) !fill_valid[c] || fill_known[c]);

    a_fill_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fill_valid[c] || (fill_level == fill_next[c] + 1'b1 &&
        fill_next[c] <= (ROB_SLOT_W + 1)'(fill_last[c])));

    a_fill_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(fill_valid[c] && rob_wr_valid) || wr_block == fill_block[c]);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      if (block_push[c]) begin
        block_base_q[block_pushed] <= {head_line[c][DATA_W-1:ROB_SLOT_W], ROB_SLOT_W'(0)} +
            DATA_W'({plan_block_q[c], ROB_SLOT_W'(0)});
        block_next_q[block_pushed] <= (plan_block_q[c] == '0) ?
            (ROB_SLOT_W + 1)'(head_line[c][ROB_SLOT_W-1:0]) : '0;
        block_last_q[block_pushed] <= (plan_block_q[c] + 1'b1 == head_blocks[c]) ?
            head_last[c] : '1;
        block_qpos_q[block_pushed] <= tail_q[c];
      end
      if (fill_valid[c]) begin
        block_next_q[fill_block[c]] <= block_next_q[fill_block[c]] + 1'b1;
      end
    end
  end

  // a reader frees a block only after reading its last line, which it takes
  // only once filled
  logic [RD_CLIENTS-1:0] head_filled;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_release
    logic [ROB_SLOT_W:0] next;
    rob_slot_t           last;
    assign next = block_next_q[held_q[c][held_head_q[c][HELD_W-1:0]]];
    assign last = block_last_q[held_q[c][held_head_q[c][HELD_W-1:0]]];
    assign head_filled[c] = next > (ROB_SLOT_W + 1)'(last);
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) assume (head_filled[c]);
      end
    end
  end

  a_write_filled :
  assert property (@(posedge clk) disable iff (!rst_n) !rob_wr_valid || fill_valid != '0);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rob_wr_valid || block_held_q[wr_block]);

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rob_wr_valid || rob_wr_data == wr_base + DATA_W'(wr_slot));

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rob_wr_valid || (ROB_SLOT_W + 1)'(wr_slot) == wr_next);
`endif

`ifdef IDS
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !arvalid || arid[AXI_ID_W-1:RD_ID_W] == '0);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !arvalid || (!bus_busy_q[arid[RD_ID_W-1:0]] && id_used_q[arid[RD_ID_W-1:0]]));

  a_id_free_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !id_write_valid || !id_used_q[id_write_id]);

  a_id_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !id_release_valid || (id_used_q[id_release_id] && !bus_busy_q[id_release_id]));
`endif

  // reachability
  c_all_ids :
  cover property (@(posedge clk) disable iff (!rst_n) id_used_q == '1 && id_release_valid);

  c_bus_full :
  cover property (@(posedge clk) disable iff (!rst_n) bus_busy_q == '1 && r_fire && rlast);

  c_synthetic :
  cover property (@(posedge clk) disable iff (!rst_n) id_release_valid && !bus_busy_q[id_release_id] &&
      synth_valid && synth_ready);

endmodule
