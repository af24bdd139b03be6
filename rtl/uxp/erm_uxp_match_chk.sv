// Assertions of the match pipeline and of the sequencer's use of the send table
module erm_uxp_match_chk
  import erm_pkg::*;
#(
    localparam int unsigned N_SLOTS = N_CTX * N_PAIRS,
    localparam int unsigned SLOT_W  = CTX_W + PAIR_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic        [        1:0] op_m1,
    // only the class, context and key of an arrival are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_rx_hdr_t               rx_hdr_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input erm_post_t                 post_m1,
    input logic        [ SLOT_W-1:0] slot_m1,
    input logic                      killed_m1,
    input logic                      slot_hit_m1,
    input logic                      set_recv_valid_m1,
    input logic                      set_received_m1,
    input logic        [ SLOT_W-1:0] received_slot_m1,
    input logic                      set_send_valid_m1,
    input logic        [ SLOT_W-1:0] send_slot_m1,
    input logic        [N_SLOTS-1:0] pair_active,
    input logic                      kill_valid,
    input ctx_id_t                   kill_ctx
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam logic [1:0] OP_ARRIVE = 2'd1;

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

endmodule
