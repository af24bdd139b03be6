// Submission ring fetch and admission offers.
//
// Each ring keeps its head, tail and fetch index and counts the commands
// staged or in flight from host memory, eight at most. A planning stage sizes
// every ring's next batch each cycle (contiguous, never wrapping), and one
// batch request per cycle goes to the DMA engine. Staged head commands are
// offered in weighted round-robin order with at most one offer per ring between
// offer and result, and a deferred ring sleeps until its pages and a free
// context are there, or for 64 cycles while a context is free. A fetch beat
// with an error stops its ring like a disable that keeps head and tail, until
// SQ_CTRL is written.
module erm_sq_fetch
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings and doorbells
    input  erm_ctl_t                  regs_all_ctl,
    input  erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    input  erm_db_t                   regs_sq_db,
    input  logic        [N_RINGS-1:0] regs_sq_restart,
    output ring_idx_t   [N_RINGS-1:0] sq_regs_head,
    output logic        [N_RINGS-1:0] sq_regs_error,
    input  logic                      all_sq_init_done,

    // command fetch reads
    output logic            sq_dma_fetch_valid,
    input  logic            dma_sq_fetch_ready,
    output erm_fetch_req_t  sq_dma_fetch,
    input  logic            dma_sq_beat_valid,
    output logic            sq_dma_beat_ready,
    input  erm_fetch_beat_t dma_sq_beat,

    // admission offer and result
    output logic      sq_seq_cmd_valid,
    input  logic      seq_sq_cmd_ready,
    output erm_cmd_t  sq_seq_cmd,
    output ring_id_t  sq_seq_ring,
    output ring_idx_t sq_seq_head,
    input  logic      seq_sq_result_valid,
    input  ring_id_t  seq_sq_result_ring,
    input  logic      seq_sq_result_taken,
    input  npages_t   seq_sq_result_pages,
    input  npages_t   seq_sq_free_pages,
    input  logic      seq_sq_ctx_avail
);

  localparam int unsigned SLOT_W = $clog2(SQ_BATCH_CMDS);
  localparam int unsigned COUNT_W = $clog2(SQ_BATCH_CMDS + 1);
  localparam int unsigned REQ_DEPTH = 16;
  localparam int unsigned REQS_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned WAKE_CYCLES = 64;
  localparam int unsigned WAIT_W = $clog2(WAKE_CYCLES);
  localparam npages_t PAGES_NEVER = '1;
  localparam int unsigned CMD_ALIGN_W = $clog2(CMD_BYTES);
  localparam int unsigned BYTES_W = $bits(sq_dma_fetch.bytes);

  // a ring fetches less than all it can only once half the staging is free
  localparam int unsigned FETCH_MIN = SQ_BATCH_CMDS / 2;

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_OFFERED,
    RING_DEFERRED
  } ring_state_e;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [REQS_W-1:0] reqs_t;
  typedef logic [RING_IDX_W:0] span_t;

  function automatic ring_idx_t size_mask(logic [RING_LOG2_W-1:0] log2_size);
    ring_idx_t mask;
    for (int unsigned b = 0; b < RING_IDX_W; b++) begin
      mask[b] = (RING_LOG2_W'(b) < log2_size);
    end
    return mask;
  endfunction

  // ring state
  ring_idx_t [N_RINGS-1:0] head_q;
  ring_idx_t [N_RINGS-1:0] tail_q;
  ring_idx_t [N_RINGS-1:0] fetch_q;
  count_t [N_RINGS-1:0] staged_q;
  count_t [N_RINGS-1:0] inflight_q;
  reqs_t [N_RINGS-1:0] requests_q;
  reqs_t [N_RINGS-1:0] stale_q;
  ring_state_e [N_RINGS-1:0] state_q;
  logic [N_RINGS-1:0] flush_q;
  npages_t [N_RINGS-1:0] need_pages_q;
  logic [N_RINGS-1:0][WAIT_W-1:0] wait_q;
  logic [N_RINGS-1:0] enable_q;
  logic [N_RINGS-1:0] error_q;
  npages_t free_pages_q;
  logic ctx_avail_q;
  logic running;

  // batch planning and selection
  logic [N_RINGS-1:0] fetch_want_q;
  count_t [N_RINGS-1:0] fetch_count_q;
  logic [N_RINGS-1:0] fetch_blocked_q;
  logic [N_RINGS-1:0] fetch_req;
  logic [N_RINGS-1:0] unused_fetch_gnt;
  ring_id_t fetch_ring;
  logic fetch_any;
  logic sel_load;
  logic sel_valid_q;
  ring_id_t sel_ring_q;
  count_t sel_count_q;
  ring_idx_t sel_index_q;
  logic [ADDR_W-1:CMD_ALIGN_W] sel_base_q;
  logic sel_ready;
  logic stage_req_ready;
  logic addr_valid_q;
  erm_fetch_req_t addr_q;
  logic addr_ready;

  // landing
  logic land_valid;
  ring_id_t land_ring;
  logic [1:0] land_count;
  logic land_last;
  logic land_discard;
  logic land_fail;

  // offers
  logic [N_RINGS-1:0] offer_req;
  logic [N_RINGS-1:0] offer_hold;
  logic [N_RINGS-1:0][WEIGHT_W-1:0] weights;
  logic [N_RINGS-1:0] unused_offer_gnt;
  ring_id_t offer_ring;
  logic offer_any;
  logic offer_free;
  logic offer_start;
  logic offer_valid_q;
  ring_id_t offer_ring_q;
  ring_idx_t offer_head_q;
  logic refund;
  logic used;

  assign running = all_sq_init_done && !regs_all_ctl.quiesce;

  // only quiesce is used here
  erm_ctl_t unused_ctl;
  assign unused_ctl = regs_all_ctl;

  // shared inputs, registered for timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pages_q <= '0;
      ctx_avail_q  <= 1'b0;
    end else begin
      free_pages_q <= seq_sq_free_pages;
      ctx_avail_q  <= seq_sq_ctx_avail;
    end
  end

  // batch size of every ring, limited by what is posted, the ring end and the staging room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_want_q  <= '0;
      fetch_count_q <= '0;
    end else begin
      for (int unsigned r = 0; r < N_RINGS; r++) begin
        ring_idx_t mask;
        ring_idx_t distance;
        span_t posted;
        span_t to_end;
        span_t contiguous;
        count_t room;
        count_t batch;
        mask = size_mask(regs_sq_cfg[r].log2_size);
        distance = (tail_q[r] - fetch_q[r]) & mask;
        posted = span_t'(distance);
        to_end = span_t'(mask) + 1'b1 - span_t'(fetch_q[r]);
        contiguous = (posted < to_end) ? posted : to_end;
        room = count_t'(SQ_BATCH_CMDS) - staged_q[r] - inflight_q[r];
        batch = (contiguous < span_t'(room)) ? count_t'(contiguous) : room;
        fetch_count_q[r] <= batch;
        fetch_want_q[r] <= regs_sq_cfg[r].enable && !error_q[r] && running && (batch != '0) &&
            ((span_t'(batch) == contiguous) || (room >= count_t'(FETCH_MIN)));
      end
    end
  end

  // One batch request goes out per cycle. A ring sits out the cycle after its
  // request, until its plan has caught up.
  always_comb begin
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      fetch_req[r] = fetch_want_q[r] && !fetch_blocked_q[r] && regs_sq_cfg[r].enable && !error_q[r];
    end
  end

  erm_rr_arb #(
      .N(N_RINGS)
  ) u_fetch_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (fetch_req),
      .gnt_accept(sel_load),
      .gnt       (unused_fetch_gnt),
      .gnt_idx   (fetch_ring),
      .gnt_valid (fetch_any)
  );

  assign sel_load = fetch_any && (!sel_valid_q || sel_ready) && stage_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q     <= 1'b0;
      fetch_blocked_q <= '0;
    end else begin
      if (sel_load) begin
        sel_valid_q <= 1'b1;
      end else if (sel_ready) begin
        sel_valid_q <= 1'b0;
      end
      fetch_blocked_q <= sel_load ? (N_RINGS'(1) << fetch_ring) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_load) begin
      sel_ring_q  <= fetch_ring;
      sel_count_q <= fetch_count_q[fetch_ring];
      sel_index_q <= fetch_q[fetch_ring];
      sel_base_q  <= regs_sq_cfg[fetch_ring].base[ADDR_W-1:CMD_ALIGN_W];
    end
  end

  // address add in a stage of its own, then the output register
  assign sel_ready = !addr_valid_q || addr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
    end else if (sel_valid_q && sel_ready) begin
      addr_valid_q <= 1'b1;
    end else if (addr_ready) begin
      addr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid_q && sel_ready) begin
      addr_q.addr  <= {sel_base_q + (ADDR_W - CMD_ALIGN_W)'(sel_index_q), CMD_ALIGN_W'(0)};
      addr_q.bytes <= BYTES_W'(sel_count_q) << CMD_ALIGN_W;
      addr_q.ring  <= sel_ring_q;
    end
  end

  erm_pipe_reg #(
      .data_t(erm_fetch_req_t)
  ) u_fetch_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (addr_valid_q),
      .in_ready (addr_ready),
      .in_data  (addr_q),
      .out_valid(sq_dma_fetch_valid),
      .out_ready(dma_sq_fetch_ready),
      .out_data (sq_dma_fetch)
  );

  // staging store, which drops the beats of a ring disabled or failed since their request
  assign land_discard = (stale_q[land_ring] != '0) || error_q[land_ring] || dma_sq_beat.err;
  assign land_fail = land_valid && dma_sq_beat.err && (stale_q[land_ring] == '0) &&
      !error_q[land_ring];

  erm_sq_stage #(
      .REQ_DEPTH(REQ_DEPTH)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (sel_load),
      .req_ready   (stage_req_ready),
      .req_ring    (fetch_ring),
      .req_count   (fetch_count_q[fetch_ring]),
      .req_slot    (fetch_q[fetch_ring][SLOT_W-1:0]),
      .beat_valid  (dma_sq_beat_valid),
      .beat_ready  (sq_dma_beat_ready),
      .beat        (dma_sq_beat),
      .land_valid  (land_valid),
      .land_ring   (land_ring),
      .land_count  (land_count),
      .land_last   (land_last),
      .land_discard(land_discard),
      .rd_valid    (offer_start),
      .rd_ring     (offer_ring),
      .rd_slot     (head_q[offer_ring][SLOT_W-1:0]),
      .rd_cmd      (sq_seq_cmd)
  );

  // offers in weighted round robin, where a ring waiting for its result keeps the round open
  always_comb begin
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      offer_req[r] = regs_sq_cfg[r].enable && !error_q[r] && running && (staged_q[r] != '0) &&
          (state_q[r] == RING_IDLE);
      offer_hold[r] = regs_sq_cfg[r].enable && (state_q[r] == RING_OFFERED);
      weights[r] = regs_sq_cfg[r].weight;
    end
  end

  assign refund = seq_sq_result_valid && !seq_sq_result_taken && !flush_q[seq_sq_result_ring];
  assign used   = seq_sq_result_valid && seq_sq_result_taken && !flush_q[seq_sq_result_ring];

  erm_wrr_arb #(
      .N       (N_RINGS),
      .WEIGHT_W(WEIGHT_W)
  ) u_offer_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (offer_req),
      .hold         (offer_hold),
      .weight       (weights),
      .gnt_accept   (offer_start),
      .result_valid (seq_sq_result_valid),
      .result_idx   (seq_sq_result_ring),
      .result_taken (used),
      .result_refund(refund),
      .gnt          (unused_offer_gnt),
      .gnt_idx      (offer_ring),
      .gnt_valid    (offer_any)
  );

  assign offer_free  = !offer_valid_q || seq_sq_cmd_ready;
  assign offer_start = offer_any && offer_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_ring_q  <= '0;
      offer_head_q  <= '0;
    end else if (offer_start) begin
      offer_valid_q <= 1'b1;
      offer_ring_q  <= offer_ring;
      offer_head_q  <= (head_q[offer_ring] + 1'b1) & size_mask(regs_sq_cfg[offer_ring].log2_size);
    end else if (seq_sq_cmd_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign sq_seq_cmd_valid = offer_valid_q;
  assign sq_seq_ring = offer_ring_q;
  assign sq_seq_head = offer_head_q;

  // per-ring state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      fetch_q      <= '0;
      staged_q     <= '0;
      inflight_q   <= '0;
      requests_q   <= '0;
      stale_q      <= '0;
      state_q      <= {N_RINGS{RING_IDLE}};
      flush_q      <= '0;
      need_pages_q <= '0;
      wait_q       <= '0;
      enable_q     <= '0;
      error_q      <= '0;
    end else begin
      for (int unsigned r = 0; r < N_RINGS; r++) begin
        ring_idx_t mask;
        logic doorbell;
        logic issue;
        logic land;
        logic landed;
        logic result;
        logic taken;
        logic wake;
        logic fail;
        ring_idx_t head_next;
        logic timer_up;
        count_t land_cmds;
        reqs_t requests_next;
        reqs_t stale_next;

        mask = size_mask(regs_sq_cfg[r].log2_size);
        doorbell = regs_sq_db.valid && (regs_sq_db.index == 5'(r));
        issue = sel_load && (fetch_ring == ring_id_t'(r));
        land = land_valid && (land_ring == ring_id_t'(r));
        landed = land && !land_discard;
        land_cmds = landed ? count_t'(land_count) : '0;
        result = seq_sq_result_valid && (seq_sq_result_ring == ring_id_t'(r));
        taken = result && seq_sq_result_taken && !flush_q[r];
        fail = land_fail && (land_ring == ring_id_t'(r));
        head_next = taken ? (head_q[r] + 1'b1) & mask : head_q[r];

        // A head that waits for pages is only offered again while a context is
        // free, and its timer holds at the end until one is. Offers that could
        // not be taken would otherwise race the real ones when a context frees,
        // and the ring weights would not hold.
        timer_up = (wait_q[r] == WAIT_W'(WAKE_CYCLES - 1));
        wake = ((free_pages_q >= need_pages_q[r]) && ctx_avail_q) ||
            (timer_up && (ctx_avail_q || (need_pages_q[r] == PAGES_NEVER)));

        requests_next = requests_q[r] + reqs_t'(issue) - reqs_t'(land && land_last);
        stale_next = stale_q[r] - reqs_t'(land && land_last && land_discard);
        requests_q[r] <= requests_next;
        enable_q[r]   <= regs_sq_cfg[r].enable;

        // a disabled or failed ring stays empty, and the requests it had out become stale
        if ((enable_q[r] && !regs_sq_cfg[r].enable) || fail) begin
          stale_q[r] <= requests_next;
        end else begin
          stale_q[r] <= stale_next;
        end

        if (!regs_sq_cfg[r].enable) begin
          head_q[r]     <= '0;
          tail_q[r]     <= '0;
          fetch_q[r]    <= '0;
          staged_q[r]   <= '0;
          inflight_q[r] <= '0;
          error_q[r]    <= 1'b0;
        end else if (fail || error_q[r]) begin
          // the ring refetches from its head once restarted, and an offer out may still be taken
          if (doorbell) begin
            tail_q[r] <= regs_sq_db.value & mask;
          end
          head_q[r]     <= head_next;
          fetch_q[r]    <= head_next;
          staged_q[r]   <= '0;
          inflight_q[r] <= '0;
          error_q[r]    <= !regs_sq_restart[r] || fail;
        end else begin
          if (doorbell) begin
            tail_q[r] <= regs_sq_db.value & mask;
          end
          if (issue) begin
            fetch_q[r] <= (fetch_q[r] + ring_idx_t'(fetch_count_q[r])) & mask;
          end
          head_q[r] <= head_next;
          staged_q[r] <= staged_q[r] + land_cmds - count_t'(taken);
          inflight_q[r] <= inflight_q[r] + (issue ? fetch_count_q[r] : '0) - land_cmds;
        end

        // offer state, dropping the result of a ring disabled since its offer
        unique case (state_q[r])
          RING_OFFERED: begin
            if (result) begin
              flush_q[r] <= 1'b0;
              if (seq_sq_result_taken || flush_q[r] || !regs_sq_cfg[r].enable) begin
                state_q[r] <= RING_IDLE;
              end else begin
                state_q[r] <= RING_DEFERRED;
                need_pages_q[r] <= seq_sq_result_pages;
                wait_q[r] <= '0;
              end
            end else if (!regs_sq_cfg[r].enable) begin
              flush_q[r] <= 1'b1;
            end
          end
          RING_DEFERRED: begin
            if (!timer_up) begin
              wait_q[r] <= wait_q[r] + 1'b1;
            end
            if (wake || !regs_sq_cfg[r].enable) begin
              state_q[r] <= RING_IDLE;
            end
          end
          default: begin
            if (offer_start && (offer_ring == ring_id_t'(r))) begin
              state_q[r] <= RING_OFFERED;
            end
          end
        endcase
      end
    end
  end

  assign sq_regs_head  = head_q;
  assign sq_regs_error = error_q;

endmodule
