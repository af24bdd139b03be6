// Proof harness for the DMA read path: request order per client and one burst per read ID
module erm_dma_rob_prop
  import erm_pkg::*;
  import erm_dma_pkg::*;
#(
    localparam int unsigned LOAD_REQ_DEPTH = 4,
    localparam int unsigned SHADOW_DEPTH   = 8,
    localparam int unsigned SHADOW_W       = $clog2(SHADOW_DEPTH),
    localparam int unsigned MAX_BYTES      = 16 * LINE_BYTES
) (
    input logic clk,
    input logic rst_n,

    // clients
    input logic                            fetch_valid,
    input erm_fetch_req_t                  fetch_req,
    input logic                            load_valid,
    input erm_load_req_t                   load_req,
    input logic                            tx_valid,
    input erm_txrd_req_t                   tx_req,
    input erm_ctx_key_t   [     N_CTX-1:0] ctx_keys,
    input logic           [RD_CLIENTS-1:0] path_space,
    input logic           [RD_CLIENTS-1:0] out_ready,

    // memory: AR backpressure, and the ID, response and timing of each R beat
    input logic               arready,
    input logic               pick_valid,
    input logic [RD_ID_W-1:0] pick_id,
    input logic [        1:0] pick_resp
);

  // design outputs that only some properties read
  // verilator lint_off UNUSEDSIGNAL
  logic                                         fetch_ready;
  logic                                         load_ready;
  logic                                         tx_ready;
  logic                                         tx_dead;
  logic                                         load_queued;
  logic                                         load_dropped;
  inc_t                                         grant_tx_inc;
  logic                                         item_valid;
  logic                                         item_ready;
  rd_item_t                                     item;
  logic         [RD_CLIENTS-1:0]                grant;
  rd_walk_t                                     grant_walk;
  realign_t                                     grant_realign;
  ring_id_t                                     grant_ring;
  load_tag_t                                    grant_load;
  ctx_id_t                                      grant_tx_ctx;
  logic         [RD_CLIENTS-1:0]                walk_space;
  tx_slot_t                                     tx_slot;
  tx_slot_t                                     fetch_slot;
  tx_slot_t                                     load_slot;

  qpos_t        [RD_CLIENTS-1:0]                block_tail;
  logic         [RD_CLIENTS-1:0]                block_push;
  rob_block_t                                   block_pushed;
  logic         [RD_CLIENTS-1:0]                release_valid;
  rob_block_t   [RD_CLIENTS-1:0]                release_block;
  logic                                         id_release_valid;
  logic         [   RD_ID_W-1:0]                id_release_id;
  logic                                         id_write_valid;
  logic         [   RD_ID_W-1:0]                id_write_id;
  rd_id_entry_t                                 id_write_entry;
  logic                                         synth_valid;
  logic                                         synth_ready;
  synth_burst_t                                 synth_burst;

  logic         [  AXI_ID_W-1:0]                arid;
  addr_t                                        araddr;
  logic         [ AXI_LEN_W-1:0]                arlen;
  logic         [           2:0]                arsize;
  logic         [           1:0]                arburst;
  logic                                         arvalid;
  logic         [  AXI_ID_W-1:0]                rid;
  line_t                                        rdata;
  logic         [           1:0]                rresp;
  logic                                         rlast;
  logic                                         rvalid;
  logic                                         rready;

  logic                                         rob_wr_valid;
  logic                                         rob_wr_bank;
  rob_addr_t                                    rob_wr_addr;
  line_t                                        rob_wr_data;
  logic         [RD_CLIENTS-1:0]                fill_valid;
  qpos_t                                        fill_qpos;
  logic         [  ROB_SLOT_W:0]                fill_level;
  logic                                         fill_err;
  logic                                         arrive_valid;
  tx_slot_t                                     arrive_slot;
  logic                                         arrive_err;
  logic                                         err_valid;
  rd_client_e                                   err_client;
  ctx_id_t                                      err_owner;
  line_addr_t                                   err_line;
  logic                                         err_decerr;

  logic         [RD_CLIENTS-1:0][ROB_BANKS-1:0] rob_req;
  rob_addr_t    [RD_CLIENTS-1:0][ROB_BANKS-1:0] rob_addr;
  logic         [RD_CLIENTS-1:0][ROB_BANKS-1:0] rob_gnt;
  line_t        [ ROB_BANKS-1:0]                rob_data;

  logic         [RD_CLIENTS-1:0]                out_valid;
  line_t        [RD_CLIENTS-1:0]                out_data;
  logic         [RD_CLIENTS-1:0]                out_last;
  logic         [RD_CLIENTS-1:0]                out_err;
  // verilator lint_on UNUSEDSIGNAL

  logic                                         active_q;

  // read path, wired as in the DMA engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  erm_dma_rd_req u_rd_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active_q),
      .sq_dma_fetch_valid(fetch_valid),
      .dma_sq_fetch_ready(fetch_ready),
      .sq_dma_fetch      (fetch_req),
      .seq_dma_load_valid(load_valid),
      .dma_seq_load_ready(load_ready),
      .seq_dma_load      (load_req),
      .tx_dma_rd_valid   (tx_valid),
      .dma_tx_rd_ready   (tx_ready),
      .tx_dma_rd         (tx_req),
      .ctx_keys          (ctx_keys),
      .tx_dead           (tx_dead),
      .load_queued       (load_queued),
      .load_dropped      (load_dropped),
      .item_valid        (item_valid),
      .item_ready        (item_ready),
      .item              (item),
      .grant             (grant),
      .grant_walk        (grant_walk),
      .grant_realign     (grant_realign),
      .grant_ring        (grant_ring),
      .grant_load        (grant_load),
      .grant_tx_ctx      (grant_tx_ctx),
      .grant_tx_inc      (grant_tx_inc),
      .walk_space        (walk_space),
      .path_space        (path_space),
      .tx_slot           (tx_slot),
      .release_valid     (release_valid)
  );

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
      .tx_bank_req     (rob_req[RDC_TX]),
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

  erm_dma_rob u_rob (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rob_wr_valid),
      .wr_bank (rob_wr_bank),
      .wr_addr (rob_wr_addr),
      .wr_data (rob_wr_data),
      .rd_req  (rob_req),
      .rd_addr (rob_addr),
      .rd_gnt  (rob_gnt),
      .rd_data (rob_data)
  );

  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_FETCH_MAX_BLOCKS),
      .REQ_DEPTH    (4),
      .WINDOW       (2),
      .WHOLE_REQUEST(1'b0)
  ) u_fetch_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (grant[RDC_FETCH]),
      .req_walk     (grant_walk),
      .req_space    (walk_space[RDC_FETCH]),
      .req_slot     (fetch_slot),
      .block_push   (block_push[RDC_FETCH]),
      .block_pushed (block_pushed),
      .block_tail   (block_tail[RDC_FETCH]),
      .fill_valid   (fill_valid[RDC_FETCH]),
      .fill_qpos    (fill_qpos),
      .fill_level   (fill_level),
      .fill_err     (fill_err),
      .arrive_valid (1'b0),
      .arrive_slot  ('0),
      .arrive_err   (1'b0),
      .bank_req     (rob_req[RDC_FETCH]),
      .bank_addr    (rob_addr[RDC_FETCH]),
      .bank_gnt     (rob_gnt[RDC_FETCH]),
      .bank_rdata   (rob_data),
      .out_valid    (out_valid[RDC_FETCH]),
      .out_ready    (out_ready[RDC_FETCH]),
      .out_data     (out_data[RDC_FETCH]),
      .out_last     (out_last[RDC_FETCH]),
      .out_err      (out_err[RDC_FETCH]),
      .release_valid(release_valid[RDC_FETCH]),
      .release_block(release_block[RDC_FETCH])
  );

  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_BLOCKS),
      .REQ_DEPTH    (LOAD_REQ_DEPTH),
      .WINDOW       (4),
      .WHOLE_REQUEST(1'b0)
  ) u_load_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (grant[RDC_LOAD]),
      .req_walk     (grant_walk),
      .req_space    (walk_space[RDC_LOAD]),
      .req_slot     (load_slot),
      .block_push   (block_push[RDC_LOAD]),
      .block_pushed (block_pushed),
      .block_tail   (block_tail[RDC_LOAD]),
      .fill_valid   (fill_valid[RDC_LOAD]),
      .fill_qpos    (fill_qpos),
      .fill_level   (fill_level),
      .fill_err     (fill_err),
      .arrive_valid (1'b0),
      .arrive_slot  ('0),
      .arrive_err   (1'b0),
      .bank_req     (rob_req[RDC_LOAD]),
      .bank_addr    (rob_addr[RDC_LOAD]),
      .bank_gnt     (rob_gnt[RDC_LOAD]),
      .bank_rdata   (rob_data),
      .out_valid    (out_valid[RDC_LOAD]),
      .out_ready    (out_ready[RDC_LOAD]),
      .out_data     (out_data[RDC_LOAD]),
      .out_last     (out_last[RDC_LOAD]),
      .out_err      (out_err[RDC_LOAD]),
      .release_valid(release_valid[RDC_LOAD]),
      .release_block(release_block[RDC_LOAD])
  );

  erm_dma_rob_rd #(
      .QUEUE_DEPTH  (ROB_BLOCKS),
      .REQ_DEPTH    (TX_SLOTS),
      .WINDOW       (8),
      .WHOLE_REQUEST(1'b1),
      .PRIME        (1'b1)
  ) u_tx_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_push     (grant[RDC_TX]),
      .req_walk     (grant_walk),
      .req_space    (walk_space[RDC_TX]),
      .req_slot     (tx_slot),
      .block_push   (block_push[RDC_TX]),
      .block_pushed (block_pushed),
      .block_tail   (block_tail[RDC_TX]),
      .fill_valid   (fill_valid[RDC_TX]),
      .fill_qpos    (fill_qpos),
      .fill_level   (fill_level),
      .fill_err     (fill_err),
      .arrive_valid (arrive_valid),
      .arrive_slot  (arrive_slot),
      .arrive_err   (arrive_err),
      .bank_req     (rob_req[RDC_TX]),
      .bank_addr    (rob_addr[RDC_TX]),
      .bank_gnt     (rob_gnt[RDC_TX]),
      .bank_rdata   (rob_data),
      .out_valid    (out_valid[RDC_TX]),
      .out_ready    (out_ready[RDC_TX]),
      .out_data     (out_data[RDC_TX]),
      .out_last     (out_last[RDC_TX]),
      .out_err      (out_err[RDC_TX]),
      .release_valid(release_valid[RDC_TX]),
      .release_block(release_block[RDC_TX])
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Memory. Each ID holds at most one burst, which the ID property below
  // checks, so one entry per ID keeps R in order within the ID. A beat may
  // come from any ID with a burst outstanding, bursts interleave, and a beat
  // holds until taken. Its data is the low bits of its line address.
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

  // Clients. A request holds until taken, asks for 1 to 16 lines that fit
  // the client's share of the small buffer, and a client has at most
  // SHADOW_DEPTH requests in the engine.
  function automatic int unsigned request_blocks(addr_t addr, int unsigned bytes);
    int unsigned lines;
    lines = (32'(addr[BYTE_OFF_W-1:0]) + bytes - 1) / LINE_BYTES + 1;
    return (32'(addr[BYTE_OFF_W+:ROB_SLOT_W]) + lines - 1) / ROB_BLOCK_LINES + 1;
  endfunction

  logic           [RD_CLIENTS-1:0] wait_q;
  erm_fetch_req_t                  fetch_held_q;
  erm_load_req_t                   load_held_q;
  erm_txrd_req_t                   tx_held_q;
  logic           [RD_CLIENTS-1:0] port_valid;
  logic           [RD_CLIENTS-1:0] port_fire;
  logic           [    SHADOW_W:0] count_q      [RD_CLIENTS];

  assign port_valid = {tx_valid, load_valid, fetch_valid};
  assign port_fire  = port_valid & {tx_ready, load_ready, fetch_ready};

  always_comb begin
    if (rst_n) begin
      if (wait_q[RDC_FETCH]) assume (fetch_valid && fetch_req == fetch_held_q);
      if (wait_q[RDC_LOAD]) assume (load_valid && load_req == load_held_q);
      if (wait_q[RDC_TX]) assume (tx_valid && tx_req == tx_held_q);
      if (fetch_valid) begin
        assume (fetch_req.bytes != '0 && 32'(fetch_req.bytes) <= MAX_BYTES &&
                request_blocks(fetch_req.addr, 32'(fetch_req.bytes)) <= ROB_FETCH_MAX_BLOCKS);
      end
      if (load_valid) begin
        assume (load_req.bytes != '0 && 32'(load_req.bytes) <= MAX_BYTES &&
                request_blocks(load_req.src_addr, 32'(load_req.bytes)) <= ROB_HALF_BLOCKS);
      end
      if (tx_valid) begin
        assume (tx_req.bytes != '0 && 32'(tx_req.bytes) <= MAX_BYTES &&
                request_blocks(tx_req.src_addr, 32'(tx_req.bytes)) <= ROB_HALF_BLOCKS);
      end
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        if (port_valid[c] && !wait_q[c]) assume (32'(count_q[c]) < SHADOW_DEPTH);
      end
    end
  end

  // Expected lines of each client, from its grants in order. A line leaves
  // with the next position of the oldest request, and its data must be that
  // line unless it is flagged as failed.
  logic       [    DATA_W-1:0] shadow_line_q [RD_CLIENTS] [SHADOW_DEPTH];
  req_lines_t                  shadow_lines_q[RD_CLIENTS] [SHADOW_DEPTH];
  logic       [    SHADOW_W:0] shadow_head_q [RD_CLIENTS];
  logic       [    SHADOW_W:0] shadow_tail_q [RD_CLIENTS];
  req_lines_t                  pos_q         [RD_CLIENTS];
  logic       [RD_CLIENTS-1:0] out_fire;
  logic       [RD_CLIENTS-1:0] shadow_empty;
  logic       [    DATA_W-1:0] head_line     [RD_CLIENTS];
  req_lines_t                  head_lines    [RD_CLIENTS];

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_shadow
    assign out_fire[c] = out_valid[c] && out_ready[c];
    assign shadow_empty[c] = (shadow_head_q[c] == shadow_tail_q[c]);
    assign head_line[c] = shadow_line_q[c][shadow_head_q[c][SHADOW_W-1:0]];
    assign head_lines[c] = shadow_lines_q[c][shadow_head_q[c][SHADOW_W-1:0]];

    always_ff @(posedge clk) begin
      if (grant[c]) begin
        shadow_line_q[c][shadow_tail_q[c][SHADOW_W-1:0]]  <= DATA_W'(item.line);
        shadow_lines_q[c][shadow_tail_q[c][SHADOW_W-1:0]] <= item.lines;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[c]        <= 1'b0;
        count_q[c]       <= '0;
        shadow_head_q[c] <= '0;
        shadow_tail_q[c] <= '0;
        pos_q[c]         <= '0;
      end else begin
        wait_q[c] <= port_valid[c] && !port_fire[c];
        count_q[c] <= count_q[c] + (SHADOW_W + 1)'(port_fire[c]) -
            (SHADOW_W + 1)'(c == RDC_LOAD && u_rd_req.load_drop) -
            (SHADOW_W + 1)'(c == RDC_LOAD && u_rd_req.port_drop) -
            (SHADOW_W + 1)'(c == RDC_TX && tx_dead) -
            (SHADOW_W + 1)'(out_fire[c] && out_last[c]);
        if (grant[c]) begin
          shadow_tail_q[c] <= shadow_tail_q[c] + 1'b1;
        end
        if (out_fire[c]) begin
          pos_q[c] <= out_last[c] ? '0 : pos_q[c] + 1'b1;
          if (out_last[c]) begin
            shadow_head_q[c] <= shadow_head_q[c] + 1'b1;
          end
        end
      end
    end

    a_out_requested :
    assert property (@(posedge clk) disable iff (!rst_n) !out_fire[c] || !shadow_empty[c]);

    a_out_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        !out_fire[c] || out_last[c] == (pos_q[c] == head_lines[c] - 1'b1));

    a_out_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !out_fire[c] || out_err[c] || out_data[c] == head_line[c] + DATA_W'(pos_q[c]));

    c_request_done :
    cover property (@(posedge clk) disable iff (!rst_n) out_fire[c] && out_last[c] && !out_err[c] &&
        pos_q[c] != '0);
  end

  always_ff @(posedge clk) begin
    if (fetch_valid && !wait_q[RDC_FETCH]) fetch_held_q <= fetch_req;
    if (load_valid && !wait_q[RDC_LOAD]) load_held_q <= load_req;
    if (tx_valid && !wait_q[RDC_TX]) tx_held_q <= tx_req;
  end

  // IDs: taken by a burst at issue and given back by the R path after its
  // last beat, or after the last synthetic beat
  logic [AXI_MAX_READS-1:0] id_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_used_q <= '0;
    end else begin
      if (id_release_valid) begin
        id_used_q[id_release_id] <= 1'b0;
      end
      if (id_write_valid) begin
        id_used_q[id_write_id] <= 1'b1;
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

  // IDs and blocks that have been given back once, to show their reuse
  logic [AXI_MAX_READS-1:0] id_reused_q;
  logic [   ROB_BLOCKS-1:0] block_reused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_reused_q    <= '0;
      block_reused_q <= '0;
    end else begin
      if (id_release_valid) begin
        id_reused_q[id_release_id] <= 1'b1;
      end
      for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
        if (release_valid[c]) begin
          block_reused_q[release_block[c]] <= 1'b1;
        end
      end
    end
  end

  // reachability
  c_id_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && id_reused_q[arid[RD_ID_W-1:0]]);

  c_block_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) block_push != '0 &&
      block_reused_q[block_pushed]);

  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && !rlast && bus_busy_q != '0 &&
      (bus_busy_q & (bus_busy_q - 1'b1)) != '0);

  c_synthetic :
  cover property (@(posedge clk) disable iff (!rst_n) synth_valid && synth_ready);

  c_all_ids :
  cover property (@(posedge clk) disable iff (!rst_n) id_used_q == '1);

endmodule
