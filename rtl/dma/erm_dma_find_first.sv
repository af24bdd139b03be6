// Lowest set bit of a map, as a one-hot and as an index
module erm_dma_find_first #(
    parameter  int unsigned N     = 32,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic [    N-1:0] map,
    output logic             found,
    output logic [    N-1:0] onehot,
    output logic [IDX_W-1:0] index
);

  assign found  = (map != '0);
  assign onehot = map & (~map + 1'b1);

  // or-tree encoder
  always_comb begin
    index = '0;
    for (int unsigned b = 0; b < IDX_W; b++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (((i >> b) & 1) != 0) begin
          index[b] = index[b] | onehot[i];
        end
      end
    end
  end

endmodule
