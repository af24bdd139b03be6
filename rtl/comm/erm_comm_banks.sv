// Active and shadow entry banks of the communicator table
//
// Each bank is cut into parts of one macro row, so that the row and bank choice
// of a read becomes one select of all parts. That select is decoded when the
// read is made and kept one-hot in flops, and the answer leaves through a
// single AND-OR level after the macros.
module erm_comm_banks
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            rd_valid,
    input  logic            rd_bank,
    input  comm_id_t        rd_comm,
    input  logic            wr_valid,
    input  logic            wr_bank,
    input  comm_id_t        wr_comm,
    input  erm_comm_entry_t wr_entry,
    output erm_comm_entry_t rsp_entry
);

  localparam int unsigned ENTRY_W = $bits(erm_comm_entry_t);
  localparam int unsigned BANKS = 2;
  localparam int unsigned PART_DEPTH = 256;
  localparam int unsigned PARTS = N_COMM / PART_DEPTH;
  localparam int unsigned PART_W = $clog2(PARTS);
  localparam int unsigned LOCAL_W = COMM_W - PART_W;
  localparam int unsigned SOURCES = BANKS * PARTS;
  localparam int unsigned SLICE_W = 32;
  localparam int unsigned SLICES = (ENTRY_W + SLICE_W - 1) / SLICE_W;

  typedef logic [LOCAL_W-1:0] local_addr_t;

  logic        [  BANKS-1:0]              bank_we;
  logic        [  BANKS-1:0]              bank_rd;
  logic        [SOURCES-1:0]              part_en;
  logic        [SOURCES-1:0]              part_we;
  local_addr_t [SOURCES-1:0]              part_addr;
  logic        [SOURCES-1:0][ENTRY_W-1:0] part_rdata;
  logic        [SOURCES-1:0]              rd_pick;
  logic        [ SLICES-1:0][SOURCES-1:0] rsp_pick_q;
  logic        [ENTRY_W-1:0]              rsp_raw;

  // A read and a write never meet on one bank because the caller reads the
  // active bank and writes the shadow one.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_we[bank] = wr_valid && (wr_bank == 1'(bank));
    assign bank_rd[bank] = rd_valid && (rd_bank == 1'(bank));

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned S = bank * PARTS + part;

      logic wr_here;
      logic rd_here;

      assign wr_here = bank_we[bank] && (wr_comm[COMM_W-1-:PART_W] == PART_W'(part));
      assign rd_here = bank_rd[bank] && (rd_comm[COMM_W-1-:PART_W] == PART_W'(part));
      assign rd_pick[S] = rd_here;
      assign part_we[S] = wr_here;
      assign part_en[S] = wr_here || rd_here;
      assign part_addr[S] = wr_here ? local_addr_t'(wr_comm) : local_addr_t'(rd_comm);

      erm_ram_1p #(
          .WIDTH(ENTRY_W),
          .DEPTH(PART_DEPTH)
      ) u_ram (
          .clk      (clk),
          .req_en   (part_en[S]),
          .req_we   (part_we[S]),
          .req_addr (part_addr[S]),
          .req_wdata(wr_entry),
          .rsp_rdata(part_rdata[S])
      );
    end
  end

  // Part read in the last cycle, one-hot, and none after a cycle without a
  // read. Each 32-bit slice of the answer has its own copy of the select, so
  // that no select flop drives more than one macro column's worth of gates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pick_q <= '0;
    end else begin
      rsp_pick_q <= {SLICES{rd_pick}};
    end
  end

  always_comb begin
    rsp_raw = '0;
    for (int unsigned bit_index = 0; bit_index < ENTRY_W; bit_index++) begin
      for (int unsigned s = 0; s < SOURCES; s++) begin
        rsp_raw[bit_index] = rsp_raw[bit_index] |
            (part_rdata[s][bit_index] & rsp_pick_q[bit_index/SLICE_W][s]);
      end
    end
  end

  assign rsp_entry = erm_comm_entry_t'(rsp_raw);

endmodule
