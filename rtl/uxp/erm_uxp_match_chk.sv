// Assertions of the match pipeline, of the sequencer's use of the send table and of dead posts
module erm_uxp_match_chk
  import erm_pkg::*;
#(
    localparam int unsigned N_SLOTS = N_CTX * N_PAIRS,
    localparam int unsigned SLOT_W  = CTX_W + PAIR_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic         [        1:0] op_m1,
    // only the class, context and key of an arrival are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_rx_hdr_t                rx_hdr_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input erm_post_t                  post_m1,
    input logic         [ SLOT_W-1:0] slot_m1,
    input logic                       killed_m1,
    input logic                       slot_hit_m1,
    input logic                       set_recv_valid_m1,
    input logic                       set_received_m1,
    input logic         [ SLOT_W-1:0] received_slot_m1,
    input logic                       set_send_valid_m1,
    input logic         [ SLOT_W-1:0] send_slot_m1,
    input logic         [N_SLOTS-1:0] pair_active,
    input logic                       kill_valid,
    input ctx_id_t                    kill_ctx,
    // only the abort flag and tag of a key are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [  N_CTX-1:0] ctx_keys,
    input logic                       post_valid,
    input logic                       post_ready,
    input erm_post_t                  post,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       post_dead_m0,
    input logic                       post_drop,
    input logic                       post_dead_m1,
    input logic                       send_push_m1,
    input logic                       init_valid,
    input logic                       claim_valid,
    input logic                       match_done_valid,
    input logic                       mismatch_valid,
    input logic         [N_SLOTS-1:0] recv_valid_q,
    input logic         [N_SLOTS-1:0] received_q,
    input logic         [N_SLOTS-1:0] send_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam logic [1:0] OP_ARRIVE = 2'd1;
  localparam logic [1:0] OP_POST = 2'd2;

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
    step_t    step;
    chunk_t   chunk;
  } key_t;

  // posted receives that wait for their arrival, recorded when the post commits
  logic [N_SLOTS-1:0] waiting_q;
  key_t               waiting_key_q  [N_SLOTS];
  logic [ SLOT_W-1:0] post_slot;
  key_t               post_key;
  key_t               arrival_key;
  logic               arrival_posted;

  assign post_slot = {post_m1.recv.ctx, post_m1.recv.chunk[PAIR_W-1:0]};
  assign post_key = '{
          comm: post_m1.send.comm,
          gen: post_m1.send.gen,
          seq: post_m1.send.seq,
          step: post_m1.recv.step,
          chunk: post_m1.recv.chunk
      };
  assign arrival_key = '{
          comm: rx_hdr_m1.hdr.comm,
          gen: rx_hdr_m1.hdr.gen,
          seq: rx_hdr_m1.hdr.seq,
          step: rx_hdr_m1.hdr.step,
          chunk: rx_hdr_m1.hdr.chunk
      };
  assign arrival_posted = (op_m1 == OP_ARRIVE) && !killed_m1 && rx_hdr_m1.ctx_hit &&
      (rx_hdr_m1.rx_class == RXC_CTX_DATA) && waiting_q[slot_m1] &&
      (waiting_key_q[slot_m1] == arrival_key);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (kill_valid && (s / N_PAIRS == int'(kill_ctx))) begin
          waiting_q[s] <= 1'b0;
        end
      end
      if (set_received_m1) begin
        waiting_q[received_slot_m1] <= 1'b0;
      end
      if (set_recv_valid_m1 && !(set_received_m1 && received_slot_m1 == post_slot)) begin
        waiting_q[post_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_recv_valid_m1) begin
      waiting_key_q[post_slot] <= post_key;
    end
  end

  // An arrival in the cycle after the post's commit reads the table through
  // the stage 1 forwarding, so this also checks that path.
  a_arrival_sees_post :
  assert property (arrival_posted |-> slot_hit_m1);

  // Send-table sharing. A send-table entry belongs to the open pair that wrote it, and an early
  // entry outlives its pair until a later chunk of the context takes its slot.
  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
    chunk_t   chunk;
  } send_key_t;

  logic      [N_SLOTS-1:0] sender_open_q;
  pair_id_t                sender_pair_q     [N_SLOTS];
  logic      [N_SLOTS-1:0] early_q;
  send_key_t               early_key_q       [N_SLOTS];
  send_key_t               send_key;
  logic                    sender_busy;
  logic                    early_taken_again;

  assign send_key = '{
          comm: post_m1.send.comm,
          gen: post_m1.send.gen,
          seq: post_m1.send.seq,
          chunk: post_m1.send.chunk
      };
  assign sender_busy = sender_open_q[send_slot_m1] &&
      pair_active[{send_slot_m1[SLOT_W-1:PAIR_W], sender_pair_q[send_slot_m1]}];
  assign early_taken_again = early_q[send_slot_m1] && (early_key_q[send_slot_m1] == send_key);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sender_open_q <= '0;
      early_q <= '0;
    end else begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (kill_valid && (s / N_PAIRS == int'(kill_ctx))) begin
          sender_open_q[s] <= 1'b0;
          early_q[s] <= 1'b0;
        end else if (set_send_valid_m1 && send_slot_m1 == SLOT_W'(s)) begin
          sender_open_q[s] <= 1'b1;
          early_q[s] <= post_m1.send.early;
        end else if (!pair_active[{SLOT_W'(s)>>PAIR_W, sender_pair_q[s]}]) begin
          sender_open_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_send_valid_m1) begin
      sender_pair_q[send_slot_m1] <= post_m1.send.pair;
      early_key_q[send_slot_m1]   <= send_key;
    end
  end

  a_send_slot_shared :
  assert property (set_send_valid_m1 |-> !sender_busy);

  a_early_entry_overwritten :
  assert property (set_send_valid_m1 |-> !early_taken_again);

  // Dead posts. One seen dead at the port leaves it in the next cycle at the latest, room or
  // not, and leaves the tables, the pool, the pair tracker and the send queue as they were.
  ctx_id_t      post_ctx_m1;
  // only the flags and tag of the key are read
  /* verilator lint_off UNUSEDSIGNAL */
  erm_ctx_key_t port_key;
  /* verilator lint_on UNUSEDSIGNAL */

  assign post_ctx_m1 = post_m1.recv.valid ? post_m1.recv.ctx : post_m1.send.ctx;
  assign port_key = ctx_keys[post.send.ctx];

  // the dead flag of the port is only good while the post stands still
  a_post_stable :
  assert property (post_valid && !post_ready |=> post_valid && $stable(post));

  a_post_one_context :
  assert property (post_valid && post.recv.valid |->
      post.recv.ctx == post.send.ctx && post.recv.inc == post.send.inc);

  a_dead_post_leaves :
  assert property (post_valid && post_dead_m0 && !post_ready |=> post_ready)
  else $error("uxp match: dead post of context %0d still at the port", $past(post.send.ctx));

  a_dead_post_commits_nothing :
  assert property ((op_m1 == OP_POST) && post_dead_m1 |->
      killed_m1 && !set_recv_valid_m1 && !set_send_valid_m1 && !set_received_m1 && !send_push_m1 &&
      !init_valid && !claim_valid && !match_done_valid && !mismatch_valid);

  a_dead_post_tables_unchanged :
  assert property ((op_m1 == OP_POST) && post_dead_m1 && !kill_valid |=> (recv_valid_q == $past(
      recv_valid_q
  )) && (received_q == $past(
      received_q
  )) && (send_valid_q == $past(
      send_valid_q
  )));

  // A post of an earlier life finds its slot still aborting with the tag the abort gave it, because
  // the slot is not admitted again while the post is queued, so its tag cannot come round under
  // it. A post with the current tag belongs to a live context, because nothing is picked for a
  // context once its tag has moved on at the abort.
  a_stale_post_aborting :
  assert property (post_valid && (port_key.inc != post.send.inc) |->
      port_key.aborting && (port_key.inc == post.send.inc + 1'b1))
  else
    $error(
        "uxp match: post of context %0d with tag %0d after the slot was admitted again",
        post.send.ctx,
        post.send.inc
    );

  a_current_post_live :
  assert property (post_valid && (port_key.inc == post.send.inc) |->
      port_key.valid && !port_key.aborting)
  else $error("uxp match: post of context %0d picked after its abort", post.send.ctx);

  // No post of a context commits live from the cycle its kill enters the pipeline until the slot
  // is admitted again, which shows as a key no longer aborting or with a new tag.
  logic [N_CTX-1:0] killed_since_q;
  inc_t             killed_inc_q   [N_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_since_q <= '0;
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (kill_valid && (kill_ctx == ctx_id_t'(c))) begin
          killed_since_q[c] <= 1'b1;
          killed_inc_q[c]   <= ctx_keys[c].inc;
        end else if (!ctx_keys[c].aborting || (ctx_keys[c].inc != killed_inc_q[c])) begin
          killed_since_q[c] <= 1'b0;
        end
      end
    end
  end

  a_no_live_post_after_kill :
  assert property ((op_m1 == OP_POST) && !killed_m1 |-> !killed_since_q[post_ctx_m1])
  else $error("uxp match: post of context %0d committed live after its kill", post_ctx_m1);

  c_dead_post_dropped :
  cover property (post_drop);

  c_dead_post_at_stage_1 :
  cover property ((op_m1 == OP_POST) && post_dead_m1);

endmodule
