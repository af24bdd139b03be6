// Completion writer test: host queues with a software model, bursts of waiting entries, full
// queues, moderation, failed bursts
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off SYNCASYNCNET
// verilator lint_off MULTIDRIVENPROC
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// The models keep their books in blocking int variables inside clocked
// blocks, several of them count into one error total, and rst_n drives both
// the design and the models, so these rules do not fit a testbench.
module tb_cq;
  import erm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  erm_cq_cfg_t [N_CQ-1:0] cfg;
  erm_db_t db;
  ring_idx_t [N_CQ-1:0] tail;
  logic cpl_valid;
  erm_cpl_req_t cpl;
  logic [N_CQ-1:0] ready;
  logic wr_valid;
  logic wr_ready;
  erm_cplwr_req_t wr;
  logic beat_valid;
  logic beat_ready;
  erm_cplwr_beat_t beat;
  logic wr_done;
  logic wr_err;
  logic [N_CQ-1:0] irq;
  logic [N_CQ-1:0] cq_error;
  logic [1:0] drop_count;
  int unsigned drops_seen = 0;

  int unsigned errors = 0;
  int unsigned produced = 0;
  int unsigned accepted = 0;
  int unsigned consumed = 0;
  int unsigned irqs = 0;
  int unsigned full_cycles = 0;
  int unsigned passed_while_full = 0;

  always #2 clk = ~clk;

  initial begin
    #1 rst_n = 1'b0;
    #4000000;
    $error("tb_cq: time limit");
    $finish;
  end

  erm_cq_writer u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cq_cfg       (cfg),
      .regs_cq_db        (db),
      .cq_regs_tail      (tail),
      .cq_regs_error     (cq_error),
      .cq_regs_drop_count(drop_count),
      .seq_cq_cpl_valid  (cpl_valid),
      .seq_cq_cpl        (cpl),
      .cq_seq_ready      (ready),
      .cq_dma_wr_valid   (wr_valid),
      .dma_cq_wr_ready   (wr_ready),
      .cq_dma_wr         (wr),
      .cq_dma_beat_valid (beat_valid),
      .dma_cq_beat_ready (beat_ready),
      .cq_dma_beat       (beat),
      .dma_cq_wr_done    (wr_done),
      .dma_cq_wr_err     (wr_err),
      .irq               (irq)
  );

  // ---------------------------------------------------------------------------
  // sequencer side: per-queue lists of completions not yet accepted

  erm_cpl_t waiting[N_CQ][$];
  erm_cpl_t in_queue[N_CQ][$];
  int unsigned produce_pct = 0;
  int unsigned produce_mask = 16'hFFFF;
  longint unsigned tag_counter = 0;

  function automatic erm_cpl_t new_completion(int unsigned q);
    erm_cpl_t c;
    c = '0;
    tag_counter++;
    c.user_tag = {8'(q), 56'(tag_counter)};
    c.seq = 16'($urandom);
    c.status = status_e'($urandom_range(0, 8));
    c.gen = 8'($urandom);
    c.sq_head = 16'($urandom);
    c.ring = 4'($urandom);
    return c;
  endfunction

  // The offer may name a queue that is not ready, and then nothing is taken.

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_valid && ready[cpl.cq]) begin
        in_queue[cpl.cq].push_back(waiting[cpl.cq].pop_front());
        accepted++;
      end
      for (int q = 0; q < N_CQ; q++) begin
        if (produce_mask[q] && $urandom_range(1, 1000) <= produce_pct) begin
          waiting[q].push_back(new_completion(q));
          produced++;
        end
      end
      cpl_valid <= 1'b0;
      for (int tries = 0; tries < 4; tries++) begin
        int q;
        q = $urandom_range(0, N_CQ - 1);
        if (waiting[q].size() > 0 && (ready[q] || tries == 3)) begin
          cpl_valid <= 1'b1;
          cpl.cq <= cq_id_t'(q);
          cpl.entry <= waiting[q][0];
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA engine and host memory

  // A burst's entries land in memory at its write response unless one of them is marked to
  // fail. Beats are taken at a random rate and checked against the burst rule as they come.
  typedef struct {
    erm_cplwr_req_t req;
    int unsigned beats;
    erm_cpl_t entries[longint unsigned];
    bit failed;
    longint unsigned due;
  } burst_t;

  burst_t aw_bursts[$];
  burst_t flight[$];
  erm_cpl_t memory[longint unsigned];
  bit fail_addr[longint unsigned];
  int unsigned wr_ready_pct = 70;
  int unsigned beat_ready_pct = 80;
  int unsigned latency_max = 40;
  int unsigned bursts_seen[N_CQ];
  int unsigned entries_seen[N_CQ];
  int unsigned largest_burst[N_CQ];
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  // one clock is four time units
  function automatic longint unsigned cycle();
    return $time / 4;
  endfunction

  // A burst already on its way when its queue is disabled may still come, in the old ring.
  longint unsigned old_base[N_CQ];
  int unsigned old_log2_size[N_CQ];

  task automatic check_burst_start(erm_cplwr_req_t r);
    int unsigned q = r.cq;
    longint unsigned ring_end = cfg[q].base + 16 * (longint'(1) << cfg[q].log2_size);
    longint unsigned old_end = old_base[q] + 16 * (longint'(1) << old_log2_size[q]);
    if ((r.addr < cfg[q].base || r.addr >= ring_end) && (r.addr < old_base[q] || r.addr >= old_end)
        || r.addr[3:0] != 0) begin
      $error("queue %0d: burst at %h outside its ring", q, r.addr);
      errors++;
    end
    if ((r.addr >> 12) != (((r.addr >> 7) + r.len) >> 5)) begin
      $error("queue %0d: burst at %h of %0d beats crosses 4 KiB", q, r.addr, r.len + 1);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      wr_done <= 1'b0;
      wr_err  <= 1'b0;
      drops_seen += drop_count;
      if (flight.size() > 0 && flight[0].due <= cycle()) begin
        burst_t b;
        b = flight.pop_front();
        outstanding--;
        if (b.failed) begin
          wr_err <= 1'b1;
        end else begin
          foreach (b.entries[a]) memory[a] = b.entries[a];
        end
        wr_done <= 1'b1;
      end
      if (beat_valid && beat_ready) begin
        if (aw_bursts.size() == 0) begin
          $error("beat with no burst handed over");
          errors++;
        end else begin
          longint unsigned line;
          int unsigned q;
          line = (aw_bursts[0].req.addr >> 7) + aw_bursts[0].beats;
          q = aw_bursts[0].req.cq;
          if (aw_bursts[0].beats == 0 && (beat.strb & ((128'd1 << aw_bursts[0].req.addr[6:0]) - 1)) != 0)
          begin
            $error("queue %0d: strobes below the burst's first entry", q);
            errors++;
          end
          if (beat.last != (aw_bursts[0].beats == aw_bursts[0].req.len)) begin
            $error("queue %0d: last flag on beat %0d of %0d", q, aw_bursts[0].beats,
                   aw_bursts[0].req.len + 1);
            errors++;
          end
          for (int lane = 0; lane < 8; lane++) begin
            longint unsigned a;
            a = (line << 7) + 16 * lane;
            if (beat.strb[lane*16+:16] == '0) continue;
            if (beat.strb[lane*16+:16] != '1 || a < aw_bursts[0].req.addr) begin
              $error("queue %0d: strobes of lane %0d at %h", q, lane, a);
              errors++;
            end
            if (aw_bursts[0].entries.size() != 0 && !aw_bursts[0].entries.exists(a - 16)) begin
              $error("queue %0d: burst entries not consecutive at %h", q, a);
              errors++;
            end
            aw_bursts[0].entries[a] = beat.data[lane*128+:128];
            if (fail_addr.exists(a)) aw_bursts[0].failed = 1'b1;
          end
          aw_bursts[0].beats++;
          if (beat.last) begin
            burst_t b;
            longint unsigned due;
            b = aw_bursts.pop_front();
            bursts_seen[q]++;
            entries_seen[q] += b.entries.size();
            if (b.entries.size() > largest_burst[q]) largest_burst[q] = b.entries.size();
            due = cycle() + $urandom_range(2, latency_max);
            if (flight.size() > 0 && flight[$].due >= due) due = flight[$].due + 1;
            b.due = due;
            flight.push_back(b);
          end
        end
      end
      if (wr_valid && wr_ready) begin
        burst_t b;
        b.req = wr;
        b.beats = 0;
        b.failed = 1'b0;
        check_burst_start(wr);
        aw_bursts.push_back(b);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      wr_ready   <= ($urandom_range(1, 100) <= wr_ready_pct);
      beat_ready <= ($urandom_range(1, 100) <= beat_ready_pct) && (aw_bursts.size() != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // software: consume by phase, ring the head doorbell

  int unsigned sw_head[N_CQ];
  logic sw_phase[N_CQ];
  int unsigned sw_told[N_CQ];
  logic [N_CQ-1:0] consumer_stalled = '0;
  int unsigned consume_pct = 30;
  int unsigned seen_tail[N_CQ];
  logic writer_phase[N_CQ];

  function automatic longint unsigned slot_addr(int unsigned q, int unsigned slot);
    return cfg[q].base + 16 * slot;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int rung;
      db.valid <= 1'b0;
      rung = 0;
      for (int q = 0; q < N_CQ; q++) begin
        int unsigned size;
        size = 1 << cfg[q].log2_size;
        if (!cfg[q].enable) begin
          seen_tail[q] = 0;
          writer_phase[q] = 1'b1;
        end
        // tail moves only over entries that are in memory, each with its pass's phase
        while (cfg[q].enable && seen_tail[q] != tail[q]) begin
          longint unsigned a;
          a = slot_addr(q, seen_tail[q]);
          if (!memory.exists(a) || memory[a].phase != writer_phase[q]) begin
            $error("queue %0d: tail passed slot %0d before its entry was written", q, seen_tail[q]);
            errors++;
          end
          seen_tail[q] = (seen_tail[q] + 1) % size;
          if (seen_tail[q] == 0) writer_phase[q] = !writer_phase[q];
        end
        if (cfg[q].enable && !consumer_stalled[q] && $urandom_range(1, 100) <= consume_pct) begin
          longint unsigned a;
          a = slot_addr(q, sw_head[q]);
          if (memory.exists(a) && memory[a].phase == sw_phase[q]) begin
            erm_cpl_t want;
            erm_cpl_t got;
            got = memory[a];
            if (in_queue[q].size() == 0) begin
              $error("queue %0d: unexpected entry %p", q, got);
              errors++;
            end else begin
              want = in_queue[q].pop_front();
              want.phase = sw_phase[q];
              if (got != want) begin
                $error("queue %0d slot %0d: %p, expected %p", q, sw_head[q], got, want);
                errors++;
              end
            end
            consumed++;
            sw_head[q] = (sw_head[q] + 1) % size;
            if (sw_head[q] == 0) sw_phase[q] = !sw_phase[q];
          end
        end
        if (rung == 0 && sw_told[q] != sw_head[q] && $urandom_range(0, 3) == 0) begin
          db.valid <= 1'b1;
          db.index <= 5'(q);
          db.value <= 16'(sw_head[q] + (size * $urandom_range(0, 3)));
          sw_told[q] = sw_head[q];
          rung = 1;
        end
      end
    end
  end

  // full queues hold back, the others go on
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < N_CQ; q++) begin
        int unsigned size;
        size = 1 << cfg[q].log2_size;
        if (cfg[q].enable && !cq_error[q] && consumer_stalled[q] &&
            (u_dut.alloc_q[q] + 1) % size == u_dut.head_q[q])
        begin
          full_cycles++;
          if (ready[q]) begin
            $error("queue %0d is full and ready", q);
            errors++;
          end
        end
      end
      if (consumer_stalled != '0 && cpl_valid && ready[cpl.cq] && !consumer_stalled[cpl.cq]) begin
        passed_while_full++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // interrupt reference, in edges after the tail change that made the entry visible

  longint unsigned irq_seen[N_CQ][$];
  longint unsigned irq_expected[N_CQ][$];
  int unsigned mod_count_seen[N_CQ];
  longint unsigned oldest[N_CQ];
  ring_idx_t last_tail[N_CQ];
  int unsigned to_count[N_CQ];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < N_CQ; q++) begin
        int unsigned threshold;
        logic fire;
        if (irq[q]) begin
          irq_seen[q].push_back(cycle());
          irqs++;
        end
        threshold = (cfg[q].mod_count == 0) ? 1 : cfg[q].mod_count;
        fire = 1'b0;
        if (mod_count_seen[q] != 0 && cfg[q].mod_timer != 0 &&
            cycle() - oldest[q] >= cfg[q].mod_timer) begin
          fire = 1'b1;
        end
        if (!cfg[q].enable) begin
          mod_count_seen[q] = 0;
          to_count[q] = 0;
          last_tail[q] = tail[q];
          continue;
        end
        // the entries of a burst count one a cycle from the tail's move
        to_count[q] += (tail[q] - last_tail[q]) & ((1 << cfg[q].log2_size) - 1);
        if (to_count[q] != 0) begin
          to_count[q]--;
          if (mod_count_seen[q] == 0) oldest[q] = cycle();
          mod_count_seen[q]++;
          if (mod_count_seen[q] >= threshold) fire = 1'b1;
        end
        if (fire) begin
          if (cfg[q].irq_enable) irq_expected[q].push_back(cycle() + 1);
          mod_count_seen[q] = 0;
        end
        last_tail[q] = tail[q];
      end
    end
  end

  task automatic check_irqs();
    for (int q = 0; q < N_CQ; q++) begin
      if (irq_seen[q] != irq_expected[q]) begin
        $error("queue %0d: interrupts at %p, expected %p", q, irq_seen[q], irq_expected[q]);
        errors++;
      end
      irq_seen[q].delete();
      irq_expected[q].delete();
    end
  endtask

  // ---------------------------------------------------------------------------

  task automatic drain();
    produce_pct = 0;
    consumer_stalled = '0;
    consume_pct = 60;
    for (int wait_cycles = 0; wait_cycles < 100000; wait_cycles++) begin
      logic busy;
      busy = 1'b0;
      for (int q = 0; q < N_CQ; q++) begin
        if (cfg[q].enable && (waiting[q].size() > 0 || in_queue[q].size() > 0)) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    for (int q = 0; q < N_CQ; q++) begin
      if (cfg[q].enable && (waiting[q].size() > 0 || in_queue[q].size() > 0)) begin
        $error("queue %0d: %0d completions held, %0d not consumed", q, waiting[q].size(),
               in_queue[q].size());
        $display(
            "  writer: alloc %0d staged %0d pick %0d release %0d head %0d tail %0d ready %b bursts %0d stale %0d, software: head %0d told %0d phase %b",
            u_dut.alloc_q[q], u_dut.staged_q[q], u_dut.pick_q[q], u_dut.release_q[q],
            u_dut.head_q[q], u_dut.tail_q[q], ready[q], u_dut.bursts_q[q], u_dut.stale_q[q],
            sw_head[q], sw_told[q], sw_phase[q]);
        errors++;
      end
    end
  endtask

  task automatic configure(int unsigned q, int unsigned log2_size, logic [7:0] count,
                           logic [15:0] timer, logic irq_enable);
    @(negedge clk);
    cfg[q].enable = 1'b0;
    @(negedge clk);
    @(negedge clk);
    // what the queue had taken is abandoned with it
    in_queue[q].delete();
    old_base[q] = cfg[q].base;
    old_log2_size[q] = cfg[q].log2_size;
    cfg[q].base = {16'(q + 1), 16'($urandom), 32'($urandom)} & ~64'hF;
    cfg[q].log2_size = 5'(log2_size);
    cfg[q].mod_count = count;
    cfg[q].mod_timer = timer;
    cfg[q].irq_enable = irq_enable;
    sw_head[q] = 0;
    sw_told[q] = 0;
    sw_phase[q] = 1'b1;
    seen_tail[q] = 0;
    writer_phase[q] = 1'b1;
    mod_count_seen[q] = 0;
    to_count[q] = 0;
    last_tail[q] = 0;
    @(negedge clk);
    cfg[q].enable = 1'b1;
  endtask

  // directed moderation example: count 4, timer 1000, ten entries in a burst
  task automatic moderation_example();
    longint unsigned first;
    @(negedge clk);
    for (int q = 0; q < N_CQ; q++) cfg[q].irq_enable = 1'b0;
    configure(3, 6, 8'd4, 16'd1000, 1'b1);
    produce_mask = 16'h0008;
    consume_pct  = 100;
    @(negedge clk);
    repeat (10) waiting[3].push_back(new_completion(3));
    produced += 10;
    repeat (1500) @(posedge clk);
    if (irq_seen[3].size() != 3) begin
      $error("moderation example: %0d interrupts, expected 3", irq_seen[3].size());
      errors++;
    end
    check_irqs();

    // with the interrupt off the event still clears the count
    @(negedge clk);
    cfg[3].irq_enable = 1'b0;
    cfg[3].mod_timer  = 0;
    repeat (4) waiting[3].push_back(new_completion(3));
    produced += 4;
    repeat (300) @(posedge clk);
    @(negedge clk);
    cfg[3].irq_enable = 1'b1;
    repeat (3) waiting[3].push_back(new_completion(3));
    produced += 3;
    repeat (300) @(posedge clk);
    first = irq_seen[3].size();
    @(negedge clk);
    waiting[3].push_back(new_completion(3));
    produced++;
    repeat (300) @(posedge clk);
    if (first != 0 || irq_seen[3].size() != 1) begin
      $error("interrupt enable: %0d then %0d interrupts, expected 0 then 1", first,
             irq_seen[3].size());
      errors++;
    end
    check_irqs();
    produce_mask = 16'hFFFF;
  endtask

  // The burst rule: while four bursts wait for their responses, the entries of a queue gather,
  // and the next burst takes every one of them up to the ring's wrap. Two rounds of 24 on a
  // 32-entry queue wrap it, so the phase flips between two bursts.
  task automatic burst_rule();
    int unsigned bursts_before;
    configure(2, 5, 8'd1, 16'd0, 1'b0);
    produce_mask = 16'h0004;
    produce_pct  = 0;
    consume_pct  = 100;
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      largest_burst[2] = 0;
      bursts_before = bursts_seen[2];
      latency_max = 300;
      repeat (24) waiting[2].push_back(new_completion(2));
      produced += 24;
      repeat (100) @(posedge clk);
      latency_max = 40;
      repeat (800) @(posedge clk);
      if (in_queue[2].size() != 0 || waiting[2].size() != 0 || largest_burst[2] < 8 ||
          bursts_seen[2] - bursts_before > 8 || max_outstanding > 4) begin
        $error("burst rule, round %0d: %0d bursts, largest %0d, %0d not consumed, %0d out at most",
               round, bursts_seen[2] - bursts_before, largest_burst[2], in_queue[2].size(),
               max_outstanding);
        errors++;
      end
      $display("burst rule, round %0d: 24 entries in %0d bursts, the largest of %0d", round,
               bursts_seen[2] - bursts_before, largest_burst[2]);
    end
    produce_mask = 16'hFFFF;
  endtask

  // A failed entry write stops the queue at that slot, and every completion from it on is
  // taken and dropped until the queue is disabled. The other queues go on.
  task automatic failed_entry();
    int unsigned drops_before;
    longint unsigned fail;
    configure(5, 3, 8'd1, 16'd0, 1'b0);
    produce_mask = 16'h0020;
    produce_pct  = 0;
    consume_pct  = 100;
    @(negedge clk);
    repeat (3) waiting[5].push_back(new_completion(5));
    produced += 3;
    repeat (300) @(posedge clk);
    if (tail[5] != 3 || in_queue[5].size() != 0) begin
      $error("failed entry: tail %0d after three entries, %0d not consumed", tail[5],
             in_queue[5].size());
      errors++;
    end
    consumer_stalled[5] = 1'b1;
    fail = slot_addr(5, 3);
    fail_addr[fail] = 1'b1;
    drops_before = drops_seen;
    @(negedge clk);
    repeat (10) waiting[5].push_back(new_completion(5));
    produced += 10;
    repeat (600) @(posedge clk);
    if (!cq_error[5] || cq_error != 16'h0020 || tail[5] != 3 || waiting[5].size() != 0 ||
        drops_seen - drops_before != 10) begin
      $error("failed entry: error %h, tail %0d, %0d held, %0d dropped, expected 0020 3 0 10",
             cq_error, tail[5], waiting[5].size(), drops_seen - drops_before);
      errors++;
    end
    fail_addr.delete();
    configure(5, 3, 8'd1, 16'd0, 1'b0);
    consumer_stalled[5] = 1'b0;
    @(posedge clk);
    if (cq_error != '0) begin
      $error("failed entry: error %h after the disable", cq_error);
      errors++;
    end
    @(negedge clk);
    repeat (12) waiting[5].push_back(new_completion(5));
    produced += 12;
    drain();
    if (drops_seen - drops_before != 10) begin
      $error("failed entry: %0d drops after the restart", drops_seen - drops_before - 10);
      errors++;
    end
    produce_mask = 16'hFFFF;
  endtask

  initial begin
    cfg = '0;
    db = '0;
    wr_err = 1'b0;
    cpl_valid = 1'b0;
    cpl = '0;
    wr_ready = 1'b0;
    wr_done = 1'b0;
    for (int q = 0; q < N_CQ; q++) begin
      sw_head[q] = 0;
      sw_told[q] = 0;
      sw_phase[q] = 1'b1;
      seen_tail[q] = 0;
      writer_phase[q] = 1'b1;
      mod_count_seen[q] = 0;
      to_count[q] = 0;
      last_tail[q] = 0;
    end
    beat_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // small queues wrap often, moderation by count and by timer
    for (int q = 0; q < N_CQ; q++) begin
      configure(q, (q % 4) + 1, 8'($urandom_range(0, 5)), (q % 3 == 0) ? 16'd0 : 16'($urandom_range(
                1, 300)), q % 5 != 0);
    end
    produce_pct = 40;
    consume_pct = 30;
    repeat (20000) @(posedge clk);
    drain();
    check_irqs();

    // queue 0 stays full while the others run
    produce_pct = 60;
    consume_pct = 50;
    consumer_stalled = 16'h0001;
    repeat (10000) @(posedge clk);
    if (full_cycles < 5000 || passed_while_full < 500) begin
      $error("full queue test: %0d full cycles, %0d completions passed", full_cycles,
             passed_while_full);
      errors++;
    end
    consumer_stalled = '0;
    drain();
    check_irqs();

    // large queues, slow DMA
    for (int q = 0; q < N_CQ; q++) configure(q, 10 + (q % 7), 8'd16, 16'd64, 1'b1);
    latency_max  = 400;
    wr_ready_pct = 30;
    produce_pct  = 8;
    consume_pct  = 80;
    repeat (15000) @(posedge clk);
    drain();
    check_irqs();
    latency_max  = 40;
    wr_ready_pct = 70;

    // disabled in flight: what was accepted is abandoned, the rest waits
    produce_pct  = 60;
    for (int q = 0; q < N_CQ; q++) configure(q, 3, 8'd1, 16'd0, 1'b0);
    repeat (2000) @(posedge clk);
    for (int round = 0; round < 20; round++) begin
      int q;
      q = $urandom_range(0, N_CQ - 1);
      @(negedge clk);
      cfg[q].enable = 1'b0;
      repeat ($urandom_range(1, 60)) @(posedge clk);
      configure(q, $urandom_range(1, 5), 8'd1, 16'd0, 1'b0);
      repeat ($urandom_range(50, 300)) @(posedge clk);
    end
    drain();

    moderation_example();
    burst_rule();
    failed_entry();

    $display(
        "TEST tb_cq %s: %0d completions, %0d accepted, %0d consumed, %0d interrupts, %0d full cycles with %0d others passing, %0d errors",
        errors == 0 ? "PASS" : "FAIL", produced, accepted, consumed, irqs, full_cycles,
        passed_while_full, errors);
    $finish;
  end

endmodule
