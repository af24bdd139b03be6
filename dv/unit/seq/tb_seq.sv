// Unit test of the collective sequencer with the communicator table and models of its neighbours
module tb_seq;
  import erm_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned N_TEST_COMM = 128;
  localparam logic [31:0] NO_HD = 32'hFFFF_FFFF;

  // communicators of the directed phases
  localparam int CLAIM_BIG_COMM = 100;
  localparam int CLAIM_SMALL_COMM = 101;
  localparam int DESTROY_COMM = 102;
  localparam int WATCHDOG_COMM = 103;
  localparam int PEER_COMM = 104;
  localparam int MISMATCH_COMM = 105;
  localparam int EARLY_COMM = 106;
  localparam int TURN_COMM = 107;
  localparam int MASS_COMM = 108;
  localparam int HOST_ERR_COMM = 109;
  localparam int ALLOC_COMM = 110;
  localparam int STALL_COMM = 111;
  localparam int LATE_COMM = 112;
  localparam int LATE_RUN_COMM = 113;
  localparam int EARLY_FLOOD_COMM = 120;
  localparam int EARLY_FLOOD_MAX = 20000;
  localparam int EARLY_MEETS = 4;
  localparam int EARLY_ENTRIES = 8;
  localparam int LATE_FLOOD_MAX = 200000;
  localparam int LATE_MEETS = 12;
  localparam int STORM_PER_CPL = 4;
  localparam int unsigned COLLECTIVES = 3;
  localparam logic [63:0] SRC_BASE = 64'h0000_1000_0000_0000;
  localparam logic [63:0] DST_BASE = 64'h0000_2000_0000_0000;

  logic clk;
  logic rst_n;
  erm_ctl_t regs_all_ctl;

  // sequencer ports
  logic sq_seq_cmd_valid;
  logic seq_sq_cmd_ready;
  erm_cmd_t sq_seq_cmd;
  ring_id_t sq_seq_ring;
  ring_idx_t sq_seq_head;
  logic seq_sq_result_valid;
  ring_id_t seq_sq_result_ring;
  logic seq_sq_result_taken;
  npages_t seq_sq_result_pages;
  npages_t seq_sq_free_pages;
  logic seq_sq_ctx_avail;
  logic seq_comm_rd_valid;
  logic comm_seq_rd_ready;
  comm_id_t seq_comm_rd_comm;
  logic comm_seq_rsp_valid;
  erm_comm_rsp_t comm_seq_rsp;
  logic seq_comm_admit_valid;
  comm_id_t seq_comm_admit_comm;
  logic seq_comm_commit_valid;
  logic comm_seq_commit_ready;
  erm_commit_req_t seq_comm_commit;
  logic comm_seq_commit_done;
  commit_res_e comm_seq_commit_res;
  logic seq_comm_release_valid;
  comm_id_t seq_comm_release_comm;
  gen_t seq_comm_release_gen;
  logic comm_all_destroy_valid;
  comm_id_t comm_all_destroy_comm;
  // the pool's commit event has no listener here
  /* verilator lint_off UNUSEDSIGNAL */
  logic comm_uxp_commit_valid;
  comm_id_t comm_uxp_commit_comm;
  gen_t comm_uxp_commit_gen;
  // retired pool users go to the matcher, which this test leaves out
  logic comm_uxp_retired_valid;
  comm_id_t comm_uxp_retired_comm;
  gen_t comm_uxp_retired_gen;
  logic comm_uxp_retired_gone;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seq_scr_alloc_valid;
  logic scr_seq_alloc_ready;
  erm_page_req_t seq_scr_alloc;
  logic scr_seq_alloc_done;
  npages_t scr_seq_alloc_pages;
  logic seq_scr_free_valid;
  logic scr_seq_free_ready;
  erm_page_req_t seq_scr_free;
  logic scr_seq_free_done;
  npages_t scr_seq_free_pages;
  logic seq_dma_load_valid;
  logic dma_seq_load_ready;
  erm_load_req_t seq_dma_load;
  logic dma_seq_load_done_valid;
  erm_dma_done_t dma_seq_load_done;
  logic seq_dma_wb_valid;
  logic dma_seq_wb_ready;
  erm_wb_req_t seq_dma_wb;
  logic dma_seq_wb_done_valid;
  erm_dma_done_t dma_seq_wb_done;
  logic seq_uxp_post_valid;
  logic uxp_seq_post_ready;
  erm_post_t seq_uxp_post;
  // the early flag is the match pipeline's business
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_uxp_post_early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic uxp_seq_early_room;
  logic seq_uxp_snap_valid;
  erm_early_snap_t seq_uxp_snap;
  logic uxp_seq_pair_done_valid;
  erm_dma_done_t uxp_seq_pair_done;
  logic seq_uxp_kill_valid;
  ctx_id_t seq_uxp_kill_ctx;
  logic uxp_seq_killed_valid;
  ctx_id_t uxp_seq_killed_ctx;
  erm_abort_t uxp_seq_abort;
  erm_abort_t dma_seq_abort;
  logic seq_tx_ctl_valid;
  logic tx_seq_ctl_ready;
  erm_ctl_pkt_t seq_tx_ctl;
  erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys;
  erm_peer_abort_t rx_seq_abort;
  logic seq_cq_cpl_valid;
  erm_cpl_req_t seq_cq_cpl;
  logic [N_CQ-1:0] cq_seq_ready;
  logic seq_wd_start_valid;
  ctx_id_t seq_wd_start_ctx;
  logic seq_wd_stop_valid;
  ctx_id_t seq_wd_stop_ctx;
  logic seq_wd_progress_valid;
  ctx_id_t seq_wd_progress_ctx;
  logic wd_seq_expire_valid;
  ctx_id_t wd_seq_expire_ctx;
  logic seq_wd_expire_ready;
  erm_cnt_evt_t seq_cnt_evt;
  logic seq_regs_idle;
  logic [CTX_W:0] seq_regs_live_count;
  logic [N_CTX-1:0] dma_seq_ctx_busy;
  logic [N_CTX-1:0] dma_seq_ctx_dead = '0;
  logic [N_CTX-1:0] tx_seq_ctx_dead = '0;

  // communicator table ports
  logic regs_comm_cmd_valid;
  logic comm_regs_cmd_ready;
  erm_comm_cmd_t regs_comm_cmd;
  logic comm_regs_cmd_done;
  logic comm_cnt_clear_valid;
  comm_id_t comm_cnt_clear_comm;
  logic uxp_comm_user_valid;
  logic uxp_comm_user_inc;
  comm_id_t uxp_comm_user_comm;
  gen_t uxp_comm_user_gen;
  logic rx_comm_rd_valid;
  comm_id_t rx_comm_rd_comm;
  erm_comm_rx_t comm_rx_rsp;

  erm_coll_seq u_dut (.*);
  erm_comm_table u_comm (.*);

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int errors;
  int checks;

  // context completions and their counter events
  int cnt_completions = 0;
  int cnt_aborts = 0;
  int ctx_ok_cpls = 0;
  int ctx_abort_cpls = 0;
  int late_sent = 0;
  int late_meets = 0;

  function automatic void check(bit cond, string what);
    checks++;
    if (!cond) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test communicators and the schedule of the algorithm rules
  // ---------------------------------------------------------------------------

  int comm_p[N_TEST_COMM];
  int comm_rank[N_TEST_COMM];
  int comm_window[N_TEST_COMM];
  int comm_code[N_TEST_COMM];
  logic [31:0] comm_thr[N_TEST_COMM];
  int expected_seq[N_TEST_COMM];

  function automatic int pow2_floor(int p);
    automatic int v = 1;
    while (v * 2 <= p) v *= 2;
    return v;
  endfunction

  function automatic int log2_of(int v);
    automatic int k = 0;
    while ((1 << (k + 1)) <= v) k++;
    return k;
  endfunction

  // ranks whose inputs a survivor holds before doubling step k
  function automatic int partial(int p, int s, int k);
    automatic int pp = pow2_floor(p);
    automatic int r = p - pp;
    automatic int base = s & ~((1 << k) - 1);
    automatic int mask = 0;
    for (int t = base; t < base + (1 << k); t++) begin
      if (t < r) mask |= (3 << (2 * t));
      else mask |= (1 << (t + r));
    end
    return mask;
  endfunction

  function automatic int survivor_of(int p, int rank);
    automatic int r = p - pow2_floor(p);
    return (rank < 2 * r) ? rank / 2 : rank - r;
  endfunction

  function automatic handle_t handle_for(int comm, int slot);
    return handle_t'(16'h1000 + comm * 16 + slot);
  endfunction

  // ranks of a survivor: itself, or the even fold rank and its odd partner
  function automatic int survivor_ranks(int p, int t);
    automatic int r = p - pow2_floor(p);
    return (t < r) ? (3 << (2 * t)) : (1 << (t + r));
  endfunction

  // Ranks in a survivor's kept range before halving step k: every survivor
  // that agrees with it in the low log2(p') - k bits.
  function automatic int hd_partial(int p, int s, int k);
    automatic int pp = pow2_floor(p);
    automatic int low = (pp >> k) - 1;
    automatic int mask = 0;
    for (int t = 0; t < pp; t++) if ((t & low) == (s & low)) mask |= survivor_ranks(p, t);
    return mask;
  endfunction

  // The algorithm rule: whole chunks run halving-doubling above the threshold
  // when a chunk splits into p' blocks of whole lines, and at least one chunk is whole.
  function automatic bit uses_hd(int comm, int len, bit barrier);
    automatic int pp = pow2_floor(comm_p[comm]);
    automatic int cb = 1024 << comm_code[comm];
    return !barrier && (longint'(len) > longint'(comm_thr[comm])) && (pp >= 2) &&
        (cb >= 128 * pp) && (len >= cb);
  endfunction

  // ---------------------------------------------------------------------------
  // Scratch model: symbolic buffer contents
  // ---------------------------------------------------------------------------

  // A buffer of a recursive-doubling chunk is tracked at its first line, a
  // halving-doubling chunk line by line, with the line's place in its chunk.
  typedef struct {
    int chunk;
    int line;
    int mask;
  } content_t;

  content_t buffer[int];  // key: ctx * 4096 + vline
  int pages_used;
  int ctx_pages[N_CTX];
  int ctx_comm[N_CTX];
  int ctx_bytes_done[N_CTX];
  int ctx_chunks[N_CTX];
  int ctx_len[N_CTX];
  int ctx_open[N_CTX];
  int post_index[int];  // key: ctx * 65536 + chunk
  bit ctx_killed[N_CTX];
  bit ctx_killed_back[N_CTX];
  int aborts_sent[N_CTX];

  function automatic int buffer_key(ctx_id_t ctx, vline_t vline);
    return int'(ctx) * 4096 + int'(vline);
  endfunction

  function automatic int chunk_bytes(int comm, int chunk, int len, bit barrier);
    automatic int cb = 1024 << comm_code[comm];
    if (barrier) return 0;
    if ((chunk + 1) * cb <= len) return cb;
    return len - chunk * cb;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected pairs of every collective, from the algorithm rules
  // ---------------------------------------------------------------------------

  int sched_left[N_CTX][string];
  bit ctx_hd[N_CTX];
  int ctx_full[N_CTX];
  bit host_written[N_CTX][int];
  int hd_open[N_CTX];
  int max_hd_open;
  int early_posts;
  int mass_destroy_cycles;
  int mass_destroy_16;
  int storm_destroy_cycles;
  int storm_sent = 0;
  int storm_held = 0;
  int alloc_abort_cycles[4];
  int alloc_abort_pages[4];
  int hd_posts;

  function automatic string send_key(int step, int chunk, string src, int slot);
    return $sformatf("s%0d:%0d:%s:%0d", step, chunk, src, slot);
  endfunction

  function automatic string recv_key(int step, int chunk, string kind);
    return $sformatf("r%0d:%0d:%s", step, chunk, kind);
  endfunction

  function automatic void expect_pair(int ctx, string send, string recv);
    automatic string key = {send, "/", recv};
    if (sched_left[ctx].exists(key)) sched_left[ctx][key]++;
    else sched_left[ctx][key] = 1;
  endfunction

  // fold, doubling steps and post-fold of one chunk
  function automatic int expect_chunk(int ctx, int comm, int c);
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int r = p - pow2_floor(p);
    automatic int steps = log2_of(pow2_floor(p));
    if (rank < 2 * r && rank % 2 == 1) begin
      expect_pair(ctx, send_key(STEP_FOLD, c, "HS", HANDLE_FOLD), recv_key(STEP_POSTFOLD, c, "H"));
      return 1;
    end
    if (rank < 2 * r) expect_pair(ctx, "-", recv_key(STEP_FOLD, c, "C"));
    for (int k = 0; k < steps; k++) begin
      expect_pair(ctx, send_key(1 + k, c, "SC", 1 + k), recv_key(1 + k, c, "C"));
    end
    if (rank < 2 * r) expect_pair(ctx, send_key(STEP_POSTFOLD, c, "SC", HANDLE_FOLD), "-");
    return steps + ((rank < 2 * r) ? 2 : 0);
  endfunction

  // Range of a halving-doubling step as (first line, lines) of the chunk: the
  // kept range (recv = 1) or the given-up one at halving step k, the own range
  // (recv = 0) or the partner's at allgather step k.
  function automatic void hd_range(int comm, int s, bit gather, int k, bit recv, output int line,
                                   output int lines);
    automatic int pp = pow2_floor(comm_p[comm]);
    automatic int steps = log2_of(pp);
    automatic int block = (8 << comm_code[comm]) / pp;
    int span;
    int first;
    s = s & (pp - 1);
    if (!gather) begin
      span  = pp >> (k + 1);
      first = s & ~(span - 1);
      if (!recv) first ^= span;
    end else begin
      span  = 1 << k;
      first = s & ~(span - 1);
      if (recv) first ^= span;
    end
    line  = first * block;
    lines = span * block;
  endfunction

  function automatic string range_key(int line, int lines);
    return $sformatf("@%0d+%0d", line, lines);
  endfunction

  // Halving-doubling inside chunk c: fold, halving steps, allgather steps and
  // post-fold, one packet each way per step. The step-0 send leaves at the
  // chunk's start, alone, when neither rank of the step is a fold survivor.
  function automatic int expect_hd_chunk(int ctx, int comm, int c);
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int pp = pow2_floor(p);
    automatic int r = p - pp;
    automatic int steps = log2_of(pp);
    automatic int s = survivor_of(p, rank);
    automatic bit even = (rank < 2 * r);
    automatic int pairs = 0;
    int sl;
    int sn;
    int rl;
    int rn;
    if (rank < 2 * r && rank % 2 == 1) return expect_chunk(ctx, comm, c);
    if (even) begin
      expect_pair(ctx, "-", recv_key(STEP_FOLD, c, "C"));
      pairs++;
    end
    for (int k = 0; k < steps; k++) begin
      hd_range(comm, s, 1'b0, k, 1'b0, sl, sn);
      hd_range(comm, s, 1'b0, k, 1'b1, rl, rn);
      if (k == 0 && !even && (s ^ (pp >> 1)) >= r) begin
        expect_pair(ctx, {send_key(1, c, "HE", steps), range_key(sl, sn)}, "-");
        expect_pair(ctx, "-", {recv_key(1, c, "C"), range_key(rl, rn)});
      end else begin
        expect_pair(
            ctx, {send_key(1 + k, c, (k == 0 && !even) ? "HS" : "SC", steps - k), range_key(sl, sn)
            }, {recv_key(1 + k, c, "C"), range_key(rl, rn)});
      end
      pairs++;
    end
    for (int k = 0; k < steps; k++) begin
      hd_range(comm, s, 1'b1, k, 1'b0, sl, sn);
      hd_range(comm, s, 1'b1, k, 1'b1, rl, rn);
      expect_pair(ctx, {send_key(33 + k, c, "SC", 1 + k), range_key(sl, sn)}, {
                  recv_key(33 + k, c, (k + 1 < steps || even) ? "S" : "H"), range_key(rl, rn)});
      pairs++;
    end
    if (even) begin
      expect_pair(ctx, send_key(STEP_POSTFOLD, c, "SC", HANDLE_FOLD), "-");
      pairs++;
    end
    return pairs;
  endfunction

  function automatic void expect_collective(int ctx, int comm, int len, bit barrier);
    automatic int p = comm_p[comm];
    automatic int cb = 1024 << comm_code[comm];
    automatic int chunks = barrier ? 1 : (len + cb - 1) / cb;
    sched_left[ctx].delete();
    host_written[ctx].delete();
    hd_open[ctx]  = 0;
    ctx_hd[ctx]   = uses_hd(comm, len, barrier);
    ctx_full[ctx] = ctx_hd[ctx] ? len / cb : 0;
    if (p == 1) return;
    for (int c = 0; c < ctx_full[ctx]; c++) void'(expect_hd_chunk(ctx, comm, c));
    for (int c = ctx_full[ctx]; c < chunks; c++) void'(expect_chunk(ctx, comm, c));
  endfunction

  // a halving-doubling pair names its ranges by line and line count
  function automatic string post_key(erm_post_t post, int comm, bit hd);
    string send;
    string recv;
    string src;
    automatic int cb = 1024 << comm_code[comm];
    send = "-";
    recv = "-";
    if (post.send.valid) begin
      if (post.send.src == SRC_SCRATCH) src = "SC";
      else if (post.send.early) src = "HE";
      else src = "HS";
      send = send_key(post.send.step, post.send.chunk, src,
                      int'(post.send.handle) - int'(handle_for(comm, 0)));
      if (hd && post.send.step != STEP_POSTFOLD) begin
        send = {send, range_key(send_line_of(post, comm), int'(post.send.bytes) / 128)};
      end
    end
    if (post.recv.valid) begin
      recv = recv_key(
          post.recv.step,
          post.recv.chunk,
          (post.recv.kind == RCV_COMBINE) ? "C" : (post.recv.kind == RCV_HOST) ? "H" :
          (post.recv.kind == RCV_STORE) ? "S" : "?"
      );
      if (hd && post.recv.step != STEP_FOLD) begin
        recv = {recv, range_key(recv_line_of(post, comm), int'(post.recv.bytes) / 128)};
      end
    end
    return {send, "/", recv};
  endfunction

  // Line of the chunk that a range starts at: from the host address, or from
  // its scratch line and the line where the chunk's load put line 0.
  int hd_origin[int];  // key: ctx * 65536 + chunk

  function automatic int send_line_of(erm_post_t post, int comm);
    automatic int cb = 1024 << comm_code[comm];
    automatic int key = int'(post.send.ctx) * 65536 + int'(post.send.chunk);
    if (post.send.src == SRC_HOST) begin
      return int'(post.send.src_addr - SRC_BASE - 64'(post.send.chunk) * 64'(cb)) / 128;
    end
    return hd_origin.exists(key) ? int'(post.send.src_vline) - hd_origin[key] : -1000;
  endfunction

  function automatic int recv_line_of(erm_post_t post, int comm);
    automatic int cb = 1024 << comm_code[comm];
    automatic int key = int'(post.recv.ctx) * 65536 + int'(post.recv.chunk);
    if (post.recv.kind == RCV_HOST) begin
      return int'(post.recv.dst_addr - DST_BASE - 64'(post.recv.chunk) * 64'(cb)) / 128;
    end
    return hd_origin.exists(key) ? int'(post.recv.result_vline) - hd_origin[key] : -1000;
  endfunction

  // a whole chunk of a survivor runs halving-doubling, any other chunk recursive doubling
  function automatic bit hd_chunk(int ctx, int chunk);
    automatic int comm = ctx_comm[ctx];
    automatic int p = comm_p[comm];
    automatic int r = p - pow2_floor(p);
    automatic int rank = comm_rank[comm];
    return ctx_hd[ctx] && (chunk < ctx_full[ctx]) && !(rank < 2 * r && rank % 2 == 1);
  endfunction

  function automatic bit holds(ctx_id_t ctx, vline_t vline, int chunk, int mask);
    automatic int key = buffer_key(ctx, vline);
    return buffer.exists(key) && buffer[key].chunk == chunk && buffer[key].mask == mask;
  endfunction

  // every line of a range holds the chunk's consecutive lines at one partial
  function automatic bit holds_range(ctx_id_t ctx, vline_t vline, int lines, int chunk, int line,
                                     int mask);
    for (int i = 0; i < lines; i++) begin
      automatic int key = buffer_key(ctx, vline + vline_t'(i));
      if (!buffer.exists(
              key
          ) || buffer[key].chunk != chunk || buffer[key].line != line + i ||
              buffer[key].mask != mask) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // buffer contents of a halving, allgather, fold or post-fold pair
  task automatic check_hd_post(erm_post_t post, int ctx, string where);
    automatic int comm = ctx_comm[ctx];
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int pp = pow2_floor(p);
    automatic int s = survivor_of(p, rank);
    automatic int all = (1 << p) - 1;
    automatic int chunk = post.recv.valid ? int'(post.recv.chunk) : int'(post.send.chunk);
    automatic int chunk_lines = 8 << comm_code[comm];
    automatic int send_lines = int'(post.send.bytes) / 128;
    automatic int recv_lines = int'(post.recv.bytes) / 128;
    hd_posts++;
    if (!post.recv.valid && post.send.early) begin
      early_posts++;
      check(post.send.step == STEP_DOUBLING_BASE && post.send.src == SRC_HOST, {
            where, ": early send at halving step 0 from host"});
    end else if (post.recv.valid && post.recv.step == STEP_FOLD) begin
      check(
          post.recv.local_left && post.recv.operand_vline == post.recv.result_vline && holds_range(
          post.recv.ctx, post.recv.operand_vline, chunk_lines, chunk, 0, 1 << rank), {
          where, ": fold combines in place into the loaded chunk"});
    end else if (post.recv.valid && post.recv.kind == RCV_COMBINE) begin
      automatic int k = int'(post.recv.step) - int'(STEP_DOUBLING_BASE);
      automatic int half = pp >> (k + 1);
      int line;
      int lines;
      hd_range(comm, s, 1'b0, k, 1'b1, line, lines);
      check(post.recv.local_left == ((s & half) == 0), {where, ": halving operand order"});
      check(post.recv.operand_vline == post.recv.result_vline, {where, ": halving in place"});
      check(holds_range(
            post.recv.ctx, post.recv.operand_vline, recv_lines, chunk, line, hd_partial(p, s, k)),
            $sformatf(
            "%s: halving step %0d combines into lines %0d to %0d at their partial",
            where,
            k,
            line,
            line + lines - 1
            ));
      if (post.send.src == SRC_SCRATCH) begin
        hd_range(comm, s, 1'b0, k, 1'b0, line, lines);
        check(holds_range(
              post.send.ctx, post.send.src_vline, send_lines, chunk, line, hd_partial(p, s, k)),
              $sformatf(
              "%s: halving step %0d sends lines %0d to %0d at their partial",
              where,
              k,
              line,
              line + lines - 1
              ));
      end
    end else if (post.recv.valid) begin
      automatic int k = int'(post.recv.step) - int'(STEP_ALLGATHER_BASE);
      int line;
      int lines;
      hd_range(comm, s, 1'b1, k, 1'b0, line, lines);
      check(post.send.src == SRC_SCRATCH && holds_range(
            post.send.ctx, post.send.src_vline, send_lines, chunk, line, all), {
            where, ": allgather sends its reduced range from scratch"});
      if (post.recv.kind == RCV_STORE) begin
        hd_range(comm, s, 1'b1, k, 1'b1, line, lines);
        check(recv_line_of(post, comm) == line, {where, ": allgather stores beside the own range"});
      end
    end else begin
      check(post.send.src == SRC_SCRATCH && post.send.step == STEP_POSTFOLD && holds_range(
            post.send.ctx, post.send.src_vline, chunk_lines, chunk, 0, all), {
            where, ": post-fold sends the whole reduced chunk"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Neighbour models
  // ---------------------------------------------------------------------------

  typedef struct {
    int due;
    erm_dma_done_t done;
    int kind;
  } pending_t;

  pending_t load_pend[$];
  pending_t wb_pend[$];
  pending_t pair_pend[$];
  erm_post_t pair_post[int];  // key: ctx * 32 + pair
  erm_wb_req_t wb_req[int];
  int cycle;
  int alloc_due[$];
  int free_due[$];
  int free_ctx_pend[$];
  int kill_due[$];
  int kill_ctx[$];
  bit ctx_barrier[N_CTX];
  int pending_pairs[N_CTX];
  int pending_dma[N_CTX];
  int dma_dropped;
  int max_latency;
  bit always_ready;
  bit post_stall;
  bit dead_head;
  int dead_posts;
  int kills_behind_posts;

  always @(posedge clk) cycle++;

  // Scratch manager: one allocation at a time maps one page a cycle. As in the free list, an
  // allocation ends without its next page once its context's key showed the abort in the cycle
  // before, gives the unmapped pages back and reports the pages it mapped in the next cycle.
  typedef struct {
    int ctx;
    int asked;
    int mapped;
  } alloc_job_t;

  alloc_job_t alloc_jobs[$];
  int alloc_done_pages[$];
  bit [N_CTX-1:0] aborting_q1;
  bit alloc_hold;
  int allocs_cut;
  int alloc_mapped[N_CTX];

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int returned = 0;
      if (alloc_jobs.size() != 0) begin
        if (alloc_jobs[0].mapped == alloc_jobs[0].asked || aborting_q1[alloc_jobs[0].ctx]) begin
          automatic alloc_job_t job = alloc_jobs.pop_front();
          returned = job.asked - job.mapped;
          pages_used -= returned;
          ctx_pages[job.ctx] = job.mapped;
          alloc_mapped[job.ctx] = job.mapped;
          if (returned != 0) allocs_cut++;
          alloc_due.push_back(cycle);
          alloc_done_pages.push_back(job.mapped);
        end else begin
          alloc_jobs[0].mapped++;
        end
      end
      for (int c = 0; c < N_CTX; c++) aborting_q1[c] = seq_rx_ctx_keys[c].aborting;
      if (seq_scr_alloc_valid && scr_seq_alloc_ready) begin
        check(int'(seq_scr_alloc.pages) <= int'(scr_seq_free_pages), "alloc above free pages");
        pages_used += int'(seq_scr_alloc.pages);
        alloc_jobs.push_back('{ctx: int'(seq_scr_alloc.ctx), asked: int'(seq_scr_alloc.pages),
                             mapped: 0});
      end
      if (returned != 0 || (seq_scr_alloc_valid && scr_seq_alloc_ready)) begin
        scr_seq_free_pages <= scr_seq_free_pages + npages_t'(returned) -
            ((seq_scr_alloc_valid && scr_seq_alloc_ready) ? seq_scr_alloc.pages : '0);
      end
      if (seq_scr_free_valid && scr_seq_free_ready) begin
        check(int'(seq_scr_free.pages) == ctx_pages[seq_scr_free.ctx], "free of other page count");
        check(pending_dma[seq_scr_free.ctx] == 0, "pages freed with loads or write-backs open");
        check(!u_dut.ctx_abort[seq_scr_free.ctx] || ctx_killed_back[seq_scr_free.ctx],
              "pages of an aborted context freed before the match pipeline let go");
        free_due.push_back(cycle + 2);
        free_ctx_pend.push_back(int'(seq_scr_free.pages));
      end
    end
  end

  always @(negedge clk) begin
    scr_seq_alloc_done <= 1'b0;
    scr_seq_free_done  <= 1'b0;
    if (alloc_due.size() != 0 && alloc_due[0] <= cycle) begin
      void'(alloc_due.pop_front());
      scr_seq_alloc_done  <= 1'b1;
      scr_seq_alloc_pages <= npages_t'(alloc_done_pages.pop_front());
    end
    if (free_due.size() != 0 && free_due[0] <= cycle) begin
      void'(free_due.pop_front());
      pages_used -= free_ctx_pend[0];
      scr_seq_free_pages <= scr_seq_free_pages + npages_t'(free_ctx_pend.pop_front());
      scr_seq_free_done  <= 1'b1;
    end
    scr_seq_alloc_ready <= !alloc_hold && (alloc_jobs.size() == 0) && ($urandom_range(0, 3) != 0);
    scr_seq_free_ready <= ($urandom_range(0, 3) != 0);
    dma_seq_load_ready <= ($urandom_range(0, 3) != 0);
    dma_seq_wb_ready <= ($urandom_range(0, 3) != 0);
    // A stall stands for live posts of other contexts ahead of the port. Without one, dead posts
    // are taken at once, as the match pipeline takes them.
    dead_head = seq_uxp_post_valid && post_dead(seq_uxp_post);
    uxp_seq_post_ready <= !post_stall && (always_ready || ($urandom_range(0, 4) != 0) || dead_head);
    uxp_seq_early_room <= always_ready || ($urandom_range(0, 7) != 0);
    tx_seq_ctl_ready <= always_ready || ($urandom_range(0, 2) != 0);
    for (int q = 0; q < N_CQ; q++) cq_seq_ready[q] <= always_ready || ($urandom_range(0, 5) != 0);
  end

  // ---------------------------------------------------------------------------
  // Turnaround and destroy measurements
  // ---------------------------------------------------------------------------

  int turn_ctx;
  bit turn_armed;
  time turn_done_at;
  int turn_min;
  int turn_max;
  int turn_count;
  time mass_destroy_at;
  time mass_dma_at;
  time mass_cpl_at;
  int mass_cpls;
  int mass_cnt_aborts;
  int mass_packets[int];

  // from a pair-done pulse of the context to its next post on the port
  always @(posedge clk) begin
    if (rst_n && turn_ctx >= 0) begin
      if (seq_uxp_post_valid && turn_armed && int'(seq_uxp_post.recv.ctx) == turn_ctx) begin
        automatic int cycles = int'(($time - turn_done_at) / 2);
        turn_count++;
        if (cycles < turn_min) turn_min = cycles;
        if (cycles > turn_max) turn_max = cycles;
        turn_armed = 1'b0;
      end
      if (uxp_seq_pair_done_valid && int'(uxp_seq_pair_done.ctx) == turn_ctx) begin
        turn_done_at = $time;
        turn_armed   = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && comm_all_destroy_valid && comm_all_destroy_comm == comm_id_t'(MASS_COMM)) begin
      mass_destroy_at = $time;
    end
    if (rst_n && dma_seq_load_done_valid && ctx_comm[dma_seq_load_done.ctx] == MASS_COMM) begin
      mass_dma_at = $time;
    end
    if (rst_n && dma_seq_wb_done_valid && ctx_comm[dma_seq_wb_done.ctx] == MASS_COMM) begin
      mass_dma_at = $time;
    end
    if (rst_n && seq_cq_cpl_valid && seq_cq_cpl.entry.user_tag[63:16] == 48'h4D41_5353) begin
      mass_cpls++;
      mass_cpl_at = $time;
    end
    if (rst_n && seq_cnt_evt.valid && seq_cnt_evt.comm == comm_id_t'(MASS_COMM) &&
        seq_cnt_evt.idx == CNT_ABORT) begin
      mass_cnt_aborts++;
    end
    if (rst_n && seq_tx_ctl_valid && tx_seq_ctl_ready &&
        seq_tx_ctl.hdr.comm == comm_id_t'(MASS_COMM)) begin
      if (mass_packets.exists(int'(seq_tx_ctl.hdr.seq))) mass_packets[int'(seq_tx_ctl.hdr.seq)]++;
      else mass_packets[int'(seq_tx_ctl.hdr.seq)] = 1;
    end
  end

  // the symbolic contents hold one bit per rank
  function automatic bit tracked(int comm);
    return comm_p[comm] <= 30;
  endfunction

  // expected content of what a post sends and combines
  task automatic check_post(erm_post_t post);
    automatic int ctx = (post.recv.valid) ? int'(post.recv.ctx) : int'(post.send.ctx);
    automatic int comm = ctx_comm[ctx];
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int pp = pow2_floor(p);
    automatic int r = p - pp;
    automatic int kmax = log2_of(pp);
    automatic int chunk = post.recv.valid ? int'(post.recv.chunk) : int'(post.send.chunk);
    automatic int idx = post_index.exists(ctx * 65536 + chunk) ? post_index[ctx*65536+chunk] : 0;
    automatic int s = survivor_of(p, rank);
    automatic logic [63:0] offset = 64'(chunk) * 64'(1024 << comm_code[comm]);
    automatic int cb = 1024 << comm_code[comm];
    automatic bit hd = hd_chunk(ctx, chunk);
    automatic string key = post_key(post, comm, hd);
    int k;
    string where;
    where = $sformatf("comm %0d (p %0d rank %0d) chunk %0d post %0d", comm, p, rank, chunk, idx);
    check(p > 1, {where, ": post for p = 1"});

    // Every pair of the schedule exactly once, with its host addresses and
    // sizes. A halving-doubling pair's ranges are part of its key.
    check(sched_left[ctx].exists(key) && sched_left[ctx][key] > 0, {
          where, ": pair ", key, " is not in the schedule"});
    if (sched_left[ctx].exists(key)) sched_left[ctx][key]--;
    if (post.send.valid && post.send.src == SRC_HOST && !hd) begin
      check(post.send.src_addr == SRC_BASE + 64'(post.send.chunk) * 64'(cb), {
            where, ": host send address"});
    end
    if (post.recv.valid && post.recv.kind == RCV_HOST && !hd) begin
      check(post.recv.dst_addr == DST_BASE + 64'(post.recv.chunk) * 64'(cb), {
            where, ": host receive address"});
    end
    if (post.send.valid) begin
      check((hd && post.send.step != STEP_POSTFOLD) || post.send.bytes == pkt_bytes_t'(chunk_bytes(
            comm, int'(post.send.chunk), ctx_len[ctx], ctx_barrier[ctx])), {where, ": send bytes"});
      check(post.send.src_rank == rank_t'(rank) && post.send.comm == comm_id_t'(comm), {
            where, ": send fields"});
      check(post.recv.valid || post.send.pair == post.send.chunk[PAIR_W-1:0], {
            where, ": pair index of a lone send"});
    end
    if (post.recv.valid) begin
      check((hd && post.recv.step != STEP_FOLD) || post.recv.bytes == pkt_bytes_t'(chunk_bytes(
            comm, int'(post.recv.chunk), ctx_len[ctx], ctx_barrier[ctx])), {where, ": receive bytes"
            });
      check(!post.send.valid || post.send.pair == post.recv.pair, {where, ": one pair index"});
    end
    if (!tracked(comm)) return;
    if (hd) begin
      check_hd_post(post, ctx, where);
      // a store never lands on lines that a pair in flight still sends from
      if (post.recv.valid && post.recv.kind == RCV_STORE) begin
        foreach (pair_post[open]) begin
          if (open / 32 == ctx && pair_post[open].send.valid &&
              pair_post[open].send.src == SRC_SCRATCH &&
              int'(post.recv.result_vline) < int'(pair_post[open].send.src_vline) +
                int'(pair_post[open].send.bytes) / 128 &&
              int'(pair_post[open].send.src_vline) < int'(post.recv.result_vline) +
                int'(post.recv.bytes) / 128) begin
            check(0, {where, ": allgather store over lines with a send in flight"});
          end
        end
      end
      return;
    end

    post_index[ctx*65536+chunk] = idx + 1;
    // a barrier loads nothing: its first buffer starts as the own contribution
    if (ctx_barrier[ctx] && idx == 0 && post.recv.valid && post.recv.kind == RCV_COMBINE) begin
      buffer[buffer_key(ctx, post.recv.operand_vline)] = '{chunk: chunk, line: 0, mask: 1 << rank};
    end
    if (rank < 2 * r && rank % 2 == 1) begin
      // odd fold rank: one pair, input from host, result to host
      check(idx == 0, {where, ": odd rank posts once per chunk"});
      check(
          post.send.valid && post.send.src == SRC_HOST && post.send.step == STEP_FOLD &&
            post.send.handle == handle_for(
          comm, HANDLE_FOLD) && post.send.src_addr == SRC_BASE + offset, {where, ": odd fold send"
          });
      check(
          post.recv.valid && post.recv.kind == RCV_HOST && post.recv.step == STEP_POSTFOLD &&
            post.recv.dst_addr == DST_BASE + offset,
          {where, ": odd post-fold receive"});
    end else begin
      k = (rank < 2 * r) ? idx - 1 : idx;
      if (rank < 2 * r && idx == 0) begin
        check(
            !post.send.valid && post.recv.valid && post.recv.kind == RCV_COMBINE &&
              post.recv.step == STEP_FOLD && post.recv.local_left,
            {where, ": fold receive"});
        check(buffer.exists(buffer_key(ctx, post.recv.operand_vline)) && buffer[buffer_key(
              ctx, post.recv.operand_vline)].mask == (1 << rank) && buffer[buffer_key(
              ctx, post.recv.operand_vline)].chunk == chunk, $sformatf(
              "%s: fold operand is the loaded chunk (vline %0d exists %0b mask %0h chunk %0d)",
              where,
              post.recv.operand_vline,
              buffer.exists(
                  buffer_key(ctx, post.recv.operand_vline)
              ),
              buffer[buffer_key(
                  ctx, post.recv.operand_vline
              )].mask,
              buffer[buffer_key(
                  ctx, post.recv.operand_vline
              )].chunk
              ));
      end else if (k < kmax) begin
        check(
            post.send.valid && post.send.src == SRC_SCRATCH &&
              post.send.step == STEP_DOUBLING_BASE + k &&
              post.send.handle == handle_for(
            comm, HANDLE_DOUBLING_BASE + k), {where, ": doubling send"});
        check(
            post.recv.valid && post.recv.kind == RCV_COMBINE &&
              post.recv.step == STEP_DOUBLING_BASE + k &&
              post.recv.local_left == (((s >> k) & 1) == 0),
            {where, ": doubling receive"});
        check(buffer.exists(buffer_key(ctx, post.send.src_vline)) && buffer[buffer_key(
              ctx, post.send.src_vline)].mask == partial(p, s, k) && buffer[buffer_key(
              ctx, post.send.src_vline)].chunk == chunk, {where, ": send source holds the partial"
              });
        check(post.recv.operand_vline == post.send.src_vline, {where, ": operand is the partial"});
        check(post.recv.result_vline != post.send.src_vline, {
              where, ": result into the other buffer"});
      end else begin
        check(
            rank < 2 * r && rank % 2 == 0 && post.send.valid && !post.recv.valid &&
              post.send.src == SRC_SCRATCH && post.send.step == STEP_POSTFOLD &&
              post.send.handle == handle_for(
            comm, HANDLE_FOLD), {where, ": post-fold send"});
        check(buffer.exists(buffer_key(ctx, post.send.src_vline)) && buffer[buffer_key(
              ctx, post.send.src_vline)].mask == (1 << p) - 1, {
              where, ": post-fold sends the result"});
      end
    end
    check(!post.send.valid || post.send.chunk == chunk_t'(chunk), {where, ": one chunk per pair"});
  endtask

  // match pipeline: accept posts, drop dead ones, answer pair done later, kill on request
  always @(posedge clk) begin
    if (rst_n && seq_uxp_post_valid && uxp_seq_post_ready && post_dead(seq_uxp_post)) begin
      dead_posts++;
    end else if (rst_n && seq_uxp_post_valid && uxp_seq_post_ready && seq_uxp_post.send.early) begin
      // an early send belongs to no pair and gets no done
      check(!ctx_killed[int'(seq_uxp_post.send.ctx)], "live early send after kill");
      check_post(seq_uxp_post);
    end else if (rst_n && seq_uxp_post_valid && uxp_seq_post_ready) begin
      int ctx;
      int pair;
      pending_t item;
      ctx  = seq_uxp_post.recv.valid ? int'(seq_uxp_post.recv.ctx) : int'(seq_uxp_post.send.ctx);
      pair = seq_uxp_post.recv.valid ? int'(seq_uxp_post.recv.pair) : int'(seq_uxp_post.send.pair);
      check(!ctx_killed[ctx], "live post after kill");
      check(!pair_post.exists(ctx * 32 + pair), "two pairs in flight on one pair index");
      foreach (pair_post[open]) begin
        if (open / 32 == ctx && pair_post[open].send.valid && seq_uxp_post.send.valid &&
            pair_post[open].send.chunk[PAIR_W-1:0] == seq_uxp_post.send.chunk[PAIR_W-1:0]) begin
          check(0, "two sends in flight on one chunk slot");
        end
        if (open / 32 == ctx && pair_post[open].recv.valid && seq_uxp_post.recv.valid &&
            pair_post[open].recv.chunk[PAIR_W-1:0] == seq_uxp_post.recv.chunk[PAIR_W-1:0]) begin
          check(0, "two receives in flight on one chunk slot");
        end
      end
      check_post(seq_uxp_post);
      pair_post[ctx*32+pair] = seq_uxp_post;
      pending_pairs[ctx]++;
      item.due  = cycle + $urandom_range(2, max_latency);
      item.done = '{ctx: ctx_id_t'(ctx), pair: pair_id_t'(pair)};
      item.kind = 0;
      pair_pend.push_back(item);
    end
    if (rst_n && seq_uxp_kill_valid) begin
      if (u_dut.post_hold[seq_uxp_kill_ctx]) kills_behind_posts++;
      ctx_killed[seq_uxp_kill_ctx] = 1'b1;
      // the match pipeline forgets every pair of a killed context
      for (int i = pair_pend.size() - 1; i >= 0; i--) begin
        if (pair_pend[i].done.ctx == seq_uxp_kill_ctx) begin
          pair_post.delete(int'(pair_pend[i].done.ctx) * 32 + int'(pair_pend[i].done.pair));
          pending_pairs[seq_uxp_kill_ctx]--;
          pair_pend.delete(i);
        end
      end
      kill_due.push_back(cycle + $urandom_range(2, 10));
      kill_ctx.push_back(int'(seq_uxp_kill_ctx));
    end
  end

  // data effects of a finished pair
  task automatic finish_pair(erm_dma_done_t done);
    automatic erm_post_t post = pair_post[int'(done.ctx)*32+int'(done.pair)];
    automatic int ctx = int'(done.ctx);
    automatic int comm = ctx_comm[ctx];
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int s = survivor_of(p, rank);
    int partner;
    int k;
    int chunk;
    int lines;
    bit hd;
    pair_post.delete(ctx * 32 + int'(done.pair));
    pending_pairs[ctx]--;
    if (post.send.valid && post.send.src == SRC_SCRATCH && tracked(comm)) begin
      check(buffer[buffer_key(done.ctx, post.send.src_vline)].chunk == int'(post.send.chunk),
            "send source overwritten before its pair finished");
    end
    chunk = post.recv.valid ? int'(post.recv.chunk) : int'(post.send.chunk);
    hd = hd_chunk(ctx, chunk);
    lines = hd ? (int'(post.recv.bytes) + 127) / 128 : 1;
    if (post.recv.valid && post.recv.kind == RCV_COMBINE && tracked(comm)) begin
      k = int'(post.recv.step) - int'(STEP_DOUBLING_BASE);
      if (post.recv.step == STEP_FOLD) partner = 1 << (rank + 1);
      else if (hd) partner = hd_partial(p, s ^ (pow2_floor(p) >> (k + 1)), k);
      else partner = partial(p, s ^ (1 << k), k);
      for (int i = 0; i < lines; i++) begin
        automatic content_t was = buffer[buffer_key(done.ctx, post.recv.operand_vline+vline_t'(i))];
        buffer[buffer_key(done.ctx, post.recv.result_vline+vline_t'(i))] = '{
            chunk: int'(post.recv.chunk), line: was.line, mask: was.mask | partner};
      end
    end
    if (post.recv.valid && post.recv.kind == RCV_HOST) begin
      ctx_bytes_done[ctx] += int'(post.recv.bytes);
      host_written[ctx][int'(post.recv.chunk)] = 1'b1;
    end
    if (post.recv.valid && post.recv.kind == RCV_STORE && tracked(comm)) begin
      automatic int first = recv_line_of(post, comm);
      for (int i = 0; i < lines; i++) begin
        buffer[buffer_key(done.ctx, post.recv.result_vline+vline_t'(i))] = '{
            chunk: int'(post.recv.chunk), line: first + i, mask: (1 << p) - 1};
      end
    end
  endtask

  always @(negedge clk) begin
    uxp_seq_pair_done_valid <= 1'b0;
    uxp_seq_killed_valid <= 1'b0;
    foreach (pair_pend[i]) begin
      if (pair_pend[i].due <= cycle) begin
        if (!ctx_killed[pair_pend[i].done.ctx]) begin
          uxp_seq_pair_done_valid <= 1'b1;
          uxp_seq_pair_done <= pair_pend[i].done;
          finish_pair(pair_pend[i].done);
        end else begin
          pair_post.delete(int'(pair_pend[i].done.ctx) * 32 + int'(pair_pend[i].done.pair));
          pending_pairs[pair_pend[i].done.ctx]--;
        end
        pair_pend.delete(i);
        break;
      end
    end
    if (kill_due.size() != 0 && kill_due[0] <= cycle) begin
      void'(kill_due.pop_front());
      uxp_seq_killed_valid <= 1'b1;
      ctx_killed_back[kill_ctx[0]] = 1'b1;
      uxp_seq_killed_ctx <= ctx_id_t'(kill_ctx.pop_front());
    end
  end

  // A request whose context aborts, or whose tag is not the slot's, is dead. It
  // is dropped at the port, and one already started finishes without a done event.
  function automatic bit dma_dead(ctx_id_t ctx, inc_t inc);
    return u_dut.ctx_abort[ctx] || (inc != seq_rx_ctx_keys[ctx].inc);
  endfunction

  // The match pipeline drops a post as dead by the same rule, from the keys.
  function automatic bit post_dead(erm_post_t post);
    return seq_rx_ctx_keys[post.send.ctx].aborting ||
        (post.send.inc != seq_rx_ctx_keys[post.send.ctx].inc);
  endfunction

  // Expected range of a halving-doubling load or write-back: the kept half on
  // a survivor that does not fold, the whole chunk on a fold survivor.
  function automatic void hd_half(int ctx, output int line, output int lines);
    automatic int comm = ctx_comm[ctx];
    automatic int pp = pow2_floor(comm_p[comm]);
    automatic int s = survivor_of(comm_p[comm], comm_rank[comm]);
    automatic bit even = comm_rank[comm] < 2 * (comm_p[comm] - pp);
    automatic int chunk_lines = 8 << comm_code[comm];
    line  = (even || ((s & (pp >> 1)) == 0)) ? 0 : chunk_lines / 2;
    lines = even ? chunk_lines : chunk_lines / 2;
  endfunction

  // DMA engine: loads and write-backs finish out of order
  typedef struct {
    ctx_id_t ctx;
    vline_t vline;
    int chunk;
    int line;
    int lines;
  } range_req_t;

  range_req_t load_req[int];
  range_req_t wb_range[int];

  always @(posedge clk) begin
    if (rst_n && seq_dma_load_valid && dma_seq_load_ready && dma_dead(
            seq_dma_load.ctx, seq_dma_load.inc
        )) begin
      dma_dropped++;
    end else if (rst_n && seq_dma_load_valid && dma_seq_load_ready) begin
      pending_t item;
      automatic int ctx = int'(seq_dma_load.ctx);
      automatic int comm = ctx_comm[ctx];
      automatic int cb = 1024 << comm_code[comm];
      logic [63:0] offset;
      int chunk;
      int line;
      int lines;
      item.due  = cycle + $urandom_range(4, max_latency);
      item.done = '{ctx: seq_dma_load.ctx, pair: seq_dma_load.pair};
      item.kind = 1;
      load_pend.push_back(item);
      pending_dma[ctx]++;
      offset = seq_dma_load.src_addr - SRC_BASE;
      chunk  = int'(offset / 64'(cb));
      check(chunk[PAIR_W-1:0] == seq_dma_load.pair, "load pair is the chunk's low bits");
      if (hd_chunk(ctx, chunk)) begin
        hd_half(ctx, line, lines);
        check(int'(offset % 64'(cb)) == line * 128 && int'(seq_dma_load.bytes) == lines * 128,
              $sformatf("comm %0d chunk %0d: load of the kept range", comm, chunk));
        hd_origin[ctx*65536+chunk] = int'(seq_dma_load.dst_vline) - line;
      end else begin
        line  = 0;
        lines = 1;
        check(seq_dma_load.bytes == pkt_bytes_t'(chunk_bytes(comm, chunk, ctx_len[ctx], 1'b0)),
              "load bytes");
      end
      check(int'(seq_dma_load.dst_vline) * 128 + int'(seq_dma_load.bytes) <= ctx_pages[ctx] * 1024,
            $sformatf(
            "comm %0d chunk %0d: load of %0d bytes at line %0d outside the %0d pages",
            comm,
            chunk,
            seq_dma_load.bytes,
            seq_dma_load.dst_vline,
            ctx_pages[ctx]
            ));
      for (int i = 0; i < lines; i++) begin
        buffer[buffer_key(seq_dma_load.ctx, seq_dma_load.dst_vline+vline_t'(i))] = '{
            chunk: -1, line: -1, mask: 0};
      end
      load_req[ctx*32+int'(seq_dma_load.pair)] = '{
          ctx: seq_dma_load.ctx,
          vline: seq_dma_load.dst_vline,
          chunk: chunk,
          line: line,
          lines: lines
      };
    end
    if (rst_n && seq_dma_wb_valid && dma_seq_wb_ready && dma_dead(
            seq_dma_wb.ctx, seq_dma_wb.inc
        )) begin
      dma_dropped++;
    end else if (rst_n && seq_dma_wb_valid && dma_seq_wb_ready) begin
      pending_t item;
      automatic int ctx = int'(seq_dma_wb.ctx);
      automatic int comm = ctx_comm[ctx];
      automatic int cb = 1024 << comm_code[comm];
      automatic int chunk = int'((seq_dma_wb.dst_addr - DST_BASE) / 64'(cb));
      automatic int want = (comm_p[comm] == 1) ? 1 : (1 << comm_p[comm]) - 1;
      int line;
      int lines;
      item.due  = cycle + $urandom_range(4, max_latency);
      item.done = '{ctx: seq_dma_wb.ctx, pair: seq_dma_wb.pair};
      item.kind = 2;
      wb_pend.push_back(item);
      pending_dma[ctx]++;
      if (hd_chunk(ctx, chunk)) begin
        hd_half(ctx, line, lines);
        check(
            int'((seq_dma_wb.dst_addr - DST_BASE) % 64'(cb)) == line * 128 &&
              int'(seq_dma_wb.bytes) == lines * 128,
            $sformatf("comm %0d chunk %0d: write-back of the kept range", comm, chunk));
        check(!tracked(comm) || holds_range(
              seq_dma_wb.ctx, seq_dma_wb.src_vline, lines, chunk, line, want), $sformatf(
              "comm %0d chunk %0d: write-back of an incomplete range", comm, chunk));
      end else begin
        line  = 0;
        lines = 1;
        check(!tracked(comm) || holds(seq_dma_wb.ctx, seq_dma_wb.src_vline, chunk, want), $sformatf(
              "comm %0d chunk %0d: write-back of an incomplete result", comm, chunk));
        check(seq_dma_wb.bytes == pkt_bytes_t'(chunk_bytes(comm, chunk, ctx_len[ctx], 1'b0)),
              "write-back bytes");
      end
      wb_req[ctx*32+int'(seq_dma_wb.pair)] = seq_dma_wb;
      wb_range[ctx*32+int'(seq_dma_wb.pair)] = '{
          ctx: seq_dma_wb.ctx,
          vline: seq_dma_wb.src_vline,
          chunk: chunk,
          line: line,
          lines: lines
      };
    end
  end

  // A busy bit falls a cycle after the done event of its context's last request.
  always @(negedge clk) begin
    for (int c = 0; c < N_CTX; c++) dma_seq_ctx_busy[c] <= (pending_dma[c] != 0);
  end

  always @(negedge clk) begin
    dma_seq_load_done_valid <= 1'b0;
    dma_seq_wb_done_valid   <= 1'b0;
    foreach (load_pend[i]) begin
      if (load_pend[i].due <= cycle && u_dut.ctx_abort[load_pend[i].done.ctx]) begin
        if (ctx_comm[load_pend[i].done.ctx] == MASS_COMM) mass_dma_at = $time;
        pending_dma[load_pend[i].done.ctx]--;
        load_pend.delete(i);
        break;
      end
      if (load_pend[i].due <= cycle) begin
        automatic
        range_req_t
        info = load_req[int'(load_pend[i].done.ctx)*32+int'(load_pend[i].done.pair)];
        automatic int comm = ctx_comm[load_pend[i].done.ctx];
        for (int l = 0; l < info.lines; l++) begin
          buffer[buffer_key(
            info.ctx, info.vline+vline_t'(l)
          )] =
          '{
              chunk: info.chunk,
              line: info.line + l,
              mask: (comm_p[comm] == 1) ? 1 : (1 << comm_rank[comm])
          };
        end
        dma_seq_load_done_valid <= 1'b1;
        dma_seq_load_done <= load_pend[i].done;
        pending_dma[load_pend[i].done.ctx]--;
        load_pend.delete(i);
        break;
      end
    end
    foreach (wb_pend[i]) begin
      if (wb_pend[i].due <= cycle && u_dut.ctx_abort[wb_pend[i].done.ctx]) begin
        if (ctx_comm[wb_pend[i].done.ctx] == MASS_COMM) mass_dma_at = $time;
        pending_dma[wb_pend[i].done.ctx]--;
        wb_pend.delete(i);
        break;
      end
      if (wb_pend[i].due <= cycle) begin
        automatic
        erm_wb_req_t
        req = wb_req[int'(wb_pend[i].done.ctx)*32+int'(wb_pend[i].done.pair)];
        automatic
        range_req_t
        info = wb_range[int'(wb_pend[i].done.ctx)*32+int'(wb_pend[i].done.pair)];
        automatic int comm = ctx_comm[wb_pend[i].done.ctx];
        automatic int want = (comm_p[comm] == 1) ? 1 : (1 << comm_p[comm]) - 1;
        check(!tracked(comm) || (info.lines == 1 ? holds(info.ctx, info.vline, info.chunk, want
              ) : holds_range(info.ctx, info.vline, info.lines, info.chunk, info.line, want)),
              "write-back source changed before the write-back finished");
        ctx_bytes_done[wb_pend[i].done.ctx] += int'(req.bytes);
        host_written[wb_pend[i].done.ctx][info.chunk] = 1'b1;
        dma_seq_wb_done_valid <= 1'b1;
        dma_seq_wb_done <= wb_pend[i].done;
        pending_dma[wb_pend[i].done.ctx]--;
        wb_pend.delete(i);
        break;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rings, completions and abort packets
  // ---------------------------------------------------------------------------

  erm_cmd_t ring_cmds[N_RINGS][$];
  int ring_head[N_RINGS];
  int ring_wait[N_RINGS];
  bit offer_open;
  bit offer_taken;
  int offer_ring;
  erm_cpl_t cpls[$];
  int cpl_comm[$];
  int deferrals;
  int max_defer_pages;
  int abort_packets;
  int comm_ctx[N_TEST_COMM];
  int comm_abort_packets[N_TEST_COMM];
  int result_log_ring[$];
  int result_log_taken[$];
  int result_log_pages[$];

  always @(posedge clk) begin
    if (rst_n && seq_cq_cpl_valid) begin
      check(cq_seq_ready[seq_cq_cpl.cq], "completion to a queue that is not ready");
      cpls.push_back(seq_cq_cpl.entry);
    end
    if (rst_n && seq_tx_ctl_valid && tx_seq_ctl_ready) begin
      abort_packets++;
      comm_abort_packets[seq_tx_ctl.hdr.comm]++;
      check(seq_tx_ctl.hdr.pkt_type == PKT_ABORT, "control packet type");
      check(seq_tx_ctl.hdr.payload_bytes == '0, "abort packet without payload");
      check(seq_tx_ctl.hdr.src_rank == rank_t'(comm_rank[seq_tx_ctl.hdr.comm]),
            "abort source rank");
    end
  end

  // An aborted context owes one abort packet per partner, and its slot is not
  // admitted again until the packets have been handed on.
  int ctx_handed[N_CTX];
  int ctx_owed[N_CTX];
  int owed_at_cpl;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_abort.ctl_valid && u_dut.u_abort.ctl_ready) begin
      ctx_handed[u_dut.u_abort.ctl_ctx]++;
    end
    if (rst_n && u_dut.cpl_done_valid && u_dut.ctx_abort[u_dut.cpl_done_ctx]) begin
      automatic int ctx = int'(u_dut.cpl_done_ctx);
      automatic int comm = ctx_comm[ctx];
      ctx_owed[ctx] = partners(comm_p[comm], comm_rank[comm]);
      if (ctx_handed[ctx] < ctx_owed[ctx]) owed_at_cpl++;
    end
    if (rst_n && u_dut.admit_valid) begin
      automatic int ctx = int'(u_dut.admit_ctx);
      check(ctx_handed[ctx] == ctx_owed[ctx], $sformatf(
            "context %0d admitted with %0d of its %0d abort packets handed on",
            ctx,
            ctx_handed[ctx],
            ctx_owed[ctx]
            ));
      ctx_handed[ctx] = 0;
      ctx_owed[ctx]   = 0;
    end
  end

  // track contexts: bookkeeping at admission
  always @(posedge clk) begin
    if (rst_n && u_dut.admit_valid) begin
      automatic int ctx = int'(u_dut.admit_ctx);
      automatic int comm = int'(u_dut.admit_comm);
      ctx_comm[ctx] = comm;
      comm_ctx[comm] = ctx;
      ctx_len[ctx] = int'(u_dut.u_admit.cmd_q.length);
      ctx_barrier[ctx] = u_dut.admit_barrier;
      expect_collective(ctx, comm, ctx_len[ctx], ctx_barrier[ctx]);
      check(u_dut.u_admit.hd_select_q == ctx_hd[ctx], $sformatf(
            "comm %0d length %0d: halving-doubling choice", comm, ctx_len[ctx]));
      begin
        automatic int p = comm_p[comm];
        automatic int pp = pow2_floor(p);
        automatic int s = survivor_of(p, comm_rank[comm]);
        automatic int r = p - pp;
        automatic bit plain = ctx_hd[ctx] && comm_rank[comm] >= 2 * r && (s ^ (pp >> 1)) >= r;
        check(
            seq_uxp_snap_valid && seq_uxp_snap.ctx == ctx_id_t'(ctx) &&
              seq_uxp_snap.early_sends == plain &&
              (!plain || seq_uxp_snap.give_upper == ((s & (pp >> 1)) == 0)) &&
              seq_uxp_snap.hd_chunks == chunk_t'(ctx_full[ctx]) &&
              seq_uxp_snap.src_addr == SRC_BASE,
            $sformatf("comm %0d length %0d: early-send context copy", comm, ctx_len[ctx]));
      end
      ctx_bytes_done[ctx] = 0;
      ctx_pages[ctx] = 0;
      alloc_mapped[ctx] = 0;
      ctx_killed[ctx] = 1'b0;
      ctx_killed_back[ctx] = 1'b0;
      for (int c = 0; c < 65536 / 32; c++) begin
        if (post_index.exists(ctx * 65536 + c)) post_index.delete(ctx * 65536 + c);
      end
    end
  end

  // the single offer port of the rings
  always @(negedge clk) begin
    if (!rst_n) begin
      sq_seq_cmd_valid <= 1'b0;
      offer_open = 1'b0;
    end else begin
      if (offer_taken) begin
        sq_seq_cmd_valid <= 1'b0;
        offer_taken = 1'b0;
      end else if (!offer_open) begin
        for (int i = 0; i < N_RINGS; i++) begin
          automatic int r = (cycle + i) % N_RINGS;
          if (ring_cmds[r].size() != 0 && ring_wait[r] <= cycle) begin
            offer_open = 1'b1;
            offer_ring = r;
            sq_seq_cmd_valid <= 1'b1;
            sq_seq_cmd <= ring_cmds[r][0];
            sq_seq_ring <= ring_id_t'(r);
            sq_seq_head <= ring_idx_t'(ring_head[r] + 1);
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && sq_seq_cmd_valid && seq_sq_cmd_ready) offer_taken = 1'b1;
    if (rst_n && seq_sq_result_valid) begin
      result_log_ring.push_back(int'(seq_sq_result_ring));
      result_log_taken.push_back(int'(seq_sq_result_taken));
      result_log_pages.push_back(int'(seq_sq_result_pages));
      check(offer_open && seq_sq_result_ring == ring_id_t'(offer_ring), "result for another ring");
      if (seq_sq_result_taken) begin
        void'(ring_cmds[offer_ring].pop_front());
        ring_head[offer_ring]++;
      end else begin
        deferrals++;
        if (int'(seq_sq_result_pages) > max_defer_pages)
          max_defer_pages = int'(seq_sq_result_pages);
        ring_wait[offer_ring] = cycle + 20;
      end
      offer_open = 1'b0;
    end
  end

  task automatic post_cmd(int ring, erm_cmd_t cmd);
    ring_cmds[ring].push_back(cmd);
  endtask

  function automatic erm_cmd_t allreduce(int comm, int len, logic [63:0] tag, bit barrier);
    erm_cmd_t cmd;
    cmd = '0;
    cmd.opcode = barrier ? OPC_BARRIER : OPC_ALLREDUCE;
    cmd.dtype = DT_FP32;
    cmd.op = OP_SUM;
    cmd.comm = comm_id_t'(comm);
    cmd.cq = cq_id_t'(comm % N_CQ);
    cmd.length = len_t'(len);
    cmd.src_addr = SRC_BASE;
    cmd.dst_addr = DST_BASE;
    cmd.user_tag = tag;
    return cmd;
  endfunction

  task automatic reg_shadow(int comm, int p, int rank, int window, int code);
    erm_comm_entry_t entry;
    entry = '0;
    for (int i = 0; i < N_PARTNERS; i++) entry.handles[i] = handle_for(comm, i);
    entry.nranks = nranks_t'(p);
    entry.rank = rank_t'(rank);
    entry.window = WINDOW_W'(window);
    entry.chunk_code = chunk_code_e'(code);
    entry.hd_threshold = comm_thr[comm];
    entry.quota_blocks = 7'd8;
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b1;
    regs_comm_cmd <= '{op: COMM_CMD_SHADOW, comm: comm_id_t'(comm), entry: entry};
    do @(posedge clk); while (!comm_regs_cmd_ready);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_rings_empty(int limit);
    automatic int waited = 0;
    bit busy;
    do begin
      @(negedge clk);
      waited++;
      busy = 1'b0;
      for (int r = 0; r < N_RINGS; r++) if (ring_cmds[r].size() != 0) busy = 1'b1;
    end while ((busy || !seq_regs_idle || offer_open || (u_dut.u_cpl.slot_valid_q != '0)) &&
               waited < limit);
    check(waited < limit, "rings did not drain");
  endtask

  // expected reservation
  function automatic int reservation(int comm, int len, bit barrier);
    automatic int cb = 1024 << comm_code[comm];
    automatic int chunks = barrier ? 1 : (len + cb - 1) / cb;
    automatic int buf_pages = barrier ? 1 : ((len < cb ? len : cb) + 1023) / 1024;
    automatic int w = comm_window[comm];
    automatic int p = comm_p[comm];
    automatic int rank = comm_rank[comm];
    automatic int r = p - pow2_floor(p);
    automatic bit even = rank < 2 * r && rank % 2 == 0;
    automatic bit odd = rank < 2 * r && rank % 2 == 1;
    automatic int whole = len / cb;
    automatic int trailing = len % cb;
    automatic int tail;
    automatic int buffers;
    if (comm_p[comm] == 1) buffers = (w < chunks) ? w : chunks;
    else if (uses_hd(comm, len, barrier) && !odd) begin
      tail = (trailing == 0) ? 0 : (even || 2 * trailing <= cb) ? 2 : 4;
      buffers = (w < whole) ? w : whole;
      if (buffers < tail) buffers = tail;
      buf_pages = even ? cb / 1024 : (cb + 2047) / 2048;
    end else buffers = (w < 2 * chunks) ? w : 2 * chunks;
    return buffers * buf_pages;
  endfunction

  // requests taken, so a phase can tell that a waiting one was withdrawn
  int alloc_log[$];
  bit alloc_taken[N_CTX];
  always @(posedge clk) begin
    if (rst_n && seq_scr_alloc_valid && scr_seq_alloc_ready) begin
      automatic int ctx = int'(seq_scr_alloc.ctx);
      alloc_taken[ctx] = 1'b1;
      check(int'(seq_scr_alloc.pages) == reservation(ctx_comm[ctx], ctx_len[ctx], ctx_barrier[ctx]),
            $sformatf(
            "comm %0d length %0d: reservation %0d pages",
            ctx_comm[ctx],
            ctx_len[ctx],
            seq_scr_alloc.pages
            ));
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  int tests_p[6] = '{1, 2, 3, 4, 5, 8};
  int hd_p[7] = '{2, 4, 8, 5, 6, 12, 16};
  int n_comm;
  int cpl_count;
  int lengths[N_TEST_COMM][COLLECTIVES];

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    deferrals = 0;
    max_defer_pages = 0;
    abort_packets = 0;
    owed_at_cpl = 0;
    foreach (ctx_handed[c]) ctx_handed[c] = 0;
    foreach (ctx_owed[c]) ctx_owed[c] = 0;
    hd_posts = 0;
    max_hd_open = 0;
    early_posts = 0;
    always_ready = 1'b0;
    post_stall = 1'b0;
    dead_posts = 0;
    kills_behind_posts = 0;
    turn_ctx = -1;
    max_latency = 40;
    pages_used = 0;
    regs_all_ctl = '{
        quiesce: 1'b0,
        watchdog_limit: 32'h0010_0000,
        drain_quiet: 32'd64,
        retry_holdoff: 16'd64
    };
    regs_comm_cmd_valid = 1'b0;
    regs_comm_cmd = '0;
    uxp_comm_user_valid = 1'b0;
    uxp_comm_user_inc = 1'b0;
    uxp_comm_user_comm = '0;
    uxp_comm_user_gen = '0;
    rx_comm_rd_valid = 1'b0;
    rx_comm_rd_comm = '0;
    sq_seq_cmd_valid = 1'b0;
    sq_seq_cmd = '0;
    sq_seq_ring = '0;
    sq_seq_head = '0;
    scr_seq_free_pages = npages_t'(N_PAGES);
    scr_seq_alloc_ready = 1'b0;
    scr_seq_alloc_done = 1'b0;
    scr_seq_free_ready = 1'b0;
    scr_seq_free_done = 1'b0;
    dma_seq_load_ready = 1'b0;
    dma_seq_load_done_valid = 1'b0;
    dma_seq_load_done = '0;
    dma_seq_wb_ready = 1'b0;
    dma_seq_wb_done_valid = 1'b0;
    dma_seq_wb_done = '0;
    uxp_seq_post_ready = 1'b0;
    uxp_seq_early_room = 1'b0;
    uxp_seq_pair_done_valid = 1'b0;
    uxp_seq_pair_done = '0;
    uxp_seq_killed_valid = 1'b0;
    uxp_seq_killed_ctx = '0;
    uxp_seq_abort = '0;
    dma_seq_abort = '0;
    tx_seq_ctl_ready = 1'b0;
    rx_seq_abort = '0;
    cq_seq_ready = '0;
    wd_seq_expire_valid = 1'b0;
    wd_seq_expire_ctx = '0;
    for (int c = 0; c < N_CTX; c++) begin
      pending_pairs[c] = 0;
      pending_dma[c] = 0;
      ctx_killed[c] = 1'b0;
      ctx_comm[c] = 0;
      ctx_len[c] = 0;
    end
    for (int r = 0; r < N_RINGS; r++) begin
      ring_head[r] = 0;
      ring_wait[r] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // One communicator per (p, rank) pair, created by a ring commit. The
    // second set runs halving-doubling above a threshold of 0 or 2 to 8 KiB.
    n_comm = 0;
    foreach (tests_p[t]) begin
      for (int rank = 0; rank < tests_p[t]; rank++) begin
        comm_p[n_comm] = tests_p[t];
        comm_rank[n_comm] = rank;
        comm_window[n_comm] = 2 * $urandom_range(1, 4);
        comm_code[n_comm] = $urandom_range(0, 1);
        comm_thr[n_comm] = NO_HD;
        expected_seq[n_comm] = 0;
        reg_shadow(n_comm, tests_p[t], rank, comm_window[n_comm], comm_code[n_comm]);
        n_comm++;
      end
    end
    foreach (hd_p[t]) begin
      for (int rank = 0; rank < hd_p[t]; rank++) begin
        automatic int pp = pow2_floor(hd_p[t]);
        // ranks 0, 1, p / 2 + 1 and p - 1 of the larger communicators
        if (hd_p[t] > 8 && !(rank < 2 || rank == hd_p[t] / 2 + 1 || rank == hd_p[t] - 1)) continue;
        comm_p[n_comm] = hd_p[t];
        comm_rank[n_comm] = rank;
        comm_window[n_comm] = $urandom_range(2, 12);
        comm_code[n_comm] = $urandom_range(0, 2);
        comm_thr[n_comm] = 32'(1024 * (($urandom_range(0, 2) == 0) ? 0 : $urandom_range(2, 8)));
        expected_seq[n_comm] = 0;
        reg_shadow(n_comm, hd_p[t], rank, comm_window[n_comm], comm_code[n_comm]);
        n_comm++;
      end
    end
    for (int c = 0; c < n_comm; c++) begin
      erm_cmd_t cmd;
      cmd = '0;
      cmd.opcode = OPC_COMMIT;
      cmd.comm = comm_id_t'(c);
      cmd.new_gen = 8'd7;
      cmd.cq = cq_id_t'(c % N_CQ);
      cmd.user_tag = 64'hC000 + c;
      post_cmd(c % N_RINGS, cmd);
    end
    wait_rings_empty(20000);
    check(cpls.size() == n_comm, $sformatf("%0d commit completions", cpls.size()));
    foreach (cpls[i]) begin
      check(cpls[i].status == ST_OK && cpls[i].gen == 8'd7, "commit completion");
    end
    cpls.delete();

    // collectives of every shape, several chunks in flight, concurrent rings
    for (int c = 0; c < n_comm; c++) begin
      for (int n = 0; n < COLLECTIVES; n++) begin
        int len;
        bit barrier;
        barrier = (n == COLLECTIVES - 1) && (c % 3 == 0);
        len = 4 * $urandom_range(1, (comm_thr[c] == NO_HD) ? 2600 : 6000);
        lengths[c][n] = len;
        post_cmd(c % N_RINGS, allreduce(c, len, 64'(c * 100 + n), barrier));
      end
    end
    early_flood();
    late_flood();
    wait_rings_empty(400000);
    check(cpls.size() == n_comm * COLLECTIVES, $sformatf(
          "%0d of %0d collective completions", cpls.size(), n_comm * COLLECTIVES));
    foreach (cpls[i]) begin
      automatic int comm = int'(cpls[i].user_tag) / 100;
      automatic int n = int'(cpls[i].user_tag) % 100;
      check(cpls[i].status == ST_OK, $sformatf(
            "comm %0d collective %0d status %s", comm, n, cpls[i].status.name()));
      check(cpls[i].seq == seq_t'(n) && cpls[i].gen == 8'd7, $sformatf(
            "comm %0d collective %0d seq %0d gen %0d", comm, n, cpls[i].seq, cpls[i].gen));
    end
    check(pages_used == 0 && scr_seq_free_pages == npages_t'(N_PAGES), "every page returned");
    cpls.delete();

    claim_phase();
    abort_phase();
    late_abort_phase();
    post_stall_phase();
    turnaround_phase();
    mass_destroy_phase(16, 1'b0);
    mass_destroy_16 = mass_destroy_cycles;
    mass_destroy_phase(64, 1'b1);
    storm_destroy_cycles = mass_destroy_cycles;
    mass_destroy_phase(64, 1'b0);
    alloc_abort_phase();

    repeat (4) @(negedge clk);
    check(cnt_completions == ctx_ok_cpls && cnt_aborts == ctx_abort_cpls, $sformatf(
          "counter events: %0d COMPLETION for %0d, %0d ABORT for %0d",
          cnt_completions,
          ctx_ok_cpls,
          cnt_aborts,
          ctx_abort_cpls
          ));

    $display(
        "tb_seq: %0d checks, %0d errors, %0d deferrals, %0d abort packets (%0d completions ahead of theirs), %0d halving-doubling posts of which %0d early sends, pair done to post %0d cycles, destroy of 16 in %0d cycles and of 64 in %0d (%0d with %0d late peer aborts, %0d completions held back for them), destroy of a 256-page context before its allocation, at its first, middle and last page in %0d, %0d, %0d and %0d cycles with %0d, %0d, %0d and %0d pages mapped, %0d dead posts, %0d kills with a post queued, %0d late peer aborts of which %0d met another completion, %s",
        checks, errors, deferrals, abort_packets, owed_at_cpl, hd_posts, early_posts, turn_max,
        mass_destroy_16, mass_destroy_cycles, storm_destroy_cycles, storm_sent, storm_held,
        alloc_abort_cycles[0], alloc_abort_cycles[1], alloc_abort_cycles[2], alloc_abort_cycles[3],
        alloc_abort_pages[0], alloc_abort_pages[1], alloc_abort_pages[2], alloc_abort_pages[3],
        dead_posts, kills_behind_posts, late_sent, late_meets, (errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

  // create a communicator through the ring
  task automatic create_comm(int comm, int p, int rank, int window, int code);
    erm_cmd_t cmd;
    comm_p[comm] = p;
    comm_rank[comm] = rank;
    comm_window[comm] = window;
    comm_code[comm] = code;
    comm_thr[comm] = NO_HD;
    reg_shadow(comm, p, rank, window, code);
    cmd = '0;
    cmd.opcode = OPC_COMMIT;
    cmd.comm = comm_id_t'(comm);
    cmd.new_gen = 8'd7;
    cmd.cq = cq_id_t'(comm % N_CQ);
    post_cmd(comm % N_RINGS, cmd);
    wait_rings_empty(5000);
    while (cpls.size() == 0) @(negedge clk);
    check(cpls[0].status == ST_OK, "commit creates the communicator");
    cpls.delete();
  endtask

  // The oldest deferred head claims its pages. A smaller command behind it on
  // another ring is deferred with its own pages plus the claim.
  task automatic claim_phase();
    int held;
    int big_ring;
    int small_ring;
    create_comm(CLAIM_BIG_COMM, 2, 0, 8, 1);
    create_comm(CLAIM_SMALL_COMM, 2, 1, 2, 0);
    big_ring = CLAIM_BIG_COMM % N_RINGS;
    small_ring = CLAIM_SMALL_COMM % N_RINGS;
    held = N_PAGES - 12;
    @(negedge clk);
    scr_seq_free_pages = scr_seq_free_pages - npages_t'(held);
    result_log_ring.delete();
    result_log_taken.delete();
    result_log_pages.delete();
    post_cmd(big_ring, allreduce(CLAIM_BIG_COMM, 32768, 64'h3000, 1'b0));
    repeat (60) @(negedge clk);
    post_cmd(small_ring, allreduce(CLAIM_SMALL_COMM, 2048, 64'h3300, 1'b0));
    repeat (200) @(negedge clk);
    check(result_log_ring.size() >= 2, "claim: both heads answered");
    for (int i = 0; i < result_log_ring.size(); i++) begin
      if (result_log_ring[i] == big_ring) begin
        check(result_log_taken[i] == 0 && result_log_pages[i] == 16, $sformatf(
              "claim: big head deferred with %0d pages", result_log_pages[i]));
      end else if (result_log_ring[i] == small_ring) begin
        check(result_log_taken[i] == 0 && result_log_pages[i] == 2 + 16, $sformatf(
              "claim: small head deferred with %0d pages behind the claim", result_log_pages[i]));
      end
    end
    @(negedge clk);
    scr_seq_free_pages = scr_seq_free_pages + npages_t'(held);
    wait_rings_empty(100000);
    check(cpls.size() == 2, "claim: both collectives complete");
    foreach (cpls[i]) check(cpls[i].status == ST_OK, "claim: status");
    cpls.delete();
  endtask

  task automatic wait_posts(int comm, int count);
    int waited = 0;
    while (waited < 20000 && (u_dut.u_ctx.state_q[comm_ctx[comm]] != 2 ||
                              post_index.size() < count)) begin
      @(negedge clk);
      waited++;
    end
  endtask

  function automatic int partners(int p, int rank);
    int pp = pow2_floor(p);
    int r = p - pp;
    if (p == 1) return 0;
    if (rank < 2 * r && rank % 2 == 1) return 1;
    if (rank < 2 * r) return 1 + log2_of(pp);
    return log2_of(pp);
  endfunction

  task automatic expect_abort(int comm, status_e reason, int started, string what);
    int waited = 0;
    while (cpls.size() == 0 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    check(cpls.size() == 1, {what, ": one completion"});
    if (cpls.size() != 0) begin
      check(cpls[0].status == reason, $sformatf("%s: status %s", what, cpls[0].status.name()));
    end
    // the abort packets may still leave after the completion
    waited = 0;
    while (comm_abort_packets[comm] < partners(
        comm_p[comm], comm_rank[comm]
    ) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    check(comm_abort_packets[comm] == partners(comm_p[comm], comm_rank[comm]), $sformatf(
          "%s: %0d abort packets for %0d partners",
          what,
          comm_abort_packets[comm],
          partners(
              comm_p[comm], comm_rank[comm]
          )
          ));
    check(ctx_killed[comm_ctx[comm]], {what, ": kill sent"});
    repeat (10) @(negedge clk);
    check(pages_used == 0 && scr_seq_free_pages == npages_t'(N_PAGES), {what, ": pages back"});
    check(seq_regs_idle, {what, ": context freed"});
    cpls.delete();
  endtask

  // Each abort cause on a collective in flight, and an abort packet that
  // arrives before its collective is admitted.
  task automatic abort_phase();
    int start;
    max_latency = 150;
    create_comm(DESTROY_COMM, 4, 1, 8, 0);
    create_comm(WATCHDOG_COMM, 5, 0, 8, 0);
    create_comm(PEER_COMM, 5, 1, 8, 0);
    create_comm(MISMATCH_COMM, 8, 3, 8, 0);
    create_comm(HOST_ERR_COMM, 8, 2, 8, 0);
    create_comm(EARLY_COMM, 2, 0, 4, 0);
    abort_packets = 0;
    foreach (comm_abort_packets[c]) comm_abort_packets[c] = 0;

    // destroy
    post_index.delete();
    post_cmd(DESTROY_COMM % N_RINGS, allreduce(DESTROY_COMM, 40000, 64'h3400, 1'b0));
    wait_posts(DESTROY_COMM, 4);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b1;
    regs_comm_cmd <= '{op: COMM_CMD_DESTROY, comm: comm_id_t'(DESTROY_COMM), entry: '0};
    do @(posedge clk); while (!comm_regs_cmd_ready);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b0;
    start = cycle;
    expect_abort(DESTROY_COMM, ST_ABORT_DESTROY, start, "destroy");
    check(cycle - start < 512 + 2 * max_latency + 20, $sformatf(
          "destroy took %0d cycles", cycle - start));

    // watchdog
    post_index.delete();
    post_cmd(WATCHDOG_COMM % N_RINGS, allreduce(WATCHDOG_COMM, 40000, 64'h3500, 1'b0));
    wait_posts(WATCHDOG_COMM, 4);
    @(negedge clk);
    wd_seq_expire_valid <= 1'b1;
    wd_seq_expire_ctx   <= ctx_id_t'(comm_ctx[WATCHDOG_COMM]);
    @(negedge clk);
    wd_seq_expire_valid <= 1'b0;
    expect_abort(WATCHDOG_COMM, ST_ABORT_WATCHDOG, cycle, "watchdog");

    // abort packet of a peer
    post_index.delete();
    post_cmd(PEER_COMM % N_RINGS, allreduce(PEER_COMM, 40000, 64'h3600, 1'b0));
    wait_posts(PEER_COMM, 4);
    @(negedge clk);
    rx_seq_abort <= '{
        valid: 1'b1,
        ctx_hit: 1'b1,
        comm_valid: 1'b1,
        ctx: ctx_id_t'(comm_ctx[PEER_COMM]),
        comm: comm_id_t'(PEER_COMM),
        gen: 8'd7,
        seq: '0
    };
    @(negedge clk);
    rx_seq_abort <= '0;
    expect_abort(PEER_COMM, ST_PEER_ABORT, cycle, "peer abort");

    // mismatch seen by the match pipeline
    post_index.delete();
    post_cmd(MISMATCH_COMM % N_RINGS, allreduce(MISMATCH_COMM, 40000, 64'h3700, 1'b0));
    wait_posts(MISMATCH_COMM, 4);
    @(negedge clk);
    uxp_seq_abort <= '{
        valid: 1'b1,
        ctx: ctx_id_t'(comm_ctx[MISMATCH_COMM]),
        reason: ST_MISMATCH
    };
    @(negedge clk);
    uxp_seq_abort <= '0;
    expect_abort(MISMATCH_COMM, ST_MISMATCH, cycle, "mismatch");

    // host memory error reported by the DMA engine
    post_index.delete();
    post_cmd(HOST_ERR_COMM % N_RINGS, allreduce(HOST_ERR_COMM, 40000, 64'h3780, 1'b0));
    wait_posts(HOST_ERR_COMM, 4);
    @(negedge clk);
    dma_seq_abort <= '{
        valid: 1'b1,
        ctx: ctx_id_t'(comm_ctx[HOST_ERR_COMM]),
        reason: ST_HOST_ERROR
    };
    @(negedge clk);
    dma_seq_abort <= '0;
    expect_abort(HOST_ERR_COMM, ST_HOST_ERROR, cycle, "host error");

    // early abort: the record waits for the collective and ends it at admission
    @(negedge clk);
    rx_seq_abort <= '{
        valid: 1'b1,
        ctx_hit: 1'b0,
        comm_valid: 1'b1,
        ctx: '0,
        comm: comm_id_t'(EARLY_COMM),
        gen: 8'd7,
        seq: '0
    };
    @(negedge clk);
    rx_seq_abort <= '0;
    post_index.delete();
    post_cmd(EARLY_COMM % N_RINGS, allreduce(EARLY_COMM, 8192, 64'h3800, 1'b0));
    expect_abort(EARLY_COMM, ST_PEER_ABORT, cycle, "early abort");

    // a destroyed communicator refuses new work
    post_cmd(DESTROY_COMM % N_RINGS, allreduce(DESTROY_COMM, 4096, 64'h3401, 1'b0));
    wait_rings_empty(5000);
    while (cpls.size() == 0) @(negedge clk);
    check(cpls.size() == 1 && cpls[0].status == ST_INVALID_COMM, $sformatf(
          "collective after destroy: %0d completions, status %s", cpls.size(), cpls[0].status.name()
          ));
    cpls.delete();
  endtask

  // A post held at the match pipeline's port does not hold its context's kill back. The context
  // completes and is freed with the post still queued, and its slot is offered for admission
  // only once the post has left as dead.
  task automatic post_stall_phase();
    int ctx;
    int start;
    int waited;
    int dead_before;
    create_comm(STALL_COMM, 4, 2, 8, 0);
    abort_packets = 0;
    foreach (comm_abort_packets[c]) comm_abort_packets[c] = 0;
    post_index.delete();
    post_cmd(STALL_COMM % N_RINGS, allreduce(STALL_COMM, 40000, 64'h3900, 1'b0));
    wait_posts(STALL_COMM, 4);
    ctx = comm_ctx[STALL_COMM];
    @(negedge clk);
    post_stall = 1'b1;
    waited = 0;
    while (!u_dut.post_hold[ctx] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(u_dut.post_hold[ctx], "post stall: a post waits at the port");

    regs_comm_cmd_valid <= 1'b1;
    regs_comm_cmd <= '{op: COMM_CMD_DESTROY, comm: comm_id_t'(STALL_COMM), entry: '0};
    do @(posedge clk); while (!comm_regs_cmd_ready);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b0;
    start = cycle;
    dead_before = dead_posts;
    waited = 0;
    while (cpls.size() == 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    $display("tb_seq post stall: abort completion %0d cycles after the destroy, a post held",
             cycle - start);
    expect_abort(STALL_COMM, ST_ABORT_DESTROY, start, "post stall");
    check(cycle - start < 512 + 2 * max_latency + 20, $sformatf(
          "post stall: destroy took %0d cycles", cycle - start));
    check(u_dut.post_hold[ctx] && dead_posts == dead_before,
          "post stall: destroy ended with the post still queued");
    check(!u_dut.u_ctx.admit_free[ctx], "post stall: slot kept from admission");

    post_stall = 1'b0;
    waited = 0;
    while (u_dut.post_hold[ctx] && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    check(!u_dut.post_hold[ctx] && dead_posts > dead_before, $sformatf(
          "post stall: %0d queued posts dropped as dead", dead_posts - dead_before));
    check(u_dut.u_ctx.admit_free[ctx], "post stall: slot offered again once the post has left");
  endtask

  // Abort packets for collectives that never come, one a cycle while completions leave. The
  // first EARLY_ENTRIES fill the early-abort table and every later one pushes the oldest out,
  // so a drop often meets a completion in the same cycle and its count has to wait.
  int early_drops = 0;
  int early_meets = 0;

  always @(posedge clk) begin
    if (rst_n && seq_cnt_evt.valid && seq_cnt_evt.idx == CNT_EARLY_ABORT_DROP) early_drops++;
    if (rst_n && u_dut.u_cpl.early_drop_valid && u_dut.u_cpl.pipe_go) early_meets++;
  end

  task automatic early_flood();
    int sent;
    while (cpls.size() == 0) @(negedge clk);
    for (sent = 0; sent < EARLY_FLOOD_MAX && early_meets < EARLY_MEETS; sent++) begin
      @(negedge clk);
      rx_seq_abort <= '{
          valid: 1'b1,
          ctx_hit: 1'b0,
          comm_valid: 1'b1,
          ctx: '0,
          comm: comm_id_t'(EARLY_FLOOD_COMM),
          gen: 8'd3,
          seq: seq_t'(sent)
      };
    end
    @(negedge clk);
    rx_seq_abort <= '0;
    repeat (40) @(negedge clk);
    check(early_drops == sent - EARLY_ENTRIES, $sformatf(
          "early-abort flood: %0d drops counted of %0d", early_drops, sent - EARLY_ENTRIES));
    check(early_meets >= EARLY_MEETS, $sformatf(
          "early-abort flood: %0d drops met a completion in %0d cycles", early_meets, sent));
  endtask

  // Counter events of the sequencer against what left its ports. Every context completion
  // counts in the cycle after it leaves, and a peer abort that comes late counts once.
  int stale_drops[int];
  int invalid_comms = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.cpl_done_valid) begin
      if (seq_cq_cpl.entry.status == ST_OK) ctx_ok_cpls++;
      else ctx_abort_cpls++;
    end
    if (rst_n && seq_cnt_evt.valid) begin
      case (seq_cnt_evt.idx)
        CNT_COMPLETION: cnt_completions++;
        CNT_ABORT: cnt_aborts++;
        CNT_STALE_DROP: begin
          if (stale_drops.exists(int'(seq_cnt_evt.comm))) stale_drops[int'(seq_cnt_evt.comm)]++;
          else stale_drops[int'(seq_cnt_evt.comm)] = 1;
        end
        CNT_INVALID_COMM: begin
          invalid_comms++;
          check(seq_cnt_evt.comm == '0, "INVALID_COMM counted on communicator 0");
        end
        default: begin
        end
      endcase
    end
  end

  function automatic int stale_of(int comm);
    return stale_drops.exists(comm) ? stale_drops[comm] : 0;
  endfunction

  // STALE_DROP of every communicator and INVALID_COMM against the late aborts sent
  function automatic void check_late_counts(string what, int n_comm, int stale_before[int],
                                            int want_stale[int], int invalid_before,
                                            int want_invalid);
    for (int c = 0; c < n_comm; c++) begin
      automatic int want = want_stale.exists(c) ? want_stale[c] : 0;
      check(stale_of(c) - stale_before[c] == want, $sformatf(
            "%s: comm %0d counts %0d STALE_DROP for %0d late aborts",
            what,
            c,
            stale_of(
                c
            ) - stale_before[c],
            want
            ));
    end
    check(invalid_comms - invalid_before == want_invalid, $sformatf(
          "%s: %0d INVALID_COMM for %0d late aborts",
          what,
          invalid_comms - invalid_before,
          want_invalid
          ));
  endfunction

  // An abort packet that the receive parser saw for a live context, handed over as the
  // context posts its completion, so the sequencer compares it with a cleared key.
  task automatic late_abort(int ctx, int comm, int seq, bit comm_valid);
    rx_seq_abort <= '{
        valid: 1'b1,
        ctx_hit: 1'b1,
        comm_valid: comm_valid,
        ctx: ctx_id_t'(ctx),
        comm: comm_id_t'(comm),
        gen: 8'd7,
        seq: seq_t'(seq)
    };
    @(negedge clk);
    rx_seq_abort <= '0;
  endtask

  // wait for the context of a communicator to post its completion, then send the late abort
  task automatic late_abort_at_end(int comm, int seq, bit comm_valid);
    automatic int waited = 0;
    automatic int ctx = -1;
    while (ctx < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
      if (u_dut.cpl_done_valid && ctx_comm[u_dut.cpl_done_ctx] == comm)
        ctx = int'(u_dut.cpl_done_ctx);
    end
    check(ctx >= 0, $sformatf("late abort: comm %0d completes", comm));
    @(negedge clk);
    late_abort(ctx, comm, seq, comm_valid);
  endtask

  // Late aborts, one for each context as it completes, until the collectives of the first
  // phase are done. Some of their counts meet another completion on the way out.
  int late_stale[int];
  int late_invalid = 0;

  function automatic bit work_left();
    for (int r = 0; r < N_RINGS; r++) if (ring_cmds[r].size() != 0) return 1'b1;
    return !seq_regs_idle || offer_open;
  endfunction

  task automatic late_flood();
    automatic int waited = 0;
    automatic int late_at = -100;
    automatic int stale_before[int];
    automatic int invalid_before = invalid_comms;
    for (int c = 0; c < n_comm; c++) stale_before[c] = stale_of(c);
    while (waited < LATE_FLOOD_MAX && work_left()) begin
      @(posedge clk);
      waited++;
      if (u_dut.cpl_done_valid) begin
        automatic int ctx = int'(u_dut.cpl_done_ctx);
        automatic erm_ctx_key_t key = u_dut.ctx_keys[ctx];
        automatic bit comm_valid = ($urandom_range(0, 3) != 0);
        if (cycle - late_at <= 4) late_meets++;
        if (comm_valid) begin
          if (late_stale.exists(int'(key.comm))) late_stale[int'(key.comm)]++;
          else late_stale[int'(key.comm)] = 1;
        end else begin
          late_invalid++;
        end
        late_sent++;
        @(negedge clk);
        late_at = cycle;
        late_abort(ctx, int'(key.comm), int'(key.seq), comm_valid);
      end
    end
    repeat (20) @(negedge clk);
    check_late_counts("late-abort flood", n_comm, stale_before, late_stale, invalid_before,
                      late_invalid);
    check(late_meets >= LATE_MEETS, $sformatf(
          "late-abort flood: %0d of %0d late aborts met another completion", late_meets, late_sent
          ));
  endtask

  // STALE_DROP of one communicator and INVALID_COMM counted since the mark
  int mark_stale;
  int mark_invalid;

  task automatic mark_counts(int comm);
    mark_stale   = stale_of(comm);
    mark_invalid = invalid_comms;
  endtask

  task automatic expect_counts(int comm, int stale, int invalid, string what);
    automatic int got_stale = stale_of(comm) - mark_stale;
    automatic int got_invalid = invalid_comms - mark_invalid;
    check(got_stale == stale && got_invalid == invalid, $sformatf(
          "%s: %0d STALE_DROP on comm %0d and %0d INVALID_COMM counted, %0d and %0d expected",
          what,
          got_stale,
          comm,
          got_invalid,
          stale,
          invalid
          ));
  endtask

  // A peer abort for a context that has just posted its completion counts STALE_DROP on its
  // communicator, or INVALID_COMM if the parser found the communicator invalid. So does one
  // whose slot now holds another collective, which runs on. One for a running context aborts
  // it, and a second one while it aborts is ignored, neither of them counted.
  task automatic late_abort_phase();
    automatic int ctx;
    create_comm(LATE_COMM, 2, 0, 4, 0);
    create_comm(LATE_RUN_COMM, 4, 1, 8, 0);

    // the context ends between the parser's hit and the sequencer's compare
    mark_counts(LATE_COMM);
    post_cmd(LATE_COMM % N_RINGS, allreduce(LATE_COMM, 4096, 64'h3A00, 1'b0));
    late_abort_at_end(LATE_COMM, 0, 1'b1);
    wait_rings_empty(5000);
    repeat (10) @(negedge clk);
    check(cpls.size() == 1 && cpls[0].status == ST_OK, "late abort: the collective completes OK");
    expect_counts(LATE_COMM, 1, 0, "late abort");
    cpls.delete();

    // the same with the communicator found invalid
    mark_counts(LATE_COMM);
    post_cmd(LATE_COMM % N_RINGS, allreduce(LATE_COMM, 4096, 64'h3A01, 1'b0));
    late_abort_at_end(LATE_COMM, 1, 1'b0);
    wait_rings_empty(5000);
    repeat (10) @(negedge clk);
    check(cpls.size() == 1 && cpls[0].status == ST_OK, "late abort, comm invalid: completes OK");
    expect_counts(LATE_COMM, 0, 1, "late abort, comm invalid");
    cpls.delete();

    // the slot holds another collective by the time the abort reaches it
    abort_packets = 0;
    foreach (comm_abort_packets[c]) comm_abort_packets[c] = 0;
    post_index.delete();
    post_cmd(LATE_RUN_COMM % N_RINGS, allreduce(LATE_RUN_COMM, 40000, 64'h3B00, 1'b0));
    wait_posts(LATE_RUN_COMM, 4);
    ctx = comm_ctx[LATE_RUN_COMM];
    mark_counts(LATE_COMM);
    @(negedge clk);
    late_abort(ctx, LATE_COMM, 0, 1'b1);
    repeat (10) @(negedge clk);
    check(!u_dut.ctx_abort[ctx], "late abort into a reused slot: the collective there runs on");
    expect_counts(LATE_COMM, 1, 0, "late abort into a reused slot");

    // a hit on the running context, and a second one while it aborts
    mark_counts(LATE_RUN_COMM);
    late_abort(ctx, LATE_RUN_COMM, 0, 1'b1);
    repeat (3) @(negedge clk);
    check(u_dut.ctx_abort[ctx] && seq_rx_ctx_keys[ctx].valid && seq_rx_ctx_keys[ctx].aborting,
          "peer abort: the running context aborts");
    late_abort(ctx, LATE_RUN_COMM, 0, 1'b1);
    expect_abort(LATE_RUN_COMM, ST_PEER_ABORT, cycle, "peer abort twice");
    expect_counts(LATE_RUN_COMM, 0, 0, "peer abort of a live context");
  endtask

  // A one-chunk collective on eight ranks with every port ready: each doubling
  // step's pair done leads to the next step's post.
  task automatic turnaround_phase();
    create_comm(TURN_COMM, 8, 0, 4, 0);
    always_ready = 1'b1;
    max_latency = 6;
    turn_ctx = -1;
    turn_armed = 1'b0;
    turn_min = 1000;
    turn_max = 0;
    turn_count = 0;
    post_cmd(TURN_COMM % N_RINGS, allreduce(TURN_COMM, 128, 64'h5455, 1'b0));
    while (!u_dut.admit_valid) @(negedge clk);
    turn_ctx = int'(u_dut.admit_ctx);
    wait_rings_empty(5000);
    while (cpls.size() == 0) @(negedge clk);
    check(cpls[0].status == ST_OK, "turnaround: collective completes");
    cpls.delete();
    turn_ctx = -1;
    check(turn_count == 2 && turn_max <= 3, $sformatf(
          "turnaround: %0d steps, pair done to next post in %0d to %0d cycles",
          turn_count,
          turn_min,
          turn_max
          ));
    always_ready = 1'b0;
  endtask

  // A 256-page collective (two ranks, window 16, 16 KiB chunks) destroyed while its page request
  // waits in admission, once its first page is mapped, in the middle of its pages and once its
  // last one is. The context must free only the pages it was given, and the destroy must end
  // within 512 cycles.

  task automatic alloc_abort_phase();
    max_latency = 40;
    for (int k = 0; k < 4; k++) begin
      automatic int at_page = (k == 0) ? -1 : (k == 1) ? 1 : (k == 2) ? 128 : 256;
      automatic int ctx;
      automatic int start;
      automatic int waited = 0;
      create_comm(ALLOC_COMM, 2, 0, 16, 4);
      abort_packets = 0;
      foreach (comm_abort_packets[c]) comm_abort_packets[c] = 0;
      post_index.delete();
      alloc_hold = (at_page < 0);
      post_cmd(ALLOC_COMM % N_RINGS, allreduce(ALLOC_COMM, 262144, 64'h4100 + 64'(k), 1'b0));
      while (!u_dut.seq_scr_alloc_valid && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      ctx = int'(u_dut.seq_scr_alloc.ctx);
      alloc_taken[ctx] = 1'b0;
      check(int'(u_dut.seq_scr_alloc.pages) == 256, $sformatf(
            "allocation abort: %0d pages asked", u_dut.seq_scr_alloc.pages));
      while (at_page > 0 && !(alloc_jobs.size() != 0 && alloc_jobs[0].ctx == ctx &&
                              alloc_jobs[0].mapped >= at_page) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      regs_comm_cmd_valid <= 1'b1;
      regs_comm_cmd <= '{op: COMM_CMD_DESTROY, comm: comm_id_t'(ALLOC_COMM), entry: '0};
      do @(posedge clk); while (!comm_regs_cmd_ready);
      @(negedge clk);
      regs_comm_cmd_valid <= 1'b0;
      start = cycle;
      if (at_page < 0) begin
        while (!u_dut.ctx_abort[ctx]) @(negedge clk);
        repeat (2) @(negedge clk);
        alloc_hold = 1'b0;
      end
      while (cpls.size() == 0 && waited < 40000) begin
        @(negedge clk);
        waited++;
      end
      alloc_abort_cycles[k] = cycle - start;
      alloc_abort_pages[k]  = alloc_mapped[ctx];
      check(at_page >= 0 || !alloc_taken[ctx], "allocation abort: a waiting request is withdrawn");
      check(alloc_abort_pages[k] <= ((at_page < 0) ? 0 : at_page + 40), $sformatf(
            "allocation abort at page %0d: %0d pages mapped", at_page, alloc_abort_pages[k]));
      expect_abort(ALLOC_COMM, ST_ABORT_DESTROY, start, "allocation abort");
      check(alloc_abort_cycles[k] < 512, $sformatf(
            "allocation abort at page %0d: destroy took %0d cycles", at_page, alloc_abort_cycles[k]
            ));
    end
    check(allocs_cut >= 2, $sformatf("allocation abort: %0d allocations cut short", allocs_cut));
  endtask

  // Late aborts in a destroy, four for each context in the four cycles after its completion.
  // The receive parser can hand over three at most, but with four the completions of the
  // destroy, which leave one every four cycles between their abort packets, keep the counter
  // port's holding register full, and completions have to wait for it.
  bit storm_on = 1'b0;
  int storm_left = 0;
  erm_ctx_key_t storm_key;
  int storm_ctx;
  int storm_full = 0;
  int storm_stale[int];
  int storm_invalid;
  int storm_stale_before[int];
  int storm_invalid_before;

  always @(posedge clk) begin
    if (rst_n && storm_on && u_dut.cpl_done_valid) begin
      storm_ctx  = int'(u_dut.cpl_done_ctx);
      storm_key  = u_dut.ctx_keys[storm_ctx];
      storm_left = STORM_PER_CPL;
    end
    if (rst_n && u_dut.u_cpl.late_full) begin
      storm_full++;
      if (u_dut.cpl_out_valid) storm_held++;
    end
  end

  always @(negedge clk) begin
    if (storm_on && storm_left > 0) begin
      automatic bit comm_valid = ($urandom_range(0, 3) != 0);
      rx_seq_abort <= '{
          valid: 1'b1,
          ctx_hit: 1'b1,
          comm_valid: comm_valid,
          ctx: ctx_id_t'(storm_ctx),
          comm: storm_key.comm,
          gen: storm_key.gen,
          seq: storm_key.seq
      };
      if (!comm_valid) storm_invalid++;
      else if (storm_stale.exists(int'(storm_key.comm))) storm_stale[int'(storm_key.comm)]++;
      else storm_stale[int'(storm_key.comm)] = 1;
      storm_sent++;
      storm_left--;
    end else if (storm_on) begin
      rx_seq_abort <= '0;
    end
  end

  task automatic storm_start();
    storm_stale.delete();
    storm_invalid = 0;
    storm_sent = 0;
    storm_held = 0;
    storm_full = 0;
    storm_left = 0;
    for (int c = 0; c < N_TEST_COMM; c++) storm_stale_before[c] = stale_of(c);
    storm_invalid_before = invalid_comms;
    storm_on = 1'b1;
  endtask

  task automatic storm_stop();
    while (storm_left > 0) @(negedge clk);
    storm_on = 1'b0;
    rx_seq_abort <= '0;
    repeat (10) @(negedge clk);
    check_late_counts("late aborts in a destroy", N_TEST_COMM, storm_stale_before, storm_stale,
                      storm_invalid_before, storm_invalid);
    check(storm_held > 0, $sformatf(
          "late aborts in a destroy: the holding register full for %0d cycles, %0d completions held",
          storm_full,
          storm_held
          ));
  endtask

  // Sixteen live collectives of one communicator on 4,096 ranks (12 partners
  // each) are destroyed at once. The destroy must end within 512 cycles of the
  // last load or write-back of its contexts, with every page back.
  task automatic mass_destroy_phase(int count, bit storm);
    automatic int waited = 0;
    automatic int running;
    automatic int took;
    automatic int packets;
    create_comm(MASS_COMM, 4096, 0, 2, 0);
    max_latency = 150;
    mass_cpls = 0;
    mass_cnt_aborts = 0;
    mass_packets.delete();
    for (int n = 0; n < count; n++) begin
      post_cmd(MASS_COMM % N_RINGS, allreduce(MASS_COMM, 40000, {48'h4D41_5353, 16'(n)}, 1'b0));
    end
    do begin
      @(negedge clk);
      waited++;
      running = 0;
      for (int c = 0; c < N_CTX; c++) begin
        if (u_dut.ctx_run[c] && ctx_comm[c] == MASS_COMM) running++;
      end
    end while (running < count && waited < 20000);
    check(running == count, $sformatf("destroy of many: %0d collectives running", running));
    // the eight-rank communicators keep the other queues busy meanwhile
    for (int c = 15; c < 23; c++) begin
      post_cmd(c % N_RINGS, allreduce(c, 40000, 64'h6000 + 64'(c), 1'b0));
    end
    repeat (100) @(negedge clk);
    always_ready = 1'b1;
    mass_dma_at  = 0;
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b1;
    regs_comm_cmd <= '{op: COMM_CMD_DESTROY, comm: comm_id_t'(MASS_COMM), entry: '0};
    if (storm) storm_start();
    do @(posedge clk); while (!comm_regs_cmd_ready);
    @(negedge clk);
    regs_comm_cmd_valid <= 1'b0;
    waited = 0;
    while (mass_cpls < count && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (storm) storm_stop();
    repeat (4) @(negedge clk);
    took = int'((mass_cpl_at - ((mass_dma_at > mass_destroy_at) ? mass_dma_at : mass_destroy_at)) / 2);
    mass_destroy_cycles = took;
    check(mass_cpls == count && took < 512, $sformatf(
          "destroy of many: %0d completions, the last %0d cycles after the destroy and the last transfer",
          mass_cpls,
          took
          ));
    foreach (cpls[i]) begin
      if (cpls[i].user_tag[63:16] == 48'h4D41_5353) begin
        check(cpls[i].status == ST_ABORT_DESTROY, "destroy of many: status");
      end
    end
    // the abort packets follow at their own pace
    waited = 0;
    do begin
      packets = 0;
      foreach (mass_packets[seq]) packets += mass_packets[seq];
      @(negedge clk);
      waited++;
    end while (packets < 12 * count && waited < 20000);
    check(mass_packets.size() == count, $sformatf(
          "destroy of many: packets for %0d collectives", mass_packets.size()));
    foreach (mass_packets[seq]) begin
      check(mass_packets[seq] == 12, $sformatf(
            "destroy of many: %0d abort packets for seq %0d", mass_packets[seq], seq));
    end
    check(mass_cnt_aborts == count, $sformatf("destroy of many: %0d abort counts", mass_cnt_aborts
          ));
    always_ready = 1'b0;
    wait_rings_empty(100000);
    check(cpls.size() == count + 8, $sformatf("destroy of many: %0d completions in all", cpls.size()
          ));
    foreach (cpls[i]) begin
      if (cpls[i].user_tag[63:16] != 48'h4D41_5353) begin
        check(cpls[i].status == ST_OK, "destroy of many: other collectives complete");
      end
    end
    check(pages_used == 0 && scr_seq_free_pages == npages_t'(N_PAGES) && seq_regs_idle,
          "destroy of many: pages and contexts back");
    cpls.delete();
  endtask

  // completion comes only after every write-back and every pair
  always @(posedge clk) begin
    if (rst_n && u_dut.cpl_done_valid) begin
      automatic int ctx = int'(u_dut.cpl_done_ctx);
      check(pending_pairs[ctx] == 0 || ctx_killed[ctx], "completion with a pair open");
      check(pending_dma[ctx] == 0, "completion with a load or write-back open");
      if (!u_dut.ctx_abort[ctx]) begin
        automatic int missing = 0;
        int left[string];
        left = sched_left[ctx];
        foreach (left[key]) missing += left[key];
        check(missing == 0, $sformatf(
              "comm %0d: completion with %0d pairs of the schedule unposted", ctx_comm[ctx], missing
              ));
      end
      if (!u_dut.ctx_abort[ctx] && !ctx_barrier[ctx]) begin
        check(ctx_bytes_done[ctx] == ctx_len[ctx], $sformatf(
              "comm %0d: completion after %0d of %0d bytes written",
              ctx_comm[ctx],
              ctx_bytes_done[ctx],
              ctx_len[ctx]
              ));
      end
    end
  end

  // cycle watchdog: a hang fails the test instead of running into the wall clock
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_seq: cycle watchdog after %0d cycles", CYCLE_LIMIT);
    $finish;
  end

endmodule
