// Pair state. Each live pair waits for its receive and for every send it owes, then is reported
// done. Every event is registered before it changes the state, so the state is built from flops
// alone, and the matcher sees the active set with the registered events and the report going out
// folded in. An event that finishes its pair is checked against the state as the registered
// events leave it, and the pair is reported in the next cycle when the picker has nothing to
// report. The picker finds every other finished pair a few cycles later.
module erm_uxp_pairs
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // post committed
    input logic     init_valid,
    input ctx_id_t  init_ctx,
    input pair_id_t init_pair,
    input logic     init_recv,
    input logic     init_send,
    input logic     init_early,

    // retry accepted: one more send owed
    input logic     owe_valid,
    input ctx_id_t  owe_ctx,
    input pair_id_t owe_pair,

    // last beat of a combining receive entered the ALU
    input  logic     early_valid,
    input  ctx_id_t  early_ctx,
    input  pair_id_t early_pair,
    output logic     early_taken,

    // receive finished: header-only match, combine path, host write
    input logic          match_done_valid,
    input erm_dma_done_t match_done,
    input logic          cmb_done_valid,
    input erm_dma_done_t cmb_done,
    input logic          hostwr_done_valid,
    input erm_dma_done_t hostwr_done,

    // a send or resend left
    input logic          sent_valid,
    input erm_dma_done_t sent,

    // resend released for no pair
    input logic     pairless_valid,
    input ctx_id_t  pairless_ctx,
    input pair_id_t pairless_pair,

    input logic    kill_valid,
    input ctx_id_t kill_ctx,

    output logic [N_CTX*N_PAIRS-1:0] pair_active,

    output logic          done_valid,
    output erm_dma_done_t done
);

  localparam int unsigned N_SLOTS = N_CTX * N_PAIRS;
  localparam int unsigned N_EVENTS = 5;
  localparam int unsigned EVENT_EARLY = 0;
  localparam int unsigned EVENT_MATCH = 1;
  localparam int unsigned EVENT_SENT = 4;
  localparam int unsigned PREFIX_W = (N_CTX > N_PAIRS) ? N_CTX : N_PAIRS;

  typedef logic [N_SLOTS-1:0] slot_vec_t;

  // events, and the same events registered
  logic [N_EVENTS-1:0] event_valid;
  erm_dma_done_t event_slot[N_EVENTS];
  logic [N_EVENTS-1:0] event_valid_in;
  erm_dma_done_t event_slot_in[N_EVENTS];
  logic [N_EVENTS-1:0] event_valid_q;
  erm_dma_done_t event_slot_q[N_EVENTS];
  logic init_valid_q;
  erm_dma_done_t init_slot_q;
  logic init_recv_q;
  logic init_send_q;
  logic init_early_q;
  logic owe_valid_q;
  erm_dma_done_t owe_slot_q;
  logic pairless_valid_q;
  erm_dma_done_t pairless_slot_q;
  logic kill_valid_q;
  ctx_id_t kill_ctx_q;

  // pair state
  slot_vec_t active_q;
  slot_vec_t recv_wait_q;
  slot_vec_t early_ok_q;
  slot_vec_t owed_low_q;
  slot_vec_t owed_high_q;
  slot_vec_t pairless_q;
  slot_vec_t init_hot;
  slot_vec_t owe_hot;
  slot_vec_t recv_hot;
  slot_vec_t sent_hot;
  slot_vec_t sent_all_hot;
  slot_vec_t pairless_hot;
  slot_vec_t kill_mask;
  slot_vec_t report_hot;
  slot_vec_t up;
  slot_vec_t down;
  slot_vec_t active_next;
  slot_vec_t early_ok_next;
  slot_vec_t recv_base;
  slot_vec_t owed_low_base;
  slot_vec_t owed_high_base;
  slot_vec_t recv_wait_next;
  slot_vec_t owed_low_next;
  slot_vec_t owed_high_next;
  slot_vec_t pairless_next;

  // reports
  slot_vec_t finished;
  slot_vec_t finished_pick;
  slot_vec_t early_ready;
  slot_vec_t early_done;
  slot_vec_t wait_recv;
  slot_vec_t wait_send;
  slot_vec_t done_now;
  logic [N_EVENTS-1:0] event_finishes;
  logic [N_EVENTS-1:0] event_first;
  logic fast_found;
  erm_dma_done_t fast_slot;
  logic fast_valid;
  logic [N_CTX-1:0] summary_q;
  logic [N_CTX-1:0] arb_mask_q;
  logic [N_CTX-1:0] arb_above;
  logic [N_CTX-1:0] arb_pool;
  logic [N_CTX-1:0] arb_lower;
  logic [N_CTX-1:0] grant;
  ctx_id_t grant_ctx;
  logic grant_valid;
  logic [N_PAIRS-1:0] grant_row;
  logic pick_valid_q;
  ctx_id_t pick_ctx_q;
  logic [N_PAIRS-1:0] pick_row_q;
  logic [N_PAIRS-1:0] pick_report_row;
  logic [N_PAIRS-1:0] pick_owe_row;
  logic pick_killed_before;
  logic [N_PAIRS-1:0] pick_row;
  logic [N_PAIRS-1:0] pick_rest;
  logic [N_PAIRS-1:0] pick_lowest;
  logic [N_PAIRS-1:0] pick_second;
  pair_id_t pick_pair;
  pair_id_t pick_next_pair;
  pair_id_t pick_taken_pair;
  logic pick_retried;
  logic pick_killed;
  logic pick_take;

  function automatic slot_vec_t slot_hot(logic valid, ctx_id_t ctx, pair_id_t pair);
    return valid ? (slot_vec_t'(1) << {ctx, pair}) : '0;
  endfunction

  // Wide choices are written as trees of log depth, since loops that build a priority chain over
  // 32 or 64 bits come out of synthesis as chains.

  // bit i set when a bit below i is set
  function automatic logic [PREFIX_W-1:0] lower_set(logic [PREFIX_W-1:0] bits);
    logic [PREFIX_W-1:0] prefix;
    prefix = bits;
    for (int unsigned span = 1; span < PREFIX_W; span *= 2) begin
      prefix |= prefix << span;
    end
    return prefix << 1;
  endfunction

  // index of the set bit of a one-hot vector
  function automatic logic [$clog2(PREFIX_W)-1:0] index_of(logic [PREFIX_W-1:0] hot);
    logic [$clog2(PREFIX_W)-1:0] index;
    for (int unsigned b = 0; b < $clog2(PREFIX_W); b++) begin
      logic [PREFIX_W-1:0] with_bit;
      for (int unsigned i = 0; i < PREFIX_W; i++) begin
        with_bit[i] = i[b];
      end
      index[b] = |(hot & with_bit);
    end
    return index;
  endfunction

  // row of the context a one-hot vector selects
  function automatic logic [N_PAIRS-1:0] row_of(logic [N_CTX-1:0] hot, slot_vec_t rows);
    logic [N_CTX-1:0][N_PAIRS-1:0] picked;
    for (int unsigned c = 0; c < N_CTX; c++) begin
      picked[c] = hot[c] ? rows[c*N_PAIRS+:N_PAIRS] : '0;
    end
    for (int unsigned span = 1; span < N_CTX; span *= 2) begin
      for (int unsigned c = 0; c + span < N_CTX; c += 2 * span) begin
        picked[c] |= picked[c+span];
      end
    end
    return picked[0];
  endfunction

  // Events that finish a receive or a send. The header-only match comes from its register,
  // because the matcher decides late in its cycle.
  assign event_valid = {
    sent_valid, hostwr_done_valid, cmb_done_valid, event_valid_q[EVENT_MATCH], early_taken
  };
  assign event_slot[EVENT_EARLY] = '{ctx: early_ctx, pair: early_pair};
  assign event_slot[EVENT_MATCH] = event_slot_q[EVENT_MATCH];
  assign event_slot[2] = cmb_done;
  assign event_slot[3] = hostwr_done;
  assign event_slot[EVENT_SENT] = sent;

  // event registers, with the match as the matcher gives it
  always_comb begin
    event_valid_in = event_valid;
    event_valid_in[EVENT_MATCH] = match_done_valid;
    for (int i = 0; i < N_EVENTS; i++) begin
      event_slot_in[i] = event_slot[i];
    end
    event_slot_in[EVENT_MATCH] = match_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= '0;
      init_valid_q <= 1'b0;
      owe_valid_q <= 1'b0;
      pairless_valid_q <= 1'b0;
      kill_valid_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid_in;
      init_valid_q <= init_valid;
      owe_valid_q <= owe_valid;
      pairless_valid_q <= pairless_valid;
      kill_valid_q <= kill_valid;
    end
  end

  for (genvar i = 0; i < N_EVENTS; i++) begin : g_event
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_slot_q[i] <= '0;
      end else if (event_valid_in[i]) begin
        event_slot_q[i] <= event_slot_in[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_slot_q <= '0;
      init_recv_q <= 1'b0;
      init_send_q <= 1'b0;
      init_early_q <= 1'b0;
      owe_slot_q <= '0;
      pairless_slot_q <= '0;
      kill_ctx_q <= '0;
    end else begin
      if (init_valid) begin
        init_slot_q  <= '{ctx: init_ctx, pair: init_pair};
        init_recv_q  <= init_recv;
        init_send_q  <= init_send;
        init_early_q <= init_early;
      end
      if (owe_valid) begin
        owe_slot_q <= '{ctx: owe_ctx, pair: owe_pair};
      end
      if (pairless_valid) begin
        pairless_slot_q <= '{ctx: pairless_ctx, pair: pairless_pair};
      end
      if (kill_valid) begin
        kill_ctx_q <= kill_ctx;
      end
    end
  end

  // event decode
  assign init_hot = slot_hot(init_valid_q, init_slot_q.ctx, init_slot_q.pair);
  assign owe_hot  = slot_hot(owe_valid_q, owe_slot_q.ctx, owe_slot_q.pair);
  always_comb begin
    recv_hot = '0;
    for (int i = 0; i < EVENT_SENT; i++) begin
      recv_hot |= slot_hot(event_valid_q[i], event_slot_q[i].ctx, event_slot_q[i].pair);
    end
  end
  assign sent_all_hot = slot_hot(
      event_valid_q[EVENT_SENT], event_slot_q[EVENT_SENT].ctx, event_slot_q[EVENT_SENT].pair
  );

  // A resend for no pair marks its slot, and the next send of that slot clears the mark instead of
  // counting for the pair.
  assign sent_hot = sent_all_hot & ~pairless_q;
  assign pairless_hot = slot_hot(pairless_valid_q, pairless_slot_q.ctx, pairless_slot_q.pair);
  assign kill_mask = kill_valid_q ?
      (slot_vec_t'({N_PAIRS{1'b1}}) << {kill_ctx_q, pair_id_t'(0)}) : '0;
  assign report_hot = slot_hot(done_valid, done.ctx, done.pair);

  // A post sets its pair's state, and the events of the same cycle apply on top of it.
  assign recv_base = (recv_wait_q & ~init_hot) | (init_hot & {N_SLOTS{init_recv_q}});
  assign owed_low_base = (owed_low_q & ~init_hot) | (init_hot & {N_SLOTS{init_send_q}});
  assign owed_high_base = owed_high_q & ~init_hot;

  // two-bit owed count per pair, one step up or down a cycle
  assign up = owe_hot & ~sent_hot;
  assign down = sent_hot & ~owe_hot;
  assign owed_low_next = owed_low_base ^ (up | down);
  assign owed_high_next = owed_high_base ^ ((up & owed_low_base) | (down & ~owed_low_base));
  assign recv_wait_next = recv_base & ~recv_hot;

  // A reported pair leaves the active set a cycle after its done goes out.
  assign active_next = ((active_q & ~report_hot) | init_hot) & ~kill_mask;
  assign early_ok_next = (early_ok_q & ~init_hot) | (init_hot & {N_SLOTS{init_early_q}});
  assign pairless_next = ((pairless_q & ~sent_all_hot) | pairless_hot) & ~kill_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      recv_wait_q <= '0;
      early_ok_q <= '0;
      pairless_q <= '0;
      owed_low_q <= '0;
      owed_high_q <= '0;
    end else begin
      active_q <= active_next;
      recv_wait_q <= recv_wait_next;
      early_ok_q <= early_ok_next;
      pairless_q <= pairless_next;
      owed_low_q <= owed_low_next;
      owed_high_q <= owed_high_next;
    end
  end

  assign pair_active = active_next;

  // Pairs the picker may take: finished, not going out now, owing no registered retry, and not in
  // a context being killed.
  assign finished = active_q & ~recv_wait_q & ~owed_low_q & ~owed_high_q;
  assign finished_pick = finished & ~report_hot & ~owe_hot & ~kill_mask;

  // Fast report. The events of this cycle meet the state as the registered events leave it, in
  // vectors built of flops alone, and each event's late slot selects one bit of them. The header-
  // only match is one of the registered events, so it reads whether they finish its pair. A pair
  // that sees a send together with a receive in this cycle is left to the picker.
  assign early_ready = active_next & early_ok_next & recv_wait_next;
  assign early_done = early_ready & ~owed_low_next & ~owed_high_next;
  assign wait_recv = active_next & recv_wait_next & ~owed_low_next & ~owed_high_next;
  assign wait_send = active_next & ~recv_wait_next & owed_low_next & ~owed_high_next &
      ~pairless_next;
  assign done_now = active_next & ~recv_wait_next & ~owed_low_next & ~owed_high_next;

  // A pair posted as early counts its receive done when the last beat enters the ALU.
  assign early_taken = early_valid && early_ready[{early_ctx, early_pair}];

  always_comb begin
    for (int i = 0; i < N_EVENTS; i++) begin
      logic [CTX_W+PAIR_W-1:0] slot;
      logic recv_here;
      logic sent_here;
      slot = {event_slot[i].ctx, event_slot[i].pair};
      recv_here = (early_valid && event_slot[EVENT_EARLY] == event_slot[i]) ||
          (cmb_done_valid && cmb_done == event_slot[i]) ||
          (hostwr_done_valid && hostwr_done == event_slot[i]);
      sent_here = sent_valid && sent == event_slot[i];
      case (i)
        EVENT_EARLY: event_finishes[i] = early_valid && early_done[slot] && !sent_here;
        EVENT_MATCH: event_finishes[i] = event_valid[i] && done_now[slot] && !sent_here;
        EVENT_SENT: event_finishes[i] = event_valid[i] && wait_send[slot] && !recv_here;
        default: event_finishes[i] = event_valid[i] && wait_recv[slot] && !sent_here;
      endcase

      // A retry accepted now owes the pair one more send, and a kill arriving now drops the
      // report.
      if ((owe_valid && owe_ctx == event_slot[i].ctx && owe_pair == event_slot[i].pair) ||
          (kill_valid && kill_ctx == event_slot[i].ctx)) begin
        event_finishes[i] = 1'b0;
      end
    end
  end

  // the first event that finishes its pair
  always_comb begin
    logic seen;
    seen = 1'b0;
    fast_slot = '0;
    for (int i = 0; i < N_EVENTS; i++) begin
      event_first[i] = event_finishes[i] && !seen;
      seen |= event_finishes[i];
      fast_slot |= event_first[i] ? event_slot[i] : '0;
    end
  end

  assign fast_found = (event_finishes != '0);

  // Done picker: a context with a finished pair is granted and its row read, and the next cycle
  // takes the lowest finished pair of that row. The summary leaves out the pair being taken. When
  // a retry moves the pick to the next pair, the row may be granted once more and found empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        if (pick_valid_q && pick_ctx_q == ctx_id_t'(c)) begin
          summary_q[c] <= (pick_rest != '0);
        end else begin
          summary_q[c] <= (finished_pick[c*N_PAIRS+:N_PAIRS] != '0);
        end
      end
    end
  end

  // Round robin over the contexts: the lowest requester above the last grant, else the lowest.
  // Prefix ORs find it, because a carry chain over 64 requesters is too slow here.
  assign arb_above = summary_q & arb_mask_q;
  assign arb_pool = (arb_above != '0) ? arb_above : summary_q;
  assign arb_lower = N_CTX'(lower_set(PREFIX_W'(arb_pool)));
  assign grant = arb_pool & ~arb_lower;
  assign grant_valid = (summary_q != '0);

  assign grant_ctx = ctx_id_t'(index_of(PREFIX_W'(grant)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= '1;
    end else if (grant_valid) begin
      arb_mask_q <= arb_lower;
    end
  end

  assign grant_row = row_of(grant, finished_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_ctx_q   <= '0;
      pick_row_q   <= '0;
    end else begin
      pick_valid_q <= grant_valid;
      pick_ctx_q   <= grant_ctx;
      pick_row_q   <= grant_row;
    end
  end

  // The row was read a cycle ago, so the report going out, the registered retry and the
  // registered kill are taken off it now. A pair finished since then waits for a later grant.
  always_comb begin
    pick_report_row = '0;
    pick_owe_row = '0;
    if (done_valid && done.ctx == pick_ctx_q) begin
      pick_report_row[done.pair] = 1'b1;
    end
    if (owe_valid_q && owe_slot_q.ctx == pick_ctx_q) begin
      pick_owe_row[owe_slot_q.pair] = 1'b1;
    end
  end

  assign pick_killed_before = kill_valid_q && kill_ctx_q == pick_ctx_q;
  assign pick_row = (pick_valid_q && !pick_killed_before) ?
      (pick_row_q & ~pick_report_row & ~pick_owe_row) : '0;

  // lowest and second lowest finished pair of the row
  assign pick_lowest = pick_row & ~N_PAIRS'(lower_set(PREFIX_W'(pick_row)));
  assign pick_rest = pick_row & ~pick_lowest;
  assign pick_second = pick_rest & ~N_PAIRS'(lower_set(PREFIX_W'(pick_rest)));
  assign pick_pair = pair_id_t'(index_of(PREFIX_W'(pick_lowest)));
  assign pick_next_pair = pair_id_t'(index_of(PREFIX_W'(pick_second)));

  // Retries and kills that arrive now. A retry accepted in the cycle its pair is chosen owes one
  // more send, so the pair waits for the resend and the picker takes the next finished pair of the
  // row instead. Both pairs are found ahead of the retry, which comes late from the match
  // decision and only selects between them. A context being killed gets no report.
  assign pick_retried = owe_valid && owe_ctx == pick_ctx_q && owe_pair == pick_pair;
  assign pick_killed = kill_valid && kill_ctx == pick_ctx_q;
  assign pick_take = !pick_killed && (pick_retried ? (pick_rest != '0) : (pick_row != '0));
  assign pick_taken_pair = pick_retried ? pick_next_pair : pick_pair;
  assign fast_valid = fast_found && (pick_row == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= pick_take || fast_valid;
      done <= (pick_row != '0) ? '{ctx: pick_ctx_q, pair: pick_taken_pair} : fast_slot;
    end
  end

endmodule
