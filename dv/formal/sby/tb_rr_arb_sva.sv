// Random requests, grant takes and resets on two arbiters with the bound assertions
// The bound assertions check the outputs, so the testbench leaves some unread,
// and it samples the reset it drives to count resets.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tb_rr_arb_sva;

  localparam int unsigned CYCLES = 20000;

  bit   clk;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [3:0] req4;
  logic [3:0] gnt4;
  logic [1:0] gnt_idx4;
  logic gnt_valid4;
  logic [4:0] req5;
  logic [4:0] gnt5;
  logic [2:0] gnt_idx5;
  logic gnt_valid5;
  logic [1:0] gnt_accept;

  erm_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req4),
      .gnt_accept(gnt_accept[0]),
      .gnt       (gnt4),
      .gnt_idx   (gnt_idx4),
      .gnt_valid (gnt_valid4)
  );

  erm_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req5),
      .gnt_accept(gnt_accept[1]),
      .gnt       (gnt5),
      .gnt_idx   (gnt_idx5),
      .gnt_valid (gnt_valid5)
  );

  int unsigned grants = 0;
  int unsigned resets = 0;

  // A request, once raised, is mostly held until its grant is taken, so the
  // wait bound is exercised. Grant takes come in bursts and droughts.
  initial begin
    int unsigned accept_rate;
    req4 = '0;
    req5 = '0;
    gnt_accept = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) accept_rate = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(20, 90);
      for (int i = 0; i < 4; i++) begin
        if (!req4[i] || (gnt4[i] && gnt_accept[0]) || $urandom_range(0, 49) == 0) begin
          req4[i] <= ($urandom_range(0, 99) < 60);
        end
      end
      for (int i = 0; i < 5; i++) begin
        if (!req5[i] || (gnt5[i] && gnt_accept[1]) || $urandom_range(0, 49) == 0) begin
          req5[i] <= ($urandom_range(0, 99) < 60);
        end
      end
      gnt_accept[0] <= ($urandom_range(0, 99) < accept_rate);
      gnt_accept[1] <= ($urandom_range(0, 99) < accept_rate);
      @(negedge clk);
      rst_n <= ($urandom_range(0, 2999) != 0);
      @(posedge clk);
      resets += int'(!rst_n);
      if (rst_n) grants += int'(gnt_valid4 && gnt_accept[0]) + int'(gnt_valid5 && gnt_accept[1]);
    end
    if (grants < 5000 || resets == 0) begin
      $error("tb_rr_arb_sva: too little traffic (%0d grants, %0d resets)", grants, resets);
    end
    $display("tb_rr_arb_sva: %0d grants taken, %0d resets", grants, resets);
    $finish;
  end

endmodule
