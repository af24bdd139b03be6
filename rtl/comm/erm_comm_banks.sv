// Active and shadow entry banks of the communicator table
module erm_comm_banks
  import erm_pkg::*;
(
    input logic clk,

    input  logic            rd_valid,
    input  logic            rd_bank,
    input  comm_id_t        rd_comm,
    input  logic            wr_valid,
    input  logic            wr_bank,
    input  comm_id_t        wr_comm,
    input  erm_comm_entry_t wr_entry,
    input  logic            rsp_bank,
    output erm_comm_entry_t rsp_entry
);

  localparam int unsigned ENTRY_W = $bits(erm_comm_entry_t);

  logic            [        1:0] bank_en;
  logic            [        1:0] bank_we;
  comm_id_t        [        1:0] bank_addr;
  erm_comm_entry_t [        1:0] bank_rdata;
  logic            [ENTRY_W-1:0] bank_rdata_raw[2];

  // A read and a write never meet on one bank because the caller reads the
  // active bank and writes the shadow one.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_we[bank]   = wr_valid && (wr_bank == 1'(bank));
    assign bank_en[bank]   = bank_we[bank] || (rd_valid && (rd_bank == 1'(bank)));
    assign bank_addr[bank] = bank_we[bank] ? wr_comm : rd_comm;

    erm_ram_1p #(
        .WIDTH(ENTRY_W),
        .DEPTH(N_COMM)
    ) u_ram (
        .clk      (clk),
        .req_en   (bank_en[bank]),
        .req_we   (bank_we[bank]),
        .req_addr (bank_addr[bank]),
        .req_wdata(wr_entry),
        .rsp_rdata(bank_rdata_raw[bank])
    );

    assign bank_rdata[bank] = erm_comm_entry_t'(bank_rdata_raw[bank]);
  end

  assign rsp_entry = rsp_bank ? bank_rdata[1] : bank_rdata[0];

endmodule
