// Host memory error reports. Each cycle brings at most one read burst and one write burst in
// error. Both go to the registers as one event, and every context they belong to waits in a
// mask until its abort request leaves for the sequencer, one context a cycle.
module erm_dma_err
  import erm_pkg::*;
  import erm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       rd_valid,
    input rd_client_e rd_client,
    input ctx_id_t    rd_owner,
    input line_addr_t rd_line,
    input logic       rd_decerr,

    input logic       wr_valid,
    input wr_client_e wr_client,
    input ctx_id_t    wr_owner,
    input line_addr_t wr_line,
    input logic       wr_decerr,

    output erm_host_err_t dma_regs_err,
    output erm_abort_t    dma_seq_abort
);

  erm_host_err_t             event_q;
  erm_abort_t                abort_q;
  logic          [N_CTX-1:0] pending_q;
  logic          [N_CTX-1:0] pending_set;
  logic          [N_CTX-1:0] pick_onehot;
  logic                      pick_found;
  ctx_id_t                   pick_index;
  err_client_e               rd_kind;
  err_client_e               wr_kind;

  always_comb begin
    unique case (rd_client)
      RDC_LOAD: rd_kind = ERR_CLIENT_LOAD;
      RDC_TX:   rd_kind = ERR_CLIENT_SEND;
      default:  rd_kind = ERR_CLIENT_FETCH;
    endcase
    unique case (wr_client)
      WRC_HOST: wr_kind = ERR_CLIENT_HOSTWR;
      WRC_CQ:   wr_kind = ERR_CLIENT_CPL;
      default:  wr_kind = ERR_CLIENT_WB;
    endcase
  end

  // register event, the read described when both come at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.count <= 2'(rd_valid) + 2'(wr_valid);
      if (rd_valid) begin
        event_q.write  <= 1'b0;
        event_q.decerr <= rd_decerr;
        event_q.client <= rd_kind;
        event_q.index  <= (rd_client == RDC_FETCH) ? rd_owner[3:0] : 4'd0;
        event_q.addr   <= {rd_line, BYTE_OFF_W'(0)};
      end else if (wr_valid) begin
        event_q.write  <= 1'b1;
        event_q.decerr <= wr_decerr;
        event_q.client <= wr_kind;
        event_q.index  <= (wr_client == WRC_CQ) ? wr_owner[3:0] : 4'd0;
        event_q.addr   <= {wr_line, BYTE_OFF_W'(0)};
      end
    end
  end

  assign dma_regs_err = event_q;

  // contexts of failed loads, payload reads, write-backs and host writes
  always_comb begin
    pending_set = '0;
    if (rd_valid && (rd_client != RDC_FETCH)) begin
      pending_set[rd_owner] = 1'b1;
    end
    if (wr_valid && (wr_client != WRC_CQ)) begin
      pending_set[wr_owner] = 1'b1;
    end
  end

  erm_dma_find_first #(
      .N(N_CTX)
  ) u_pick (
      .map   (pending_q),
      .found (pick_found),
      .onehot(pick_onehot),
      .index (pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      abort_q   <= '0;
    end else begin
      pending_q <= (pending_q & ~(pick_found ? pick_onehot : '0)) | pending_set;
      abort_q.valid  <= pick_found;
      abort_q.ctx    <= pick_index;
      abort_q.reason <= ST_HOST_ERROR;
    end
  end

  assign dma_seq_abort = abort_q;

endmodule
