// Byte rotator that shifts {cur, prev} down by 1 to 128 bytes and keeps the low line
module erm_dma_rotate
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input  line_t  cur,
    input  line_t  prev,
    input  shift_t shift,
    output line_t  out
);

  localparam int unsigned STAGES = BYTE_OFF_W;

  logic [2*DATA_W-1:0] stage[STAGES+1];

  assign stage[0] = {cur, prev};

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    assign stage[k+1] = shift[k] ? (stage[k] >> (8 << k)) : stage[k];
  end

  // a shift of a whole line selects cur
  assign out = shift[BYTE_OFF_W] ? cur : stage[STAGES][DATA_W-1:0];

endmodule
