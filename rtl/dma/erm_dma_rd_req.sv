// Read request intake and reorder-buffer reservation. Each fetch, load and host-packet request
// is sized in buffer blocks when it is taken and reserved whole before any of its reads goes
// out. Requests are granted round robin across the three clients. One that does not fit holds
// a claim, so no later request takes the blocks it waits for. Command fetch may hold
// ROB_FETCH_MAX_BLOCKS, and loads and host packets share the rest: each may fill it while the
// other has nothing waiting, and only half of it while the other does. A dead load is taken at
// the port even while the intake is full, or leaves the intake head, without a reservation or a
// done event. A dead payload read leaves the intake head without a reservation and is returned
// in its place as a single flagged beat.
module erm_dma_rd_req
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    input  logic           sq_dma_fetch_valid,
    output logic           dma_sq_fetch_ready,
    input  erm_fetch_req_t sq_dma_fetch,
    input  logic           seq_dma_load_valid,
    output logic           dma_seq_load_ready,
    input  erm_load_req_t  seq_dma_load,
    input  logic           tx_dma_rd_valid,
    output logic           dma_tx_rd_ready,
    input  erm_txrd_req_t  tx_dma_rd,

    // dead loads and payload reads
    input  erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    output logic                     tx_dead,
    output logic                     load_queued,
    output logic                     load_dropped,

    output logic     item_valid,
    input  logic     item_ready,
    output rd_item_t item,

    output logic      [RD_CLIENTS-1:0] grant,
    output rd_walk_t                   grant_walk,
    output realign_t                   grant_realign,
    output ring_id_t                   grant_ring,
    output load_tag_t                  grant_load,
    output ctx_id_t                    grant_tx_ctx,
    output inc_t                       grant_tx_inc,
    input  logic      [RD_CLIENTS-1:0] walk_space,
    input  logic      [RD_CLIENTS-1:0] path_space,
    input  tx_slot_t                   tx_slot,

    input logic [RD_CLIENTS-1:0] release_valid
);

  typedef struct packed {
    line_addr_t  line;
    rob_slot_t   first_slot;
    req_lines_t  lines;
    req_blocks_t blocks;
    realign_t    realign;
  } sizing_t;

  typedef struct packed {
    sizing_t  size;
    ring_id_t ring;
  } fetch_entry_t;

  typedef struct packed {
    sizing_t   size;
    load_tag_t load;
  } load_entry_t;

  typedef struct packed {
    sizing_t size;
    ctx_id_t ctx;
    inc_t    inc;
  } tx_entry_t;

  // lines, blocks and realignment of a request of 1 to 16,384 bytes
  function automatic sizing_t size_request(addr_t addr, pkt_bytes_t bytes);
    sizing_t                     s;
    logic    [CHUNK_BYTES_W+1:0] span;
    logic    [    REQ_LINES_W:0] slot_span;
    logic    [   BYTE_OFF_W-1:0] offset;
    offset = addr[BYTE_OFF_W-1:0];
    span = (CHUNK_BYTES_W + 2)'(offset) + (CHUNK_BYTES_W + 2)'(bytes) - 1'b1;
    s.line = addr[ADDR_W-1:BYTE_OFF_W];
    s.first_slot = addr[BYTE_OFF_W+:ROB_SLOT_W];
    s.lines = REQ_LINES_W'(span >> BYTE_OFF_W) + 1'b1;
    slot_span = (REQ_LINES_W + 1)'(s.first_slot) + (REQ_LINES_W + 1)'(s.lines) - 1'b1;
    s.blocks = REQ_BLOCKS_W'(slot_span >> ROB_SLOT_W) + 1'b1;
    s.realign.shift = (offset == '0) ? shift_t'(LINE_BYTES) : shift_t'(offset);
    s.realign.skip_first = (offset != '0);
    // with as many lines as beats the last beat needs a line of its own
    s.realign.flush = (offset != '0) &&
        (s.lines == REQ_LINES_W'(((CHUNK_BYTES_W + 2)'(bytes) + (CHUNK_BYTES_W + 2)'(LINE_BYTES - 1)) >> BYTE_OFF_W));
    return s;
  endfunction

  logic                                  fetch_valid;
  logic                                  fetch_pop;
  fetch_entry_t                          fetch_head;
  logic                                  load_valid;
  logic                                  load_pop;
  load_entry_t                           load_head;
  logic                                  tx_valid;
  logic                                  tx_pop;
  tx_entry_t                             tx_head;
  logic                                  load_drop;
  logic                                  port_drop;
  logic                                  load_head_dead;
  logic                                  tx_head_dead;
  logic                                  fetch_push_ready;
  logic                                  load_push_ready;
  logic                                  tx_push_ready;

  sizing_t      [        RD_CLIENTS-1:0] size;
  logic         [        RD_CLIENTS-1:0] pending;
  logic         [        RD_CLIENTS-1:0] eligible;
  logic         [        RD_CLIENTS-1:0] fits;

  logic         [       ROB_COUNT_W-1:0] free_blocks_q;
  logic         [       ROB_COUNT_W-1:0] tx_blocks_q;
  logic         [       ROB_COUNT_W-1:0] load_blocks_q;
  logic         [       ROB_COUNT_W-1:0] fetch_blocks_q;
  logic                                  load_waiting;
  logic                                  tx_waiting;
  logic         [       ROB_COUNT_W-1:0] load_after;
  logic         [       ROB_COUNT_W-1:0] tx_after;
  logic         [        RD_CLIENTS-1:0] over_share;
  logic                                  claim_over_share;
  logic                                  claim_q;
  rd_client_e                            claim_client_q;

  logic         [$clog2(RD_CLIENTS)-1:0] arb_idx;
  logic                                  arb_valid;
  logic                                  arb_accept;
  rd_client_e                            cand;
  sizing_t                               cand_size;
  logic                                  cand_eligible;
  logic                                  cand_fits;
  logic                                  cand_valid;
  logic                                  grant_fire;
  logic                                  claim_start;
  req_blocks_t                           need;
  logic         [                   1:0] released;

  // unused FIFO counts and the one-hot grant are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // Intake, sized on the way in. The fetch and payload heads sit in flops for the grant, and
  // the load intake stays a plain FIFO, because its input also makes the load ready.
  erm_shift_fifo #(
      .data_t(fetch_entry_t),
      .DEPTH (2)
  ) u_fetch_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sq_dma_fetch_valid && active),
      .push_ready(fetch_push_ready),
      .push_data({
        size_request(sq_dma_fetch.addr, pkt_bytes_t'(sq_dma_fetch.bytes)), sq_dma_fetch.ring
      }),
      .pop_valid(fetch_valid),
      .pop_ready(fetch_pop),
      .pop_data(fetch_head),
      .fill_count()
  );

  erm_fifo #(
      .data_t(load_entry_t),
      .DEPTH (2)
  ) u_load_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(seq_dma_load_valid && active && !port_drop),
      .push_ready(load_push_ready),
      .push_data({
        size_request(seq_dma_load.src_addr, seq_dma_load.bytes),
        seq_dma_load.ctx,
        seq_dma_load.pair,
        seq_dma_load.inc,
        seq_dma_load.dst_vline,
        widen_of(seq_dma_load.src_dtype, seq_dma_load.bytes)
      }),
      .pop_valid(load_valid),
      .pop_ready(load_pop),
      .pop_data(load_head),
      .fill_count()
  );

  erm_shift_fifo #(
      .data_t(tx_entry_t),
      .DEPTH (2)
  ) u_tx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(tx_dma_rd_valid && active),
      .push_ready(tx_push_ready),
      .push_data({size_request(tx_dma_rd.src_addr, tx_dma_rd.bytes), tx_dma_rd.ctx, tx_dma_rd.inc}),
      .pop_valid(tx_valid),
      .pop_ready(tx_pop),
      .pop_data(tx_head),
      .fill_count()
  );

  assign dma_sq_fetch_ready = active && fetch_push_ready;
  assign dma_seq_load_ready = active && (load_push_ready || port_drop);
  assign dma_tx_rd_ready = active && tx_push_ready;

  // eligibility
  assign size[RDC_FETCH] = fetch_head.size;
  assign size[RDC_LOAD] = load_head.size;
  assign size[RDC_TX] = tx_head.size;
  assign pending[RDC_FETCH] = fetch_valid;
  assign pending[RDC_LOAD] = load_valid;
  assign pending[RDC_TX] = tx_valid;

  // shares of loads and host packets
  assign load_waiting = load_valid && !load_head_dead;
  assign tx_waiting = tx_valid;
  assign load_after = load_blocks_q + ROB_COUNT_W'(size[RDC_LOAD].blocks);
  assign tx_after = tx_blocks_q + ROB_COUNT_W'(size[RDC_TX].blocks);

  // the waiting flags select late, after both limits are compared
  assign over_share[RDC_FETCH] = fetch_blocks_q + ROB_COUNT_W'(size[RDC_FETCH].blocks) >
      ROB_COUNT_W'(ROB_FETCH_MAX_BLOCKS);
  assign over_share[RDC_LOAD] = tx_waiting ? (load_after > ROB_COUNT_W'(ROB_HALF_BLOCKS)) :
      (load_after > ROB_COUNT_W'(ROB_SHARED_BLOCKS));
  assign over_share[RDC_TX] = load_waiting ? (tx_after > ROB_COUNT_W'(ROB_HALF_BLOCKS)) :
      (tx_after > ROB_COUNT_W'(ROB_SHARED_BLOCKS));

  always_comb begin
    for (int unsigned c = 0; c < RD_CLIENTS; c++) begin
      eligible[c] = pending[c] && walk_space[c] && path_space[c] && !over_share[c];
      fits[c] = (free_blocks_q >= ROB_COUNT_W'(size[c].blocks));
    end
    if (load_head_dead) begin
      eligible[RDC_LOAD] = 1'b0;
    end
    if (tx_head_dead) begin
      eligible[RDC_TX] = 1'b0;
    end
  end

  // dead requests skip the reservation
  assign load_head_dead = ctx_work_dead(ctx_keys[load_head.load.ctx], load_head.load.inc);
  assign tx_head_dead = ctx_work_dead(ctx_keys[tx_head.ctx], tx_head.inc);
  assign load_drop = load_valid && load_head_dead;
  assign port_drop = seq_dma_load_valid && active && ctx_work_dead(
      ctx_keys[seq_dma_load.ctx], seq_dma_load.inc
  );

  // loads in and out of the intake, for the dead-work count
  assign load_queued = seq_dma_load_valid && active && !port_drop && load_push_ready;
  assign load_dropped = load_drop;

  // a dead payload read still owes the packet builder its one flagged beat
  assign tx_dead = tx_valid && tx_head_dead && path_space[RDC_TX];

  // round robin with a claim
  erm_rr_arb #(
      .N(RD_CLIENTS)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (claim_q ? '0 : eligible),
      .gnt_accept(arb_accept),
      .gnt       (),
      .gnt_idx   (arb_idx),
      .gnt_valid (arb_valid)
  );

  assign cand = claim_q ? claim_client_q : rd_client_e'(arb_idx);

  always_comb begin
    cand_size = size[RDC_FETCH];
    cand_eligible = eligible[RDC_FETCH];
    cand_fits = fits[RDC_FETCH];
    if (cand == RDC_LOAD) begin
      cand_size = size[RDC_LOAD];
      cand_eligible = eligible[RDC_LOAD];
      cand_fits = fits[RDC_LOAD];
    end else if (cand == RDC_TX) begin
      cand_size = size[RDC_TX];
      cand_eligible = eligible[RDC_TX];
      cand_fits = fits[RDC_TX];
    end
  end

  // A load or host-packet claim is given up when its class goes over its share, which happens
  // when the other class starts to wait, so that class is not held behind it. Command fetch
  // never goes over its share while it holds a claim.
  assign claim_over_share = claim_q &&
      (((claim_client_q == RDC_LOAD) && over_share[RDC_LOAD]) ||
       ((claim_client_q == RDC_TX) && over_share[RDC_TX]));
  assign cand_valid = claim_q ? cand_eligible : arb_valid;
  assign need = cand_size.blocks;
  assign grant_fire = cand_valid && cand_fits && item_ready;
  assign claim_start = !claim_q && arb_valid && !cand_fits;
  assign arb_accept = !claim_q && arb_valid && (grant_fire || claim_start);

  assign fetch_pop = grant_fire && (cand == RDC_FETCH);
  assign load_pop = (grant_fire && (cand == RDC_LOAD)) || load_drop;
  assign tx_pop = (grant_fire && (cand == RDC_TX)) || tx_dead;

  // grant outputs
  assign grant[RDC_FETCH] = fetch_pop;
  assign grant[RDC_LOAD] = grant_fire && (cand == RDC_LOAD);
  assign grant[RDC_TX] = grant_fire && (cand == RDC_TX);

  assign grant_walk.first_slot = cand_size.first_slot;
  assign grant_walk.lines = cand_size.lines;
  assign grant_realign = cand_size.realign;
  assign grant_ring = fetch_head.ring;
  assign grant_load = load_head.load;
  assign grant_tx_ctx = tx_head.ctx;
  assign grant_tx_inc = tx_head.inc;

  assign item_valid = grant_fire;
  assign item.client = cand;
  assign item.owner = (cand == RDC_LOAD) ? load_head.load.ctx :
      (cand == RDC_TX) ? tx_head.ctx : ctx_id_t'(fetch_head.ring);
  assign item.tx_slot = tx_slot;
  assign item.lines = cand_size.lines;
  assign item.line = cand_size.line;

  // block counts
  assign released = 2'(release_valid[0]) + 2'(release_valid[1]) + 2'(release_valid[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_blocks_q  <= ROB_COUNT_W'(ROB_BLOCKS);
      tx_blocks_q    <= '0;
      load_blocks_q  <= '0;
      fetch_blocks_q <= '0;
      claim_q        <= 1'b0;
      claim_client_q <= RDC_FETCH;
    end else begin
      free_blocks_q <= free_blocks_q + ROB_COUNT_W'(released) -
          (grant_fire ? ROB_COUNT_W'(need) : '0);
      tx_blocks_q <= tx_blocks_q + (grant[RDC_TX] ? ROB_COUNT_W'(need) : '0) -
          ROB_COUNT_W'(release_valid[RDC_TX]);
      load_blocks_q <= load_blocks_q + (grant[RDC_LOAD] ? ROB_COUNT_W'(need) : '0) -
          ROB_COUNT_W'(release_valid[RDC_LOAD]);
      fetch_blocks_q <= fetch_blocks_q + ((fetch_pop) ? ROB_COUNT_W'(need) : '0) -
          ROB_COUNT_W'(release_valid[RDC_FETCH]);
      if (claim_start) begin
        claim_q        <= 1'b1;
        claim_client_q <= cand;
      end else if (grant_fire || (load_drop && (claim_client_q == RDC_LOAD)) ||
                   (tx_dead && (claim_client_q == RDC_TX)) || claim_over_share) begin
        claim_q <= 1'b0;
      end
    end
  end

endmodule
