// DMA unit test: random requests of every client at random alignments and lengths, with
// backpressure on every channel and read responses reordered across IDs
module tb_dma;
  import erm_pkg::*;

  tb_dma_bench u_bench ();

  initial begin
    u_bench.u_mem.read_latency = 400;
    u_bench.u_mem.read_jitter = 200;
    u_bench.u_mem.write_latency = 150;
    u_bench.u_mem.write_jitter = 100;
    u_bench.u_mem.ar_ready_pct = 70;
    u_bench.u_mem.aw_ready_pct = 70;
    u_bench.u_mem.w_ready_pct = 80;
    u_bench.u_mem.r_valid_pct = 85;
    u_bench.u_mem.b_valid_pct = 70;
    u_bench.u_scr.wr_ready_pct = 75;
    u_bench.u_scr.rd_ready_pct = 75;
    u_bench.u_scr.rd_latency = 3;
    u_bench.sq_ready_pct = 70;
    u_bench.tx_ready_pct = 80;
    u_bench.hostwr_valid_pct = 80;
    u_bench.hostwr_pause_pct = 5;

    for (int unsigned i = 0; i < 48; i++) begin
      int unsigned bytes;
      bytes = 64 * $urandom_range(1, SQ_BATCH_CMDS);
      u_bench.add_fetch(u_bench.take_read(bytes, CMD_BYTES), bytes);
    end
    for (int unsigned i = 0; i < 100; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_tx(u_bench.take_read(bytes), bytes);
    end
    for (int unsigned i = 0; i < 80; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_wb(u_bench.take_write(bytes), bytes);
      bytes = u_bench.random_bytes();
      u_bench.add_pair(u_bench.take_write(bytes), bytes);
    end
    // single entries and bursts of up to 32, each inside its 4 KiB page
    for (int unsigned i = 0; i < 150; i++) begin
      longint unsigned a;
      int unsigned count;
      count = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 32);
      a = u_bench.take_write(CPL_BYTES * count) & ~64'(CPL_BYTES - 1);
      if ((a % 4096) + CPL_BYTES * count > 4096) count = (4096 - (a % 4096)) / CPL_BYTES;
      u_bench.add_cq(a, 1'b0, count);
    end

    u_bench.reset();
    u_bench.drain(400000);

    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      $error("tb_dma: %0d bench and %0d host memory errors", u_bench.errors, u_bench.u_mem.errors);
    end
    $display(
        "tb_dma: %0d fetches, %0d loads, %0d host packets, %0d write-backs, %0d pairs, %0d completions in %0d cycles, up to %0d reads and %0d writes outstanding, %0d errors",
        u_bench.done_fetch, u_bench.done_load, u_bench.done_tx, u_bench.done_wb, u_bench.done_pair,
        u_bench.done_cq, u_bench.cycle, u_bench.u_mem.max_reads_out, u_bench.u_mem.max_writes_out,
        u_bench.errors + u_bench.u_mem.errors);
    $finish;
  end

endmodule
