// Random lines, gaps and resets through the reduction ALU with the bound assertions
// The bound assertions check the outputs, so the testbench leaves some unread,
// and it samples the reset it drives to count resets.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tb_alu_sva;
  import erm_pkg::*;

  localparam int unsigned CYCLES = 5000;

  bit   clk;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic         cmb_alu_valid;
  erm_alu_ctl_t cmb_alu_ctl;
  line_t        cmb_alu_left;
  line_t        cmb_alu_right;
  erm_alu_tag_t cmb_alu_tag;
  logic         alu_cmb_valid;
  line_t        alu_cmb_result;
  erm_alu_tag_t alu_cmb_tag;

  erm_alu u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmb_alu_valid (cmb_alu_valid),
      .cmb_alu_ctl   (cmb_alu_ctl),
      .cmb_alu_left  (cmb_alu_left),
      .cmb_alu_right (cmb_alu_right),
      .cmb_alu_tag   (cmb_alu_tag),
      .alu_cmb_valid (alu_cmb_valid),
      .alu_cmb_result(alu_cmb_result),
      .alu_cmb_tag   (alu_cmb_tag)
  );

  function automatic logic [DATA_W-1:0] random_bits(int unsigned width);
    logic [DATA_W-1:0] bits = '0;
    for (int word = 0; word < width; word += 32) bits = (bits << 32) | DATA_W'($urandom);
    return bits;
  endfunction

  int unsigned lines = 0;
  int unsigned results = 0;
  int unsigned resets = 0;

  initial begin
    int unsigned load;
    cmb_alu_valid = 1'b0;
    cmb_alu_ctl   = '0;
    cmb_alu_left  = '0;
    cmb_alu_right = '0;
    cmb_alu_tag   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) load = $urandom_range(0, 100);
      cmb_alu_valid <= ($urandom_range(0, 99) < load);
      cmb_alu_ctl   <= erm_alu_ctl_t'(random_bits($bits(erm_alu_ctl_t)));
      cmb_alu_left  <= random_bits(DATA_W);
      cmb_alu_right <= random_bits(DATA_W);
      cmb_alu_tag   <= erm_alu_tag_t'(random_bits($bits(erm_alu_tag_t)));
      @(negedge clk);
      rst_n <= ($urandom_range(0, 999) != 0);
      @(posedge clk);
      resets += int'(!rst_n);
      if (rst_n) begin
        lines += int'(cmb_alu_valid);
        results += int'(alu_cmb_valid);
      end
    end
    if (lines < 1000 || resets == 0) begin
      $error("tb_alu_sva: too little traffic (%0d lines, %0d resets)", lines, resets);
    end
    $display("tb_alu_sva: %s build, %0d lines in, %0d out, %0d resets", ERM_BUILD.name(), lines,
             results, resets);
    $finish;
  end

endmodule
