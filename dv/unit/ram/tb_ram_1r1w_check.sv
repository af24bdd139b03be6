// Random traffic on one erm_ram_1r1w against a plain array
module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   reads_checked,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT = 48;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  erm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit written[DEPTH];
  int unsigned hot_addr[HOT];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        chunk = $urandom();
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Half the traffic goes to a few addresses that include both ends and the
  // edges of 32- and 64-word rows, so reads find data and reads meet writes
  // to the same word.
  function automatic int unsigned pick_addr();
    if ($urandom_range(1, 0) == 1) begin
      return hot_addr[$urandom_range(HOT-1, 0)];
    end
    return $urandom_range(DEPTH - 1, 0);
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] expected_q;
    bit check;
    bit check_q;
    int unsigned raddr_q;
    int unsigned waddr;
    int unsigned raddr;
    int unsigned addr;
    int unsigned n;

    n = 0;
    foreach (hot_addr[i]) begin
      hot_addr[i] = $urandom_range(DEPTH - 1, 0);
    end
    for (int unsigned edge_size = 32; edge_size <= 64; edge_size *= 2) begin
      for (int unsigned pair = 0; pair < 2 && edge_size < DEPTH; pair++) begin
        addr = edge_size * $urandom_range(DEPTH / edge_size - 1, 1);
        hot_addr[n] = addr - 1;
        hot_addr[n+1] = addr;
        n += 2;
      end
    end
    hot_addr[HOT-2] = 0;
    hot_addr[HOT-1] = DEPTH - 1;

    done = 1'b0;
    reads_checked = 0;
    errors = 0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    check = 1'b0;
    expected = '0;
    check_q = 1'b0;
    expected_q = '0;
    raddr_q = 0;

    repeat (CYCLES + 1) begin
      @(negedge clk);

      waddr = pick_addr();
      wr_addr = ADDR_W'(waddr);
      wr_data = random_word();
      wr_en = $urandom_range(1, 0) == 1;

      // a read of the word written in the same cycle sees the old contents
      raddr = ($urandom_range(3, 0) == 0) ? waddr : pick_addr();
      rd_addr = ADDR_W'(raddr);
      rd_en = $urandom_range(3, 0) != 0;
      check = rd_en && written[raddr];
      expected = ref_mem[raddr];

      if (wr_en) begin
        ref_mem[waddr] = wr_data;
        written[waddr] = 1'b1;
      end

      // The last read is checked after the next request is applied, so read
      // data that follows the live address instead of the read's is caught.
      #1ps;
      if (check_q) begin
        reads_checked++;
        if (rd_data !== expected_q) begin
          errors++;
          $error("%m: read of %0d gave %h, expected %h", raddr_q, rd_data, expected_q);
        end
      end
      check_q = check;
      expected_q = expected;
      raddr_q = raddr;
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
