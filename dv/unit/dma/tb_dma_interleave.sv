// DMA under R beats interleaved across IDs beat by beat at a high rate, and with the beats of
// two received pairs interleaved: every client at random alignment and length, checked byte
// for byte. A started host packet can lose a cycle here when R writes keep taking the bank of
// its next line, so bubbles are counted, not failed.
module tb_dma_interleave;
  import erm_pkg::*;

  tb_dma_bench u_bench ();

  initial begin
    u_bench.u_mem.read_latency = 400;
    u_bench.u_mem.read_jitter = 200;
    u_bench.u_mem.r_interleave = 1'b1;
    u_bench.u_mem.r_valid_pct = 85;
    u_bench.u_mem.write_latency = 150;
    u_bench.u_mem.write_jitter = 100;
    u_bench.u_mem.aw_ready_pct = 70;
    u_bench.u_mem.w_ready_pct = 80;
    u_bench.u_mem.b_valid_pct = 70;
    u_bench.u_scr.wr_ready_pct = 75;
    u_bench.u_scr.rd_ready_pct = 75;
    u_bench.u_scr.rd_latency = 5;
    u_bench.sq_ready_pct = 70;
    u_bench.check_tx_bubbles = 1'b1;

    for (int unsigned i = 0; i < 40; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_tx(u_bench.take_read(bytes), bytes);
      if (i % 2 == 0) begin
        bytes = 64 * $urandom_range(1, SQ_BATCH_CMDS);
        u_bench.add_fetch(u_bench.take_read(bytes, CMD_BYTES), bytes);
        bytes = u_bench.random_bytes();
        u_bench.add_wb(u_bench.take_write(bytes), bytes);
        begin
          int unsigned other;
          bytes = u_bench.random_bytes();
          other = u_bench.random_bytes();
          u_bench.add_pair_mix(u_bench.take_write(bytes), bytes, u_bench.take_write(other), other);
        end
        u_bench.add_cq(u_bench.take_write(CPL_BYTES) & ~64'(CPL_BYTES - 1));
      end
    end

    u_bench.reset();
    u_bench.drain(400000);

    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      $error("tb_dma_interleave: %0d bench and %0d host memory errors", u_bench.errors,
             u_bench.u_mem.errors);
    end
    $display(
        "tb_dma_interleave: %0d fetches, %0d loads, %0d host packets with %0d bubbles, %0d write-backs, %0d pairs, %0d completions in %0d cycles, %0d errors",
        u_bench.done_fetch, u_bench.done_load, u_bench.done_tx, u_bench.tx_bubbles, u_bench.done_wb,
        u_bench.done_pair, u_bench.done_cq, u_bench.cycle, u_bench.errors + u_bench.u_mem.errors);
    $finish;
  end

endmodule
