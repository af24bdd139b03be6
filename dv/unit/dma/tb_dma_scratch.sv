// Scratch model for the DMA testbenches: the load write port, acknowledged in order after a few
// cycles, and read port A with backpressure and a fixed read latency
module tb_dma_scratch
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          dma_scr_wr_valid,
    output logic          scr_dma_wr_ready,
    input  erm_scr_wr_t   dma_scr_wr,
    output logic          scr_dma_wr_done,
    input  logic          dma_scr_rd_valid,
    output logic          scr_dma_rd_ready,
    input  erm_scr_addr_t dma_scr_rd_addr,
    output logic          scr_dma_rd_data_valid,
    output line_t         scr_dma_rd_data
);

  typedef struct {
    longint unsigned due;
    line_t           data;
  } ret_t;

  int unsigned     wr_ready_pct = 100;
  int unsigned     rd_ready_pct = 100;
  int unsigned     rd_latency = 2;

  longint unsigned cycle = 0;
  longint unsigned writes = 0;
  line_t           mem                [int unsigned];
  ret_t            rets               [$];
  longint unsigned acks               [$];

  function automatic int unsigned key(erm_scr_addr_t a);
    return {a.ctx, a.vline};
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      scr_dma_wr_ready <= 1'b0;
      scr_dma_wr_done  <= 1'b0;
      acks.delete();
      scr_dma_rd_ready      <= 1'b0;
      scr_dma_rd_data_valid <= 1'b0;
    end else begin
      if (dma_scr_wr_valid && scr_dma_wr_ready) begin
        mem[key(dma_scr_wr.addr)] = dma_scr_wr.data;
        writes++;
        acks.push_back(cycle + $urandom_range(1, 4));
      end
      if (dma_scr_rd_valid && scr_dma_rd_ready) begin
        ret_t r;
        r.due  = cycle + rd_latency - 1;
        r.data = mem.exists(key(dma_scr_rd_addr)) ? mem[key(dma_scr_rd_addr)] : 'x;
        rets.push_back(r);
      end
      if (rets.size() != 0 && rets[0].due == cycle) begin
        ret_t r;
        r = rets.pop_front();
        scr_dma_rd_data_valid <= 1'b1;
        scr_dma_rd_data       <= r.data;
      end else begin
        scr_dma_rd_data_valid <= 1'b0;
      end
      scr_dma_wr_ready <= ($urandom_range(1, 100) <= wr_ready_pct);
      if (acks.size() != 0 && acks[0] <= cycle) begin
        void'(acks.pop_front());
        scr_dma_wr_done <= 1'b1;
      end else begin
        scr_dma_wr_done <= 1'b0;
      end
      scr_dma_rd_ready <= ($urandom_range(1, 100) <= rd_ready_pct);
    end
  end

endmodule
