// Proof harness for read IDs through the AR issuer and the R path, with the readers left free
module erm_dma_rd_ids_prop
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          item_valid,
    input rd_item_t                      item,
    input erm_ctx_key_t [     N_CTX-1:0] ctx_keys,
    input logic         [RD_CLIENTS-1:0] release_valid,
    input rob_block_t   [RD_CLIENTS-1:0] release_block,
    input logic         [ ROB_BANKS-1:0] tx_bank_req,

    // memory: AR backpressure, and the ID, response and timing of each R beat
    input logic               arready,
    input logic               pick_valid,
    input logic [RD_ID_W-1:0] pick_id,
    input logic [        1:0] pick_resp
);

  // design outputs that only some properties read
  // verilator lint_off UNUSEDSIGNAL
  qpos_t        [RD_CLIENTS-1:0] block_tail;
  line_t                         rdata;
  logic                          item_ready;
  logic         [RD_CLIENTS-1:0] block_push;
  rob_block_t                    block_pushed;
  logic                          id_release_valid;
  logic         [   RD_ID_W-1:0] id_release_id;
  logic                          id_write_valid;
  logic         [   RD_ID_W-1:0] id_write_id;
  rd_id_entry_t                  id_write_entry;
  logic                          synth_valid;
  logic                          synth_ready;
  synth_burst_t                  synth_burst;
  logic         [  AXI_ID_W-1:0] arid;
  addr_t                         araddr;
  logic         [ AXI_LEN_W-1:0] arlen;
  logic         [           2:0] arsize;
  logic         [           1:0] arburst;
  logic                          arvalid;
  logic         [  AXI_ID_W-1:0] rid;
  logic         [           1:0] rresp;
  logic                          rlast;
  logic                          rvalid;
  logic                          rready;
  logic                          rob_wr_valid;
  logic                          rob_wr_bank;
  rob_addr_t                     rob_wr_addr;
  line_t                         rob_wr_data;
  logic         [RD_CLIENTS-1:0] fill_valid;
  qpos_t                         fill_qpos;
  logic         [  ROB_SLOT_W:0] fill_level;
  logic                          fill_err;
  logic                          arrive_valid;
  tx_slot_t                      arrive_slot;
  logic                          arrive_err;
  logic                          err_valid;
  rd_client_e                    err_client;
  ctx_id_t                       err_owner;
  line_addr_t                    err_line;
  logic                          err_decerr;
  // verilator lint_on UNUSEDSIGNAL

  erm_dma_rd_issue u_rd_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item            (item),
      .ctx_keys        (ctx_keys),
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
  logic  [AXI_MAX_READS-1:0] bus_busy_q;
  line_t                     bus_line_q    [AXI_MAX_READS];
  logic  [    AXI_LEN_W-1:0] bus_len_q     [AXI_MAX_READS];
  logic  [    AXI_LEN_W-1:0] bus_beat_q    [AXI_MAX_READS];
  logic                      r_wait_q;
  logic  [      RD_ID_W-1:0] r_wait_id_q;
  logic  [              1:0] r_wait_resp_q;
  logic  [      RD_ID_W-1:0] r_id;
  logic                      ar_fire;
  logic                      r_fire;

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
  rob_block_t                  held_q       [RD_CLIENTS] [HELD_DEPTH];
  logic       [      HELD_W:0] held_head_q  [RD_CLIENTS];
  logic       [      HELD_W:0] held_tail_q  [RD_CLIENTS];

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


  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) !arvalid || arid[AXI_ID_W-1:RD_ID_W] == '0);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !arvalid || (!bus_busy_q[arid[RD_ID_W-1:0]] && id_used_q[arid[RD_ID_W-1:0]]));

  a_id_free_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !id_write_valid || !id_used_q[id_write_id]);

  a_id_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !id_release_valid || (id_used_q[id_release_id] && !bus_busy_q[id_release_id]));


  // IDs given back once, to show their reuse
  logic [AXI_MAX_READS-1:0] id_reused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_reused_q <= '0;
    end else if (id_release_valid) begin
      id_reused_q[id_release_id] <= 1'b1;
    end
  end

  // Induction invariants. Every ID in use has exactly one last beat still to
  // come, counted where it waits: in the AR register, as a burst on the bus,
  // as a synthetic burst, in the two R stages or in the hold queue. The R
  // path's committed beats never exceed the hold queue, so none is dropped.
  // The beat tag below copies the R path's own, to read the hold queue's
  // entries, and the two depths are the R path's queue sizes. A change to
  // either must be made here too, or the induction fails.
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
  } hold_tag_t;

  localparam int unsigned TOKEN_W = 4;
  localparam int unsigned SYNTH_DEPTH = 4;
  localparam int unsigned HOLD_DEPTH = 8;

  logic [TOKEN_W-1:0] tokens[AXI_MAX_READS];
  logic [TOKEN_W+1:0] committed_base;

  always_comb begin
    for (int unsigned i = 0; i < AXI_MAX_READS; i++) begin
      tokens[i] = '0;
      if (u_rd_issue.u_ar_reg.main_valid_q && u_rd_issue.u_ar_reg.main_data_q.id == RD_ID_W'(i)) begin
        tokens[i] = tokens[i] + 1'b1;
      end
      if (u_rd_issue.u_ar_reg.skid_valid_q && u_rd_issue.u_ar_reg.skid_data_q.id == RD_ID_W'(i)) begin
        tokens[i] = tokens[i] + 1'b1;
      end
      if (bus_busy_q[i]) begin
        tokens[i] = tokens[i] + 1'b1;
      end
      for (int unsigned k = 0; k < SYNTH_DEPTH; k++) begin
        if (k < 32'(u_rd_resp.u_synth.count_q) &&
            u_rd_resp.u_synth.mem_q[2'(u_rd_resp.u_synth.rd_ptr_q + 2'(k))].id == RD_ID_W'(i)) begin
          tokens[i] = tokens[i] + 1'b1;
        end
      end
      if (u_rd_resp.r_valid_q1 && u_rd_resp.r_last_q1 && u_rd_resp.r_id_q1 == RD_ID_W'(i)) begin
        tokens[i] = tokens[i] + 1'b1;
      end
      if (u_rd_resp.w_valid_q2 && u_rd_resp.w_tag_q2.last && u_rd_resp.w_tag_q2.id == RD_ID_W'(i)) begin
        tokens[i] = tokens[i] + 1'b1;
      end
      for (int unsigned k = 0; k < HOLD_DEPTH; k++) begin
        hold_tag_t entry;
        entry = hold_tag_t'(u_rd_resp.u_hold.tag_q[3'(u_rd_resp.u_hold.rd_ptr_q+3'(k))]);
        if (k < 32'(u_rd_resp.u_hold.count_q) && entry.last && entry.id == RD_ID_W'(i)) begin
          tokens[i] = tokens[i] + 1'b1;
        end
      end
    end
  end

  assign committed_base = (TOKEN_W + 2)'(u_rd_resp.hold_fill) + (TOKEN_W + 2)'(u_rd_resp.w_valid_q2) +
      (TOKEN_W + 2)'(u_rd_resp.r_valid_q1);

  for (genvar i = 0; i < AXI_MAX_READS; i++) begin : g_token
    a_one_last :
    assert property (@(posedge clk) disable iff (!rst_n) tokens[i] == TOKEN_W'(id_used_q[i]));

    a_issuer_free :
    assert property (@(posedge clk) disable iff (!rst_n) u_rd_issue.id_free_q[i] == !id_used_q[i]);
  end

  a_skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_rd_issue.u_ar_reg.skid_valid_q || u_rd_issue.u_ar_reg.main_valid_q);

  a_synth_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_rd_resp.u_synth.count_q) <= SYNTH_DEPTH &&
      u_rd_resp.u_synth.wr_ptr_q == 2'(u_rd_resp.u_synth.rd_ptr_q + 2'(u_rd_resp.u_synth.count_q)));

  a_hold_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_rd_resp.u_hold.count_q) <= HOLD_DEPTH &&
      u_rd_resp.u_hold.wr_ptr_q == 3'(u_rd_resp.u_hold.rd_ptr_q + 3'(u_rd_resp.u_hold.count_q)));

  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n) committed_base <= (TOKEN_W + 2)'(HOLD_DEPTH) &&
      (!u_rd_resp.room_q || committed_base < (TOKEN_W + 2)'(HOLD_DEPTH)) &&
      (!u_rd_resp.ready_q || u_rd_resp.room_q));

  a_r_wait_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !r_wait_q || bus_busy_q[r_wait_id_q]);

  // reachability
  c_all_ids :
  cover property (@(posedge clk) disable iff (!rst_n) id_used_q == '1 && id_release_valid);

  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && id_reused_q[arid[RD_ID_W-1:0]]);

  c_bus_full :
  cover property (@(posedge clk) disable iff (!rst_n) bus_busy_q == '1 && r_fire && rlast);

  c_synthetic :
  cover property (@(posedge clk) disable iff (!rst_n) id_release_valid && !bus_busy_q[id_release_id] &&
      synth_valid && synth_ready);

endmodule
