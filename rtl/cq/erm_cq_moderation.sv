// Interrupt moderation of one completion queue
module erm_cq_moderation (
    input logic clk,
    input logic rst_n,

    input logic        enable,
    input logic        irq_enable,
    input logic [ 7:0] mod_count,
    input logic [15:0] mod_timer,

    input  logic written,
    output logic irq
);

  logic [7:0] count_q;
  logic [15:0] timer_q;
  logic [7:0] count_next;
  logic [7:0] threshold;
  logic count_event;
  logic timer_event;
  logic event_now;
  logic irq_q;

  assign threshold = (mod_count == '0) ? 8'd1 : mod_count;
  assign count_next = (written && (count_q != '1)) ? count_q + 1'b1 : count_q;
  assign count_event = (count_next != '0) && (count_next >= threshold);

  // the timer holds the cycles since the oldest unsignalled entry, less one
  assign timer_event = (count_q != '0) && (mod_timer != '0) &&
      ({1'b0, timer_q} + 17'd1 >= {1'b0, mod_timer});
  assign event_now = enable && (count_event || timer_event);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      timer_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      irq_q <= event_now && irq_enable;
      if (!enable || event_now) begin
        count_q <= '0;
        timer_q <= '0;
      end else begin
        count_q <= count_next;
        if (count_q == '0) begin
          timer_q <= '0;
        end else if (timer_q != '1) begin
          timer_q <= timer_q + 1'b1;
        end
      end
    end
  end

  assign irq = irq_q;

endmodule
