// Simulation model of the ASAP7 fakeregfile_64x64 register file (64 words of 64 bits)
//
// The module carries the macro's cell name so that synthesis takes the hard
// macro in its place. A read of the word written in the same cycle returns the
// old contents, and read data is X after a cycle without a read.
/* verilator lint_off DECLFILENAME */
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);
  /* verilator lint_on DECLFILENAME */

  logic [63:0] mem_q[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
