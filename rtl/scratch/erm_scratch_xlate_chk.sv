// Translation cache assertions: every hit agrees, and the page map port is used once a cycle
module erm_scratch_xlate_chk
  import erm_pkg::*;
#(
    parameter  int unsigned READERS = 3,
    localparam int unsigned ENTRIES = 2 * READERS + 2,
    localparam int unsigned VPAGE_W = LINE_W - PAGE_OFF_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic    [ENTRIES-1:0] entry_valid_q,
    input ctx_id_t               entry_ctx_q  [ENTRIES],
    input logic    [VPAGE_W-1:0] entry_vpage_q[ENTRIES],
    input page_t                 entry_ppage_q[ENTRIES],
    input logic                  wr_lookup,
    input logic    [READERS-1:0] demand_grant,
    input logic                  demand_any,
    input logic                  hint_lookup,
    input logic                  job_grant,
    input logic                  job_valid,
    input logic                  job_write
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Two valid entries with the same tag hold the same page. A prefetch past the end of an
  // allocation reads a map entry that was never written, so unknown pages are left out.
  for (genvar a = 0; a < ENTRIES; a++) begin : g_a
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_b
      entries_agree :
      assert property (entry_valid_q[a] && entry_valid_q[b] &&
          (entry_ctx_q[a] == entry_ctx_q[b]) && (entry_vpage_q[a] == entry_vpage_q[b]) &&
          !$isunknown(
          {entry_ppage_q[a], entry_ppage_q[b]}
      ) |-> entry_ppage_q[a] == entry_ppage_q[b]);
    end
  end

  // Translations win the port over allocations, and only the combine write over frees.
  job_last_in_line :
  assert property (job_grant && job_write |-> job_valid && !wr_lookup && !demand_any &&
      !hint_lookup);
  free_after_write_only :
  assert property (job_valid && !job_write && !wr_lookup |-> job_grant);
  demand_one_hot :
  assert property ($onehot0(demand_grant));

endmodule
