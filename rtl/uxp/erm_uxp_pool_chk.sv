// Assertions of the unexpected pool: every block free or held by one live entry
module erm_uxp_pool_chk
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1),
    localparam int unsigned BLOCK_W = $clog2(POOL_BLOCKS),
    localparam int unsigned OFFSET_W = $clog2(POOL_LINES / POOL_BLOCKS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic         [  POOL_BLOCKS-1:0] valid_q,
    input logic         [  POOL_BLOCKS-1:0] filling_q,
    input logic         [  POOL_BLOCKS-1:0] block_free_q,
    input logic         [    POOL_ID_W-1:0] block_owner_q[POOL_BLOCKS],
    input logic         [ POOL_COUNT_W-1:0] free_avail_q,
    input logic                             fill_active_q,
    input logic         [    POOL_ID_W-1:0] fill_id_q,
    // only the line within a block is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [CHUNK_LINES_W-1:0] fill_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             write_valid,
    input logic         [      BLOCK_W-1:0] alloc_block,
    input logic                             lookup_valid,
    input logic         [  POOL_BLOCKS-1:0] key_match_m1,
    input logic                             free_valid,
    input logic         [    POOL_ID_W-1:0] free_id,
    input logic                             admit_valid,
    input comm_id_t                         admit_comm,
    input gen_t                             admit_gen,
    input seq_t                             admit_seq,
    input logic                             kill_valid,
    input ctx_id_t                          kill_ctx,
    input erm_ctx_key_t [        N_CTX-1:0] ctx_keys,
    input logic                             commit_valid,
    input comm_id_t                         commit_comm
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic take;
  int   free_count;
  assign take = write_valid && (fill_line_q[OFFSET_W-1:0] == '0);

  always_comb begin
    free_count = 0;
    for (int b = 0; b < POOL_BLOCKS; b++) begin
      free_count += int'(block_free_q[b]);
    end
  end

  // blocks
  a_take_free_block :
  assert property (take |-> block_free_q[alloc_block]);

  for (genvar b = 0; b < POOL_BLOCKS; b++) begin : g_block
    a_held_by_live_entry :
    assert property (!block_free_q[b] |-> valid_q[block_owner_q[b]]);
  end

  a_reservations_covered :
  assert property (free_count >= int'(free_avail_q));

  // An entry freed while its payload still streams in leaves the blocks taken
  // after the free with no owner.
  a_no_free_while_filling :
  assert property (free_valid |-> !(fill_active_q && fill_id_q == free_id && filling_q[free_id]));

  // The hit is read as an OR of the matching entries, so a lookup matches one entry at most.
  logic looked_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looked_up_q <= 1'b0;
    end else begin
      looked_up_q <= lookup_valid;
    end
  end

  a_match_one_entry :
  assert property (looked_up_q |-> $onehot0(key_match_m1));

  // entries
  // A kill frees the entries of its context's key that are in the pool in its cycle, so no entry
  // of that key is admitted after it. The key of the last kill of each context is kept until an
  // OK commit of its communicator, or until the context is live again with the same key. A
  // destroy's kills come after the destroy, and only the commit that creates the communicator
  // again can make the key's generation one to be stored.
  logic [N_CTX-1:0] killed_q;
  erm_ctx_key_t killed_key_q[N_CTX];
  logic [N_CTX-1:0] admit_killed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed_q <= '0;
      for (int c = 0; c < N_CTX; c++) begin
        killed_key_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (kill_valid && kill_ctx == ctx_id_t'(c)) begin
          killed_q[c] <= ctx_keys[c].valid;
          killed_key_q[c] <= ctx_keys[c];
        end else if ((commit_valid && killed_key_q[c].comm == commit_comm) ||
                     (ctx_keys[c].valid && !ctx_keys[c].aborting &&
                      ctx_keys[c].comm == killed_key_q[c].comm &&
                      ctx_keys[c].gen == killed_key_q[c].gen &&
                      ctx_keys[c].seq == killed_key_q[c].seq)) begin
          killed_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      admit_killed[c] = killed_q[c] && (killed_key_q[c].comm == admit_comm) &&
          (killed_key_q[c].gen == admit_gen) && (killed_key_q[c].seq == admit_seq);
    end
  end

  a_no_admit_after_kill :
  assert property (admit_valid |-> (admit_killed == '0));

endmodule
