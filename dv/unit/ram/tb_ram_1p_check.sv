// Random traffic on one erm_ram_1p against a plain array
module tb_ram_1p_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   reads_checked,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT = 48;

  logic              req_en;
  logic              req_we;
  logic [ADDR_W-1:0] req_addr;
  logic [ WIDTH-1:0] req_wdata;
  logic [ WIDTH-1:0] rsp_rdata;

  erm_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .req_en   (req_en),
      .req_we   (req_we),
      .req_addr (req_addr),
      .req_wdata(req_wdata),
      .rsp_rdata(rsp_rdata)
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
  // edges of 8-, 32-, 64-, 128-, 256- and 512-word rows, so reads find data.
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
    int unsigned addr;
    int unsigned addr_q;
    int unsigned n;

    n = 0;
    foreach (hot_addr[i]) begin
      hot_addr[i] = $urandom_range(DEPTH - 1, 0);
    end
    for (int unsigned edge_size = 8; edge_size <= 512; edge_size *= 2) begin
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
    req_en = 1'b0;
    req_we = 1'b0;
    req_addr = '0;
    req_wdata = '0;
    check = 1'b0;
    expected = '0;
    check_q = 1'b0;
    expected_q = '0;
    addr_q = 0;

    repeat (CYCLES + 1) begin
      @(negedge clk);
      check = 1'b0;

      addr = pick_addr();
      req_addr = ADDR_W'(addr);
      req_wdata = random_word();
      case ($urandom_range(
          9, 0
      ))
        0, 1, 2, 3: begin
          req_en = 1'b1;
          req_we = 1'b1;
          ref_mem[addr] = req_wdata;
          written[addr] = 1'b1;
        end
        4, 5, 6, 7: begin
          req_en = 1'b1;
          req_we = 1'b0;
          check = written[addr];
          expected = ref_mem[addr];
        end
        default: begin
          req_en = 1'b0;
          req_we = $urandom_range(1, 0) == 1;
        end
      endcase

      // The last read is checked after the next request is applied, so read
      // data that follows the live address instead of the read's is caught.
      #1ps;
      if (check_q) begin
        reads_checked++;
        if (rsp_rdata !== expected_q) begin
          errors++;
          $error("%m: read of %0d gave %h, expected %h", addr_q, rsp_rdata, expected_q);
        end
      end
      check_q = check;
      expected_q = expected;
      addr_q = addr;
    end

    @(negedge clk);
    req_en = 1'b0;
    done   = 1'b1;
  end

endmodule
