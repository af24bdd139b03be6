// Holdoff queue: a received retry becomes one resend once the holdoff has passed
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

    // contexts that still have a resend waiting
    output logic [N_CTX-1:0] ctx_waiting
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

  assign head_valid = entry_valid_q[read_ptr_q];
  assign head = entry_q[read_ptr_q];
  assign push_room = !entry_valid_q[write_ptr_q];
  assign fill = fill_q;

  // Entries leave in arrival order and all wait the same holdoff, so only the head is timed.
  assign elapsed = now_q - head.arrival;
  assign due_valid = head_valid && (elapsed >= retry_holdoff);
  assign due_send = head.send;

  always_comb begin
    ctx_waiting = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (entry_valid_q[i]) begin
        ctx_waiting[entry_q[i].send.ctx] = 1'b1;
      end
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
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      now_q <= '0;
      fill_q <= '0;
    end else begin
      if ((push_valid && push_room) != (due_pop && due_valid)) begin
        fill_q <= (push_valid && push_room) ? fill_q + 1'b1 : fill_q - 1'b1;
      end
      now_q <= now_q + 1'b1;
      if (push_valid && push_room) begin
        entry_valid_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (due_pop && due_valid) begin
        entry_valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

endmodule
