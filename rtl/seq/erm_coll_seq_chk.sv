// Assertions of the collective sequencer ports
module erm_coll_seq_chk
  import erm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        seq_comm_rd_valid,
    input logic                        comm_seq_rd_ready,
    input comm_id_t                    seq_comm_rd_comm,
    input logic                        seq_comm_commit_valid,
    input logic                        comm_seq_commit_ready,
    input erm_commit_req_t             seq_comm_commit,
    input logic                        seq_scr_alloc_valid,
    input logic                        scr_seq_alloc_ready,
    input erm_page_req_t               seq_scr_alloc,
    input npages_t                     scr_seq_free_pages,
    input logic            [N_CTX-1:0] ctx_abort,
    input logic                        seq_scr_free_valid,
    input logic                        scr_seq_free_ready,
    input erm_page_req_t               seq_scr_free,
    input logic                        seq_dma_load_valid,
    input logic                        dma_seq_load_ready,
    input erm_load_req_t               seq_dma_load,
    input logic                        seq_dma_wb_valid,
    input logic                        dma_seq_wb_ready,
    input erm_wb_req_t                 seq_dma_wb,
    input logic                        seq_uxp_post_valid,
    input logic                        uxp_seq_post_ready,
    input erm_post_t                   seq_uxp_post,
    input logic                        seq_tx_ctl_valid,
    input logic                        tx_seq_ctl_ready,
    input erm_ctl_pkt_t                seq_tx_ctl,
    input logic                        seq_cq_cpl_valid,
    input erm_cpl_req_t                seq_cq_cpl,
    input logic            [ N_CQ-1:0] cq_seq_ready,
    input erm_ctx_key_t    [N_CTX-1:0] seq_rx_ctx_keys,
    input logic            [  CTX_W:0] seq_regs_live_count,
    input logic                        cpl_out_valid,
    input logic            [ N_CQ-1:0] cpl_out_cq_hot,
    input erm_cpl_req_t                cpl_out
);

  logic duplicate_key;

  // one-hot copy of the completion's queue
  a_cpl_cq_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_out_cq_hot == (cpl_out_valid ? (N_CQ'(1) << cpl_out.cq) : '0));

  // handshakes
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comm_rd_valid && !comm_seq_rd_ready |=> seq_comm_rd_valid && $stable(
      seq_comm_rd_comm
  ));
  a_commit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comm_commit_valid && !comm_seq_commit_ready |=>
      seq_comm_commit_valid && $stable(
      seq_comm_commit
  ));
  // a waiting request is withdrawn when its context aborts
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_scr_alloc_valid && !scr_seq_alloc_ready |=>
      (seq_scr_alloc_valid && $stable(
      seq_scr_alloc
  )) || ctx_abort[$past(
      seq_scr_alloc.ctx
  )]);
  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_scr_free_valid && !scr_seq_free_ready |=> seq_scr_free_valid && $stable(
      seq_scr_free
  ));
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_load_valid && !dma_seq_load_ready |=> seq_dma_load_valid && $stable(
      seq_dma_load
  ));
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dma_wb_valid && !dma_seq_wb_ready |=> seq_dma_wb_valid && $stable(
      seq_dma_wb
  ));
  a_post_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_uxp_post_valid && !uxp_seq_post_ready |=> seq_uxp_post_valid && $stable(
      seq_uxp_post
  ));
  a_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_tx_ctl_valid && !tx_seq_ctl_ready |=> seq_tx_ctl_valid && $stable(
      seq_tx_ctl
  ));

  // resources
  a_alloc_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_scr_alloc_valid && scr_seq_alloc_ready |-> seq_scr_alloc.pages <= scr_seq_free_pages);
  a_alloc_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_scr_alloc_valid |-> seq_scr_alloc.pages != '0);
  a_cpl_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cq_cpl_valid |-> cq_seq_ready[seq_cq_cpl.cq]);
  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_live_count <= (CTX_W + 1)'(N_CTX));
  a_post_has_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_uxp_post_valid |-> seq_uxp_post.recv.valid || seq_uxp_post.send.valid);
  a_post_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_uxp_post_valid && seq_uxp_post.recv.valid |->
      seq_uxp_post.recv.pair == seq_uxp_post.recv.chunk[PAIR_W-1:0]);

  // no two live contexts share a collective key
  always_comb begin
    duplicate_key = 1'b0;
    for (int a = 0; a < N_CTX; a++) begin
      for (int b = a + 1; b < N_CTX; b++) begin
        if (seq_rx_ctx_keys[a].valid && seq_rx_ctx_keys[b].valid &&
            (seq_rx_ctx_keys[a].comm == seq_rx_ctx_keys[b].comm) &&
            (seq_rx_ctx_keys[a].gen == seq_rx_ctx_keys[b].gen) &&
            (seq_rx_ctx_keys[a].seq == seq_rx_ctx_keys[b].seq)) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

  a_unique_keys :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_key);

endmodule
