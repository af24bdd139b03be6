// Random traffic and resets through two FIFOs with the bound assertions
// The bound assertions check the outputs, so the testbench leaves some unread,
// and it samples the reset it drives to count resets.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tb_fifo_sva;

  localparam int unsigned CYCLES = 20000;

  bit   clk;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  typedef logic [7:0] data_t;

  logic  [1:0] push_valid;
  logic  [1:0] push_ready;
  data_t [1:0] push_data;
  logic  [1:0] pop_valid;
  logic  [1:0] pop_ready;
  data_t [1:0] pop_data;
  logic  [2:0] fill_count4;
  logic  [1:0] fill_count3;

  erm_fifo #(
      .data_t(data_t),
      .DEPTH (4)
  ) u_fifo4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid[0]),
      .push_ready(push_ready[0]),
      .push_data (push_data[0]),
      .pop_valid (pop_valid[0]),
      .pop_ready (pop_ready[0]),
      .pop_data  (pop_data[0]),
      .fill_count(fill_count4)
  );

  erm_fifo #(
      .data_t(data_t),
      .DEPTH (3)
  ) u_fifo3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid[1]),
      .push_ready(push_ready[1]),
      .push_data (push_data[1]),
      .pop_valid (pop_valid[1]),
      .pop_ready (pop_ready[1]),
      .pop_data  (pop_data[1]),
      .fill_count(fill_count3)
  );

  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned resets = 0;
  int unsigned full_cycles = 0;

  // Push and pop rates drift every 500 cycles so both FIFOs spend time full
  // and empty, and a reset lands in mid-traffic now and then.
  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    push_valid = '0;
    pop_ready  = '0;
    push_data  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_rate = $urandom_range(10, 90);
        pop_rate  = $urandom_range(10, 90);
      end
      for (int fifo = 0; fifo < 2; fifo++) begin
        push_valid[fifo] <= ($urandom_range(0, 99) < push_rate);
        pop_ready[fifo]  <= ($urandom_range(0, 99) < pop_rate);
        push_data[fifo]  <= data_t'($urandom);
      end
      @(negedge clk);
      rst_n <= ($urandom_range(0, 1999) != 0);
      @(posedge clk);
      resets += int'(!rst_n);
      if (rst_n) begin
        pushes += int'(push_valid[0] && push_ready[0]) + int'(push_valid[1] && push_ready[1]);
        pops += int'(pop_valid[0] && pop_ready[0]) + int'(pop_valid[1] && pop_ready[1]);
        full_cycles += int'(!push_ready[0]) + int'(!push_ready[1]);
      end
    end
    if (pushes < 1000 || pops < 1000 || full_cycles < 1000 || resets == 0) begin
      $error("tb_fifo_sva: too little traffic (%0d pushes, %0d pops, %0d full, %0d resets)",
             pushes, pops, full_cycles, resets);
    end
    $display("tb_fifo_sva: %0d pushes, %0d pops, %0d full cycles, %0d resets", pushes, pops,
             full_cycles, resets);
    $finish;
  end

endmodule
