// Destroy stage of the DMA engine: what of an aborting context still holds its busy bit
module erm_dma_stage_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
#(
    // a started load ends this many cycles after its abort at most
    parameter int unsigned LOAD_STAGE_CYCLES = 2
) (
    input logic clk,
    input logic rst_n,

    // only the valid and abort flags of a key are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_ctx_key_t [N_CTX-1:0] seq_dma_ctx_keys,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [N_CTX-1:0] dma_seq_ctx_busy,

    input logic      [RD_CLIENTS-1:0] request_reader_grant,
    input load_tag_t                  request_path_load,
    input logic                       path_busy_load_end_valid,
    input ctx_id_t                    path_busy_load_end_ctx,
    input logic                       wb_busy_start_valid,
    input ctx_id_t                    wb_busy_start_ctx,
    input logic                       wb_busy_read_end_valid,
    input ctx_id_t                    wb_busy_read_end_ctx,
    input logic                       wb_busy_retire_end_valid,
    input ctx_id_t                    wb_busy_retire_end_ctx,
    input logic                       hostwr_busy_start_valid,
    input ctx_id_t                    hostwr_busy_start_ctx,
    input logic                       hostwr_busy_end_valid,
    input ctx_id_t                    hostwr_busy_end_ctx,

    // only the owner and client of an ID entry are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       issue_response_id_write_valid,
    input logic         [RD_ID_W-1:0] issue_response_id_write_id,
    input rd_id_entry_t               issue_response_id_write_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       issue_response_synth_valid,
    input logic                       dma_scr_wr_valid,
    input logic                       scr_dma_wr_ready,
    // only the context of a load line is looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_scr_wr_t                dma_scr_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       response_issue_id_release_valid,
    input logic         [RD_ID_W-1:0] response_issue_id_release_id
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TIME_W = 16;

  typedef logic [COUNT_W-1:0] count_t;

  // owner of each read ID on AXI, synthetic bursts left out
  logic    [AXI_MAX_READS-1:0] id_load_q;
  ctx_id_t                     id_owner_q[AXI_MAX_READS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_load_q <= '0;
    end else begin
      if (response_issue_id_release_valid) begin
        id_load_q[response_issue_id_release_id] <= 1'b0;
      end
      if (issue_response_id_write_valid) begin
        id_load_q[issue_response_id_write_id] <= !issue_response_synth_valid &&
            (issue_response_id_write_entry.client == RDC_LOAD);
        id_owner_q[issue_response_id_write_id] <= issue_response_id_write_entry.owner;
      end
    end
  end

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    count_t              loads_q;
    count_t              writes_q;
    count_t              bursts_q;
    logic   [TIME_W-1:0] load_time_q;
    logic   [TIME_W-1:0] busy_time_q;
    logic   [TIME_W-1:0] stall_q;
    logic   [TIME_W-1:0] lines_q;
    logic                stage_end;
    logic                aborting;
    logic                burst_out;
    logic                burst_back;

    assign aborting = seq_dma_ctx_keys[c].valid && seq_dma_ctx_keys[c].aborting;
    assign burst_out = issue_response_id_write_valid && !issue_response_synth_valid &&
        (issue_response_id_write_entry.client == RDC_LOAD) &&
        (issue_response_id_write_entry.owner == ctx_id_t'(c));
    assign burst_back = response_issue_id_release_valid &&
        id_load_q[response_issue_id_release_id] &&
        (id_owner_q[response_issue_id_release_id] == ctx_id_t'(c));

    assign stage_end = (load_time_q != '0) &&
        (!aborting || (loads_q == '0) || (bursts_q != '0) || !dma_seq_ctx_busy[c] ||
         (writes_q != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_q     <= '0;
        lines_q     <= '0;
        loads_q     <= '0;
        writes_q    <= '0;
        bursts_q    <= '0;
        load_time_q <= '0;
        busy_time_q <= '0;
      end else begin
        loads_q <= loads_q +
            count_t'(request_reader_grant[RDC_LOAD] && (request_path_load.ctx == ctx_id_t'(c))) -
            count_t'(path_busy_load_end_valid && (path_busy_load_end_ctx == ctx_id_t'(c)));
        writes_q <= writes_q +
            (count_t'(wb_busy_start_valid && (wb_busy_start_ctx == ctx_id_t'(c))) << 1) +
            count_t'(hostwr_busy_start_valid && (hostwr_busy_start_ctx == ctx_id_t'(c))) -
            count_t'(wb_busy_read_end_valid && (wb_busy_read_end_ctx == ctx_id_t'(c))) -
            count_t'(wb_busy_retire_end_valid && (wb_busy_retire_end_ctx == ctx_id_t'(c))) -
            count_t'(hostwr_busy_end_valid && (hostwr_busy_end_ctx == ctx_id_t'(c)));
        bursts_q <= bursts_q + count_t'(burst_out) - count_t'(burst_back);

        // load stage, from the later of the abort and the last load burst back
        // while a write-back or host write holds the bit, the load stage is not what it waits for
        if (!aborting || (loads_q == '0) || (bursts_q != '0) || !dma_seq_ctx_busy[c] ||
            (writes_q != '0)) begin
          load_time_q <= '0;
          stall_q     <= '0;
          lines_q     <= '0;
        end else begin
          if (load_time_q != '1) begin
            load_time_q <= load_time_q + 1'b1;
          end
          if (dma_scr_wr_valid && !scr_dma_wr_ready && (dma_scr_wr.addr.ctx == ctx_id_t'(c))) begin
            stall_q <= stall_q + 1'b1;
          end
          if (dma_scr_wr_valid && scr_dma_wr_ready && (dma_scr_wr.addr.ctx == ctx_id_t'(c))) begin
            lines_q <= lines_q + 1'b1;
          end
        end

        // figure of a stage over its bound, once at its end
        if (stage_end && (load_time_q > TIME_W'(LOAD_STAGE_CYCLES))) begin
          $error(
              "dma load stage: context %0d took %0d cycles after its abort and its last load burst, %0d lines still written to scratch, %0d cycles refused by the load write port",
              c, load_time_q, lines_q, stall_q);
        end

        if (!aborting || !dma_seq_ctx_busy[c]) begin
          busy_time_q <= '0;
        end else if (busy_time_q != '1) begin
          busy_time_q <= busy_time_q + 1'b1;
        end
      end
    end

    // Started loads stop counting as busy in the abort cycle, because their lines are dropped
    // from then on. The busy bit then stands for write-backs and host writes alone.
    dma_load_out_of_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        aborting && dma_seq_ctx_busy[c] |-> (writes_q != '0))
    else
      $error(
          "dma load stage: context %0d busy %0d cycles after its abort with only loads started (%0d loads, %0d load bursts on AXI)",
          c,
          busy_time_q,
          loads_q,
          bursts_q
      );

    dma_load_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_time_q != TIME_W'(LOAD_STAGE_CYCLES + 1) || !dma_seq_ctx_busy[c])
    else
      $error(
          "dma load stage: context %0d busy %0d cycles after its abort and its last load burst (%0d loads started)",
          c,
          load_time_q,
          loads_q
      );
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
