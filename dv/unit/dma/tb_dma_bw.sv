// DMA bandwidth: streams of 4 KiB loads and of 4 KiB host packets against 400-cycle reads,
// measured from the first AR to the last R beat, and a stream of 4 KiB write-backs, measured
// from the first AW to the last W beat, all with no backpressure
module tb_dma_bw;
  import erm_pkg::*;

  localparam int unsigned READS = 128;
  localparam int unsigned READ_BYTES = 4096;

  tb_dma_bench u_bench ();

  real load_bw;
  real load_stream;
  real tx_bw;
  real tx_stream;
  int unsigned load_max_out;
  int unsigned tx_max_out;
  real wb_beats;
  longint unsigned w_beats;

  // bytes per cycle from the first AR, and once the first data is back
  task automatic measure(output real bw, output real stream, output int unsigned max_out);
    longint unsigned beats;
    beats = u_bench.u_mem.r_beats;
    u_bench.u_mem.first_ar_cycle = 0;
    u_bench.u_mem.first_r_cycle = 0;
    u_bench.u_mem.max_reads_out = 0;
    u_bench.drain(100000);
    beats = u_bench.u_mem.r_beats - beats;
    bw = real'(beats * LINE_BYTES) /
        real'(u_bench.u_mem.last_r_cycle - u_bench.u_mem.first_ar_cycle + 1);
    stream = real'(beats * LINE_BYTES) /
        real'(u_bench.u_mem.last_r_cycle - u_bench.u_mem.first_r_cycle + 1);
    max_out = u_bench.u_mem.max_reads_out;
  endtask

  initial begin
    u_bench.u_mem.read_latency = 400;
    u_bench.reset();

    // loads
    for (int unsigned i = 0; i < READS; i++) begin
      u_bench.add_load(u_bench.take_read(READ_BYTES, READ_BYTES), READ_BYTES);
    end
    measure(load_bw, load_stream, load_max_out);

    // host packets
    for (int unsigned i = 0; i < READS; i++) begin
      u_bench.add_tx(u_bench.take_read(READ_BYTES, READ_BYTES), READ_BYTES);
    end
    measure(tx_bw, tx_stream, tx_max_out);

    // write-backs, W beats per cycle
    w_beats = u_bench.u_mem.w_beats;
    u_bench.u_mem.first_aw_cycle = 0;
    for (int unsigned i = 0; i < READS; i++) begin
      u_bench.add_wb(u_bench.take_write(READ_BYTES), READ_BYTES);
    end
    u_bench.drain(100000);
    w_beats = u_bench.u_mem.w_beats - w_beats;
    wb_beats = real'(w_beats) /
        real'(u_bench.u_mem.last_w_cycle - u_bench.u_mem.first_aw_cycle + 1);

    // once data flows, loads must keep the R channel busy
    if (load_stream < 0.95 * LINE_BYTES) begin
      $error("tb_dma_bw: loads stream %.1f bytes/cycle", load_stream);
    end
    if (load_max_out != AXI_MAX_READS) begin
      $error("tb_dma_bw: loads reached %0d outstanding reads, not %0d", load_max_out,
             AXI_MAX_READS);
    end
    if (wb_beats < 0.95) begin
      $error("tb_dma_bw: write-backs send %.3f W beats a cycle", wb_beats);
    end
    if (u_bench.u_mem.errors != 0 || u_bench.errors != 0) begin
      $error("tb_dma_bw: %0d bench and %0d host memory errors", u_bench.errors,
             u_bench.u_mem.errors);
    end
    $display(
        "tb_dma_bw: 4 KiB reads at 400 cycles, bytes/cycle from first AR (after first R): loads %.1f (%.1f) with %0d outstanding, host packets %.1f (%.1f) with %0d outstanding; 4 KiB write-backs %.3f W beats/cycle from first AW; %0d errors",
        load_bw, load_stream, load_max_out, tx_bw, tx_stream, tx_max_out, wb_beats,
        u_bench.errors + u_bench.u_mem.errors);
    $finish;
  end

endmodule
