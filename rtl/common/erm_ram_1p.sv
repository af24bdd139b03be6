// One-port RAM wrapper: one read or one write per cycle, read data after one cycle
//
// Arrays up to 4,096 bits are flops. With ERM_MACROS defined, as synthesis and
// layout do, larger arrays are tiled from the ASAP7 fakeram kind with the least
// area, columns sharing the address and rows picked by the upper address bits.
// A macro gives its read data about 0.2 ns after the clock, so the row mux
// follows it on a registered select and the latency stays one cycle. Read data
// is only valid in the cycle after a read.
module erm_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req_en,
    input  logic              req_we,
    input  logic [ADDR_W-1:0] req_addr,
    input  logic [ WIDTH-1:0] req_wdata,
    output logic [ WIDTH-1:0] rsp_rdata
);

  // macro kinds: fakeram7_256x256, fakeram_256x64, fakeram_512x8
  localparam int unsigned KINDS = 3;

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      default: return 512;
    endcase
  endfunction

  // Area in um2 from the macro's Liberty, plus 50 um2 per instance for its
  // halo and pin escape, so that fewer and larger macros win a near tie.
  function automatic int unsigned kind_cost(int unsigned kind);
    case (kind)
      0: return 2752 + 50;
      1: return 688 + 50;
      default: return 172 + 50;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
        ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
  endfunction

  function automatic int unsigned pick_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (tile_count(kind) * kind_cost(kind) < tile_count(best) * kind_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef ERM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned TILE_W = kind_width(KIND);
    localparam int unsigned TILE_D = kind_depth(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_W-1:0] wdata_wide;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROWS-1:0][COLS*TILE_W-1:0] row_rdata;
    logic [ROW_W-1:0] req_row;

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns of the last macro column are never read.
    logic [COLS*TILE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_wide = (COLS * TILE_W)'(req_wdata);
    assign tile_addr  = TILE_ADDR_W'(req_addr);

    if (ROWS > 1) begin : g_row_sel
      localparam int unsigned SLOTS = 1 << ROW_W;

      logic [ROW_W-1:0] rd_row_q;
      logic [SLOTS-1:0][COLS*TILE_W-1:0] slot_rdata;

      assign req_row = ROW_W'(req_addr >> TILE_ADDR_W);

      // row of the last read, for the output mux
      always_ff @(posedge clk) begin
        if (req_en && !req_we) begin
          rd_row_q <= req_row;
        end
      end

      // rows past the last one cannot be addressed and read as zero
      assign slot_rdata = (SLOTS * COLS * TILE_W)'(row_rdata);
      assign rdata_wide = slot_rdata[rd_row_q];
    end else begin : g_one_row
      assign req_row = '0;
      assign rdata_wide = row_rdata[0];
    end

    assign rsp_rdata = rdata_wide[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = req_en && (req_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (req_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
              .rd_out (row_rdata[row][col*TILE_W+:TILE_W])
          );
        end else if (KIND == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (req_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
              .rd_out (row_rdata[row][col*TILE_W+:TILE_W])
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (req_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[col*TILE_W+:TILE_W]),
              .rd_out (row_rdata[row][col*TILE_W+:TILE_W])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (req_en && req_we) begin
        mem_q[req_addr] <= req_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req_en && !req_we) begin
        rsp_rdata <= mem_q[req_addr];
      end
    end
  end

endmodule
