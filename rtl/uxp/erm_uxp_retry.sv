// Holdoff queue: a received retry becomes one resend once the holdoff has passed. A resend whose
// context is being killed, is aborting or has moved on to a new tag is dead, and the head pops it
// without a resend. The due flags are flops worked out a cycle ahead, so the offer of the head
// reaches the match pipeline's operation choice straight from registers.
module erm_uxp_retry
  import erm_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] retry_holdoff,

    input  logic                            push_valid,
    input  erm_send_t                       push_send,
    output logic                            push_room,
    output logic      [$clog2(DEPTH+1)-1:0] fill,

    output logic      due_valid,
    output erm_send_t due_send,
    output logic      due_dead,
    input  logic      due_pop,

    // dead resends
    input logic         [N_CTX-1:0] ctx_killing,
    input erm_ctx_key_t [N_CTX-1:0] ctx_keys
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned TIME_W = 16;

  typedef struct packed {
    erm_send_t         send;
    logic [TIME_W-1:0] arrival;
  } holdoff_entry_t;

  holdoff_entry_t entry_q[DEPTH];
  logic [DEPTH-1:0] entry_valid_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [TIME_W-1:0] now_q;
  logic [TIME_W-1:0] now_next;
  logic [$clog2(DEPTH+1)-1:0] fill_q;
  logic [DEPTH-1:0] entry_due_q;
  logic [DEPTH-1:0] entry_due_next;
  logic push;
  logic head_valid;
  logic [DEPTH-1:0] entry_live_q;
  logic [DEPTH-1:0] entry_dead;
  logic head_live;
  logic pop;

  assign head_valid = entry_valid_q[read_ptr_q];
  assign head_live = entry_live_q[read_ptr_q] && !entry_dead[read_ptr_q];
  assign push_room = !entry_valid_q[write_ptr_q];
  assign fill = fill_q;

  // The head is offered once its holdoff has passed, from flops alone. A head that dies in the
  // cycle of its offer is still offered, and due_dead tells the match pipeline to drop the resend.
  assign push = push_valid && push_room;
  assign due_valid = head_valid && entry_live_q[read_ptr_q] && entry_due_q[read_ptr_q];
  assign due_send = entry_q[read_ptr_q].send;
  assign due_dead = entry_dead[read_ptr_q];
  assign pop = head_valid && ((due_pop && due_valid) || !head_live);

  // Holdoff passed by the next cycle, for every entry. A push only goes to a free place, so a
  // free place is worked out as pushed now, which keeps the late push out of it.
  assign now_next = now_q + 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (!entry_valid_q[i]) begin
        entry_due_next[i] = (TIME_W'(1) >= retry_holdoff);
      end else begin
        entry_due_next[i] = (TIME_W'(now_next - entry_q[i].arrival) >= retry_holdoff);
      end
    end
  end

  // dead entries
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_dead[i] = ctx_killing[entry_q[i].send.ctx] ||
          ctx_work_dead(ctx_keys[entry_q[i].send.ctx], entry_q[i].send.inc);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_ptr_q].send <= push_send;
      entry_q[write_ptr_q].arrival <= now_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_live_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      now_q <= '0;
      fill_q <= '0;
      entry_due_q <= '0;
    end else begin
      entry_live_q <= entry_live_q & ~entry_dead;
      entry_due_q  <= entry_due_next;
      if (push != pop) begin
        fill_q <= push ? fill_q + 1'b1 : fill_q - 1'b1;
      end
      now_q <= now_next;
      if (push) begin
        entry_valid_q[write_ptr_q] <= 1'b1;
        entry_live_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        entry_valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

endmodule
