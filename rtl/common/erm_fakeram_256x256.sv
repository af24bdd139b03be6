// Simulation model of the ASAP7 fakeram7_256x256 macro (256 words of 256 bits)
//
// The module carries the macro's cell name so that synthesis takes the hard
// macro in its place. Read data is X after a write or an idle cycle, so a
// caller that counts on the last read holding fails in simulation.
/* verilator lint_off DECLFILENAME */
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  /* verilator lint_on DECLFILENAME */

  logic [255:0] mem_q[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
