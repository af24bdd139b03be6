// Queue of released sends, read in send order by the builder and two payload fetchers
module erm_pkt_tx_sendq
  import erm_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic      push_valid,
    output logic      push_ready,
    input  erm_send_t push_data,

    output logic      head_valid,
    output erm_send_t head_data,
    input  logic      head_pop,

    output logic      scratch_valid,
    output erm_send_t scratch_data,
    input  logic      scratch_next,

    output logic      host_valid,
    output erm_send_t host_data,
    input  logic      host_next
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // pointers carry one wrap bit
  typedef logic [PTR_W:0] ptr_t;

  erm_send_t entry_q[DEPTH];
  ptr_t write_ptr_q;
  ptr_t head_ptr_q;
  ptr_t scratch_ptr_q;
  ptr_t host_ptr_q;
  logic push_fire;
  ptr_t head_count;
  ptr_t scratch_count;
  ptr_t host_count;

  // an entry stays until the builder and both fetchers have passed it
  assign head_count = write_ptr_q - head_ptr_q;
  assign scratch_count = write_ptr_q - scratch_ptr_q;
  assign host_count = write_ptr_q - host_ptr_q;
  assign push_ready = (head_count != ptr_t'(DEPTH)) && (scratch_count != ptr_t'(DEPTH)) &&
      (host_count != ptr_t'(DEPTH));
  assign push_fire = push_valid && push_ready;

  assign head_valid = (head_ptr_q != write_ptr_q);
  assign head_data = entry_q[head_ptr_q[PTR_W-1:0]];
  assign scratch_valid = (scratch_ptr_q != write_ptr_q);
  assign scratch_data = entry_q[scratch_ptr_q[PTR_W-1:0]];
  assign host_valid = (host_ptr_q != write_ptr_q);
  assign host_data = entry_q[host_ptr_q[PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[write_ptr_q[PTR_W-1:0]] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      head_ptr_q <= '0;
      scratch_ptr_q <= '0;
      host_ptr_q <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (head_pop && head_valid) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (scratch_next && scratch_valid) begin
        scratch_ptr_q <= scratch_ptr_q + 1'b1;
      end
      if (host_next && host_valid) begin
        host_ptr_q <= host_ptr_q + 1'b1;
      end
    end
  end

endmodule
