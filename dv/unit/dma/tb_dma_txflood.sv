// Many 16 KiB host-packet reads at once with a slow packet builder, next to loads and command
// fetches: host packets fill their share of the reorder buffer, and loads and fetches must
// still finish while the packets drain
module tb_dma_txflood;
  import erm_pkg::*;
  import erm_dma_pkg::*;

  localparam int unsigned PACKETS = 40;
  localparam int unsigned PACKET_BYTES = 16384;

  tb_dma_bench u_bench ();

  longint unsigned last_load_cycle = 0;
  longint unsigned last_tx_cycle = 0;
  int unsigned loads_while_full = 0;

  // host packets hold their whole share once no further 16 KiB packet fits
  always @(posedge u_bench.clk) begin
    if (u_bench.dma_seq_load_done_valid) begin
      last_load_cycle = u_bench.cycle;
      if (u_bench.u_dut.u_rd_req.tx_blocks_q > ROB_HALF_BLOCKS - 17) loads_while_full++;
    end
    if (u_bench.dma_tx_beat_valid && u_bench.tx_dma_beat_ready) last_tx_cycle = u_bench.cycle;
  end

  initial begin
    u_bench.u_mem.read_latency = 400;
    u_bench.u_mem.read_jitter = 100;
    u_bench.u_mem.ar_ready_pct = 80;
    u_bench.u_mem.r_valid_pct = 90;
    u_bench.u_scr.wr_ready_pct = 80;
    u_bench.tx_ready_pct = 25;
    u_bench.sq_ready_pct = 80;

    for (int unsigned i = 0; i < PACKETS; i++) begin
      u_bench.add_tx(u_bench.take_read(PACKET_BYTES), PACKET_BYTES);
    end
    for (int unsigned i = 0; i < 40; i++) begin
      int unsigned bytes;
      bytes = u_bench.random_bytes();
      u_bench.add_load(u_bench.take_read(bytes), bytes);
      if (i % 2 == 0) begin
        bytes = 64 * $urandom_range(1, SQ_BATCH_CMDS);
        u_bench.add_fetch(u_bench.take_read(bytes, CMD_BYTES), bytes);
      end
    end

    u_bench.reset();
    u_bench.drain(200000);

    if (last_load_cycle >= last_tx_cycle || u_bench.done_fetch != 20) begin
      $error("tb_dma_txflood: loads ended at cycle %0d, host packets at %0d", last_load_cycle,
             last_tx_cycle);
    end
    if (loads_while_full == 0) begin
      $error("tb_dma_txflood: no load finished while host packets held their share");
    end
    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      $error("tb_dma_txflood: %0d bench and %0d host memory errors", u_bench.errors,
             u_bench.u_mem.errors);
    end
    $display(
        "tb_dma_txflood: %0d host packets of 16 KiB, %0d loads (%0d while host packets held their share) and %0d fetches in %0d cycles, loads done by cycle %0d, packets by %0d, %0d errors",
        u_bench.done_tx, u_bench.done_load, loads_while_full, u_bench.done_fetch, u_bench.cycle,
        last_load_cycle, last_tx_cycle, u_bench.errors + u_bench.u_mem.errors);
    $finish;
  end

endmodule
