// Submission ring and completion queue registers with their doorbells
module erm_regs_queues
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   wr_valid,
    input  logic [AXIL_ADDR_W-1:2] wr_addr,
    input  logic [AXIL_DATA_W-1:0] wr_data,
    input  logic [            3:0] wr_strb,
    output logic                   wr_mapped,
    output logic                   wr_readonly,

    input  logic [AXIL_ADDR_W-1:2] rd_addr,
    output logic [AXIL_DATA_W-1:0] rd_data,
    output logic                   rd_mapped,

    output erm_sq_cfg_t [N_RINGS-1:0] regs_sq_cfg,
    output erm_db_t                   regs_sq_db,
    output logic        [N_RINGS-1:0] regs_sq_restart,
    input  ring_idx_t   [N_RINGS-1:0] sq_regs_head,
    input  logic        [N_RINGS-1:0] sq_regs_error,
    output erm_cq_cfg_t [   N_CQ-1:0] regs_cq_cfg,
    output erm_db_t                   regs_cq_db,
    input  ring_idx_t   [   N_CQ-1:0] cq_regs_tail,
    input  logic        [   N_CQ-1:0] cq_regs_error
);

  typedef logic [AXIL_DATA_W-1:0] word_t;
  typedef logic [RING_LOG2_W-1:0] log2_t;

  // address regions and register slots within a ring or queue
  localparam logic [3:0] REGION_SQ = 4'h1;
  localparam logic [3:0] REGION_CQ = 4'h2;
  localparam logic [2:0] SLOT_BASE_LO = 3'd0;
  localparam logic [2:0] SLOT_BASE_HI = 3'd1;
  localparam logic [2:0] SLOT_SIZE = 3'd2;
  localparam logic [2:0] SLOT_WEIGHT = 3'd3;
  localparam logic [2:0] SLOT_MOD = 3'd3;
  localparam logic [2:0] SLOT_CTRL = 3'd4;
  localparam logic [2:0] SLOT_SQ_TAIL = 3'd5;
  localparam logic [2:0] SLOT_SQ_HEAD = 3'd6;
  localparam logic [2:0] SLOT_CQ_HEAD = 3'd5;
  localparam logic [2:0] SLOT_CQ_TAIL = 3'd6;
  localparam logic [2:0] SLOT_STATUS = 3'd7;

  localparam int unsigned SQ_ALIGN_W = $clog2(CMD_BYTES);
  localparam int unsigned CQ_ALIGN_W = $clog2(CPL_BYTES);
  localparam log2_t LOG2_SIZE_MAX = log2_t'(RING_IDX_W);

  function automatic word_t merge_bytes(word_t old_value, word_t new_value, logic [3:0] strobe);
    word_t merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic ring_idx_t size_mask(log2_t log2_size);
    ring_idx_t mask;
    for (int unsigned b = 0; b < RING_IDX_W; b++) begin
      mask[b] = (log2_t'(b) < log2_size);
    end
    return mask;
  endfunction

  logic [N_RINGS-1:0][ADDR_W-1:SQ_ALIGN_W] sq_base_q;
  log2_t [N_RINGS-1:0] sq_log2_q;
  logic [N_RINGS-1:0][WEIGHT_W-1:0] sq_weight_q;
  logic [N_RINGS-1:0] sq_enable_q;
  ring_idx_t [N_RINGS-1:0] sq_tail_q;
  erm_db_t sq_db_q;
  logic [N_RINGS-1:0] sq_restart_q;

  logic [N_CQ-1:0][ADDR_W-1:CQ_ALIGN_W] cq_base_q;
  log2_t [N_CQ-1:0] cq_log2_q;
  logic [N_CQ-1:0][7:0] cq_mod_count_q;
  logic [N_CQ-1:0][15:0] cq_mod_timer_q;
  logic [N_CQ-1:0] cq_enable_q;
  logic [N_CQ-1:0] cq_irq_enable_q;
  ring_idx_t [N_CQ-1:0] cq_head_q;
  erm_db_t cq_db_q;

  logic wr_in_range;
  logic wr_sq;
  logic wr_cq;
  logic [RING_W-1:0] wr_ring;
  logic [2:0] wr_slot;
  word_t sq_old;
  word_t cq_old;
  word_t sq_merged;
  word_t cq_merged;
  ring_idx_t sq_db_value;
  ring_idx_t cq_db_value;

  logic rd_in_range;
  logic [RING_W-1:0] rd_ring;
  logic [2:0] rd_slot;

  assign wr_in_range = (wr_addr[11:9] == '0);
  assign wr_sq = wr_valid && wr_in_range && (wr_addr[15:12] == REGION_SQ);
  assign wr_cq = wr_valid && wr_in_range && (wr_addr[15:12] == REGION_CQ);
  assign wr_ring = wr_addr[8:5];
  assign wr_slot = wr_addr[4:2];

  // every slot of a ring or queue is mapped, and head, tail and status are read-only
  assign wr_mapped = wr_in_range &&
      ((wr_addr[15:12] == REGION_SQ) || (wr_addr[15:12] == REGION_CQ));
  assign wr_readonly = (wr_slot == SLOT_SQ_HEAD) || (wr_slot == SLOT_STATUS);

  // current contents under the write, for byte strobes
  always_comb begin
    sq_old = '0;
    unique case (wr_slot)
      SLOT_BASE_LO: sq_old = {sq_base_q[wr_ring][31:SQ_ALIGN_W], SQ_ALIGN_W'(0)};
      SLOT_BASE_HI: sq_old = sq_base_q[wr_ring][ADDR_W-1:32];
      SLOT_SIZE:    sq_old = word_t'(sq_log2_q[wr_ring]);
      SLOT_WEIGHT:  sq_old = word_t'(sq_weight_q[wr_ring]);
      SLOT_CTRL:    sq_old = word_t'(sq_enable_q[wr_ring]);
      SLOT_SQ_TAIL: sq_old = word_t'(sq_tail_q[wr_ring]);
      default:      sq_old = '0;
    endcase
  end

  always_comb begin
    cq_old = '0;
    unique case (wr_slot)
      SLOT_BASE_LO: cq_old = {cq_base_q[wr_ring][31:CQ_ALIGN_W], CQ_ALIGN_W'(0)};
      SLOT_BASE_HI: cq_old = cq_base_q[wr_ring][ADDR_W-1:32];
      SLOT_SIZE:    cq_old = word_t'(cq_log2_q[wr_ring]);
      SLOT_MOD:     cq_old = {cq_mod_timer_q[wr_ring], 8'd0, cq_mod_count_q[wr_ring]};
      SLOT_CTRL:    cq_old = {30'd0, cq_irq_enable_q[wr_ring], cq_enable_q[wr_ring]};
      SLOT_CQ_HEAD: cq_old = word_t'(cq_head_q[wr_ring]);
      default:      cq_old = '0;
    endcase
  end

  assign sq_merged   = merge_bytes(sq_old, wr_data, wr_strb);
  assign cq_merged   = merge_bytes(cq_old, wr_data, wr_strb);
  assign sq_db_value = sq_merged[RING_IDX_W-1:0] & size_mask(sq_log2_q[wr_ring]);
  assign cq_db_value = cq_merged[RING_IDX_W-1:0] & size_mask(cq_log2_q[wr_ring]);

  // Base and size only change while the ring is disabled, so the fetch and
  // write logic never sees them move under an enabled ring.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_q    <= '0;
      sq_log2_q    <= '0;
      sq_weight_q  <= '0;
      sq_enable_q  <= '0;
      sq_tail_q    <= '0;
      sq_db_q      <= '0;
      sq_restart_q <= '0;
    end else begin
      sq_db_q.valid <= 1'b0;
      sq_restart_q  <= '0;
      if (wr_sq) begin
        unique case (wr_slot)
          SLOT_BASE_LO: begin
            if (!sq_enable_q[wr_ring]) begin
              sq_base_q[wr_ring][31:SQ_ALIGN_W] <= sq_merged[31:SQ_ALIGN_W];
            end
          end
          SLOT_BASE_HI: begin
            if (!sq_enable_q[wr_ring]) begin
              sq_base_q[wr_ring][ADDR_W-1:32] <= sq_merged;
            end
          end
          SLOT_SIZE: begin
            if (!sq_enable_q[wr_ring]) begin
              sq_log2_q[wr_ring] <= sq_merged[RING_LOG2_W-1:0];
            end
          end
          SLOT_WEIGHT: sq_weight_q[wr_ring] <= sq_merged[WEIGHT_W-1:0];
          SLOT_CTRL: begin
            sq_enable_q[wr_ring]  <= sq_merged[0];
            sq_restart_q[wr_ring] <= 1'b1;
            if (!sq_merged[0]) begin
              sq_tail_q[wr_ring] <= '0;
            end
          end
          SLOT_SQ_TAIL: begin
            if (sq_enable_q[wr_ring]) begin
              sq_tail_q[wr_ring] <= sq_db_value;
              sq_db_q.valid <= 1'b1;
              sq_db_q.index <= 5'(wr_ring);
              sq_db_q.value <= sq_db_value;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_base_q       <= '0;
      cq_log2_q       <= '0;
      cq_mod_count_q  <= '0;
      cq_mod_timer_q  <= '0;
      cq_enable_q     <= '0;
      cq_irq_enable_q <= '0;
      cq_head_q       <= '0;
      cq_db_q         <= '0;
    end else begin
      cq_db_q.valid <= 1'b0;
      if (wr_cq) begin
        unique case (wr_slot)
          SLOT_BASE_LO: begin
            if (!cq_enable_q[wr_ring]) begin
              cq_base_q[wr_ring][31:CQ_ALIGN_W] <= cq_merged[31:CQ_ALIGN_W];
            end
          end
          SLOT_BASE_HI: begin
            if (!cq_enable_q[wr_ring]) begin
              cq_base_q[wr_ring][ADDR_W-1:32] <= cq_merged;
            end
          end
          SLOT_SIZE: begin
            if (!cq_enable_q[wr_ring]) begin
              cq_log2_q[wr_ring] <= cq_merged[RING_LOG2_W-1:0];
            end
          end
          SLOT_MOD: begin
            cq_mod_count_q[wr_ring] <= cq_merged[7:0];
            cq_mod_timer_q[wr_ring] <= cq_merged[31:16];
          end
          SLOT_CTRL: begin
            cq_enable_q[wr_ring] <= cq_merged[0];
            cq_irq_enable_q[wr_ring] <= cq_merged[1];
            if (!cq_merged[0]) begin
              cq_head_q[wr_ring] <= '0;
            end
          end
          SLOT_CQ_HEAD: begin
            if (cq_enable_q[wr_ring]) begin
              cq_head_q[wr_ring] <= cq_db_value;
              cq_db_q.valid <= 1'b1;
              cq_db_q.index <= 5'(wr_ring);
              cq_db_q.value <= cq_db_value;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign regs_sq_db = sq_db_q;
  assign regs_sq_restart = sq_restart_q;
  assign regs_cq_db = cq_db_q;

  always_comb begin
    for (int unsigned r = 0; r < N_RINGS; r++) begin
      regs_sq_cfg[r].enable = sq_enable_q[r];
      regs_sq_cfg[r].weight = sq_weight_q[r];
      regs_sq_cfg[r].log2_size = (sq_log2_q[r] > LOG2_SIZE_MAX) ? LOG2_SIZE_MAX : sq_log2_q[r];
      regs_sq_cfg[r].base = {sq_base_q[r], SQ_ALIGN_W'(0)};
    end
    for (int unsigned q = 0; q < N_CQ; q++) begin
      regs_cq_cfg[q].enable = cq_enable_q[q];
      regs_cq_cfg[q].irq_enable = cq_irq_enable_q[q];
      regs_cq_cfg[q].mod_timer = cq_mod_timer_q[q];
      regs_cq_cfg[q].mod_count = cq_mod_count_q[q];
      regs_cq_cfg[q].log2_size = (cq_log2_q[q] > LOG2_SIZE_MAX) ? LOG2_SIZE_MAX : cq_log2_q[q];
      regs_cq_cfg[q].base = {cq_base_q[q], CQ_ALIGN_W'(0)};
    end
  end

  // read mux
  assign rd_in_range = (rd_addr[11:9] == '0);
  assign rd_ring = rd_addr[8:5];
  assign rd_slot = rd_addr[4:2];
  assign rd_mapped = rd_in_range &&
      ((rd_addr[15:12] == REGION_SQ) || (rd_addr[15:12] == REGION_CQ));

  always_comb begin
    rd_data = '0;
    if (rd_in_range && (rd_addr[15:12] == REGION_SQ)) begin
      unique case (rd_slot)
        SLOT_BASE_LO: rd_data = {sq_base_q[rd_ring][31:SQ_ALIGN_W], SQ_ALIGN_W'(0)};
        SLOT_BASE_HI: rd_data = sq_base_q[rd_ring][ADDR_W-1:32];
        SLOT_SIZE:    rd_data = word_t'(sq_log2_q[rd_ring]);
        SLOT_WEIGHT:  rd_data = word_t'(sq_weight_q[rd_ring]);
        SLOT_CTRL:    rd_data = word_t'(sq_enable_q[rd_ring]);
        SLOT_SQ_TAIL: rd_data = word_t'(sq_tail_q[rd_ring]);
        SLOT_SQ_HEAD: rd_data = word_t'(sq_regs_head[rd_ring]);
        SLOT_STATUS:  rd_data = word_t'(sq_regs_error[rd_ring]);
        default:      rd_data = '0;
      endcase
    end else if (rd_in_range && (rd_addr[15:12] == REGION_CQ)) begin
      unique case (rd_slot)
        SLOT_BASE_LO: rd_data = {cq_base_q[rd_ring][31:CQ_ALIGN_W], CQ_ALIGN_W'(0)};
        SLOT_BASE_HI: rd_data = cq_base_q[rd_ring][ADDR_W-1:32];
        SLOT_SIZE:    rd_data = word_t'(cq_log2_q[rd_ring]);
        SLOT_MOD:     rd_data = {cq_mod_timer_q[rd_ring], 8'd0, cq_mod_count_q[rd_ring]};
        SLOT_CTRL:    rd_data = {30'd0, cq_irq_enable_q[rd_ring], cq_enable_q[rd_ring]};
        SLOT_CQ_HEAD: rd_data = word_t'(cq_head_q[rd_ring]);
        SLOT_CQ_TAIL: rd_data = word_t'(cq_regs_tail[rd_ring]);
        SLOT_STATUS:  rd_data = word_t'(cq_regs_error[rd_ring]);
        default:      rd_data = '0;
      endcase
    end
  end

endmodule
