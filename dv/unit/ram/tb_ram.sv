// RAM wrappers on the macro models against plain arrays, at the design's sizes
module tb_ram;

`ifndef ERM_MACROS
  initial $fatal(1, "tb_ram needs ERM_MACROS so that the wrappers take the macro models");
`endif

  localparam int unsigned N_1P = 8;
  localparam int unsigned N_1R1W = 14;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  logic [N_1P-1:0] done_1p;
  int reads_1p[N_1P];
  int errors_1p[N_1P];
  logic [N_1R1W-1:0] done_1r1w;
  int reads_1r1w[N_1R1W];
  int errors_1r1w[N_1R1W];

  // one-port: scratch bank, read reorder bank, page map, counters,
  // communicator bank, an odd size, and two that stay flops
  tb_ram_1p_check #(
      .WIDTH(1024),
      .DEPTH(256)
  ) u_scratch_bank (
      .clk          (clk),
      .done         (done_1p[0]),
      .reads_checked(reads_1p[0]),
      .errors       (errors_1p[0])
  );

  tb_ram_1p_check #(
      .WIDTH(1024),
      .DEPTH(512)
  ) u_rob_bank (
      .clk          (clk),
      .done         (done_1p[1]),
      .reads_checked(reads_1p[1]),
      .errors       (errors_1p[1])
  );

  tb_ram_1p_check #(
      .WIDTH (8),
      .DEPTH (16384),
      .CYCLES(8000)
  ) u_page_map (
      .clk          (clk),
      .done         (done_1p[2]),
      .reads_checked(reads_1p[2]),
      .errors       (errors_1p[2])
  );

  tb_ram_1p_check #(
      .WIDTH(256),
      .DEPTH(1024)
  ) u_counters (
      .clk          (clk),
      .done         (done_1p[3]),
      .reads_checked(reads_1p[3]),
      .errors       (errors_1p[3])
  );

  tb_ram_1p_check #(
      .WIDTH(281),
      .DEPTH(1024)
  ) u_comm_bank (
      .clk          (clk),
      .done         (done_1p[4]),
      .reads_checked(reads_1p[4]),
      .errors       (errors_1p[4])
  );

  tb_ram_1p_check #(
      .WIDTH(20),
      .DEPTH(300)
  ) u_odd_1p (
      .clk          (clk),
      .done         (done_1p[5]),
      .reads_checked(reads_1p[5]),
      .errors       (errors_1p[5])
  );

  tb_ram_1p_check #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_flops_1p (
      .clk          (clk),
      .done         (done_1p[6]),
      .reads_checked(reads_1p[6]),
      .errors       (errors_1p[6])
  );

  tb_ram_1p_check #(
      .WIDTH(1),
      .DEPTH(4096)
  ) u_edge_1p (
      .clk          (clk),
      .done         (done_1p[7]),
      .reads_checked(reads_1p[7]),
      .errors       (errors_1p[7])
  );

  // two-port: every size in the design, and one that stays flops
  tb_ram_1r1w_check #(
      .WIDTH(182),
      .DEPTH(2048)
  ) u_recv_table (
      .clk          (clk),
      .done         (done_1r1w[0]),
      .reads_checked(reads_1r1w[0]),
      .errors       (errors_1r1w[0])
  );

  tb_ram_1r1w_check #(
      .WIDTH(215),
      .DEPTH(2048)
  ) u_send_table (
      .clk          (clk),
      .done         (done_1r1w[1]),
      .reads_checked(reads_1r1w[1]),
      .errors       (errors_1r1w[1])
  );

  tb_ram_1r1w_check #(
      .WIDTH(44),
      .DEPTH(2048)
  ) u_pair_slots (
      .clk          (clk),
      .done         (done_1r1w[2]),
      .reads_checked(reads_1r1w[2]),
      .errors       (errors_1r1w[2])
  );

  tb_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(1024)
  ) u_comm_state (
      .clk          (clk),
      .done         (done_1r1w[3]),
      .reads_checked(reads_1r1w[3]),
      .errors       (errors_1r1w[3])
  );

  tb_ram_1r1w_check #(
      .WIDTH(53),
      .DEPTH(1024)
  ) u_rx_copy (
      .clk          (clk),
      .done         (done_1r1w[4]),
      .reads_checked(reads_1r1w[4]),
      .errors       (errors_1r1w[4])
  );

  tb_ram_1r1w_check #(
      .WIDTH(42),
      .DEPTH(1024)
  ) u_drain_timers (
      .clk          (clk),
      .done         (done_1r1w[5]),
      .reads_checked(reads_1r1w[5]),
      .errors       (errors_1r1w[5])
  );

  tb_ram_1r1w_check #(
      .WIDTH(102),
      .DEPTH(256)
  ) u_post_queue (
      .clk          (clk),
      .done         (done_1r1w[6]),
      .reads_checked(reads_1r1w[6]),
      .errors       (errors_1r1w[6])
  );

  tb_ram_1r1w_check #(
      .WIDTH(27),
      .DEPTH(256)
  ) u_write_back_queue (
      .clk          (clk),
      .done         (done_1r1w[7]),
      .reads_checked(reads_1r1w[7]),
      .errors       (errors_1r1w[7])
  );

  tb_ram_1r1w_check #(
      .WIDTH(485),
      .DEPTH(64)
  ) u_snapshots (
      .clk          (clk),
      .done         (done_1r1w[8]),
      .reads_checked(reads_1r1w[8]),
      .errors       (errors_1r1w[8])
  );

  tb_ram_1r1w_check #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_command_staging (
      .clk          (clk),
      .done         (done_1r1w[9]),
      .reads_checked(reads_1r1w[9]),
      .errors       (errors_1r1w[9])
  );

  tb_ram_1r1w_check #(
      .WIDTH(1152),
      .DEPTH(64)
  ) u_write_buffer (
      .clk          (clk),
      .done         (done_1r1w[10]),
      .reads_checked(reads_1r1w[10]),
      .errors       (errors_1r1w[10])
  );

  tb_ram_1r1w_check #(
      .WIDTH(1024),
      .DEPTH(8)
  ) u_combine_store (
      .clk          (clk),
      .done         (done_1r1w[11]),
      .reads_checked(reads_1r1w[11]),
      .errors       (errors_1r1w[11])
  );

  tb_ram_1r1w_check #(
      .WIDTH(1024),
      .DEPTH(64)
  ) u_line_buffer (
      .clk          (clk),
      .done         (done_1r1w[12]),
      .reads_checked(reads_1r1w[12]),
      .errors       (errors_1r1w[12])
  );

  tb_ram_1r1w_check #(
      .WIDTH(64),
      .DEPTH(32)
  ) u_flops_1r1w (
      .clk          (clk),
      .done         (done_1r1w[13]),
      .reads_checked(reads_1r1w[13]),
      .errors       (errors_1r1w[13])
  );

  // The mapping is checked by name: each path below exists only if the
  // wrapper picked that macro kind and tiling.
  initial begin
    int unsigned tiles;
    tiles = 0;
    tiles += $bits(u_scratch_bank.u_dut.g_macros.g_row[0].g_col[3].g_256x256.u_macro.rd_out);
    tiles += $bits(u_rob_bank.u_dut.g_macros.g_row[1].g_col[3].g_256x256.u_macro.rd_out);
    tiles += $bits(u_page_map.u_dut.g_macros.g_row[31].g_col[0].g_512x8.u_macro.rd_out);
    tiles += $bits(u_counters.u_dut.g_macros.g_row[3].g_col[0].g_256x256.u_macro.rd_out);
    tiles += $bits(u_comm_bank.u_dut.g_macros.g_row[3].g_col[4].g_256x64.u_macro.rd_out);
    tiles += $bits(u_odd_1p.u_dut.g_macros.g_row[0].g_col[2].g_512x8.u_macro.rd_out);
    tiles += $bits(u_recv_table.u_dut.g_macros.g_row[31].g_col[2].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_send_table.u_dut.g_macros.g_row[31].g_col[3].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_pair_slots.u_dut.g_macros.g_row[31].g_col[0].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_comm_state.u_dut.g_macros.g_row[15].g_col[1].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_rx_copy.u_dut.g_macros.g_row[15].g_col[0].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_drain_timers.u_dut.g_macros.g_row[15].g_col[0].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_post_queue.u_dut.g_macros.g_row[3].g_col[1].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_write_back_queue.u_dut.g_macros.g_row[3].g_col[0].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_snapshots.u_dut.g_macros.g_row[0].g_col[7].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_command_staging.u_dut.g_macros.g_row[0].g_col[7].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_write_buffer.u_dut.g_macros.g_row[0].g_col[17].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_combine_store.u_dut.g_macros.g_row[0].g_col[22].g_32x46.u_macro.rdata_out);
    tiles += $bits(u_line_buffer.u_dut.g_macros.g_row[0].g_col[15].g_64x64.u_macro.rdata_out);
    tiles += $bits(u_flops_1p.u_dut.g_flops.mem_q[0]);
    tiles += $bits(u_edge_1p.u_dut.g_flops.mem_q[0]);
    tiles += $bits(u_flops_1r1w.u_dut.g_flops.mem_q[0]);
    if (tiles == 0) begin
      $error("no macro bits found");
    end
  end

  initial begin
    int reads;
    int errors;
    wait (&done_1p && &done_1r1w);
    reads  = 0;
    errors = 0;
    foreach (reads_1p[i]) begin
      reads += reads_1p[i];
      errors += errors_1p[i];
    end
    foreach (reads_1r1w[i]) begin
      reads += reads_1r1w[i];
      errors += errors_1r1w[i];
    end
    if (errors != 0) begin
      $error("%0d read mismatches", errors);
    end
    $display(
        "TEST tb_ram %s: %0d one-port and %0d two-port wrappers, %0d reads checked, %0d errors",
        (errors == 0) ? "PASS" : "FAIL", N_1P, N_1R1W, reads, errors);
    $finish;
  end

endmodule
