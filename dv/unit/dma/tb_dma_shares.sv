// Reorder-buffer shares: a flood of 16 KiB host packets with loads waiting, then a flood of
// 16 KiB loads with host packets waiting, each flood held back by a slow consumer. The waiting
// class must finish first, and partly while the flood still holds its half. The share rule
// itself is asserted in the reservation checker.
module tb_dma_shares;
  import erm_pkg::*;
  import erm_dma_pkg::*;

  localparam int unsigned FLOOD = 40;
  localparam int unsigned FLOOD_BYTES = 16384;
  localparam int unsigned OTHERS = 24;

  tb_dma_bench u_bench ();

  typedef struct {
    longint unsigned last_load;
    longint unsigned last_tx;
    int unsigned     load_done;
    int unsigned     tx_done;
    int unsigned     done_while_full;
    int unsigned     most_flood_blocks;
    int unsigned     most_other_blocks;
  } phase_t;

  phase_t phase[2];
  int unsigned now = 0;
  int unsigned errors = 0;

  function automatic void fail(string what);
    errors++;
    $error("tb_dma_shares: %s", what);
  endfunction

  // In phase 0 host packets flood and loads wait, in phase 1 the reverse. A request of the
  // waiting class that finishes while the flood holds its half counts as progress.
  always @(posedge u_bench.clk) begin
    if (u_bench.rst_n) begin
      int unsigned flood_blocks;
      int unsigned other_blocks;
      flood_blocks = (now == 0) ? u_bench.u_dut.u_rd_req.tx_blocks_q :
          u_bench.u_dut.u_rd_req.load_blocks_q;
      other_blocks = (now == 0) ? u_bench.u_dut.u_rd_req.load_blocks_q :
          u_bench.u_dut.u_rd_req.tx_blocks_q;
      if (flood_blocks > phase[now].most_flood_blocks) phase[now].most_flood_blocks = flood_blocks;
      if (other_blocks > phase[now].most_other_blocks) phase[now].most_other_blocks = other_blocks;
      if (u_bench.dma_seq_load_done_valid) begin
        phase[now].last_load = u_bench.cycle;
        phase[now].load_done++;
        if (now == 0 && flood_blocks > ROB_HALF_BLOCKS - 17) phase[now].done_while_full++;
      end
      if (u_bench.dma_tx_beat_valid && u_bench.tx_dma_beat_ready && u_bench.dma_tx_beat.last) begin
        phase[now].last_tx = u_bench.cycle;
        phase[now].tx_done++;
        if (now == 1 && flood_blocks > ROB_HALF_BLOCKS - 17) phase[now].done_while_full++;
      end
    end
  end

  task automatic report(int unsigned p, string flood, string other, longint unsigned flood_end,
                        longint unsigned other_end);
    if (other_end >= flood_end) begin
      fail($sformatf(
           "%s ended at cycle %0d, after the %s flood at %0d", other, other_end, flood, flood_end));
    end
    if (phase[p].most_other_blocks < ROB_HALF_BLOCKS - 17) begin
      fail($sformatf(
           "%s never held more than %0d blocks beside the flood", other, phase[p].most_other_blocks
           ));
    end
    if (phase[p].done_while_full == 0) begin
      fail($sformatf("no %s finished while %s held their half", other, flood));
    end
    $display(
        "tb_dma_shares: %s flood, %0d loads and %0d host packets, %0d of the %s done while the flood held its half, at most %0d and %0d blocks held, %s done by cycle %0d, flood by %0d",
        flood, phase[p].load_done, phase[p].tx_done, phase[p].done_while_full, other,
        phase[p].most_flood_blocks, phase[p].most_other_blocks, other, other_end, flood_end);
  endtask

  initial begin
    u_bench.u_mem.read_latency = 400;
    u_bench.u_mem.read_jitter  = 100;
    u_bench.u_mem.r_valid_pct  = 90;
    u_bench.reset();

    // host packets drain slowly and hold their share, loads queue behind them
    u_bench.tx_ready_pct = 20;
    for (int unsigned i = 0; i < FLOOD; i++) begin
      u_bench.add_tx(u_bench.take_read(FLOOD_BYTES), FLOOD_BYTES);
    end
    repeat (600) @(posedge u_bench.clk);
    for (int unsigned i = 0; i < OTHERS; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes);
    end
    u_bench.drain(400000);
    report(0, "host packets", "loads", phase[0].last_tx, phase[0].last_load);

    // loads drain slowly into scratch and hold their share, host packets queue behind them
    now = 1;
    u_bench.tx_ready_pct = 100;
    u_bench.u_scr.wr_ready_pct = 20;
    for (int unsigned i = 0; i < FLOOD; i++) begin
      u_bench.add_load(u_bench.take_read(FLOOD_BYTES), FLOOD_BYTES);
    end
    repeat (600) @(posedge u_bench.clk);
    for (int unsigned i = 0; i < OTHERS; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_tx(u_bench.take_read(bytes), bytes);
    end
    u_bench.drain(400000);
    report(1, "loads", "host packets", phase[1].last_load, phase[1].last_tx);

    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      fail($sformatf("%0d bench and %0d host memory errors", u_bench.errors, u_bench.u_mem.errors));
    end
    $display("tb_dma_shares: %0d errors", errors + u_bench.errors + u_bench.u_mem.errors);
    $finish;
  end

endmodule
