// Completion output of the sequencer and its counter events
//
// Context completions come from the issue pipeline and leave in the cycle they
// arrive if their queue is ready, else they bounce back to the context table.
// Commands that end at admission park in one slot per queue, so a full queue
// never blocks completions for another one. The counter port takes one event a
// cycle, context completions first, then late peer aborts from a two-entry
// holding register, then early-abort drops, which only need a count kept.
module erm_seq_cpl
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions of commands that end at admission
    input  logic                imm_valid,
    input  cq_id_t              imm_cq,
    input  erm_cpl_t            imm_entry,
    output logic     [N_CQ-1:0] imm_busy,

    // context completions
    input  logic                     cpl_out_valid,
    input  logic         [ N_CQ-1:0] cpl_out_cq_hot,
    input  ctx_id_t                  cpl_out_ctx,
    input  erm_cpl_req_t             cpl_out,
    input  erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    output logic                     cpl_done_valid,
    output logic                     cpl_bounce_valid,
    output ctx_id_t                  cpl_ctx,

    // early-abort drops and late peer aborts
    input logic         early_drop_valid,
    input erm_cnt_evt_t late_abort,

    output logic                    seq_cq_cpl_valid,
    output erm_cpl_req_t            seq_cq_cpl,
    input  logic         [N_CQ-1:0] cq_seq_ready,
    output erm_cnt_evt_t            seq_cnt_evt
);

  localparam int unsigned DROP_W = 4;
  localparam int unsigned LATE_DEPTH = 2;

  erm_cpl_t [N_CQ-1:0] slot_q;
  logic [N_CQ-1:0] slot_valid_q;
  logic [N_CQ-1:0] slot_req;
  logic [N_CQ-1:0] slot_gnt;
  cq_id_t slot_idx;
  logic slot_any;
  logic slot_go;
  logic pipe_go;
  logic [DROP_W-1:0] drops_q;
  logic drop_now;
  logic [$bits(erm_cpl_t)-1:0] slot_pick;
  erm_cnt_evt_t [LATE_DEPTH-1:0] late_q;
  erm_cnt_evt_t [LATE_DEPTH-1:0] late_next;
  erm_cnt_evt_t late_head;
  logic late_go;
  logic late_enter;
  logic late_placed;
  logic late_full;
  // only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic late_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // The port's ready and data selects come from one-hot flops and the
  // arbiter's one-hot grant, so no index is decoded on the way to the port.
  assign pipe_go  = ((cpl_out_cq_hot & cq_seq_ready) != '0) && !late_full;
  assign slot_req = slot_valid_q & cq_seq_ready;
  assign slot_go  = slot_any && !pipe_go;

  erm_rr_arb #(
      .N(N_CQ)
  ) u_slot_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (slot_req),
      .gnt_accept(slot_go),
      .gnt       (slot_gnt),
      .gnt_idx   (slot_idx),
      .gnt_valid (slot_any)
  );

  // one entry leaves per cycle, context completions first
  always_comb begin
    seq_cq_cpl_valid = pipe_go || slot_go;
    if (pipe_go) begin
      seq_cq_cpl = cpl_out;
    end else begin
      seq_cq_cpl = '{cq: slot_idx, entry: erm_cpl_t'(slot_pick)};
    end
  end

  always_comb begin
    slot_pick = '0;
    for (int q = 0; q < N_CQ; q++) begin
      slot_pick = slot_pick | (slot_q[q] & {$bits(erm_cpl_t) {slot_gnt[q]}});
    end
  end

  assign cpl_done_valid = pipe_go;
  assign cpl_bounce_valid = cpl_out_valid && !pipe_go;
  assign cpl_ctx = cpl_out_ctx;

  // parked completions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int q = 0; q < N_CQ; q++) begin
        if (imm_valid && (imm_cq == cq_id_t'(q))) begin
          slot_valid_q[q] <= 1'b1;
        end else if (slot_go && slot_gnt[q]) begin
          slot_valid_q[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (imm_valid) begin
      slot_q[imm_cq] <= imm_entry;
    end
  end

  assign imm_busy = slot_valid_q;

  // late peer aborts, oldest first
  // A new one that finds the register empty and the port free goes out at once.
  // The register fills only if completions leave back to back with a late abort
  // in nearly every cycle between them. A completion that finds it full bounces
  // as if its queue were not ready, so no late abort is lost, and it is offered
  // again a few cycles later.
  assign late_full  = late_q[LATE_DEPTH-1].valid;
  assign late_head  = late_q[0].valid ? late_q[0] : late_abort;
  assign late_go    = late_head.valid && !pipe_go;
  assign late_enter = late_abort.valid && !(late_go && !late_q[0].valid);

  always_comb begin
    late_next = late_q;
    if (late_go && late_q[0].valid) begin
      for (int i = 0; i + 1 < LATE_DEPTH; i++) begin
        late_next[i] = late_q[i+1];
      end
      late_next[LATE_DEPTH-1] = '0;
    end
    late_placed = 1'b0;
    for (int i = 0; i < LATE_DEPTH; i++) begin
      if (late_enter && !late_placed && !late_next[i].valid) begin
        late_next[i] = late_abort;
        late_placed  = 1'b1;
      end
    end
  end

  assign late_lost = late_enter && !late_placed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (late_abort.valid || late_q[0].valid) begin
      late_q <= late_next;
    end
  end

  // counter events: a context completion counts as completion or abort
  assign drop_now = !pipe_go && !late_head.valid && ((drops_q != '0) || early_drop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cnt_evt <= '0;
      drops_q <= '0;
    end else begin
      seq_cnt_evt.valid <= pipe_go || late_go || drop_now;
      if (pipe_go) begin
        seq_cnt_evt.comm <= ctx_keys[cpl_out_ctx].comm;
        seq_cnt_evt.idx  <= (cpl_out.entry.status == ST_OK) ? CNT_COMPLETION : CNT_ABORT;
      end else if (late_head.valid) begin
        seq_cnt_evt.comm <= late_head.comm;
        seq_cnt_evt.idx  <= late_head.idx;
      end else begin
        seq_cnt_evt.comm <= '0;
        seq_cnt_evt.idx  <= CNT_EARLY_ABORT_DROP;
      end
      if (early_drop_valid && !drop_now && (drops_q != '1)) begin
        drops_q <= drops_q + 1'b1;
      end else if (!early_drop_valid && drop_now) begin
        drops_q <= drops_q - 1'b1;
      end
    end
  end

endmodule
