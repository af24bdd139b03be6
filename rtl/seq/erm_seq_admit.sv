// Admission of ring commands: checks, communicator lookup, commit, reservation and context set-up
//
// One offered command at a time is decoded, looked up in the communicator
// table and sized, then either admitted into a free context, completed at
// once, or deferred with the number of pages it waits for. The oldest deferred
// ring head holds a page claim that later admissions may not cut into.
// Commits run here in ring order and complete at once.
module erm_seq_admit
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission offer from the rings
    input  logic      sq_seq_cmd_valid,
    output logic      seq_sq_cmd_ready,
    input  erm_cmd_t  sq_seq_cmd,
    input  ring_id_t  sq_seq_ring,
    input  ring_idx_t sq_seq_head,
    output logic      seq_sq_result_valid,
    output ring_id_t  seq_sq_result_ring,
    output logic      seq_sq_result_taken,
    output npages_t   seq_sq_result_pages,

    // communicator table
    output logic            seq_comm_rd_valid,
    input  logic            comm_seq_rd_ready,
    output comm_id_t        seq_comm_rd_comm,
    input  logic            comm_seq_rsp_valid,
    input  erm_comm_rsp_t   comm_seq_rsp,
    output logic            seq_comm_admit_valid,
    output comm_id_t        seq_comm_admit_comm,
    output logic            seq_comm_commit_valid,
    input  logic            comm_seq_commit_ready,
    output erm_commit_req_t seq_comm_commit,
    input  logic            comm_seq_commit_done,
    input  commit_res_e     comm_seq_commit_res,
    input  logic            comm_all_destroy_valid,
    input  comm_id_t        comm_all_destroy_comm,

    // scratch pages
    output logic          seq_scr_alloc_valid,
    input  logic          scr_seq_alloc_ready,
    output erm_page_req_t seq_scr_alloc,
    input  npages_t       scr_seq_free_pages,

    // abort flag of every context
    input logic [N_CTX-1:0] ctx_abort,

    // resources
    input  logic                free_ctx_valid,
    input  ctx_id_t             free_ctx,
    input  logic     [N_CQ-1:0] imm_busy,
    output comm_id_t            early_comm,
    output gen_t                early_gen,
    output seq_t                early_seq,
    input  logic                early_hit,

    // context set-up
    output logic                         admit_valid,
    output ctx_id_t                      admit_ctx,
    output comm_id_t                     admit_comm,
    output gen_t                         admit_gen,
    output seq_t                         admit_seq,
    output cq_id_t                       admit_cq,
    output npages_t                      admit_pages,
    output logic                         admit_copy,
    output logic                         admit_fold_odd,
    output logic                         admit_fold_even,
    output logic                         admit_barrier,
    output logic                         admit_halving,
    output logic                         admit_tail,
    output logic                         admit_tail_wide,
    output logic        [           3:0] admit_steps,
    output logic        [           2:0] admit_block_log,
    output logic        [      PAIR_W:0] admit_buffers,
    output logic        [      PAIR_W:0] admit_hd_window,
    output chunk_t                       admit_last_chunk,
    output pkt_bytes_t                   admit_last_bytes,
    output logic        [           7:0] admit_buf_lines,
    output handle_t     [N_PARTNERS-1:0] admit_handles,
    output rank_t                        admit_rank,
    output rank_t                        admit_survivor,
    output logic                         admit_early_sends,
    output logic                         admit_give_upper,
    output logic        [     CHUNK_W:0] admit_hd_chunks,
    output chunk_code_e                  admit_chunk_code,
    output logic                         admit_early_abort,
    output dtype_e                       admit_dtype,
    output redop_e                       admit_op,
    output logic                         admit_ftz,
    output logic                         admit_narrow,
    output addr_t                        admit_src_addr,
    output addr_t                        admit_dst_addr,
    output logic        [          63:0] admit_user_tag,
    output ring_id_t                     admit_ring,
    output ring_idx_t                    admit_sq_head,
    output logic                         alloc_accept_valid,
    output ctx_id_t                      alloc_accept_ctx,
    output logic                         alloc_skip_valid,
    output logic                         seq_wd_start_valid,
    output ctx_id_t                      seq_wd_start_ctx,

    // completions at admission
    output logic     imm_valid,
    output cq_id_t   imm_cq,
    output erm_cpl_t imm_entry
);

  localparam int unsigned PAGE_SHIFT = 10;
  localparam int unsigned CLAIM_AGE_W = 8;
  localparam int unsigned BIG_LEN_W = LEN_W + 1;
  localparam int unsigned WIRE_LEN_W = LEN_W + 2;
  localparam npages_t PAGES_NEVER = '1;

  typedef enum logic [3:0] {
    AD_IDLE,
    AD_DECODE,
    AD_LOOKUP,
    AD_WAIT_RSP,
    AD_SIZE,
    AD_PLAN,
    AD_PLAN2,
    AD_DECIDE,
    AD_ALLOC,
    AD_COMMIT,
    AD_WAIT_COMMIT,
    AD_RESULT
  } admit_state_e;

  admit_state_e state_q;
  // reserved command fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  erm_cmd_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_id_t ring_q;
  ring_idx_t head_q;
  erm_comm_rsp_t rsp_q;
  logic destroyed_q;
  logic alloc_abort_q;

  // outcome
  logic result_taken_q;
  npages_t result_pages_q;
  status_e status_q;
  gen_t cpl_gen_q;
  logic imm_pending_q;

  // sizing
  logic [3:0] steps_q;
  nranks_t fold_ranks_q;
  logic [LEN_W-1:0] last_chunk_wide_q;
  pkt_bytes_t last_bytes_q;
  logic [4:0] buf_pages_q;
  logic [4:0] hd_pages_q;
  logic tail_q;
  logic tail_big_q;
  logic copy_q;
  logic fold_odd_q;
  logic fold_even_q;
  rank_t survivor_q;
  logic early_sends_q;
  logic [PAIR_W:0] buffers_q;
  npages_t pages_q;
  logic barrier;
  logic hd_select_q;
  logic halving_q;
  logic [PAIR_W:0] hd_buffers_q;
  logic [PAIR_W:0] hd_window_q;

  // claim of the oldest waiting ring head
  logic claim_valid_q;
  ring_id_t claim_ring_q;
  npages_t claim_pages_q;
  logic [CLAIM_AGE_W-1:0] claim_age_q;
  logic claim_holder;
  logic pages_ok;
  npages_t pages_next;
  logic give_upper_q;
  logic [CHUNK_W:0] hd_chunks_q;
  npages_t claim_pages_next;
  logic [NPAGES_W:0] pages_with_claim_q;

  logic cmd_fire;
  logic result_fire;
  logic destroy_now;
  logic too_many_chunks;
  logic too_many_chunks_q;
  logic [LEN_W-1:0] last_chunk_next;
  logic decide_invalid;
  logic decide_ready;
  logic decide_defer;

  assign cmd_fire = sq_seq_cmd_valid && seq_sq_cmd_ready;
  assign seq_sq_cmd_ready = (state_q == AD_IDLE);
  assign barrier = (cmd_q.opcode == OPC_BARRIER);

  // element size: MINLOC and MAXLOC lanes carry a value and an index
  function automatic logic [LEN_W-1:0] element_mask(dtype_e dtype, redop_e op);
    logic [4:0] bytes;
    unique case (dtype)
      DT_FP64, DT_INT64, DT_UINT64: bytes = 5'd8;
      DT_FP16, DT_BF16: bytes = 5'd2;
      DT_FP8_E4M3, DT_FP8_E5M2: bytes = 5'd1;
      default: bytes = 5'd4;
    endcase
    if ((op == OP_MINLOC) || (op == OP_MAXLOC)) begin
      bytes = bytes << 1;
    end
    return LEN_W'(bytes - 1'b1);
  endfunction

  // floor of log2 of the rank count
  function automatic logic [3:0] log2_floor(nranks_t value);
    logic [3:0] result;
    result = '0;
    for (int i = 0; i < NRANKS_W; i++) begin
      if (value[i]) begin
        result = 4'(i);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Sizing arithmetic, one register stage each
  // ---------------------------------------------------------------------------

  logic [4:0] chunk_shift;
  logic fp8;
  logic narrow;
  logic fp8_in_place;
  logic [WIRE_LEN_W-1:0] wire_length;
  logic [WIRE_LEN_W-1:0] len_minus_one;
  logic [WIRE_LEN_W-1:0] chunk_mask;
  logic [WIRE_LEN_W-1:0] buf_bytes_minus_one;
  logic [3:0] steps_next;
  logic [5:0] chunk_pages;
  nranks_t nranks;
  rank_t rank;
  logic [BIG_LEN_W-1:0] chunks;
  logic [BIG_LEN_W-1:0] twice_chunks;
  logic [BIG_LEN_W-1:0] window;
  logic [BIG_LEN_W-1:0] whole_chunks;
  logic [PAIR_W:0] buffers;
  logic [PAIR_W:0] tail_buffers;
  logic [PAIR_W:0] hd_buffers;
  logic [PAIR_W:0] hd_window;
  logic in_fold;
  rank_t survivor;
  nranks_t step0_partner;

  assign nranks = comm_seq_rsp.entry.nranks;
  // an invalid communicator counts chunks of 16 KiB, so the length check still comes first
  assign chunk_shift = 5'(PAGE_SHIFT) + (rsp_q.valid ? 5'(rsp_q.entry.chunk_code) : 5'(CHUNK_16K));

  // FP8 vectors are sized in FP32 bytes, four per source byte
  assign fp8 = is_fp8(cmd_q.dtype);
  assign narrow = fp8 && cmd_q.reserved_flags[CMD_FLAG_NARROW-1];
  assign fp8_in_place = fp8 && !narrow && (cmd_q.dst_addr == cmd_q.src_addr);
  assign wire_length = fp8 ? {cmd_q.length, 2'b00} : WIRE_LEN_W'(cmd_q.length);
  assign len_minus_one = wire_length - 1'b1;
  assign chunk_mask = (WIRE_LEN_W'(1) << chunk_shift) - 1'b1;
  assign buf_bytes_minus_one = (len_minus_one < chunk_mask) ? len_minus_one : chunk_mask;
  assign steps_next = log2_floor(nranks);
  assign chunk_pages = 6'(1) << (chunk_shift - 5'(PAGE_SHIFT));

  assign rank = rsp_q.entry.rank;
  assign in_fold = (nranks_t'(rank) < fold_ranks_q);
  assign survivor = in_fold ? (rank >> 1) : rank_t'(nranks_t'(rank) - (fold_ranks_q >> 1));

  // survivor index of the halving step-0 partner, a fold survivor when below r
  assign step0_partner = nranks_t'(survivor_q) ^ (nranks_t'(1) << (steps_q - 4'd1));
  assign chunks = BIG_LEN_W'(last_chunk_wide_q) + 1'b1;
  assign twice_chunks = chunks << 1;
  assign window = BIG_LEN_W'(rsp_q.entry.window);
  assign whole_chunks = chunks - BIG_LEN_W'(tail_q);

  // A halving-doubling chunk takes one buffer and the trailing chunk two of
  // its own size, which are two half-chunk buffers each above C / 2.
  always_comb begin
    if (!tail_q) begin
      tail_buffers = '0;
    end else if (fold_even_q || !tail_big_q) begin
      tail_buffers = (PAIR_W + 1)'(2);
    end else begin
      tail_buffers = (PAIR_W + 1)'(4);
    end
    hd_window  = (PAIR_W + 1)'((window < whole_chunks) ? window : whole_chunks);
    hd_buffers = hd_window;
    if (hd_buffers < tail_buffers) begin
      hd_buffers = tail_buffers;
    end
  end

  always_comb begin
    if (copy_q) begin
      buffers = (PAIR_W + 1)'((window < chunks) ? window : chunks);
    end else if (halving_q) begin
      buffers = hd_buffers_q;
    end else begin
      buffers = (PAIR_W + 1)'((window < twice_chunks) ? window : twice_chunks);
    end
  end

  // decision on a sized collective
  assign destroy_now = comm_all_destroy_valid && (comm_all_destroy_comm == cmd_q.comm);
  assign too_many_chunks = too_many_chunks_q;
  assign decide_invalid = !rsp_q.valid || destroyed_q || destroy_now;
  assign decide_ready = free_ctx_valid && pages_ok;
  assign decide_defer = (state_q == AD_DECIDE) && !decide_invalid && !too_many_chunks &&
      !decide_ready;

  assign claim_holder = claim_valid_q && (claim_ring_q == ring_q);
  assign pages_ok = (scr_seq_free_pages >= pages_q) &&
      (!claim_valid_q || claim_holder ||
       ({1'b0, scr_seq_free_pages} >= pages_with_claim_q));

  // ---------------------------------------------------------------------------
  // Command flow
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AD_IDLE;
      destroyed_q <= 1'b0;
      result_taken_q <= 1'b0;
      result_pages_q <= '0;
      status_q <= ST_OK;
      cpl_gen_q <= '0;
      imm_pending_q <= 1'b0;
    end else begin
      if (comm_all_destroy_valid && (comm_all_destroy_comm == cmd_q.comm) &&
          (state_q != AD_IDLE)) begin
        destroyed_q <= 1'b1;
      end

      unique case (state_q)
        AD_IDLE: begin
          if (cmd_fire) begin
            state_q <= AD_DECODE;
            destroyed_q <= 1'b0;
            imm_pending_q <= 1'b0;
            cpl_gen_q <= '0;
          end
        end

        AD_DECODE: begin
          state_q <= AD_RESULT;
          result_taken_q <= 1'b1;
          result_pages_q <= '0;
          status_q <= ST_OK;
          unique case (cmd_q.opcode)
            OPC_NOP: begin
              imm_pending_q <= 1'b1;
            end
            OPC_ALLREDUCE: begin
              if (!build_supports(cmd_q.dtype, cmd_q.op)) begin
                status_q <= ST_UNSUPPORTED;
                imm_pending_q <= 1'b1;
              end else if ((cmd_q.length == '0) || ((cmd_q.length & element_mask(
                      cmd_q.dtype, cmd_q.op
                  )) != '0) || fp8_in_place) begin
                status_q <= ST_BAD_COMMAND;
                imm_pending_q <= 1'b1;
              end else begin
                state_q <= AD_LOOKUP;
              end
            end
            OPC_BARRIER: begin
              state_q <= AD_LOOKUP;
            end
            OPC_COMMIT: begin
              state_q <= AD_COMMIT;
            end
            default: begin
              status_q <= ST_BAD_COMMAND;
              imm_pending_q <= 1'b1;
            end
          endcase
        end

        AD_LOOKUP: begin
          if (comm_seq_rd_ready) begin
            state_q <= AD_WAIT_RSP;
          end
        end

        AD_WAIT_RSP: begin
          if (comm_seq_rsp_valid) begin
            state_q <= AD_SIZE;
          end
        end

        AD_SIZE: begin
          state_q <= AD_PLAN;
        end

        AD_PLAN: begin
          state_q <= AD_PLAN2;
        end

        AD_PLAN2: begin
          state_q <= AD_DECIDE;
        end

        AD_DECIDE: begin
          if (too_many_chunks) begin
            state_q <= AD_RESULT;
            result_taken_q <= 1'b1;
            status_q <= ST_BAD_COMMAND;
            imm_pending_q <= 1'b1;
          end else if (decide_invalid) begin
            state_q <= AD_RESULT;
            result_taken_q <= 1'b1;
            status_q <= ST_INVALID_COMM;
            imm_pending_q <= 1'b1;
          end else if (decide_ready) begin
            state_q <= AD_ALLOC;
            result_taken_q <= 1'b1;
          end else begin
            state_q <= AD_RESULT;
            result_taken_q <= 1'b0;
            result_pages_q <= (claim_valid_q && !claim_holder) ?
                ((pages_with_claim_q > (NPAGES_W + 1)'(PAGES_NEVER)) ? PAGES_NEVER :
                 npages_t'(pages_with_claim_q)) : pages_q;
          end
        end

        AD_ALLOC: begin
          if (alloc_abort_q || scr_seq_alloc_ready) begin
            state_q <= AD_IDLE;
          end
        end

        AD_COMMIT: begin
          if (imm_busy[cmd_q.cq]) begin
            // no room for the completion: try again later
            state_q <= AD_RESULT;
            result_taken_q <= 1'b0;
            result_pages_q <= PAGES_NEVER;
          end else if (comm_seq_commit_ready) begin
            state_q <= AD_WAIT_COMMIT;
          end
        end

        AD_WAIT_COMMIT: begin
          if (comm_seq_commit_done) begin
            state_q <= AD_RESULT;
            result_taken_q <= 1'b1;
            imm_pending_q <= 1'b1;
            cpl_gen_q <= comm_seq_rsp.valid ? comm_seq_rsp.gen : '0;
            unique case (comm_seq_commit_res)
              COMMIT_OK: begin
                status_q  <= ST_OK;
                cpl_gen_q <= cmd_q.new_gen;
              end
              COMMIT_BUSY: begin
                status_q <= ST_GEN_BUSY;
              end
              COMMIT_WAIT: begin
                // blocked by a drain: the ring retries after its back-off
                result_taken_q <= 1'b0;
                result_pages_q <= PAGES_NEVER;
                imm_pending_q  <= 1'b0;
              end
              default: begin
                status_q <= comm_seq_rsp.valid ? ST_BAD_COMMAND : ST_INVALID_COMM;
              end
            endcase
          end
        end

        AD_RESULT: begin
          state_q <= AD_IDLE;
        end

        default: begin
          state_q <= AD_IDLE;
        end
      endcase

      // a completion with no free slot for its queue is deferred instead
      if ((state_q == AD_RESULT) && imm_pending_q && imm_busy[cmd_q.cq]) begin
        imm_pending_q <= 1'b0;
      end
    end
  end

  // command and lookup registers
  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      cmd_q  <= sq_seq_cmd;
      ring_q <= sq_seq_ring;
      head_q <= sq_seq_head;
    end
    if ((state_q == AD_WAIT_RSP) && comm_seq_rsp_valid) begin
      rsp_q <= comm_seq_rsp;
      steps_q <= steps_next;
      fold_ranks_q <= (nranks - (nranks_t'(1) << steps_next)) << 1;
    end
    // A chunk runs halving-doubling when it is whole and splits into p'
    // blocks of whole lines, which is C >= 128 p'.
    if (state_q == AD_SIZE) begin
      last_chunk_wide_q <= last_chunk_next;
      too_many_chunks_q <= (last_chunk_next[LEN_W-1:CHUNK_W] != '0);
      last_bytes_q <= barrier ? '0 : pkt_bytes_t'((len_minus_one & chunk_mask) + 1'b1);
      buf_pages_q <= barrier ? 5'd1 : 5'((buf_bytes_minus_one >> PAGE_SHIFT) + 1'b1);
      hd_pages_q <= (in_fold && !rank[0]) ? 5'(chunk_pages) :
          ((chunk_pages == 6'd1) ? 5'd1 : 5'(chunk_pages >> 1));
      tail_q <= !barrier && ((len_minus_one & chunk_mask) != chunk_mask);
      tail_big_q <= ((len_minus_one & chunk_mask) > (chunk_mask >> 1));
      copy_q <= (rsp_q.entry.nranks == nranks_t'(1));
      hd_select_q <= !barrier && (wire_length > WIRE_LEN_W'(rsp_q.entry.hd_threshold)) &&
          (steps_q != '0) && ((5'(steps_q) + 5'd7) <= chunk_shift) && (len_minus_one >= chunk_mask);
      fold_odd_q <= in_fold && rank[0];
      fold_even_q <= in_fold && !rank[0];
      survivor_q <= survivor;
    end
    if (state_q == AD_PLAN) begin
      halving_q <= hd_select_q && !fold_odd_q;
      hd_buffers_q <= hd_buffers;
      hd_window_q <= hd_window;
      early_sends_q <= hd_select_q && !fold_odd_q && !fold_even_q &&
          (step0_partner >= (fold_ranks_q >> 1));
    end
    // The match pipeline's copy takes these two at the admit strobe, straight
    // from flops, so they are formed here a cycle before the decision.
    if (state_q == AD_PLAN2) begin
      buffers_q    <= buffers;
      pages_q      <= pages_next;
      give_upper_q <= (nranks_t'(survivor_q) & (nranks_t'(1) << (steps_q - 4'd1))) == '0;
      hd_chunks_q  <= hd_select_q ? (CHUNK_W + 1)'(whole_chunks) : '0;
    end
  end

  assign last_chunk_next = barrier ? '0 : LEN_W'(len_minus_one >> chunk_shift);
  assign pages_next = (state_q == AD_PLAN2) ?
      NPAGES_W'(buffers) * NPAGES_W'(halving_q ? hd_pages_q : buf_pages_q) : pages_q;

  // The sum of a command's pages and the claim's is kept in a register of its
  // own from the next values of both, so the admit strobe starts with the
  // compare against the scratch's free count.
  assign claim_pages_next = (decide_defer && !claim_valid_q) ? pages_q : claim_pages_q;

  always_ff @(posedge clk) begin
    pages_with_claim_q <= {1'b0, pages_next} + {1'b0, claim_pages_next};
  end

  // ---------------------------------------------------------------------------
  // Page claim
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= 1'b0;
      claim_ring_q  <= '0;
      claim_pages_q <= '0;
      claim_age_q   <= '0;
    end else begin
      if (cmd_fire && claim_valid_q && (sq_seq_ring == claim_ring_q)) begin
        claim_age_q <= '0;
      end else if (claim_valid_q && free_ctx_valid) begin
        claim_age_q <= claim_age_q + 1'b1;
      end

      // The holder is offered again at least every 64 cycles while it waits
      // and a context is free, so a claim that ages out belongs to a ring that
      // stopped offering. Without a free context the rings do not offer, and
      // the claim does not age.
      if (claim_valid_q && (claim_age_q == '1)) begin
        claim_valid_q <= 1'b0;
      end else if (result_fire && seq_sq_result_taken && claim_holder) begin
        claim_valid_q <= 1'b0;
      end else if (decide_defer && !claim_valid_q) begin
        claim_valid_q <= 1'b1;
        claim_ring_q  <= ring_q;
        claim_pages_q <= pages_q;
        claim_age_q   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign seq_comm_rd_valid = (state_q == AD_LOOKUP);
  assign seq_comm_rd_comm = cmd_q.comm;
  assign seq_comm_commit_valid = (state_q == AD_COMMIT) && !imm_busy[cmd_q.cq];
  assign seq_comm_commit = '{comm: cmd_q.comm, new_gen: cmd_q.new_gen};

  assign early_comm = cmd_q.comm;
  assign early_gen = rsp_q.gen;
  assign early_seq = rsp_q.next_seq;

  // The admit strobe and the context key rise in the same cycle, ahead of the
  // sequence number in the receive copy, so no packet of the new collective
  // is taken for a finished one.
  assign admit_valid = (state_q == AD_DECIDE) && !decide_invalid && !too_many_chunks &&
      decide_ready;
  assign admit_ctx = free_ctx;
  assign admit_comm = cmd_q.comm;
  assign admit_gen = rsp_q.gen;
  assign admit_seq = rsp_q.next_seq;
  assign admit_cq = cmd_q.cq;
  assign admit_pages = pages_q;
  assign admit_copy = copy_q;
  assign admit_fold_odd = fold_odd_q;
  assign admit_fold_even = fold_even_q;
  assign admit_barrier = barrier;
  assign admit_halving = halving_q;
  assign admit_tail = tail_q;
  assign admit_tail_wide = halving_q && !fold_even_q && tail_big_q;
  assign admit_steps = steps_q;
  assign admit_block_log = 3'(chunk_shift - 5'(PAGE_SHIFT) + 5'd3 - 5'(steps_q));
  assign admit_buffers = buffers_q;
  assign admit_hd_window = hd_window_q;
  assign admit_last_chunk = chunk_t'(last_chunk_wide_q);
  assign admit_last_bytes = last_bytes_q;
  assign admit_buf_lines = 8'(halving_q ? hd_pages_q : buf_pages_q) << PAGE_OFF_W;
  assign admit_handles = rsp_q.entry.handles;
  assign admit_rank = rsp_q.entry.rank;
  assign admit_survivor = survivor_q;
  assign admit_early_sends = early_sends_q;
  assign admit_give_upper = give_upper_q;
  assign admit_hd_chunks = hd_chunks_q;
  assign admit_chunk_code = rsp_q.entry.chunk_code;
  assign admit_early_abort = early_hit;
  // a barrier carries no data, so its headers show datatype, operation and flags as 0
  assign admit_dtype = barrier ? DT_FP64 : cmd_q.dtype;
  assign admit_op = barrier ? OP_SUM : cmd_q.op;
  assign admit_ftz = barrier ? 1'b0 : cmd_q.ftz;
  assign admit_narrow = !barrier && narrow;
  assign admit_src_addr = cmd_q.src_addr;
  assign admit_dst_addr = cmd_q.dst_addr;
  assign admit_user_tag = cmd_q.user_tag;
  assign admit_ring = ring_q;
  assign admit_sq_head = head_q;

  assign seq_comm_admit_valid = admit_valid;
  assign seq_comm_admit_comm = cmd_q.comm;
  assign seq_wd_start_valid = admit_valid;
  assign seq_wd_start_ctx = free_ctx;

  // pages of the admitted context, held until the scratch manager takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_accept_ctx <= '0;
    end else if (admit_valid) begin
      alloc_accept_ctx <= free_ctx;
    end
  end

  // A request whose context aborts while it waits is withdrawn, and the context goes on with no
  // pages, so its kill does not wait for the scratch manager's jobs ahead. The flag comes from a
  // register, and a request taken in the cycle the abort shows is stopped by the scratch manager.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_abort_q <= 1'b0;
    end else if (admit_valid) begin
      alloc_abort_q <= admit_early_abort;
    end else if (state_q == AD_ALLOC) begin
      alloc_abort_q <= alloc_abort_q || ctx_abort[alloc_accept_ctx];
    end
  end

  assign seq_scr_alloc_valid = (state_q == AD_ALLOC) && !alloc_abort_q;
  assign seq_scr_alloc = '{ctx: alloc_accept_ctx, pages: pages_q};
  assign alloc_accept_valid = seq_scr_alloc_valid && scr_seq_alloc_ready;
  assign alloc_skip_valid = (state_q == AD_ALLOC) && alloc_abort_q;

  // result to the ring and completion at admission
  assign result_fire = seq_sq_result_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sq_result_valid <= 1'b0;
      seq_sq_result_ring  <= '0;
      seq_sq_result_taken <= 1'b0;
      seq_sq_result_pages <= '0;
    end else begin
      seq_sq_result_valid <= ((state_q == AD_RESULT) || (admit_valid));
      seq_sq_result_ring <= ring_q;
      seq_sq_result_taken <= admit_valid ||
          (result_taken_q && !(imm_pending_q && imm_busy[cmd_q.cq]));
      seq_sq_result_pages <= (imm_pending_q && imm_busy[cmd_q.cq]) ? PAGES_NEVER : result_pages_q;
    end
  end

  assign imm_valid = (state_q == AD_RESULT) && imm_pending_q && !imm_busy[cmd_q.cq];
  assign imm_cq = cmd_q.cq;
  assign imm_entry = '{
          phase: 1'b0,
          reserved_phase: '0,
          reserved_ring: '0,
          ring: ring_q,
          sq_head: head_q,
          gen: cpl_gen_q,
          status: status_q,
          seq: '0,
          user_tag: cmd_q.user_tag
      };

endmodule
