// DMA reset release: every read client offers a request before reset lifts and holds it, and each
// request must be taken exactly once
module tb_dma_reset;
  import erm_pkg::*;

  tb_dma_bench u_bench ();

  int unsigned taken_fetch = 0;
  int unsigned taken_load = 0;
  int unsigned taken_tx = 0;

  always @(posedge u_bench.clk) begin
    if (u_bench.rst_n) begin
      taken_fetch += int'(u_bench.sq_dma_fetch_valid && u_bench.dma_sq_fetch_ready);
      taken_load += int'(u_bench.seq_dma_load_valid && u_bench.dma_seq_load_ready);
      taken_tx += int'(u_bench.tx_dma_rd_valid && u_bench.dma_tx_rd_ready);
    end
  end

  initial begin
    u_bench.u_mem.read_latency = 40;

    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned bytes;
      bytes = 64 * $urandom_range(1, SQ_BATCH_CMDS);
      u_bench.add_fetch(u_bench.take_read(bytes, CMD_BYTES), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_tx(u_bench.take_read(bytes), bytes);

      // The bench drivers clear their valids on every clock edge in reset, so the heads of the
      // queues go on the ports by hand in the same half cycle that reset lifts. The engine's
      // ports stay closed for the first cycle after reset and must not take them then.
      @(negedge u_bench.clk);
      u_bench.rst_n = 1'b0;
      repeat (4) @(negedge u_bench.clk);
      u_bench.sq_dma_fetch_valid = 1'b1;
      u_bench.sq_dma_fetch.addr = u_bench.fetch_q[0].addr;
      u_bench.sq_dma_fetch.bytes = 10'(u_bench.fetch_q[0].bytes);
      u_bench.sq_dma_fetch.ring = ring_id_t'(u_bench.fetch_q[0].ring);
      u_bench.seq_dma_load_valid = 1'b1;
      u_bench.seq_dma_load.ctx = ctx_id_t'(u_bench.load_q[0].ctx);
      u_bench.seq_dma_load.pair = pair_id_t'(u_bench.load_q[0].pair);
      u_bench.seq_dma_load.src_addr = u_bench.load_q[0].src;
      u_bench.seq_dma_load.bytes = pkt_bytes_t'(u_bench.load_q[0].bytes);
      u_bench.seq_dma_load.dst_vline = vline_t'(u_bench.load_q[0].vline);
      u_bench.seq_dma_load.inc = u_bench.ctx_inc[u_bench.load_q[0].ctx];
      u_bench.seq_dma_load.src_dtype = DT_FP32;
      u_bench.tx_dma_rd_valid = 1'b1;
      u_bench.tx_dma_rd.ctx = ctx_id_t'(u_bench.tx_q[0].ctx);
      u_bench.tx_dma_rd.src_addr = u_bench.tx_q[0].src;
      u_bench.tx_dma_rd.bytes = pkt_bytes_t'(u_bench.tx_q[0].bytes);
      u_bench.tx_dma_rd.inc = u_bench.ctx_inc[u_bench.tx_q[0].ctx];
      u_bench.tx_dma_rd.src_dtype = DT_FP32;
      u_bench.rst_n = 1'b1;
      u_bench.drain(20000);
    end

    if (taken_fetch != 3 || taken_load != 3 || taken_tx != 3) begin
      $error("tb_dma_reset: %0d fetches, %0d loads and %0d host packets taken, not 3 each",
             taken_fetch, taken_load, taken_tx);
    end
    if (u_bench.done_fetch != 3 || u_bench.done_load != 3 || u_bench.done_tx != 3) begin
      $error("tb_dma_reset: %0d fetches, %0d loads and %0d host packets done, not 3 each",
             u_bench.done_fetch, u_bench.done_load, u_bench.done_tx);
    end
    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      $error("tb_dma_reset: %0d bench and %0d host memory errors", u_bench.errors,
             u_bench.u_mem.errors);
    end
    $display(
        "tb_dma_reset: 3 reset releases with every read client waiting, %0d read beats in %0d cycles",
        u_bench.u_mem.r_beats, u_bench.cycle);
    $finish;
  end

endmodule
