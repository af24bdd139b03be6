// Marks the AXI W handshakes that carry a completion entry, for the checkers
module erm_dma_cq_beat_track (
    input logic clk,
    input logic rst_n,

    // write hub: a beat into the W register, and whether it is an entry
    input logic w_reg_take,
    input logic cq_beat_take,

    input logic m_axi_wvalid,
    input logic m_axi_wready,

    output logic cq_w_fire
);

  logic [3:0] w_cq_q;
  logic [2:0] w_count_q;
  logic       w_fire;

  assign w_fire    = m_axi_wvalid && m_axi_wready;
  assign cq_w_fire = w_fire && w_cq_q[0];

  // W carries no ID, but beats leave the write hub's two-entry W register in the order they
  // entered it, so a completion flag shifted along with each beat tells which one is an entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_cq_q    <= '0;
      w_count_q <= '0;
    end else begin
      logic [3:0] flags;
      logic [2:0] count;
      flags = w_cq_q;
      count = w_count_q;
      if (w_fire) begin
        flags = flags >> 1;
        count = count - 1'b1;
      end
      if (w_reg_take) begin
        flags[count[1:0]] = cq_beat_take;
        count = count + 1'b1;
      end
      w_cq_q    <= flags;
      w_count_q <= count;
    end
  end

  a_w_register_depth :
  assert property (@(posedge clk) disable iff (!rst_n) w_count_q <= 3'd2);

endmodule
