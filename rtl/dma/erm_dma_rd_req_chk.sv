// Assertions of the reorder-buffer reservation counts
module erm_dma_rd_req_chk
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          grant_fire,
    input rd_client_e                    cand,
    input req_blocks_t                   need,
    input logic                          claim_q,
    input logic                          load_drop,
    input logic                          tx_dead,
    input logic                          load_head_dead,
    input logic                          tx_head_dead,
    input logic        [ RD_CLIENTS-1:0] grant,
    input rd_client_e                    claim_client_q,
    input logic        [ RD_CLIENTS-1:0] release_valid,
    input logic        [ROB_COUNT_W-1:0] free_blocks_q,
    input logic        [ROB_COUNT_W-1:0] tx_blocks_q,
    input logic        [ROB_COUNT_W-1:0] load_blocks_q,
    input logic        [ROB_COUNT_W-1:0] fetch_blocks_q,
    input logic                          load_waiting,
    input logic                          tx_waiting,
    input logic                          claim_over_share
);

  int unsigned load_blocks_seen;

  // the counts never wrap and stay inside their shares
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_blocks_q) <= ROB_BLOCKS);
  a_tx_share :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tx_blocks_q) <= ROB_SHARED_BLOCKS);
  a_load_share :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(load_blocks_q) <= ROB_SHARED_BLOCKS);
  a_fetch_share :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fetch_blocks_q) <= ROB_FETCH_MAX_BLOCKS);
  a_grant_fits :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> ROB_COUNT_W'(need) <= free_blocks_q);
  a_tx_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid[RDC_TX] |-> tx_blocks_q != '0);
  a_fetch_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid[RDC_FETCH] |-> fetch_blocks_q != '0);

  // neither loads nor host packets grow past half of their common space while the other waits
  a_load_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant[RDC_LOAD] && tx_waiting |-> 32'(load_blocks_q) + 32'(need) <= ROB_HALF_BLOCKS);
  a_tx_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant[RDC_TX] && load_waiting |-> 32'(tx_blocks_q) + 32'(need) <= ROB_HALF_BLOCKS);

  // a claim holds until its request is granted, its client goes over its share or the request
  // is dropped
  a_claim_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_q && !grant_fire && !claim_over_share && !(load_drop && claim_client_q == RDC_LOAD) &&
      !(tx_dead && claim_client_q == RDC_TX) |=>
      claim_q && claim_client_q == $past(
      claim_client_q
  ));
  a_claim_granted :
  assert property (@(posedge clk) disable iff (!rst_n) claim_q && grant_fire |-> cand == claim_client_q);

  // a dead request takes no reservation, so it never reaches AR
  a_drop_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) load_drop |-> !grant[RDC_LOAD]);
  a_dead_load_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant[RDC_LOAD] |-> !load_head_dead);
  a_dead_tx_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant[RDC_TX] |-> !tx_head_dead && !tx_dead);

  // every block is free or held by exactly one client share
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_blocks_seen <= 0;
    end else begin
      load_blocks_seen <= load_blocks_seen + ((grant_fire && cand == RDC_LOAD) ? 32'(need) : 0) -
          32'(release_valid[RDC_LOAD]);
      a_load_count : assert (32'(load_blocks_q) == load_blocks_seen);
      a_blocks_conserved :
      assert (32'(free_blocks_q) + 32'(tx_blocks_q) + 32'(fetch_blocks_q) + load_blocks_seen ==
              ROB_BLOCKS)
      else
        $error(
            "blocks: %0d free, %0d host packet, %0d fetch, %0d load",
            free_blocks_q,
            tx_blocks_q,
            fetch_blocks_q,
            load_blocks_seen
        );
    end
  end

endmodule
