// Two-port RAM wrapper: one read and one write per cycle, read data after one cycle
//
// A read of the address written in the same cycle returns the old contents, as
// the register-file macro does. Callers forward around it. Arrays up to 4,096
// bits are flops, and with ERM_MACROS defined larger ones are tiled from the
// ASAP7 fakeregfile kind that takes the least floor area, with the row mux
// behind the macros on a registered select. Read data is only valid in the
// cycle after a read.
module erm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // macro kinds: fakeregfile_64x64, fakeregfile_32x46
  //
  // fakeregfile_128x64 is left out. Its abstract puts M4 power 48 nm inside
  // the edge, level with its M4 pins, and the router cannot reach those pins
  // without spacing faults.
  localparam int unsigned KINDS = 2;

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 64;
      default: return 32;
    endcase
  endfunction

  // Footprint in um2 of the abstract with the 2 um placement halo. The halo
  // nearly doubles a small macro, so a deep array takes half as many 64x64
  // macros rather than the 32x46 kind with less Liberty area.
  function automatic int unsigned kind_cost(int unsigned kind);
    case (kind)
      0: return 396;
      default: return 210;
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
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [ROWS-1:0][COLS*TILE_W-1:0] row_rdata;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns of the last macro column are never read.
    logic [COLS*TILE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_wide   = (COLS * TILE_W)'(wr_data);
    assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(rd_addr);

    if (ROWS > 1) begin : g_row_sel
      localparam int unsigned SLOTS = 1 << ROW_W;

      logic [ROW_W-1:0] rd_row_q;
      logic [SLOTS-1:0][COLS*TILE_W-1:0] slot_rdata;

      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);

      // row of the last read, for the output mux
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // rows past the last one cannot be addressed and read as zero
      assign slot_rdata = (SLOTS * COLS * TILE_W)'(row_rdata);
      assign rdata_wide = slot_rdata[rd_row_q];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign rdata_wide = row_rdata[0];
    end

    assign rd_data = rdata_wide[WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;
      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (KIND == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_rdata[row][col*TILE_W+:TILE_W])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(row_rdata[row][col*TILE_W+:TILE_W])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

endmodule
