// Holdoff queue: a received retry becomes one resend once the holdoff has passed. A resend whose
// context is being killed, is aborting or has moved on to a new tag is dead, and the head pops it
// at once without a resend.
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
  logic [$clog2(DEPTH+1)-1:0] fill_q;
  logic [TIME_W-1:0] elapsed;
  logic head_valid;
  holdoff_entry_t head;
  logic [DEPTH-1:0] entry_live_q;
  logic [DEPTH-1:0] entry_dead;
  logic head_live;
  logic pop;

  assign head_valid = entry_valid_q[read_ptr_q];
  assign head = entry_q[read_ptr_q];
  assign head_live = entry_live_q[read_ptr_q] && !entry_dead[read_ptr_q];
  assign push_room = !entry_valid_q[write_ptr_q];
  assign fill = fill_q;

  // Entries leave in arrival order and all wait the same holdoff, so only the head is timed.
  assign elapsed = now_q - head.arrival;
  assign due_valid = head_valid && head_live && (elapsed >= retry_holdoff);
  assign due_send = head.send;
  assign pop = head_valid && ((due_pop && due_valid) || !head_live);

  // dead entries
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_dead[i] = ctx_killing[entry_q[i].send.ctx] ||
          ctx_work_dead(ctx_keys[entry_q[i].send.ctx], entry_q[i].send.inc);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_room) begin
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
    end else begin
      entry_live_q <= entry_live_q & ~entry_dead;
      if ((push_valid && push_room) != pop) begin
        fill_q <= (push_valid && push_room) ? fill_q + 1'b1 : fill_q - 1'b1;
      end
      now_q <= now_q + 1'b1;
      if (push_valid && push_room) begin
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
