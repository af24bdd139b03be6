// FIFO unit test: random push and pop against a queue
module tb_fifo;
  import erm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push_valid;
  logic push_ready;
  logic [15:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [15:0] pop_data;
  logic [2:0] fill_count;
  logic [15:0] expected[$];
  int unsigned pops = 0;

  always #1 clk = ~clk;

  erm_fifo #(
      .data_t(logic [15:0]),
      .DEPTH (5)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .fill_count(fill_count)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      if (fill_count != expected.size()) begin
        $error("fifo: count %0d, expected %0d", fill_count, expected.size());
      end
      if (pop_valid && pop_ready) begin
        if (expected.size() == 0 || pop_data != expected[0]) begin
          $error("fifo: popped %h", pop_data);
        end
        void'(expected.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
      end
    end
    push_valid <= ($urandom_range(0, 3) != 0);
    pop_ready <= ($urandom_range(0, 2) != 0);
    push_data <= 16'($urandom);
  end

  initial begin
    push_valid = 1'b0;
    pop_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5000) @(posedge clk);
    if (pops < 1000) $error("fifo: only %0d pops", pops);
    $display("tb_fifo: %0d pops", pops);
    $finish;
  end

endmodule
