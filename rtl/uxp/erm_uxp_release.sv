// Release paths to the packet builder. Sends released by the match pipeline go to a host queue or
// a local queue, each in release order, so a host send that waits for room in the builder never
// holds back a local send. Each local entry counts the host sends released before it that the
// builder has not started, and hands that count over with the send so the builder can tell which
// of its heads is older.
module erm_uxp_release
  import erm_pkg::*;
#(
    parameter  int unsigned HOST_DEPTH   = 16,
    parameter  int unsigned LOCAL_DEPTH  = 4,
    parameter  int unsigned RESEND_DEPTH = 8,
    localparam int unsigned HOST_CNT_W   = $clog2(HOST_DEPTH + 1),
    localparam int unsigned LOCAL_CNT_W  = $clog2(LOCAL_DEPTH + 1),
    localparam int unsigned RESEND_CNT_W = $clog2(RESEND_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // released send, stamped, and the one that the next cycle may release
    input logic      push_valid,
    input erm_send_t push_send,
    input erm_send_t push_send_next,

    // room, for the match pipeline's stage 0
    output logic [ HOST_CNT_W-1:0] host_fill,
    output logic [LOCAL_CNT_W-1:0] local_fill,

    // host sends that stage 1 may release this cycle and host resends waiting out the holdoff,
    // for the early-send room
    input logic pending_host,
    input logic [RESEND_CNT_W-1:0] host_resends,
    output logic early_room,

    // contexts with an early result not yet written
    input logic [N_CTX-1:0] ctx_writing,

    // to the packet builder
    output logic        host_send_valid,
    input  logic        host_send_ready,
    output erm_send_t   host_send,
    output logic        local_send_valid,
    input  logic        local_send_ready,
    output erm_send_t   local_send,
    output send_ahead_t local_ahead,
    input  logic        host_start,

    // contexts with a send waiting on either path
    output logic [N_CTX-1:0] ctx_queued
);

  localparam int unsigned LOCAL_PTR_W = $clog2(LOCAL_DEPTH);

  logic push_host;
  logic push_local;
  logic host_head_valid;
  erm_send_t host_head;
  logic host_pass;
  logic host_push_ready;
  send_ahead_t host_open_q;
  send_ahead_t host_open_next;
  send_ahead_t ahead_now;
  logic [HOST_CNT_W:0] host_free;
  logic [HOST_CNT_W:0] host_used;

  erm_send_t local_q[LOCAL_DEPTH];
  send_ahead_t local_ahead_q[LOCAL_DEPTH];
  send_ahead_t local_ahead_next[LOCAL_DEPTH];
  send_ahead_t local_ahead_out_q;
  logic [LOCAL_PTR_W-1:0] local_write_q;
  logic [LOCAL_PTR_W-1:0] local_read_q;
  logic [LOCAL_CNT_W-1:0] local_count_q;
  logic [LOCAL_CNT_W-1:0] local_count_next;
  logic local_head_valid;
  logic local_head_q;
  logic [LOCAL_PTR_W-1:0] local_read_next;
  erm_send_t local_head_next;
  erm_send_t local_send_q;
  logic local_pass;
  logic local_fire;
  logic local_store;
  logic local_hold;
  logic local_shown_q;
  logic unused_release;
  logic host_store;
  logic host_pop;
  logic local_pop;

  // routing, as the packet builder sorts its queues
  assign push_host  = push_valid && (push_send.src == SRC_HOST) && (push_send.bytes != '0);
  assign push_local = push_valid && !push_host;

  // Host sends released and not yet started by the builder. A local send is never released in
  // the cycle of a host send, so its count is the open sends less this cycle's start.
  assign ahead_now  = host_open_q - send_ahead_t'(host_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= '0;
    end else begin
      host_open_q <= host_open_next;
    end
  end

  assign host_open_next = host_open_q + send_ahead_t'(push_host) - send_ahead_t'(host_start);

  // host path
  // A send released into an empty queue is offered in the same cycle and queued only if the
  // packet builder does not take it.
  assign host_pass = push_host && !host_head_valid;
  assign host_send_valid = host_head_valid || host_pass;
  assign host_send = host_head_valid ? host_head : push_send;
  assign host_store = push_host && !(host_pass && host_send_ready);
  assign host_pop = host_head_valid && host_send_ready;

  erm_fifo #(
      .data_t(erm_send_t),
      .DEPTH (HOST_DEPTH)
  ) u_host_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(host_store),
      .push_ready(host_push_ready),
      .push_data (push_send),
      .pop_valid (host_head_valid),
      .pop_ready (host_pop),
      .pop_data  (host_head),
      .fill_count(host_fill)
  );

  // The room stays for the early posts that the sequencer may have picked already, after the
  // host resends already waiting. The flop keeps one more place back, because one more host
  // send can enter stage 1 before it updates.
  assign host_used = (HOST_CNT_W + 1)'(host_fill) + (HOST_CNT_W + 1)'(pending_host) +
      (HOST_CNT_W + 1)'(host_resends);
  assign host_free = (host_used >= (HOST_CNT_W + 1)'(HOST_DEPTH)) ? '0 :
      (HOST_CNT_W + 1)'(HOST_DEPTH) - host_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_room <= 1'b0;
    end else begin
      early_room <= (32'(host_free) >= EARLY_POSTS_IN_FLIGHT + 1);
    end
  end

  // Local path. The send at the port comes from a register, loaded with the head that the queue
  // will have, or else with the send that stage 1 may pass through in the next cycle. That keeps
  // the head's select off the port's 1,900 ps budget.
  assign local_head_valid = local_head_q;
  assign local_pass = push_local && !local_head_valid;
  assign local_send = local_send_q;
  assign local_ahead = local_ahead_out_q;

  // A scratch send waits while its context has a result reported early and not yet written, as
  // its payload may be that result. Once offered, it stays offered.
  assign local_hold = (local_send.src == SRC_SCRATCH) && ctx_writing[local_send.ctx] &&
      !local_shown_q;
  assign local_send_valid = (local_head_valid || local_pass) && !local_hold;
  assign local_fire = local_send_valid && local_send_ready;
  assign local_store = push_local && !(local_pass && local_fire);
  assign local_pop = local_head_valid && local_fire;
  assign local_fill = local_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_shown_q <= 1'b0;
    end else begin
      local_shown_q <= local_send_valid && !local_send_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (local_store) begin
      local_q[local_write_q] <= push_send;
    end
  end

  // the head after this cycle's pop, which is this cycle's store if the queue runs empty
  assign local_read_next = local_read_q + LOCAL_PTR_W'(local_pop);
  assign local_head_next = (local_count_q == LOCAL_CNT_W'(local_pop)) ? push_send :
      local_q[local_read_next];

  // Every host start takes one off each local entry still behind a host send.
  always_comb begin
    for (int unsigned i = 0; i < LOCAL_DEPTH; i++) begin
      local_ahead_next[i] = local_ahead_q[i];
      if (local_store && (local_write_q == LOCAL_PTR_W'(i))) begin
        local_ahead_next[i] = ahead_now;
      end else if (host_start && (local_ahead_q[i] != '0)) begin
        local_ahead_next[i] = local_ahead_q[i] - 1'b1;
      end
    end
  end

  // port registers, loaded as the send
  always_ff @(posedge clk) begin
    local_send_q <= (local_count_next != '0) ? local_head_next : push_send_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_ahead_out_q <= '0;
      for (int unsigned i = 0; i < LOCAL_DEPTH; i++) begin
        local_ahead_q[i] <= '0;
      end
    end else begin
      local_ahead_out_q <= (local_count_next != '0) ? local_ahead_next[local_read_next] :
          host_open_next;
      for (int unsigned i = 0; i < LOCAL_DEPTH; i++) begin
        local_ahead_q[i] <= local_ahead_next[i];
      end
    end
  end

  always_comb begin
    local_count_next = local_count_q;
    if (local_store != local_pop) begin
      local_count_next = local_store ? local_count_q + 1'b1 : local_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_write_q <= '0;
      local_read_q  <= '0;
      local_count_q <= '0;
      local_head_q  <= 1'b0;
    end else begin
      if (local_store) begin
        local_write_q <= local_write_q + 1'b1;
      end
      local_read_q  <= local_read_next;
      local_count_q <= local_count_next;
      local_head_q  <= (local_count_next != '0);
    end
  end

  // Sends waiting per context. The packet builder shows them with its own as queued work of an
  // aborted life, so that the slot is not admitted again while one of them may still be here.
  localparam int unsigned QUEUED_W = $clog2(HOST_DEPTH + LOCAL_DEPTH + 1);

  for (genvar c = 0; c < N_CTX; c++) begin : g_queued
    logic [QUEUED_W-1:0] queued_q;
    logic up;
    logic [1:0] down;

    assign up = (host_store || local_store) && (push_send.ctx == ctx_id_t'(c));
    assign down = 2'(host_pop && (host_head.ctx == ctx_id_t'(c))) +
        2'(local_pop && (local_q[local_read_q].ctx == ctx_id_t'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q <= '0;
      end else if (up || (down != '0)) begin
        queued_q <= queued_q + QUEUED_W'(up) - QUEUED_W'(down);
      end
    end

    assign ctx_queued[c] = (queued_q != '0);
  end

  // Stage 0 reserves room for every push, so the FIFO never refuses one.
  assign unused_release = host_push_ready;

endmodule
