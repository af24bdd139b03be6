// Proof harness for the matcher's pair state: every pair reported done exactly once
module erm_uxp_pairs_prop
  import erm_pkg::*;
#(
    localparam int unsigned N_SLOTS = N_CTX * N_PAIRS,
    localparam int unsigned SLOT_W = CTX_W + PAIR_W,
    localparam int unsigned AGE_W = 6,
    localparam int unsigned REPORT_CYCLES = 4 * N_SLOTS + 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_valid,
    input erm_dma_done_t              init_slot,
    input logic                       init_recv,
    input logic                       init_send,
    input logic                       init_early,
    input logic                       owe_valid,
    input erm_dma_done_t              owe_slot,
    input logic                       early_valid,
    input erm_dma_done_t              early_slot,
    input logic                       match_done_valid,
    input erm_dma_done_t              match_done,
    input logic                       cmb_done_valid,
    input erm_dma_done_t              cmb_done,
    input logic                       hostwr_done_valid,
    input erm_dma_done_t              hostwr_done,
    input logic                       sent_valid,
    input erm_dma_done_t              sent,
    input logic                       pairless_valid,
    input erm_dma_done_t              pairless_slot,
    input logic                       kill_valid,
    input ctx_id_t                    kill_ctx,
    input logic          [SLOT_W-1:0] watch
);

  logic                        early_taken;
  logic          [N_SLOTS-1:0] pair_active;
  logic                        done_valid;
  erm_dma_done_t               done;

  erm_uxp_pairs u_pairs (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_valid),
      .init_ctx         (init_slot.ctx),
      .init_pair        (init_slot.pair),
      .init_recv        (init_recv),
      .init_send        (init_send),
      .init_early       (init_early),
      .owe_valid        (owe_valid),
      .owe_ctx          (owe_slot.ctx),
      .owe_pair         (owe_slot.pair),
      .early_valid      (early_valid),
      .early_ctx        (early_slot.ctx),
      .early_pair       (early_slot.pair),
      .early_taken      (early_taken),
      .match_done_valid (match_done_valid),
      .match_done       (match_done),
      .cmb_done_valid   (cmb_done_valid),
      .cmb_done         (cmb_done),
      .hostwr_done_valid(hostwr_done_valid),
      .hostwr_done      (hostwr_done),
      .sent_valid       (sent_valid),
      .sent             (sent),
      .pairless_valid   (pairless_valid),
      .pairless_ctx     (pairless_slot.ctx),
      .pairless_pair    (pairless_slot.pair),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .pair_active      (pair_active),
      .done_valid       (done_valid),
      .done             (done)
  );

  // The proof starts from these flags' initial values, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // The watched pair is picked by a free value in the first cycle.
  logic [SLOT_W-1:0] watch_q;
  always_ff @(posedge clk) if (first_q) watch_q <= watch;

  // shadow pair state
  logic [N_SLOTS-1:0]      live_q;
  logic [N_SLOTS-1:0]      recv_wait_q;
  logic [N_SLOTS-1:0][1:0] owed_q;
  logic [N_SLOTS-1:0]      killed_q;
  logic [N_SLOTS-1:0]      pairless_q;
  logic [N_SLOTS-1:0]      sent_owed;
  logic [  AGE_W-1:0]      age_q;

  logic [N_SLOTS-1:0]      recv_hot;
  logic [N_SLOTS-1:0]      kill_hot;
  logic [N_SLOTS-1:0]      finished;

  function automatic logic [N_SLOTS-1:0] hot(logic valid, erm_dma_done_t slot);
    return valid ? (N_SLOTS'(1) << {slot.ctx, slot.pair}) : '0;
  endfunction

  always_comb begin
    recv_hot = hot(early_taken, early_slot) | hot(match_done_valid, match_done) |
        hot(cmb_done_valid, cmb_done) | hot(hostwr_done_valid, hostwr_done);
    for (int s = 0; s < N_SLOTS; s++) begin
      kill_hot[s] = kill_valid && (s / N_PAIRS == int'(kill_ctx));
    end
    sent_owed = hot(sent_valid, sent) & ~pairless_q;
    finished  = live_q & ~recv_wait_q;
    for (int s = 0; s < N_SLOTS; s++) begin
      finished[s] = finished[s] && owed_q[s] == 2'd0;
    end
  end

  // Matcher and sequencer contract. A pair is posted again only after its done
  // and never into a context being killed. A receive finishes once, by one
  // path, and a send leaves only while one is owed. A retry adds a send only
  // to a pair the unit shows active, and never past three owed. A killed
  // context has no events. A resend for no pair marks a slot without a mark,
  // and the next send of that slot to leave is taken as its own.
  always_comb begin
    if (rst_n) begin
      if (init_valid)
        assume (!live_q[{init_slot.ctx, init_slot.pair}] && !(kill_valid && kill_ctx == init_slot.ctx));
      if (owe_valid)
        assume (pair_active[{owe_slot.ctx, owe_slot.pair}] && owed_q[{owe_slot.ctx, owe_slot.pair}] != 2'd3);
      if (sent_valid && !pairless_q[{sent.ctx, sent.pair}])
        assume (live_q[{sent.ctx, sent.pair}] && owed_q[{sent.ctx, sent.pair}] != 2'd0);
      if (pairless_valid)
        assume (!pairless_q[{pairless_slot.ctx, pairless_slot.pair}] &&
                !(kill_valid && kill_ctx == pairless_slot.ctx));
      if (match_done_valid)
        assume (live_q[{match_done.ctx, match_done.pair}] && recv_wait_q[{match_done.ctx, match_done.pair}]);
      if (cmb_done_valid)
        assume (live_q[{cmb_done.ctx, cmb_done.pair}] && recv_wait_q[{cmb_done.ctx, cmb_done.pair}]);
      if (hostwr_done_valid)
        assume (live_q[{hostwr_done.ctx, hostwr_done.pair}] && recv_wait_q[{hostwr_done.ctx, hostwr_done.pair}]);
      if (early_valid) assume (live_q[{early_slot.ctx, early_slot.pair}]);
      assume ((hot(match_done_valid, match_done) & hot(cmb_done_valid, cmb_done)) == '0);
      assume ((hot(match_done_valid, match_done) & hot(hostwr_done_valid, hostwr_done)) == '0);
      assume ((hot(cmb_done_valid, cmb_done) & hot(hostwr_done_valid, hostwr_done)) == '0);
      assume ((hot(
          early_taken, early_slot
      ) & (hot(
          match_done_valid, match_done
      ) | hot(
          cmb_done_valid, cmb_done
      ) | hot(
          hostwr_done_valid, hostwr_done
      ))) == '0);
    end
  end

  logic [N_SLOTS-1:0] done_hot;
  assign done_hot = hot(done_valid, done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      pairless_q  <= '0;
      recv_wait_q <= '0;
      owed_q      <= '0;
      killed_q    <= '0;
      age_q       <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (hot(owe_valid, owe_slot) [s] && !sent_owed[s]) begin
          owed_q[s] <= owed_q[s] + 1'b1;
        end else if (!hot(owe_valid, owe_slot) [s] && sent_owed[s]) begin
          owed_q[s] <= owed_q[s] - 1'b1;
        end
      end
      recv_wait_q <= recv_wait_q & ~recv_hot;
      live_q <= live_q & ~done_hot & ~kill_hot;
      killed_q <= live_q & kill_hot;
      pairless_q <= ((pairless_q & ~hot(
          sent_valid, sent
      )) | hot(
          pairless_valid, pairless_slot
      )) & ~kill_hot;
      if (init_valid) begin
        live_q[{init_slot.ctx, init_slot.pair}]      <= 1'b1;
        recv_wait_q[{init_slot.ctx, init_slot.pair}] <= init_recv;
        owed_q[{init_slot.ctx, init_slot.pair}]      <= {1'b0, init_send};
      end
      age_q <= (finished[watch_q] && !done_hot[watch_q]) ? age_q + 1'b1 : '0;
    end
  end

  // each pair decided exactly once
  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_hot & (live_q | killed_q)) != '0);

  a_done_finished :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_hot & (finished | killed_q)) != '0);

  a_owe_live :
  assert property (@(posedge clk) disable iff (!rst_n) !owe_valid ||
      (live_q[{owe_slot.ctx, owe_slot.pair}] && !done_hot[{owe_slot.ctx, owe_slot.pair}]));

  a_done_comes :
  assert property (@(posedge clk) disable iff (!rst_n) age_q < AGE_W'(REPORT_CYCLES));

  // reachability
  c_all_done :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && live_q == done_hot && finished == live_q);

  c_pairless_taken :
  cover property (@(posedge clk) disable iff (!rst_n) sent_valid && pairless_q[{sent.ctx, sent.pair}] &&
      live_q[{sent.ctx, sent.pair}] && owed_q[{sent.ctx, sent.pair}] != 2'd0);

  c_many_finished :
  cover property (@(posedge clk) disable iff (!rst_n) finished == '1);

endmodule
