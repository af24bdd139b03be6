// Released sends in two queues, host-sourced and local, each filled from its own release path
// and read in release order by the builder and by its own payload fetcher. A local entry counts
// the host sends released before it that the builder has not started yet, so the builder can
// tell which head is older. The match pipeline hands that count over with the send.
module erm_pkt_tx_sendq
  import erm_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic        host_push_valid,
    output logic        host_push_ready,
    input  erm_send_t   host_push_data,
    input  logic        local_push_valid,
    output logic        local_push_ready,
    input  erm_send_t   local_push_data,
    input  send_ahead_t local_push_ahead,

    output logic      host_head_valid,
    output erm_send_t host_head_data,
    input  logic      host_head_pop,
    output logic      local_head_valid,
    output erm_send_t local_head_data,
    input  logic      local_head_pop,
    output logic      host_first,

    // a dead local head leaves at once, taking the fetcher along if it is still there
    input  logic local_drop,
    output logic local_fetch_at_head,
    output logic local_fetch_behind,
    output logic scratch_dropped,

    output logic      scratch_valid,
    output erm_send_t scratch_data,
    input  logic      scratch_next,

    output logic      host_valid,
    output erm_send_t host_data,
    input  logic      host_next,

    output logic [$clog2(2*DEPTH+1)-1:0] queued
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // pointers carry one wrap bit
  typedef logic [PTR_W:0] ptr_t;

  erm_send_t host_q[DEPTH];
  erm_send_t local_q[DEPTH];
  send_ahead_t local_ahead_q[DEPTH];
  logic [DEPTH-1:0] local_dropped_q;
  ptr_t host_write_q;
  ptr_t host_head_q;
  ptr_t host_fetch_q;
  ptr_t local_write_q;
  ptr_t local_head_q;
  ptr_t local_fetch_q;
  logic host_push;
  logic local_push;
  logic host_pop;
  logic local_pop;
  ptr_t host_count;
  ptr_t host_fetch_count;
  ptr_t local_count;
  ptr_t local_fetch_count;
  logic host_room;
  logic local_room;

  // one path each
  assign host_push_ready = host_room;
  assign local_push_ready = local_room;
  assign host_push = host_push_valid && host_room;
  assign local_push = local_push_valid && local_room;
  assign host_pop = host_head_pop && host_head_valid;
  assign local_pop = (local_head_pop || local_drop) && local_head_valid;

  // an entry stays until the builder and its fetcher have passed it
  assign host_count = host_write_q - host_head_q;
  assign host_fetch_count = host_write_q - host_fetch_q;
  assign local_count = local_write_q - local_head_q;
  assign local_fetch_count = local_write_q - local_fetch_q;
  assign host_room = (host_count != ptr_t'(DEPTH)) && (host_fetch_count != ptr_t'(DEPTH));
  assign local_room = (local_count != ptr_t'(DEPTH)) && (local_fetch_count != ptr_t'(DEPTH));
  assign queued = $bits(queued)'(host_count) + $bits(queued)'(local_count);

  // heads
  assign host_head_valid = (host_head_q != host_write_q);
  assign host_head_data = host_q[host_head_q[PTR_W-1:0]];
  assign local_head_valid = (local_head_q != local_write_q);
  assign local_head_data = local_q[local_head_q[PTR_W-1:0]];
  assign host_first = host_head_valid &&
      (!local_head_valid || (local_ahead_q[local_head_q[PTR_W-1:0]] != '0));

  // fetchers
  assign scratch_valid = (local_fetch_q != local_write_q);
  assign scratch_data = local_q[local_fetch_q[PTR_W-1:0]];
  assign local_fetch_at_head = (local_fetch_q == local_head_q);

  // A fetch behind the head is still reading a started send, or comes to a dropped one.
  assign local_fetch_behind = (local_fetch_count > local_count);
  assign scratch_dropped = local_dropped_q[local_fetch_q[PTR_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_dropped_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (local_push && (local_write_q[PTR_W-1:0] == PTR_W'(i))) begin
          local_dropped_q[i] <= 1'b0;
        end else if (local_drop && local_head_valid && (local_head_q[PTR_W-1:0] == PTR_W'(i))) begin
          local_dropped_q[i] <= 1'b1;
        end
      end
    end
  end
  assign host_valid = (host_fetch_q != host_write_q);
  assign host_data  = host_q[host_fetch_q[PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (host_push) begin
      host_q[host_write_q[PTR_W-1:0]] <= host_push_data;
    end
    if (local_push) begin
      local_q[local_write_q[PTR_W-1:0]] <= local_push_data;
    end
  end

  // Every host start takes one off the count of each local entry still behind a host send.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        local_ahead_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (local_push && (local_write_q[PTR_W-1:0] == PTR_W'(i))) begin
          local_ahead_q[i] <= local_push_ahead - send_ahead_t'(host_pop && (local_push_ahead != '0));
        end else if (host_pop && (local_ahead_q[i] != '0)) begin
          local_ahead_q[i] <= local_ahead_q[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write_q  <= '0;
      host_head_q   <= '0;
      host_fetch_q  <= '0;
      local_write_q <= '0;
      local_head_q  <= '0;
      local_fetch_q <= '0;
    end else begin
      if (host_push) begin
        host_write_q <= host_write_q + 1'b1;
      end
      if (host_pop) begin
        host_head_q <= host_head_q + 1'b1;
      end
      if (host_next && host_valid) begin
        host_fetch_q <= host_fetch_q + 1'b1;
      end
      if (local_push) begin
        local_write_q <= local_write_q + 1'b1;
      end
      if (local_pop) begin
        local_head_q <= local_head_q + 1'b1;
      end
      if ((scratch_next && scratch_valid) || (local_drop && local_head_valid &&
                                               local_fetch_at_head)) begin
        local_fetch_q <= local_fetch_q + 1'b1;
      end
    end
  end

endmodule
