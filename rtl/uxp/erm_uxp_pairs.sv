// Pair state. Each live pair waits for its receive and for every send it owes, then is reported
// done. A pair finished by an event in this cycle is reported in the next one, when the picker
// has nothing to report, and the picker finds every other finished pair a few cycles later. A
// pair posted as early counts its receive done when the last beat enters the ALU. A resend that
// belongs to no pair sets a pending bit on its slot, and the next send done of that slot clears
// the bit instead of counting for the pair.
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

  typedef logic [N_SLOTS-1:0] slot_vec_t;

  slot_vec_t active_q;
  slot_vec_t recv_wait_q;
  slot_vec_t early_ok_q;
  slot_vec_t owed_low_q;
  slot_vec_t owed_high_q;
  slot_vec_t init_hot;
  slot_vec_t owe_hot;
  slot_vec_t early_hot;
  slot_vec_t recv_hot;
  slot_vec_t sent_hot;
  slot_vec_t sent_all_hot;
  slot_vec_t pairless_hot;
  slot_vec_t pairless_q;
  slot_vec_t kill_mask;
  slot_vec_t done_hot;
  slot_vec_t fast_hot_q;
  slot_vec_t finished_pick;
  slot_vec_t up;
  slot_vec_t down;
  slot_vec_t finished;
  slot_vec_t active_next;
  slot_vec_t recv_wait_left;
  slot_vec_t owed_low_left;
  slot_vec_t owed_high_left;
  slot_vec_t recv_wait_next;
  slot_vec_t owed_low_next;
  slot_vec_t owed_high_next;
  slot_vec_t newly_finished;
  logic [N_CTX-1:0] summary_q;
  logic [N_CTX-1:0] grant;
  ctx_id_t grant_ctx;
  logic grant_valid;
  logic pick_valid_q;
  ctx_id_t pick_ctx_q;
  logic [N_PAIRS-1:0] pick_row;
  logic [N_PAIRS-1:0] pick_rest;
  pair_id_t pick_next_pair;
  pair_id_t pick_taken_pair;
  logic pick_retried;
  logic pick_take;
  pair_id_t pick_pair;
  logic [N_EVENTS-1:0] event_valid;
  erm_dma_done_t event_slot[N_EVENTS];
  logic fast_valid;
  erm_dma_done_t fast_slot;
  logic fast_valid_q;
  erm_dma_done_t fast_slot_q;
  logic unused_grant;

  function automatic slot_vec_t slot_hot(logic valid, ctx_id_t ctx, pair_id_t pair);
    return valid ? (slot_vec_t'(1) << {ctx, pair}) : '0;
  endfunction

  // event decode
  assign init_hot = slot_hot(init_valid, init_ctx, init_pair);
  assign owe_hot = slot_hot(owe_valid, owe_ctx, owe_pair);
  assign early_taken = early_valid && active_q[{early_ctx, early_pair}] &&
      early_ok_q[{early_ctx, early_pair}] && recv_wait_q[{early_ctx, early_pair}];
  assign early_hot = slot_hot(early_taken, early_ctx, early_pair);
  assign recv_hot = early_hot | slot_hot(
      match_done_valid, match_done.ctx, match_done.pair
  ) | slot_hot(
      cmb_done_valid, cmb_done.ctx, cmb_done.pair
  ) | slot_hot(
      hostwr_done_valid, hostwr_done.ctx, hostwr_done.pair
  );
  assign sent_all_hot = slot_hot(sent_valid, sent.ctx, sent.pair);
  assign sent_hot = sent_all_hot & ~pairless_q;
  assign pairless_hot = slot_hot(pairless_valid, pairless_ctx, pairless_pair);
  assign kill_mask = kill_valid ? (slot_vec_t'({N_PAIRS{1'b1}}) << {kill_ctx, pair_id_t'(0)}) : '0;

  // two-bit owed count per pair, one step up or down a cycle
  assign up = owe_hot & ~sent_hot;
  assign down = sent_hot & ~owe_hot;
  assign finished = active_q & ~recv_wait_q & ~owed_low_q & ~owed_high_q;

  // A pair reported by the fast path leaves the active set a cycle later, and the picker does not
  // see it in that cycle. Leaving the kill out of the fast path's decision is safe because the
  // sequencer drops a killed context's events.
  assign fast_hot_q = slot_hot(fast_valid_q, fast_slot_q.ctx, fast_slot_q.pair);

  // The matcher sees the pair gone in the cycle its fast report goes out, so no retry is accepted
  // for a pair already reported done.
  assign pair_active = active_q & ~fast_hot_q;
  assign finished_pick = finished & ~fast_hot_q;
  assign active_next = ((active_q & ~fast_hot_q) | init_hot) & ~kill_mask & ~done_hot;
  assign recv_wait_left = recv_wait_q & ~recv_hot;
  assign owed_low_left = owed_low_q ^ (up | down);
  assign owed_high_left = owed_high_q ^ ((up & owed_low_q) | (down & ~owed_low_q));
  assign recv_wait_next = ((recv_wait_q & ~init_hot) | (init_hot & {N_SLOTS{init_recv}})) &
      ~recv_hot;
  assign owed_low_next = (owed_low_left & ~init_hot) | (init_hot & {N_SLOTS{init_send}});
  assign owed_high_next = owed_high_left & ~init_hot;

  // A post that hits a header-only pool entry finishes its pair in its own cycle, and the picker
  // reports that pair, which keeps the match decision off the fast path.
  assign newly_finished = active_q & ~recv_wait_left & ~owed_low_left & ~owed_high_left & ~finished;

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
      early_ok_q <= (early_ok_q & ~init_hot) | (init_hot & {N_SLOTS{init_early}});
      pairless_q <= ((pairless_q & ~sent_all_hot) | pairless_hot) & ~kill_mask;
      owed_low_q <= owed_low_next;
      owed_high_q <= owed_high_next;
    end
  end

  // fast report: the first event that finishes its pair, in a cycle the picker leaves free
  assign event_valid = {
    sent_valid, hostwr_done_valid, cmb_done_valid, match_done_valid, early_taken
  };
  assign event_slot[0] = '{ctx: early_ctx, pair: early_pair};
  assign event_slot[1] = match_done;
  assign event_slot[2] = cmb_done;
  assign event_slot[3] = hostwr_done;
  assign event_slot[4] = sent;

  always_comb begin
    fast_valid = 1'b0;
    fast_slot  = event_slot[0];
    for (int i = N_EVENTS - 1; i >= 0; i--) begin
      if (event_valid[i] && newly_finished[{event_slot[i].ctx, event_slot[i].pair}]) begin
        fast_valid = 1'b1;
        fast_slot  = event_slot[i];
      end
    end
    if (pick_row != '0) begin
      fast_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_valid_q <= 1'b0;
      fast_slot_q  <= '0;
    end else begin
      fast_valid_q <= fast_valid;
      fast_slot_q  <= fast_slot;
    end
  end

  // done picker: a context with a finished pair is chosen, then its lowest finished pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      for (int unsigned c = 0; c < N_CTX; c++) begin
        summary_q[c] <= (finished_pick[c*N_PAIRS+:N_PAIRS] & ~done_hot[c*N_PAIRS+:N_PAIRS]) != '0;
      end
    end
  end

  erm_rr_arb #(
      .N(N_CTX)
  ) u_ctx_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (summary_q),
      .gnt_accept(1'b1),
      .gnt       (grant),
      .gnt_idx   (grant_ctx),
      .gnt_valid (grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_ctx_q   <= '0;
    end else begin
      pick_valid_q <= grant_valid;
      pick_ctx_q   <= grant_ctx;
    end
  end

  assign pick_row  = pick_valid_q ? finished_pick[pick_ctx_q*N_PAIRS+:N_PAIRS] : '0;

  // lowest and second lowest finished pair of the row
  assign pick_rest = pick_row & (pick_row - 1'b1);

  always_comb begin
    pick_pair = '0;
    pick_next_pair = '0;
    for (int i = N_PAIRS - 1; i >= 0; i--) begin
      if (pick_row[i]) begin
        pick_pair = pair_id_t'(i);
      end
      if (pick_rest[i]) begin
        pick_next_pair = pair_id_t'(i);
      end
    end
  end

  // A retry accepted in the pick cycle owes one more send, so its pair waits for the resend and
  // the next finished pair of the row goes instead. Both pairs are found ahead of the retry,
  // which comes late in the cycle from the match decision and only selects between them.
  assign pick_retried = owe_valid && owe_ctx == pick_ctx_q && owe_pair == pick_pair;
  assign pick_take = pick_retried ? (pick_rest != '0) : (pick_row != '0);
  assign pick_taken_pair = pick_retried ? pick_next_pair : pick_pair;
  assign done_hot = slot_hot(pick_take, pick_ctx_q, pick_taken_pair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= pick_take || fast_valid;
      done <= pick_take ? '{ctx: pick_ctx_q, pair: pick_taken_pair} : fast_slot;
    end
  end

  assign unused_grant = ^grant;

endmodule
