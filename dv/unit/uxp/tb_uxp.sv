// Matcher test: posts and arrivals in both orders, retries, resends, duplicates, mismatch, kill, pair done, pool frees, dead posts, early sends, release paths, slot reuse, contexts that end under an arrival
module tb_uxp;
  import erm_pkg::*;

  localparam int unsigned HOLDOFF = 40;
  localparam int unsigned CYCLE_LIMIT = 200000;

  typedef struct {
    erm_dma_done_t done;
    int unsigned   due;
  } timed_done_t;

  typedef struct {
    erm_send_t   send;
    int unsigned cycle;
    int unsigned ahead;
  } sent_t;

  typedef struct {
    erm_ctl_pkt_t pkt;
    int unsigned  index;
    int unsigned  cycle;
  } retry_out_t;

  logic clk = 1'b0;
  logic rst_n;
  erm_ctl_t regs_all_ctl;
  logic seq_uxp_post_valid;
  logic uxp_seq_post_ready;
  erm_post_t seq_uxp_post;
  logic seq_uxp_post_early;
  logic uxp_seq_pair_done_valid;
  erm_dma_done_t uxp_seq_pair_done;
  logic seq_uxp_kill_valid;
  ctx_id_t seq_uxp_kill_ctx;
  logic uxp_seq_killed_valid;
  ctx_id_t uxp_seq_killed_ctx;
  erm_abort_t uxp_seq_abort;
  logic rx_uxp_beat_valid;
  logic uxp_rx_beat_ready;
  erm_rx_beat_t rx_uxp_beat;
  logic uxp_cmb_beat_valid;
  logic cmb_uxp_beat_ready;
  erm_cmb_beat_t uxp_cmb_beat;
  logic cmb_uxp_done_valid;
  erm_dma_done_t cmb_uxp_done;
  logic cmb_uxp_drained_valid;
  ctx_id_t cmb_uxp_drained_ctx;
  logic dma_uxp_hostwr_done_valid;
  erm_dma_done_t dma_uxp_hostwr_done;
  logic uxp_scr_hint_valid;
  erm_scr_addr_t uxp_scr_hint_addr;
  logic uxp_tx_host_send_valid;
  logic tx_uxp_host_send_ready;
  erm_send_t uxp_tx_host_send;
  logic uxp_tx_local_send_valid;
  logic tx_uxp_local_send_ready;
  erm_send_t uxp_tx_local_send;
  send_ahead_t uxp_tx_local_ahead;
  logic tx_uxp_host_start;
  logic [N_CTX-1:0] uxp_tx_ctx_queued;
  logic uxp_seq_early_room;
  logic seq_uxp_snap_valid;
  erm_early_snap_t seq_uxp_snap;
  logic tx_uxp_send_done_valid;
  erm_dma_done_t tx_uxp_send_done;
  logic uxp_tx_ctl_valid;
  logic tx_uxp_ctl_ready;
  erm_ctl_pkt_t uxp_tx_ctl;
  logic comm_all_destroy_valid;
  logic comm_uxp_commit_valid;
  comm_id_t comm_uxp_commit_comm;
  gen_t comm_uxp_commit_gen;
  logic comm_uxp_retired_valid = 1'b0;
  comm_id_t comm_uxp_retired_comm;
  gen_t comm_uxp_retired_gen;
  logic comm_uxp_retired_gone;
  erm_ctx_key_t [N_CTX-1:0] seq_uxp_ctx_keys;
  comm_id_t comm_all_destroy_comm;
  logic uxp_comm_user_valid;
  logic uxp_comm_user_inc;
  comm_id_t uxp_comm_user_comm;
  gen_t uxp_comm_user_gen;
  erm_cnt_evt_t uxp_cnt_evt;
  logic uxp_all_init_done;
  logic [QUOTA_W-1:0] uxp_regs_free_blocks;
  logic [N_CTX-1:0] tx_uxp_ctx_busy;

  // stimulus
  erm_post_t post_queue[$];
  erm_rx_beat_t rx_queue[$];
  int unsigned cycle = 0;
  int unsigned cmb_ready_percent = 100;
  int unsigned tx_ready_percent = 100;
  int unsigned host_ready_percent = 100;
  int unsigned local_ready_percent = 100;
  int unsigned tx_done_delay = 6;
  int unsigned arrival_quota = 0;
  int arrival_rank = -1;
  int unsigned seq_offset = 0;
  int unsigned users_up = 0;
  int unsigned users_down = 0;
  int unsigned sends_out[N_CTX];
  logic [N_CTX-1:0] ctx_aborting = '0;
  inc_t ctx_inc[N_CTX] = '{default: 8'd9};
  logic [N_CTX-1:0] ctx_gone = '0;

  // observations
  erm_cmb_beat_t cmb_seen[$];
  sent_t sends_seen[$];
  retry_out_t retries_seen[$];
  erm_dma_done_t pair_done_seen[$];
  ctx_id_t killed_seen[$];
  erm_abort_t abort_seen[$];
  erm_cnt_evt_t cnt_seen[$];
  int unsigned header_accept_cycle[$];
  timed_done_t cmb_done_pending[$];
  timed_done_t host_done_pending[$];
  timed_done_t send_done_pending[$];
  ctx_id_t drained_pending[$];
  int unsigned drained_due[$];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned retries_total = 0;
  int unsigned arrive_issue_cycle = 0;
  int unsigned post_issue_cycle = 0;
  int unsigned post_accept_cycle = 0;
  int unsigned announce_cycle = 0;
  int unsigned release_cycle = 0;

  always #1 clk = ~clk;

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $error("tb_uxp: still running after %0d cycles, %0d errors so far", CYCLE_LIMIT, errors);
      $finish;
    end
  end

  erm_uxp u_dut (.*);

  // the packet builder model starts a host send as it takes it
  assign tx_uxp_host_start = uxp_tx_host_send_valid && tx_uxp_host_send_ready;

  // every context is live, keyed as the posts and arrivals below key it
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      seq_uxp_ctx_keys[c] = '{
          valid: !ctx_gone[c],
          aborting: ctx_aborting[c],
          inc: ctx_inc[c],
          comm: comm_id_t'(c + 3),
          gen: 8'd5,
          seq: seq_t'(c * 7 + seq_offset)
      };
    end
  end

  // drivers and models, all from one block so that data changes after the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // posts and received beats
    if (seq_uxp_post_valid && uxp_seq_post_ready) void'(post_queue.pop_front());
    if (rx_uxp_beat_valid && uxp_rx_beat_ready) begin
      if (rx_uxp_beat.first) header_accept_cycle.push_back(cycle);
      void'(rx_queue.pop_front());
    end
    seq_uxp_post_valid <= (post_queue.size() != 0);
    seq_uxp_post <= (post_queue.size() != 0) ? post_queue[0] : '0;
    // a receive without a send stands for a fold, which the sequencer posts as early
    seq_uxp_post_early <= (post_queue.size() != 0) && post_queue[0].recv.valid &&
        !post_queue[0].send.valid;
    rx_uxp_beat_valid <= (rx_queue.size() != 0);
    rx_uxp_beat <= (rx_queue.size() != 0) ? rx_queue[0] : '0;

    // combine path model
    if (uxp_cmb_beat_valid && cmb_uxp_beat_ready) begin
      cmb_seen.push_back(uxp_cmb_beat);
      if (!uxp_cmb_beat.announce && !uxp_cmb_beat.drain &&
          uxp_cmb_beat.data != {32'(uxp_cmb_beat.recv.ctx), 32'(uxp_cmb_beat.recv.chunk),
                                32'(uxp_cmb_beat.beat + 1), 32'hfeed_0001 + uxp_cmb_beat.beat}) begin
        $error("uxp: combine beat %0d of ctx %0d chunk %0d carries wrong data", uxp_cmb_beat.beat,
               uxp_cmb_beat.recv.ctx, uxp_cmb_beat.recv.chunk);
        errors++;
      end
      if (uxp_cmb_beat.drain) begin
        drained_pending.push_back(uxp_cmb_beat.recv.ctx);
        drained_due.push_back(cycle + 8);
      end else if (!uxp_cmb_beat.announce && uxp_cmb_beat.last) begin
        if (uxp_cmb_beat.recv.kind == RCV_HOST) begin
          host_done_pending.push_back('{'{uxp_cmb_beat.recv.ctx, uxp_cmb_beat.recv.pair}, cycle + 9
                                      });
        end else begin
          cmb_done_pending.push_back('{'{uxp_cmb_beat.recv.ctx, uxp_cmb_beat.recv.pair}, cycle + 7
                                     });
        end
      end
    end
    cmb_uxp_beat_ready <= ($urandom_range(1, 100) <= cmb_ready_percent);
    cmb_uxp_done_valid <= 1'b0;
    if (cmb_done_pending.size() != 0 && cmb_done_pending[0].due <= cycle) begin
      cmb_uxp_done_valid <= 1'b1;
      cmb_uxp_done <= cmb_done_pending.pop_front().done;
    end
    dma_uxp_hostwr_done_valid <= 1'b0;
    if (host_done_pending.size() != 0 && host_done_pending[0].due <= cycle) begin
      dma_uxp_hostwr_done_valid <= 1'b1;
      dma_uxp_hostwr_done <= host_done_pending.pop_front().done;
    end
    cmb_uxp_drained_valid <= 1'b0;
    if (drained_pending.size() != 0 && drained_due[0] <= cycle) begin
      cmb_uxp_drained_valid <= 1'b1;
      cmb_uxp_drained_ctx   <= drained_pending.pop_front();
      void'(drained_due.pop_front());
    end

    // packet builder model: a host send starts as it is taken
    if (uxp_tx_host_send_valid && tx_uxp_host_send_ready) begin
      sends_seen.push_back('{uxp_tx_host_send, cycle, 0});
      send_done_pending.push_back('{'{uxp_tx_host_send.ctx, uxp_tx_host_send.pair},
                                  cycle + tx_done_delay});
    end
    if (uxp_tx_local_send_valid && tx_uxp_local_send_ready) begin
      sends_seen.push_back('{uxp_tx_local_send, cycle, uxp_tx_local_ahead});
      send_done_pending.push_back('{'{uxp_tx_local_send.ctx, uxp_tx_local_send.pair},
                                  cycle + tx_done_delay});
    end
    if (uxp_tx_ctl_valid && tx_uxp_ctl_ready) begin
      retries_seen.push_back('{uxp_tx_ctl, retries_total, cycle});
      retries_total++;
    end
    if ((uxp_tx_host_send_valid && tx_uxp_host_send_ready) ||
        (uxp_tx_local_send_valid && tx_uxp_local_send_ready))
      release_cycle <= cycle;
    if (uxp_cmb_beat_valid && cmb_uxp_beat_ready && uxp_cmb_beat.announce) announce_cycle <= cycle;
    if (seq_uxp_post_valid && uxp_seq_post_ready) post_accept_cycle <= cycle;
    if (u_dut.u_match.op_m0 == 3'd1) arrive_issue_cycle <= cycle;
    if (u_dut.u_match.op_m0 == 3'd2) post_issue_cycle <= cycle;
    tx_uxp_local_send_ready <= ($urandom_range(
        1, 100
    ) <= tx_ready_percent) && ($urandom_range(
        1, 100
    ) <= local_ready_percent);
    tx_uxp_host_send_ready <= ($urandom_range(
        1, 100
    ) <= tx_ready_percent) && ($urandom_range(
        1, 100
    ) <= host_ready_percent);
    tx_uxp_ctl_ready <= ($urandom_range(1, 100) <= tx_ready_percent);
    tx_uxp_send_done_valid <= 1'b0;
    if (send_done_pending.size() != 0 && send_done_pending[0].due <= cycle) begin
      tx_uxp_send_done_valid <= 1'b1;
      tx_uxp_send_done <= send_done_pending.pop_front().done;
    end

    // every send taken counts as started until its done has gone out
    for (int c = 0; c < N_CTX; c++) begin
      int taken;
      taken = int'(uxp_tx_host_send_valid && tx_uxp_host_send_ready &&
                   uxp_tx_host_send.ctx == c) +
          int'(uxp_tx_local_send_valid && tx_uxp_local_send_ready && uxp_tx_local_send.ctx == c);
      sends_out[c] = sends_out[c] + taken -
          int'(tx_uxp_send_done_valid && tx_uxp_send_done.ctx == c);
      tx_uxp_ctx_busy[c] <= (sends_out[c] != 0) || (taken != 0);
    end

    // events
    if (rst_n) begin
      if (uxp_seq_pair_done_valid) pair_done_seen.push_back(uxp_seq_pair_done);
      if (uxp_seq_killed_valid) killed_seen.push_back(uxp_seq_killed_ctx);
      if (uxp_seq_abort.valid) abort_seen.push_back(uxp_seq_abort);
      if (uxp_cnt_evt.valid) cnt_seen.push_back(uxp_cnt_evt);
      if (uxp_comm_user_valid && uxp_comm_user_inc) users_up++;
      if (uxp_comm_user_valid && !uxp_comm_user_inc) users_down++;
    end
  end

  // Communicator table model for the communicators that a test commits or
  // destroys: a pool user of a retired generation, or of a destroyed
  // communicator, is reported back a few cycles after it counts in.
  typedef struct {
    comm_id_t    comm;
    gen_t        gen;
    logic        gone;
    int unsigned due;
  } report_t;

  int model_gen[int];
  bit model_gone[int];
  report_t reports[$];

  always @(posedge clk) begin
    comm_uxp_retired_valid <= 1'b0;
    if (rst_n && uxp_comm_user_valid && uxp_comm_user_inc) begin
      int c;
      c = int'(uxp_comm_user_comm);
      if (model_gone.exists(c)) begin
        reports.push_back('{uxp_comm_user_comm, uxp_comm_user_gen, 1'b1, cycle + 4});
      end else if (model_gen.exists(
              c
          ) && (uxp_comm_user_gen != gen_t'(model_gen[c])) && !gen_ahead(
              gen_t'(model_gen[c]), uxp_comm_user_gen
          )) begin
        reports.push_back('{uxp_comm_user_comm, uxp_comm_user_gen, 1'b0, cycle + 4});
      end
    end
    if (reports.size() != 0 && reports[0].due <= cycle) begin
      report_t report;
      report = reports.pop_front();
      comm_uxp_retired_valid <= 1'b1;
      comm_uxp_retired_comm  <= report.comm;
      comm_uxp_retired_gen   <= report.gen;
      comm_uxp_retired_gone  <= report.gone;
    end
  end

  // builders
  function automatic erm_post_t make_post(int ctx, int pair, int rchunk, int schunk, int step,
                                          int bytes, bit has_recv, bit has_send);
    erm_post_t post;
    post = '0;
    post.recv.valid = has_recv;
    post.recv.ctx = ctx_id_t'(ctx);
    post.recv.pair = pair_id_t'(pair);
    post.recv.step = step_t'(step);
    post.recv.chunk = chunk_t'(rchunk);
    post.recv.bytes = pkt_bytes_t'(bytes);
    post.recv.kind = RCV_COMBINE;
    post.recv.dtype = DT_FP32;
    post.recv.op = OP_SUM;
    post.recv.operand_vline = vline_t'(ctx * 16 + pair);
    post.recv.result_vline = vline_t'(ctx * 16 + pair + 1000);
    post.send.valid = has_send;
    post.send.ctx = ctx_id_t'(ctx);
    post.send.pair = pair_id_t'(pair);
    post.send.handle = handle_t'(16'h100 + ctx);
    post.send.comm = comm_id_t'(ctx + 3);
    post.send.gen = 8'd5;
    post.send.seq = seq_t'(ctx * 7 + seq_offset);
    post.send.step = step_t'(step);
    post.send.chunk = chunk_t'(schunk);
    post.send.dtype = DT_FP32;
    post.send.op = OP_SUM;
    post.send.src_rank = rank_t'(ctx + 100);
    post.send.bytes = pkt_bytes_t'(bytes);
    post.send.src = SRC_SCRATCH;
    post.send.inc = 8'd9;
    post.recv.inc = 8'd9;
    post.send.src_vline = vline_t'(ctx * 16 + pair);
    return post;
  endfunction

  task automatic add_arrival(
      rx_class_e cls, int ctx, int chunk, int step, int bytes, dtype_e dtype = DT_FP32,
      bit truncate = 1'b0, int unsigned cut_beat = 2, bit comm_valid = 1'b1, bit gen_active = 1'b1);
    erm_rx_beat_t beat;
    int unsigned  beats;
    beats = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    beat = '0;
    beat.first = 1'b1;
    beat.last = (beats == 0) || (cls != RXC_CTX_DATA && cls != RXC_UNEXPECTED);
    beat.keep = '1;
    beat.hdr.rx_class = cls;
    beat.hdr.ctx_hit = (cls == RXC_CTX_DATA || cls == RXC_RETRY);
    beat.hdr.ctx = ctx_id_t'(ctx);
    beat.hdr.handle = handle_t'(16'h200 + ctx);
    beat.hdr.own_rank = (arrival_rank >= 0) ? rank_t'(arrival_rank) : rank_t'(ctx + 100);
    beat.hdr.quota_blocks = QUOTA_W'(arrival_quota);
    // the parser's view of the communicator, with no rank for an invalid one
    beat.hdr.comm_valid = comm_valid && (cls != RXC_NACK_ONLY);
    beat.hdr.gen_active = gen_active && beat.hdr.comm_valid;
    if (!beat.hdr.comm_valid) beat.hdr.own_rank = '0;
    beat.hdr.hdr.pkt_type = (cls == RXC_RETRY) ? PKT_RETRY : PKT_DATA;
    beat.hdr.hdr.comm = comm_id_t'(ctx + 3);
    beat.hdr.hdr.gen = 8'd5;
    beat.hdr.hdr.seq = seq_t'(ctx * 7 + seq_offset);
    beat.hdr.hdr.step = step_t'(step);
    beat.hdr.hdr.chunk = chunk_t'(chunk);
    beat.hdr.hdr.dtype = dtype;
    beat.hdr.hdr.op = OP_SUM;
    beat.hdr.hdr.src_rank = rank_t'(ctx + 200);
    beat.hdr.hdr.payload_bytes = (cls == RXC_RETRY) ? 0 : 32'(bytes);
    rx_queue.push_back(beat);
    if (beat.last) return;
    for (int unsigned i = 1; i <= beats; i++) begin
      beat = '0;
      beat.last = (i == beats) || (truncate && i == cut_beat);
      beat.keep = (truncate && i == cut_beat) ? '0 : '1;
      beat.data = {32'(ctx), 32'(chunk), 32'(i), 32'hfeed_0000 + i};
      rx_queue.push_back(beat);
      if (beat.last) break;
    end
  endtask

  task automatic wait_idle(int unsigned extra = 30);
    while (post_queue.size() != 0 || rx_queue.size() != 0) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      $error("uxp: %s", what);
      errors++;
    end
  endtask

  function automatic int count_cnt(cnt_idx_e idx);
    int n;
    n = 0;
    foreach (cnt_seen[i]) if (cnt_seen[i].idx == idx) n++;
    return n;
  endfunction

  function automatic int count_done(int ctx, int pair);
    int n;
    n = 0;
    foreach (pair_done_seen[i]) begin
      if (pair_done_seen[i].ctx == ctx && pair_done_seen[i].pair == pair) n++;
    end
    return n;
  endfunction

  function automatic int count_announce(int ctx, int pair);
    int n;
    n = 0;
    foreach (cmb_seen[i]) begin
      if (cmb_seen[i].announce && cmb_seen[i].recv.ctx == ctx && cmb_seen[i].recv.pair == pair) n++;
    end
    return n;
  endfunction

  function automatic int find_send(int ctx, int pair, bit resend);
    for (int i = sends_seen.size() - 1; i >= 0; i--) begin
      if (sends_seen[i].send.ctx == ctx && sends_seen[i].send.pair == pair &&
          sends_seen[i].send.resend == resend)
        return i;
    end
    return -1;
  endfunction

  function automatic void clear_seen();
    cmb_seen.delete();
    sends_seen.delete();
    retries_seen.delete();
    pair_done_seen.delete();
    killed_seen.delete();
    abort_seen.delete();
    cnt_seen.delete();
    header_accept_cycle.delete();
  endfunction

  `include "tb_uxp_pool.svh"
  `include "tb_uxp_random.svh"
  `include "tb_uxp_frees.svh"
  `include "tb_uxp_retry_burst.svh"
  `include "tb_uxp_early.svh"
  `include "tb_uxp_dead.svh"
  `include "tb_uxp_paths.svh"
  `include "tb_uxp_drain.svh"
  `include "tb_uxp_reuse.svh"
  `include "tb_uxp_late.svh"

  initial begin
    int index;
    rst_n = 1'b0;
    regs_all_ctl = '0;
    regs_all_ctl.retry_holdoff = 16'(HOLDOFF);
    seq_uxp_kill_valid = 1'b0;
    seq_uxp_kill_ctx = '0;
    comm_all_destroy_valid = 1'b0;
    comm_all_destroy_comm = '0;
    comm_uxp_commit_valid = 1'b0;
    comm_uxp_commit_comm = '0;
    comm_uxp_commit_gen = '0;
    seq_uxp_post_valid = 1'b0;
    rx_uxp_beat_valid = 1'b0;
    cmb_uxp_done_valid = 1'b0;
    cmb_uxp_done = '0;
    cmb_uxp_drained_valid = 1'b0;
    cmb_uxp_drained_ctx = '0;
    dma_uxp_hostwr_done_valid = 1'b0;
    dma_uxp_hostwr_done = '0;
    tx_uxp_send_done_valid = 1'b0;
    tx_uxp_send_done = '0;
    tx_uxp_ctx_busy = '0;
    foreach (sends_out[c]) sends_out[c] = 0;
    tx_uxp_host_send_ready = 1'b0;
    tx_uxp_local_send_ready = 1'b0;
    seq_uxp_snap_valid = 1'b0;
    seq_uxp_snap = '0;
    tx_uxp_ctl_ready = 1'b0;
    cmb_uxp_beat_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(uxp_all_init_done, "init done after reset");
    check(uxp_regs_free_blocks == QUOTA_W'(POOL_BLOCKS), "every pool block free after reset");

    // post, then the partner's chunk: combined, send released at once
    post_queue.push_back(make_post(1, 2, 34, 35, 3, 300, 1, 1));
    wait_idle(5);
    add_arrival(RXC_CTX_DATA, 1, 34, 3, 300);
    wait_idle();
    index = find_send(1, 2, 0);
    check(index == 0 && sends_seen[index].send.stamp == 0, "post: send released with stamp 0");
    check(count_announce(1, 2) == 1, "post then arrival: one announce");
    check(
        cmb_seen.size() == 4 && cmb_seen[3].last && cmb_seen[3].beat == 2 &&
          cmb_seen[1].data == {32'd1, 32'd34, 32'd1, 32'hfeed_0001},
        "post then arrival: three payload beats with beat numbers");
    check(count_done(1, 2) == 1, "post then arrival: pair done");
    check(retries_seen.size() == 0, "post then arrival: no retry");
    clear_seen();

    // latency: header in to announce out, post in to send out
    post_queue.push_back(make_post(1, 3, 36, 37, 3, 128, 1, 1));
    wait_idle(5);
    $display("uxp latency: post taken at %0d, send offered at %0d (%0d cycles)", post_accept_cycle,
             release_cycle, release_cycle - post_accept_cycle);
    add_arrival(RXC_CTX_DATA, 1, 36, 3, 128);
    wait_idle();
    $display("uxp latency: header taken at %0d, announce offered at %0d (%0d cycles)",
             header_accept_cycle[0], announce_cycle, announce_cycle - header_accept_cycle[0]);
    check(release_cycle - post_accept_cycle == 1, "latency: post to send in one cycle");
    check(announce_cycle - header_accept_cycle[0] == 2,
          "latency: header to announce in two cycles");
    clear_seen();

    // arrival first: refused with a retry, payload dropped, send stamped behind it
    add_arrival(RXC_CTX_DATA, 2, 10, 1, 256);
    wait_idle();
    check(retries_seen.size() == 1, "arrival first: one retry");
    check(
        retries_seen[0].pkt.hdr.pkt_type == PKT_RETRY && retries_seen[0].pkt.hdr.chunk == 10 &&
          retries_seen[0].pkt.hdr.step == 1 && retries_seen[0].pkt.hdr.payload_bytes == 0 &&
          retries_seen[0].pkt.handle == 16'h202 && retries_seen[0].pkt.hdr.src_rank == 102,
        "arrival first: retry header");
    check(cmb_seen.size() == 0, "arrival first: nothing combined");
    check(count_cnt(CNT_RETRY_SENT) == 1, "arrival first: RETRY_SENT counted");
    post_queue.push_back(make_post(2, 0, 10, 11, 1, 256, 1, 1));
    wait_idle();
    index = find_send(2, 0, 0);
    check(index >= 0 && sends_seen[index].send.stamp == 1, "arrival first: send stamp 1");
    add_arrival(RXC_CTX_DATA, 2, 10, 1, 256);
    wait_idle();
    check(count_announce(2, 0) == 1 && count_done(2, 0) == 1, "arrival first: resend combined");
    clear_seen();

    // unexpected and invalid-communicator packets are refused too
    add_arrival(RXC_UNEXPECTED, 9, 4, 2, 200);
    add_arrival(RXC_NACK_ONLY, 9, 5, 2, 0);
    wait_idle();
    check(
        retries_seen.size() == 2 && retries_seen[0].pkt.hdr.chunk == 4 &&
          retries_seen[1].pkt.hdr.chunk == 5,
        "unexpected and invalid communicator: retries");
    clear_seen();

    // neighbouring cycles, arrival one cycle ahead of the post
    neighbour_case(3, 1);
    // neighbouring cycles, post one cycle ahead of the arrival
    neighbour_case(4, 0);
    clear_seen();

    // retry received: exactly one resend after the holdoff, pair waits for it
    post_queue.push_back(make_post(5, 1, 20, 21, 2, 128, 1, 1));
    wait_idle(20);
    add_arrival(RXC_RETRY, 5, 21, 2, 0);
    wait_idle(5);
    check(count_cnt(CNT_RETRY_RCVD) == 1, "retry received: RETRY_RCVD counted");
    repeat (HOLDOFF + 20) @(posedge clk);
    index = find_send(5, 1, 1);
    check(index >= 0, "retry received: resend released");
    if (index >= 0) begin
      check(sends_seen[index].cycle >= header_accept_cycle[0] + HOLDOFF,
            "retry received: resend not before the holdoff");
      check(sends_seen[index].send.chunk == 21 && sends_seen[index].send.step == 2,
            "retry received: resend key");
    end
    check(sends_seen.size() == 2, "retry received: one resend only");
    add_arrival(RXC_CTX_DATA, 5, 20, 2, 128);
    wait_idle();
    check(count_done(5, 1) == 1, "retry received: pair done after the resend");
    add_arrival(RXC_RETRY, 5, 40, 2, 0);
    wait_idle(HOLDOFF + 10);
    check(sends_seen.size() == 2, "retry for no send: no resend");
    clear_seen();

    // pair done waits for the resend owed
    tx_done_delay = 200;
    post_queue.push_back(make_post(6, 0, 12, 13, 2, 128, 1, 1));
    wait_idle(2);
    add_arrival(RXC_RETRY, 6, 13, 2, 0);
    add_arrival(RXC_CTX_DATA, 6, 12, 2, 128);
    wait_idle(HOLDOFF + 60);
    check(count_done(6, 0) == 0, "owed resend: pair not done while sends are out");
    tx_done_delay = 6;
    repeat (300) @(posedge clk);
    check(count_done(6, 0) == 1, "owed resend: pair done once the resend left");
    clear_seen();

    // half pairs and header-only pairs
    post_queue.push_back(make_post(7, 0, 1, 0, 2, 0, 0, 1));
    post_queue.push_back(make_post(7, 1, 2, 0, 2, 384, 1, 0));
    post_queue.push_back(make_post(7, 2, 3, 3, 2, 0, 1, 1));
    wait_idle();
    check(count_done(7, 0) == 1, "send-only pair done after its send");
    check(count_done(7, 1) == 0, "receive-only pair waits for its receive");
    add_arrival(RXC_CTX_DATA, 7, 2, 2, 384);
    add_arrival(RXC_CTX_DATA, 7, 3, 2, 0);
    wait_idle();
    check(count_done(7, 1) == 1, "receive-only pair done after the combine");
    check(count_done(7, 2) == 1 && count_announce(7, 2) == 0,
          "header-only pair done without a combine");
    clear_seen();

    // duplicates: the same chunk again, and an older step
    add_arrival(RXC_CTX_DATA, 7, 2, 2, 384);
    add_arrival(RXC_CTX_DATA, 7, 2, 1, 384);
    wait_idle();
    check(count_cnt(CNT_DUPLICATE) == 2 && cmb_seen.size() == 0 && retries_seen.size() == 0,
          "duplicates dropped and counted");
    clear_seen();

    // mismatch and a truncated packet abort the context
    post_queue.push_back(make_post(8, 0, 4, 5, 2, 256, 1, 1));
    post_queue.push_back(make_post(10, 0, 4, 5, 2, 512, 1, 1));
    wait_idle(5);
    add_arrival(RXC_CTX_DATA, 8, 4, 2, 256, DT_INT32);
    add_arrival(RXC_CTX_DATA, 10, 4, 2, 512, DT_FP32, 1'b1);
    wait_idle();
    check(
        abort_seen.size() == 2 && abort_seen[0].ctx == 8 && abort_seen[0].reason == ST_MISMATCH &&
          abort_seen[1].ctx == 10,
        "mismatch and truncation abort");
    clear_seen();

    // kill in the middle of a packet: rest discarded, drain, then killed
    post_queue.push_back(make_post(11, 0, 6, 7, 3, 2048, 1, 1));
    post_queue.push_back(make_post(11, 1, 8, 9, 3, 128, 1, 0));
    wait_idle(2);
    cmb_ready_percent = 20;
    add_arrival(RXC_CTX_DATA, 11, 6, 3, 2048);
    while (cmb_seen.size() < 4) @(posedge clk);
    @(posedge clk);
    seq_uxp_kill_valid <= 1'b1;
    seq_uxp_kill_ctx   <= 6'd11;
    @(posedge clk);
    seq_uxp_kill_valid <= 1'b0;
    wait_idle(100);
    cmb_ready_percent = 100;
    check(killed_seen.size() == 1 && killed_seen[0] == 11, "kill: killed reported");
    check(cmb_seen[$].drain && cmb_seen[$].recv.ctx == 11, "kill: drain beat last");
    check(cmb_seen.size() < 18, "kill: rest of the packet discarded");
    check(count_done(11, 0) == 0 && count_done(11, 1) == 0, "kill: no pair done");
    add_arrival(RXC_CTX_DATA, 11, 8, 3, 128);
    wait_idle();
    check(count_announce(11, 1) == 0, "kill: posted receives cleared");
    clear_seen();

    // kill while a receive waits for room to announce: its payload is discarded
    cmb_ready_percent = 0;
    post_queue.push_back(make_post(14, 0, 6, 7, 3, 256, 1, 1));
    post_queue.push_back(make_post(15, 0, 6, 7, 3, 512, 1, 1));
    wait_idle(2);
    add_arrival(RXC_CTX_DATA, 14, 6, 3, 256);
    add_arrival(RXC_CTX_DATA, 15, 6, 3, 512);
    while (u_dut.u_steer.state_q != u_dut.u_steer.STATE_ANNOUNCE) @(posedge clk);
    seq_uxp_kill_valid <= 1'b1;
    seq_uxp_kill_ctx   <= 6'd15;
    @(posedge clk);
    seq_uxp_kill_valid <= 1'b0;
    repeat (10) @(posedge clk);
    cmb_ready_percent = 100;
    wait_idle(100);
    check(killed_seen.size() == 1 && killed_seen[0] == 15, "kill before announce: killed reported");
    check(count_announce(14, 0) == 1 && count_done(14, 0) == 1,
          "kill before announce: the packet ahead combined");
    check(count_announce(15, 0) == 0 && count_done(15, 0) == 0,
          "kill before announce: nothing combined");
    clear_seen();

    run_early();
    run_paths();
    run_kill_register();
    run_pool();
    run_frees();
    run_retry_burst();
    run_dead_posts();
    run_drain_turn();
    run_reuse();
    run_header_blocks();
    run_invalid_comm();
    run_late_context();

    run_random(120, 70);
    seq_offset = 1000;
    run_random(400, 100);

    $display("tb_uxp: %0d checks, %0d errors in %0d cycles", checks, errors, cycle);
    $finish;
  end

  // An arrival and a post of one key enter the pipeline in neighbouring cycles
  task automatic neighbour_case(int ctx, bit arrival_first);
    int index;
    int retries_before;
    retries_before = retries_seen.size();
    wait_idle(5);
    @(posedge clk);
    if (arrival_first) begin
      add_arrival(RXC_CTX_DATA, ctx, 15, 4, 128);
      @(posedge clk);
      post_queue.push_back(make_post(ctx, 3, 15, 16, 4, 128, 1, 1));
    end else begin
      post_queue.push_back(make_post(ctx, 3, 15, 16, 4, 128, 1, 1));
      @(posedge clk);
      add_arrival(RXC_CTX_DATA, ctx, 15, 4, 128);
    end
    wait_idle();
    index = find_send(ctx, 3, 0);
    if (arrival_first) begin
      check(retries_seen.size() == retries_before + 1, "arrival a cycle ahead: refused");
      check(post_issue_cycle == arrive_issue_cycle + 1,
            "arrival a cycle ahead: neighbouring cycles");
      check(index >= 0 && sends_seen[index].send.stamp == 16'(retries_total),
            "arrival a cycle ahead: send stamped behind the retry");
      check(count_announce(ctx, 3) == 0, "arrival a cycle ahead: not combined");
      add_arrival(RXC_CTX_DATA, ctx, 15, 4, 128);
      wait_idle();
    end else begin
      check(arrive_issue_cycle == post_issue_cycle + 1, "post a cycle ahead: neighbouring cycles");
      check(retries_seen.size() == retries_before, "post a cycle ahead: no retry");
    end
    check(count_announce(ctx, 3) == 1 && count_done(ctx, 3) == 1, "neighbours: combined once");
  endtask

endmodule
