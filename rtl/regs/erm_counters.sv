// Event counters, eight per communicator in a one-port RAM and four global ones in flops.
//
// Events are registered and merged into a 16-entry flop cache of per-counter
// deltas. One engine owns the RAM port and runs one job at a time: a clear, a
// register read (the cached delta is added on the way out) or an eviction
// (read, then write back with the deltas added). We evict only once four
// entries are in use or a delta passes 64, so a few busy communicators stay
// cached and the RAM sees at most one read-modify-write every two cycles.
module erm_counters
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // increment events, one per source and cycle
    input erm_cnt_evt_t rx_cnt_evt,
    input erm_cnt_evt_t uxp_cnt_evt,
    input erm_cnt_evt_t seq_cnt_evt,

    // clear of one communicator's counters at creation
    input logic     comm_cnt_clear_valid,
    input comm_id_t comm_cnt_clear_comm,

    // register read
    input  logic                 regs_cnt_rd_valid,
    output logic                 cnt_regs_rd_ready,
    input  comm_id_t             regs_cnt_rd_comm,
    input  cnt_idx_e             regs_cnt_rd_idx,
    output logic                 cnt_regs_rd_rsp_valid,
    output logic     [CNT_W-1:0] cnt_regs_rd_rsp_data,

    output logic cnt_all_init_done,

    // receive hold while the increment cache is nearly full
    output logic cnt_rx_hold
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned ENTRIES = 16;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned DELTA_W = 8;
  localparam int unsigned HOT_BIT = 6;
  localparam int unsigned EVICT_LEVEL = 4;
  localparam int unsigned HOLD_LEVEL = 8;
  localparam int unsigned SLOT_W = $clog2(N_COMM_CNT);
  localparam int unsigned N_GLOBAL = 4;
  localparam int unsigned ROW_W = N_COMM_CNT * CNT_W;
  localparam int unsigned CLEAR_DEPTH = 4;

  typedef logic [N_COMM_CNT-1:0][DELTA_W-1:0] deltas_t;
  typedef logic [N_COMM_CNT-1:0][CNT_W-1:0] row_t;

  // registered events
  erm_cnt_evt_t [SOURCES-1:0] evt_q1;
  logic [SOURCES-1:0] evt_valid_q1;
  logic clear_valid_q1;
  comm_id_t clear_comm_q1;
  logic [SOURCES-1:0] local_valid;
  comm_id_t [SOURCES-1:0] local_comm;
  logic [SOURCES-1:0][SLOT_W-1:0] local_slot;

  // global counters
  logic [N_GLOBAL-1:0][CNT_W-1:0] global_q;

  // cache
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_hot;
  // verilator lint_off UNUSEDSIGNAL
  // alloc_fail and clear_push_ready are only read by the bound checker
  logic alloc_fail;
  logic clear_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  comm_id_t evict_comm;
  deltas_t evict_delta;
  logic [DELTA_W-1:0] lookup_delta;
  logic [ENTRY_W:0] occupancy;
  logic crowded_q;
  logic [ENTRIES-1:0] evict_req;
  logic [ENTRIES-1:0] unused_evict_gnt;
  logic [ENTRY_W-1:0] evict_entry;
  logic evict_want;

  // clear queue
  logic clear_pending;
  comm_id_t clear_head;
  logic [$clog2(CLEAR_DEPTH+1)-1:0] unused_clear_fill;

  // RAM engine
  logic ram_en;
  logic ram_we;
  comm_id_t ram_addr;
  row_t ram_wdata;
  row_t ram_rdata;
  logic job_clear;
  logic job_read;
  logic job_evict;
  logic rmw_write_q;
  comm_id_t rmw_comm_q;
  deltas_t rmw_delta_q;

  // register reads
  logic rd_pending_q;
  logic rd_ram_q;
  comm_id_t rd_comm_q;
  logic [SLOT_W-1:0] rd_slot_q;
  logic [DELTA_W-1:0] rd_delta_q;
  logic rsp_valid_q;
  logic [CNT_W-1:0] rsp_data_q;
  logic rd_accept;
  logic [CNT_W-1:0] rd_global;

  logic init_done_q;

  // input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q1   <= '0;
      clear_valid_q1 <= 1'b0;
    end else begin
      evt_valid_q1   <= {seq_cnt_evt.valid, uxp_cnt_evt.valid, rx_cnt_evt.valid};
      clear_valid_q1 <= comm_cnt_clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    evt_q1 <= {seq_cnt_evt, uxp_cnt_evt, rx_cnt_evt};
    clear_comm_q1 <= comm_cnt_clear_comm;
  end

  always_comb begin
    for (int unsigned i = 0; i < SOURCES; i++) begin
      local_valid[i] = evt_valid_q1[i] && (evt_q1[i].idx < cnt_idx_e'(N_COMM_CNT));
      local_comm[i]  = evt_q1[i].comm;
      local_slot[i]  = evt_q1[i].idx[SLOT_W-1:0];
    end
  end

  // global counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q <= '0;
    end else begin
      for (int unsigned g = 0; g < N_GLOBAL; g++) begin
        logic [1:0] count;
        count = '0;
        for (int unsigned i = 0; i < SOURCES; i++) begin
          if (evt_valid_q1[i] && (evt_q1[i].idx == cnt_idx_e'(N_COMM_CNT + g))) begin
            count = count + 1'b1;
          end
        end
        if (count != '0) begin
          global_q[g] <= global_q[g] + CNT_W'(count);
        end
      end
    end
  end

  erm_counters_cache #(
      .ENTRIES(ENTRIES),
      .DELTA_W(DELTA_W),
      .HOT_BIT(HOT_BIT),
      .SOURCES(SOURCES)
  ) u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_valid   (local_valid),
      .evt_comm    (local_comm),
      .evt_slot    (local_slot),
      .clear_valid (clear_valid_q1),
      .clear_comm  (clear_comm_q1),
      .evict_valid (job_evict),
      .evict_entry (evict_entry),
      .evict_comm  (evict_comm),
      .evict_delta (evict_delta),
      .lookup_comm (rd_comm_q),
      .lookup_slot (rd_slot_q),
      .lookup_delta(lookup_delta),
      .entry_valid (entry_valid),
      .entry_hot   (entry_hot),
      .alloc_fail  (alloc_fail)
  );

  // eviction choice, hot entries first
  always_comb begin
    occupancy = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      occupancy = occupancy + (ENTRY_W + 1)'(entry_valid[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crowded_q <= 1'b0;
    end else begin
      crowded_q <= (occupancy >= (ENTRY_W + 1)'(EVICT_LEVEL));
    end
  end

  // The RAM drains one entry every two cycles, slower than three sources can fill
  // it with new communicators. We hold the receive port with room left for the
  // events of packets already inside, so no increment is ever lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rx_hold <= 1'b1;
    end else begin
      cnt_rx_hold <= (occupancy >= (ENTRY_W + 1)'(HOLD_LEVEL));
    end
  end

  assign evict_req = (entry_hot != '0) ? entry_hot : (crowded_q ? entry_valid : '0);

  erm_rr_arb #(
      .N(ENTRIES)
  ) u_evict_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (evict_req),
      .gnt_accept(job_evict),
      .gnt       (unused_evict_gnt),
      .gnt_idx   (evict_entry),
      .gnt_valid (evict_want)
  );

  // clears wait in order for the RAM port
  erm_fifo #(
      .data_t(comm_id_t),
      .DEPTH (CLEAR_DEPTH)
  ) u_clear_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(clear_valid_q1),
      .push_ready(clear_push_ready),
      .push_data (clear_comm_q1),
      .pop_valid (clear_pending),
      .pop_ready (job_clear),
      .pop_data  (clear_head),
      .fill_count(unused_clear_fill)
  );

  // job order: write half of a read-modify-write, clear, read, eviction
  assign job_clear = !rmw_write_q && clear_pending;
  assign job_read  = !rmw_write_q && !clear_pending && rd_pending_q;
  assign job_evict = !rmw_write_q && !clear_pending && !rd_pending_q && evict_want;

  always_comb begin
    ram_en = rmw_write_q || job_clear || job_read || job_evict;
    ram_we = rmw_write_q || job_clear;
    ram_addr = evict_comm;
    ram_wdata = '0;
    // The write half adds the deltas to the row read in the cycle before,
    // straight from the macro output, so this path holds its access time and
    // a 32-bit add.
    if (rmw_write_q) begin
      ram_addr = rmw_comm_q;
      for (int unsigned c = 0; c < N_COMM_CNT; c++) begin
        ram_wdata[c] = ram_rdata[c] + CNT_W'(rmw_delta_q[c]);
      end
    end else if (job_clear) begin
      ram_addr = clear_head;
    end else if (job_read) begin
      ram_addr = rd_comm_q;
    end
  end

  erm_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(N_COMM)
  ) u_ram (
      .clk      (clk),
      .req_en   (ram_en),
      .req_we   (ram_we),
      .req_addr (ram_addr),
      .req_wdata(ram_wdata),
      .rsp_rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_write_q <= 1'b0;
    end else begin
      rmw_write_q <= job_evict;
    end
  end

  always_ff @(posedge clk) begin
    if (job_evict) begin
      rmw_comm_q  <= evict_comm;
      rmw_delta_q <= evict_delta;
    end
  end

  // register reads
  assign cnt_regs_rd_ready = init_done_q && !rd_pending_q && !rd_ram_q && !rsp_valid_q;
  assign rd_accept = regs_cnt_rd_valid && cnt_regs_rd_ready;

  always_comb begin
    rd_global = '0;
    for (int unsigned g = 0; g < N_GLOBAL; g++) begin
      if (regs_cnt_rd_idx == cnt_idx_e'(N_COMM_CNT + g)) begin
        rd_global = global_q[g];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      rd_ram_q     <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      if (rd_accept) begin
        rd_pending_q <= (regs_cnt_rd_idx < cnt_idx_e'(N_COMM_CNT));
      end else if (job_read) begin
        rd_pending_q <= 1'b0;
      end
      rd_ram_q <= job_read;
      rsp_valid_q <= (rd_accept && (regs_cnt_rd_idx >= cnt_idx_e'(N_COMM_CNT))) || rd_ram_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_accept) begin
      rd_comm_q <= regs_cnt_rd_comm;
      rd_slot_q <= regs_cnt_rd_idx[SLOT_W-1:0];
    end
    if (job_read) begin
      rd_delta_q <= lookup_delta;
    end
    if (rd_accept) begin
      rsp_data_q <= rd_global;
    end else if (rd_ram_q) begin
      rsp_data_q <= ram_rdata[rd_slot_q] + CNT_W'(rd_delta_q);
    end
  end

  assign cnt_regs_rd_rsp_valid = rsp_valid_q;
  assign cnt_regs_rd_rsp_data  = rsp_data_q;

  // the RAM holds nothing that needs clearing before use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign cnt_all_init_done = init_done_q;

endmodule
