// Early-abort table: abort packets for collectives that are not admitted yet
//
// The entries form a compacting queue with the oldest at index 0. A new record
// for a full table pushes the oldest one out and counts the drop. A commit
// removes the communicator's records of every generation but the new one.
module erm_seq_early
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the context fields of an abort packet matter only on a context hit
    /* verilator lint_off UNUSEDSIGNAL */
    input erm_peer_abort_t rx_seq_abort,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            destroy_valid,
    input comm_id_t        destroy_comm,
    input logic            commit_valid,
    input comm_id_t        commit_comm,
    input gen_t            commit_gen,

    // lookup at admission, removal when the collective is admitted
    input  comm_id_t lookup_comm,
    input  gen_t     lookup_gen,
    input  seq_t     lookup_seq,
    output logic     lookup_hit,
    input  logic     take_valid,

    output logic drop_valid
);

  localparam int unsigned N_EARLY = 8;
  localparam int unsigned COUNT_W = $clog2(N_EARLY + 1);
  localparam int unsigned IDX_W = $clog2(N_EARLY);

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
  } record_t;

  record_t [N_EARLY-1:0] entry_q;
  logic    [N_EARLY-1:0] valid_q;
  logic    [N_EARLY-1:0] hit;
  logic    [N_EARLY-1:0] keep;
  logic    [N_EARLY-1:0] known;
  record_t               incoming;
  logic                  insert;
  record_t [N_EARLY-1:0] packed_entry;
  logic    [N_EARLY-1:0] packed_valid;
  logic    [COUNT_W-1:0] kept;

  assign incoming = '{comm: rx_seq_abort.comm, gen: rx_seq_abort.gen, seq: rx_seq_abort.seq};

  for (genvar i = 0; i < N_EARLY; i++) begin : g_match
    assign hit[i] = valid_q[i] && (entry_q[i].comm == lookup_comm) &&
        (entry_q[i].gen == lookup_gen) && (entry_q[i].seq == lookup_seq);
    assign known[i] = valid_q[i] && (entry_q[i] == incoming);
    assign keep[i] = valid_q[i] && !(take_valid && hit[i]) &&
        !(destroy_valid && (entry_q[i].comm == destroy_comm)) &&
        !(commit_valid && (entry_q[i].comm == commit_comm) && (entry_q[i].gen != commit_gen));
  end

  assign lookup_hit = |hit;
  assign insert = rx_seq_abort.valid && !rx_seq_abort.ctx_hit && !(|known);

  // compact the kept entries towards index 0, then append
  always_comb begin
    packed_entry = entry_q;
    packed_valid = '0;
    kept = '0;
    for (int i = 0; i < N_EARLY; i++) begin
      if (keep[i]) begin
        packed_entry[kept[IDX_W-1:0]] = entry_q[i];
        packed_valid[kept[IDX_W-1:0]] = 1'b1;
        kept = kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= insert && (kept == COUNT_W'(N_EARLY));
      if (insert && (kept == COUNT_W'(N_EARLY))) begin
        valid_q <= '1;
      end else if (insert) begin
        valid_q <= packed_valid | (N_EARLY'(1) << kept);
      end else begin
        valid_q <= packed_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert && (kept == COUNT_W'(N_EARLY))) begin
      entry_q <= {incoming, packed_entry[N_EARLY-1:1]};
    end else begin
      entry_q <= packed_entry;
      if (insert) begin
        entry_q[kept[IDX_W-1:0]] <= incoming;
      end
    end
  end

endmodule
