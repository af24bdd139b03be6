// Increment cache of the counter unit.
//
// Each entry holds one communicator and a small delta per counter. Every cycle
// up to SOURCES events hit an entry, join an earlier event of the same cycle or
// take a free entry. The RAM engine drains an entry by snapshotting it with
// evict_valid, which zeroes its deltas in the same cycle.
module erm_counters_cache
  import erm_pkg::*;
#(
    parameter  int unsigned ENTRIES = 16,
    parameter  int unsigned DELTA_W = 8,
    parameter  int unsigned HOT_BIT = 6,
    parameter  int unsigned SOURCES = 3,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned SLOT_W  = $clog2(N_COMM_CNT)
) (
    input logic clk,
    input logic rst_n,

    input logic     [SOURCES-1:0]             evt_valid,
    input comm_id_t [SOURCES-1:0]             evt_comm,
    input logic     [SOURCES-1:0][SLOT_W-1:0] evt_slot,

    input logic     clear_valid,
    input comm_id_t clear_comm,

    input  logic                                   evict_valid,
    input  logic     [   ENTRY_W-1:0]              evict_entry,
    output comm_id_t                               evict_comm,
    output logic     [N_COMM_CNT-1:0][DELTA_W-1:0] evict_delta,

    input  comm_id_t               lookup_comm,
    input  logic     [ SLOT_W-1:0] lookup_slot,
    output logic     [DELTA_W-1:0] lookup_delta,

    output logic [ENTRIES-1:0] entry_valid,
    output logic [ENTRIES-1:0] entry_hot,
    output logic               alloc_fail
);

  typedef logic [N_COMM_CNT-1:0][DELTA_W-1:0] deltas_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;

  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] hot_q;
  comm_id_t [ENTRIES-1:0] comm_q;
  deltas_t [ENTRIES-1:0] delta_q;

  entry_mask_t [SOURCES-1:0] free_pick;
  entry_mask_t [SOURCES-1:0] target;
  logic [SOURCES-1:0] allocates;
  logic [ENTRIES-1:0] drop;
  logic [ENTRIES-1:0] valid_d;
  comm_id_t [ENTRIES-1:0] comm_d;
  deltas_t [ENTRIES-1:0] delta_d;

  assign entry_valid = valid_q;
  assign entry_hot   = hot_q & valid_q;

  // free entries, lowest first
  always_comb begin
    entry_mask_t remaining;
    remaining = ~valid_q;
    for (int unsigned p = 0; p < SOURCES; p++) begin
      free_pick[p] = remaining & ~(remaining - 1'b1);
      remaining = remaining & ~free_pick[p];
    end
  end

  // target entry of each event
  always_comb begin
    int unsigned rank;
    logic joined;
    rank = 0;
    alloc_fail = 1'b0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      target[i] = '0;
      allocates[i] = 1'b0;
      joined = 1'b0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        target[i][e] = evt_valid[i] && valid_q[e] && (comm_q[e] == evt_comm[i]);
      end
      if (evt_valid[i] && (target[i] == '0)) begin
        for (int unsigned k = 0; k < i; k++) begin
          if (!joined && evt_valid[k] && (evt_comm[k] == evt_comm[i])) begin
            target[i] = target[k];
            joined = 1'b1;
          end
        end
        if (!joined) begin
          target[i] = free_pick[rank];
          allocates[i] = 1'b1;
          alloc_fail = alloc_fail || (free_pick[rank] == '0);
          rank++;
        end
      end
    end
  end

  // an eviction or a clear takes the deltas out before this cycle's events land
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      drop[e] = (evict_valid && (evict_entry == ENTRY_W'(e))) ||
          (clear_valid && valid_q[e] && (comm_q[e] == clear_comm));
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic keep;
      keep = valid_q[e] && !drop[e];
      valid_d[e] = keep;
      comm_d[e] = comm_q[e];
      for (int unsigned c = 0; c < N_COMM_CNT; c++) begin
        delta_d[e][c] = keep ? delta_q[e][c] : '0;
      end
      for (int unsigned i = 0; i < SOURCES; i++) begin
        if (target[i][e]) begin
          valid_d[e] = 1'b1;
          delta_d[e][evt_slot[i]] = delta_d[e][evt_slot[i]] + 1'b1;
          if (allocates[i]) begin
            comm_d[e] = evt_comm[i];
          end
        end
      end
    end
  end

  // The hot flag looks at the deltas one cycle late, to keep it off the
  // allocation path. An entry evicted in that cycle may then be drained once
  // more with nothing to add, which does no harm.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      hot_q   <= '0;
    end else begin
      valid_q <= valid_d;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        hot_q[e] <= 1'b0;
        for (int unsigned c = 0; c < N_COMM_CNT; c++) begin
          if (valid_q[e] && (delta_q[e][c][DELTA_W-1:HOT_BIT] != '0)) begin
            hot_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    comm_q  <= comm_d;
    delta_q <= delta_d;
  end

  // snapshots for the RAM engine
  assign evict_comm  = comm_q[evict_entry];
  assign evict_delta = delta_q[evict_entry];

  always_comb begin
    lookup_delta = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && (comm_q[e] == lookup_comm)) begin
        lookup_delta = lookup_delta | delta_q[e][lookup_slot];
      end
    end
  end

endmodule
