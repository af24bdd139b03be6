// Receive parser test: classification, drops, malformed packets, line rate and tready
module tb_pkt_rx;
  import erm_pkg::*;

  localparam int unsigned N_TEST_COMM = 8;

  typedef struct {
    line_t data;
    keep_t keep;
    logic  last;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n;
  erm_ctl_t regs_all_ctl;
  logic all_rx_init_done;
  line_t s_axis_rx_tdata;
  keep_t s_axis_rx_tkeep;
  logic s_axis_rx_tlast;
  handle_t s_axis_rx_tuser;
  logic s_axis_rx_tvalid;
  logic s_axis_rx_tready;
  logic rx_comm_rd_valid;
  comm_id_t rx_comm_rd_comm;
  erm_comm_rx_t comm_rx_rsp;
  erm_ctx_key_t [N_CTX-1:0] seq_rx_ctx_keys;
  logic rx_uxp_beat_valid;
  logic uxp_rx_beat_ready;
  erm_rx_beat_t rx_uxp_beat;
  logic rx_tx_ctl_valid;
  logic tx_rx_ctl_ready;
  erm_ctl_pkt_t rx_tx_ctl;
  erm_peer_abort_t rx_seq_abort;
  erm_cnt_evt_t rx_cnt_evt;

  erm_comm_rx_t comm_state[N_TEST_COMM];
  beat_t tx_queue[$];
  handle_t tx_user_queue[$];
  erm_rx_beat_t expect_beats[$];
  erm_ctl_pkt_t expect_ctl[$];
  erm_peer_abort_t expect_abort[$];
  erm_cnt_evt_t expect_cnt[$];
  int unsigned errors = 0;
  int unsigned packets = 0;
  int unsigned ready_percent = 100;
  int unsigned ctl_ready_percent = 100;
  int unsigned tready_low_cycles = 0;
  bit count_tready = 1'b0;

  always #1 clk = ~clk;

  erm_pkt_rx u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_all_ctl     (regs_all_ctl),
      .all_rx_init_done (all_rx_init_done),
      .s_axis_rx_tdata  (s_axis_rx_tdata),
      .s_axis_rx_tkeep  (s_axis_rx_tkeep),
      .s_axis_rx_tlast  (s_axis_rx_tlast),
      .s_axis_rx_tuser  (s_axis_rx_tuser),
      .s_axis_rx_tvalid (s_axis_rx_tvalid),
      .s_axis_rx_tready (s_axis_rx_tready),
      .rx_comm_rd_valid (rx_comm_rd_valid),
      .rx_comm_rd_comm  (rx_comm_rd_comm),
      .comm_rx_rsp      (comm_rx_rsp),
      .seq_rx_ctx_keys  (seq_rx_ctx_keys),
      .rx_uxp_beat_valid(rx_uxp_beat_valid),
      .uxp_rx_beat_ready(uxp_rx_beat_ready),
      .rx_uxp_beat      (rx_uxp_beat),
      .rx_tx_ctl_valid  (rx_tx_ctl_valid),
      .tx_rx_ctl_ready  (tx_rx_ctl_ready),
      .rx_tx_ctl        (rx_tx_ctl),
      .rx_seq_abort     (rx_seq_abort),
      .rx_cnt_evt       (rx_cnt_evt),
      .cnt_rx_hold      (1'b0)
  );

  // communicator table model: answer one cycle after the request
  always @(posedge clk) begin
    if (rx_comm_rd_valid) begin
      comm_rx_rsp <= (rx_comm_rd_comm < N_TEST_COMM) ? comm_state[rx_comm_rd_comm] : '0;
    end else begin
      comm_rx_rsp <= erm_comm_rx_t'({$urandom, $urandom});
    end
  end

  // stream driver
  always @(posedge clk) begin
    if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      void'(tx_queue.pop_front());
      void'(tx_user_queue.pop_front());
    end
    if (rst_n && all_rx_init_done && count_tready && !s_axis_rx_tready) begin
      tready_low_cycles++;
    end
  end

  always_comb begin
    s_axis_rx_tvalid = (tx_queue.size() != 0);
    s_axis_rx_tdata  = '0;
    s_axis_rx_tkeep  = '0;
    s_axis_rx_tlast  = 1'b0;
    s_axis_rx_tuser  = '0;
    if (tx_queue.size() != 0) begin
      s_axis_rx_tdata = tx_queue[0].data;
      s_axis_rx_tkeep = tx_queue[0].keep;
      s_axis_rx_tlast = tx_queue[0].last;
      s_axis_rx_tuser = tx_user_queue[0];
    end
  end

  // sinks
  always @(posedge clk) begin
    uxp_rx_beat_ready <= ($urandom_range(1, 100) <= ready_percent);
    tx_rx_ctl_ready   <= ($urandom_range(1, 100) <= ctl_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_uxp_beat_valid && uxp_rx_beat_ready) begin
        if (expect_beats.size() == 0) begin
          $error("rx: unexpected beat first=%0d", rx_uxp_beat.first);
          errors++;
        end else begin
          // the data of an empty closing beat is not defined
          if (!rx_uxp_beat.first && rx_uxp_beat.keep == '0) expect_beats[0].data = rx_uxp_beat.data;
          if (rx_uxp_beat !== expect_beats[0]) begin
            $error(
                "rx: beat first %0d last %0d keep %h data %h hdr %p, expected last %0d keep %h data %h hdr %p",
                rx_uxp_beat.first, rx_uxp_beat.last, rx_uxp_beat.keep, rx_uxp_beat.data[31:0],
                rx_uxp_beat.hdr, expect_beats[0].last, expect_beats[0].keep,
                expect_beats[0].data[31:0], expect_beats[0].hdr);
            errors++;
          end
          void'(expect_beats.pop_front());
        end
      end
      if (rx_tx_ctl_valid && tx_rx_ctl_ready) begin
        if (expect_ctl.size() == 0 || rx_tx_ctl !== expect_ctl[0]) begin
          $error("rx: control packet mismatch");
          errors++;
        end
        if (expect_ctl.size() != 0) void'(expect_ctl.pop_front());
      end
      if (rx_seq_abort.valid) begin
        if (expect_abort.size() == 0 || rx_seq_abort !== expect_abort[0]) begin
          $error("rx: abort event mismatch");
          errors++;
        end
        if (expect_abort.size() != 0) void'(expect_abort.pop_front());
      end
      if (rx_cnt_evt.valid) begin
        if (expect_cnt.size() == 0 || rx_cnt_evt.idx !== expect_cnt[0].idx ||
            (rx_cnt_evt.idx < CNT_INVALID_COMM && rx_cnt_evt.comm !== expect_cnt[0].comm)) begin
          $error("rx: counter event %0d, expected %0d", rx_cnt_evt.idx,
                 (expect_cnt.size() != 0) ? expect_cnt[0].idx : 0);
          errors++;
        end
        if (expect_cnt.size() != 0) void'(expect_cnt.pop_front());
      end
    end
  end

  function automatic erm_hdr_t make_hdr(pkt_type_e kind, int comm, int gen, int seq, int bytes);
    erm_hdr_t hdr;
    hdr = '0;
    hdr.pkt_type = kind;
    hdr.comm = comm_id_t'(comm);
    hdr.gen = gen_t'(gen);
    hdr.seq = seq_t'(seq);
    hdr.step = step_t'($urandom_range(0, 63));
    hdr.chunk = chunk_t'($urandom);
    hdr.dtype = DT_FP32;
    hdr.op = OP_SUM;
    hdr.src_rank = rank_t'($urandom);
    hdr.payload_bytes = 32'(bytes);
    return hdr;
  endfunction

  function automatic keep_t tail_keep(int bytes);
    int unsigned tail;
    tail = bytes % LINE_BYTES;
    return (tail == 0) ? '1 : ~('1 << tail);
  endfunction

  // error kinds for build_beats
  localparam int unsigned BAD_NONE = 0;
  localparam int unsigned BAD_EARLY_LAST = 1;
  localparam int unsigned BAD_LATE_LAST = 2;
  localparam int unsigned BAD_TAIL_KEEP = 3;
  localparam int unsigned BAD_MID_KEEP = 4;
  localparam int unsigned BAD_HDR_KEEP = 5;
  localparam int unsigned BAD_HDR_LAST = 6;

  // Reference classification, then the stimulus
  task automatic send_packet(erm_hdr_t hdr, handle_t user, int unsigned bad);
    beat_t beats[$];
    beat_t beat;
    int unsigned nbeats;
    logic hdr_ok;
    logic type_ok;
    logic hit;
    ctx_id_t ctx;
    erm_comm_rx_t state;
    logic gen_active;
    logic gen_future;
    logic seq_fresh;
    logic fwd_payload;
    erm_rx_beat_t exp;
    erm_cnt_evt_t cnt;
    erm_ctl_pkt_t ctl;
    erm_peer_abort_t abort_evt;
    seq_t diff;

    nbeats = (hdr.payload_bytes + LINE_BYTES - 1) / LINE_BYTES;

    // beats as sent
    beat.data = {$urandom, $urandom, $urandom};
    beat.data[HDR_W-1:0] = hdr;
    beat.keep = (bad == BAD_HDR_KEEP) ? keep_t'({$urandom}) : '1;
    beat.last = (nbeats == 0);
    if (bad == BAD_HDR_LAST) beat.last = !beat.last;
    beats.push_back(beat);
    if (!(bad == BAD_HDR_LAST && nbeats != 0)) begin
      for (int unsigned i = 1; i <= nbeats; i++) begin
        for (int w = 0; w < DATA_W / 32; w++) beat.data[w*32+:32] = $urandom;
        beat.keep = (i == nbeats) ? tail_keep(hdr.payload_bytes) : '1;
        beat.last = (i == nbeats);
        if (bad == BAD_EARLY_LAST && i == nbeats - 1) beat.last = 1'b1;
        if (bad == BAD_LATE_LAST && i == nbeats) beat.last = 1'b0;
        if (bad == BAD_TAIL_KEEP && i == nbeats) beat.keep = '1;
        if (bad == BAD_MID_KEEP && i == 1) beat.keep = keep_t'(1);
        beats.push_back(beat);
        if (beat.last) break;
      end
      if (bad == BAD_LATE_LAST) begin
        for (int w = 0; w < DATA_W / 32; w++) beat.data[w*32+:32] = $urandom;
        beat.keep = '1;
        beat.last = 1'b1;
        beats.push_back(beat);
      end
    end
    if (bad == BAD_HDR_LAST && nbeats == 0) begin
      beat.keep = '1;
      beat.last = 1'b1;
      beats.push_back(beat);
    end

    // header rules
    type_ok = (hdr.pkt_type == PKT_DATA) || (hdr.pkt_type == PKT_RETRY) ||
        (hdr.pkt_type == PKT_ABORT);
    hdr_ok = type_ok && (beats[0].keep == '1) && (hdr.payload_bytes <= 16384) &&
        (hdr.pkt_type == PKT_DATA || hdr.payload_bytes == 0) &&
        (beats[0].last == (hdr.payload_bytes == 0));

    // classification
    hit = 1'b0;
    ctx = '0;
    for (int i = 0; i < N_CTX; i++) begin
      if (seq_rx_ctx_keys[i].valid && seq_rx_ctx_keys[i].comm == hdr.comm &&
          seq_rx_ctx_keys[i].gen == hdr.gen && seq_rx_ctx_keys[i].seq == hdr.seq) begin
        hit = 1'b1;
        ctx = ctx_id_t'(i);
      end
    end
    state = (hdr.comm < N_TEST_COMM) ? comm_state[hdr.comm] : '0;
    gen_active = (hdr.gen == state.gen);
    gen_future = ((gen_t'(hdr.gen - state.gen)) inside {[1 : 127]});
    diff = hdr.seq - state.next_seq;
    seq_fresh = !diff[15];

    exp = '0;
    exp.first = 1'b1;
    exp.keep = '1;
    exp.hdr.ctx_hit = hit;
    exp.hdr.ctx = ctx;
    exp.hdr.handle = user;
    exp.hdr.hdr = hdr;
    exp.hdr.comm_valid = state.valid;
    exp.hdr.gen_active = gen_active;
    if (state.valid) begin
      exp.hdr.quota_blocks = state.quota_blocks;
      exp.hdr.own_rank = state.rank;
    end
    cnt = '0;
    cnt.valid = 1'b1;
    cnt.comm = hdr.comm;
    ctl = '0;
    abort_evt = '0;
    fwd_payload = 1'b0;

    if (!hdr_ok) begin
      cnt.idx = CNT_MALFORMED;
      expect_cnt.push_back(cnt);
    end else if (hdr.pkt_type == PKT_DATA) begin
      if (hit || (state.valid && ((gen_active && seq_fresh) || gen_future))) begin
        exp.hdr.rx_class = hit ? RXC_CTX_DATA : RXC_UNEXPECTED;
        fwd_payload = (nbeats != 0);
        exp.last = !fwd_payload;
        expect_beats.push_back(exp);
      end else if (!state.valid) begin
        exp.hdr.rx_class = RXC_NACK_ONLY;
        exp.last = 1'b1;
        expect_beats.push_back(exp);
        cnt.idx = CNT_INVALID_COMM;
        expect_cnt.push_back(cnt);
      end else if (gen_active) begin
        cnt.idx = CNT_SEQ_DROP;
        expect_cnt.push_back(cnt);
        ctl.handle = user;
        ctl.hdr.pkt_type = PKT_ABORT;
        ctl.hdr.comm = hdr.comm;
        ctl.hdr.gen = hdr.gen;
        ctl.hdr.seq = hdr.seq;
        ctl.hdr.reason = ST_PEER_ABORT;
        ctl.hdr.src_rank = '0;
        expect_ctl.push_back(ctl);
      end else begin
        cnt.idx = CNT_STALE_DROP;
        expect_cnt.push_back(cnt);
      end
    end else if (hdr.pkt_type == PKT_RETRY) begin
      if (hit) begin
        exp.hdr.rx_class = RXC_RETRY;
        exp.last = 1'b1;
        expect_beats.push_back(exp);
      end else begin
        cnt.idx = state.valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
        expect_cnt.push_back(cnt);
      end
    end else begin
      if (hit || (state.valid && gen_active && seq_fresh)) begin
        exp.hdr.rx_class = RXC_ABORT;
        exp.last = 1'b1;
        expect_beats.push_back(exp);
        abort_evt.valid = 1'b1;
        abort_evt.ctx_hit = hit;
        abort_evt.comm_valid = state.valid;
        abort_evt.ctx = ctx;
        abort_evt.comm = hdr.comm;
        abort_evt.gen = hdr.gen;
        abort_evt.seq = hdr.seq;
        expect_abort.push_back(abort_evt);
      end else begin
        cnt.idx = state.valid ? CNT_STALE_DROP : CNT_INVALID_COMM;
        expect_cnt.push_back(cnt);
      end
    end

    // payload rules
    if (hdr_ok && nbeats != 0) begin
      for (int unsigned i = 1; i < beats.size(); i++) begin
        logic  exp_last;
        keep_t exp_keep;
        exp_last = (i == nbeats);
        exp_keep = exp_last ? tail_keep(hdr.payload_bytes) : '1;
        exp = '0;
        if (beats[i].last == exp_last && beats[i].keep == exp_keep) begin
          if (fwd_payload) begin
            exp.last = exp_last;
            exp.keep = beats[i].keep;
            exp.data = beats[i].data;
            expect_beats.push_back(exp);
          end
          if (exp_last) break;
        end else begin
          cnt = '0;
          cnt.valid = 1'b1;
          cnt.idx = CNT_MALFORMED;
          expect_cnt.push_back(cnt);
          if (fwd_payload) begin
            exp.last = 1'b1;
            exp.keep = '0;
            expect_beats.push_back(exp);
          end
          break;
        end
      end
    end

    foreach (beats[i]) begin
      tx_queue.push_back(beats[i]);
      tx_user_queue.push_back(user);
    end
    packets++;
  endtask

  task automatic drain(int unsigned limit);
    int unsigned cycles;
    cycles = 0;
    while ((tx_queue.size() != 0 || expect_beats.size() != 0 || expect_ctl.size() != 0 ||
            expect_abort.size() != 0 || expect_cnt.size() != 0) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    repeat (6) @(posedge clk);
    if (tx_queue.size() != 0 || expect_beats.size() != 0 || expect_ctl.size() != 0 ||
        expect_abort.size() != 0 || expect_cnt.size() != 0) begin
      $error("rx: outputs missing after drain (beats %0d ctl %0d abort %0d cnt %0d)",
             expect_beats.size(), expect_ctl.size(), expect_abort.size(), expect_cnt.size());
      errors++;
    end
  endtask

  // a fixed set of communicators and live contexts
  task automatic setup_state();
    for (int c = 0; c < N_TEST_COMM; c++) begin
      comm_state[c] = '0;
      comm_state[c].valid = (c != 7);
      comm_state[c].gen = gen_t'(10 + c * 40);
      comm_state[c].next_seq = seq_t'(100 + c * 9000);
      comm_state[c].quota_blocks = QUOTA_W'(c * 8);
      comm_state[c].rank = rank_t'(c * 300 + 7);
    end
    seq_rx_ctx_keys = '0;
    for (int i = 0; i < 12; i++) begin
      seq_rx_ctx_keys[i*5].valid = 1'b1;
      seq_rx_ctx_keys[i*5].comm  = comm_id_t'(i % 6);
      seq_rx_ctx_keys[i*5].gen   = comm_state[i%6].gen;
      seq_rx_ctx_keys[i*5].seq   = comm_state[i%6].next_seq - seq_t'(1 + i / 6);
    end
  endtask

  function automatic erm_hdr_t random_hdr();
    int unsigned comm;
    int unsigned pick;
    int gen;
    int seq;
    int bytes;
    pkt_type_e kind;
    comm = $urandom_range(0, N_TEST_COMM - 1);
    pick = $urandom_range(0, 9);
    gen  = comm_state[comm].gen;
    seq  = comm_state[comm].next_seq + $urandom_range(0, 3);
    case (pick)
      0: gen = gen + $urandom_range(1, 127);
      1: gen = gen - $urandom_range(1, 128);
      2: seq = comm_state[comm].next_seq - $urandom_range(1, 3);
      3: seq = comm_state[comm].next_seq - 1;
      4: seq = comm_state[comm].next_seq - 2;
      default: ;
    endcase
    pick  = $urandom_range(0, 9);
    kind  = (pick < 7) ? PKT_DATA : (pick < 9) ? PKT_RETRY : PKT_ABORT;
    bytes = (kind != PKT_DATA) ? 0 : ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 700);
    return make_hdr(kind, comm, gen, seq, bytes);
  endfunction

  initial begin
    erm_hdr_t hdr;
    rst_n = 1'b0;
    regs_all_ctl = '0;
    all_rx_init_done = 1'b0;
    setup_state();

    // reset and init: tready stays low
    repeat (4) begin
      @(posedge clk);
      if (s_axis_rx_tready) begin
        $error("rx: tready high in reset");
        errors++;
      end
    end
    rst_n <= 1'b1;
    hdr = make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq, 0);
    send_packet(hdr, 16'h1234, BAD_NONE);
    repeat (10) begin
      @(posedge clk);
      if (s_axis_rx_tready) begin
        $error("rx: tready high before init done");
        errors++;
      end
    end
    all_rx_init_done <= 1'b1;
    drain(100);

    // one of each class
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 300), 16'h11,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq + 5, 128), 16'h12,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 2, comm_state[2].gen + 100, 7, 129), 16'h13, BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 3, comm_state[3].gen, comm_state[3].next_seq - 9, 200), 16'h14,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 4, comm_state[4].gen - 1, 3, 64), 16'h15, BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 4, comm_state[4].gen + 128, 3, 0), 16'h16, BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 7, 0, 0, 500), 16'h17, BAD_NONE);
    send_packet(make_hdr(PKT_RETRY, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 0), 16'h18,
                BAD_NONE);
    send_packet(make_hdr(PKT_RETRY, 1, comm_state[1].gen, comm_state[1].next_seq, 0), 16'h19,
                BAD_NONE);
    send_packet(make_hdr(PKT_RETRY, 7, 0, 0, 0), 16'h1a, BAD_NONE);
    send_packet(make_hdr(PKT_ABORT, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 0), 16'h1b,
                BAD_NONE);
    send_packet(make_hdr(PKT_ABORT, 5, comm_state[5].gen, comm_state[5].next_seq + 3, 0), 16'h1c,
                BAD_NONE);
    send_packet(make_hdr(PKT_ABORT, 5, comm_state[5].gen, comm_state[5].next_seq - 30, 0), 16'h1d,
                BAD_NONE);
    send_packet(make_hdr(PKT_ABORT, 7, 0, 0, 0), 16'h1e, BAD_NONE);
    drain(500);

    // malformed headers and payloads
    send_packet(make_hdr(pkt_type_e'(8'h07), 1, comm_state[1].gen, comm_state[1].next_seq, 0),
                16'h21, BAD_NONE);
    send_packet(make_hdr(PKT_NONE, 1, comm_state[1].gen, comm_state[1].next_seq, 256), 16'h22,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq, 300), 16'h23,
                BAD_HDR_KEEP);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq, 16385), 16'h24,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq, 16384), 16'h25,
                BAD_NONE);
    send_packet(make_hdr(PKT_RETRY, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 128), 16'h26,
                BAD_NONE);
    send_packet(make_hdr(PKT_ABORT, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 10), 16'h27,
                BAD_NONE);
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 300), 16'h28,
                BAD_HDR_LAST);
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 0), 16'h29,
                BAD_HDR_LAST);
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 400), 16'h2a,
                BAD_EARLY_LAST);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq, 400), 16'h2b,
                BAD_LATE_LAST);
    send_packet(make_hdr(PKT_DATA, 1, comm_state[1].gen, comm_state[1].next_seq, 390), 16'h2c,
                BAD_TAIL_KEEP);
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 390), 16'h2d,
                BAD_MID_KEEP);
    send_packet(make_hdr(PKT_DATA, 3, comm_state[3].gen, comm_state[3].next_seq - 9, 390), 16'h2e,
                BAD_EARLY_LAST);
    send_packet(make_hdr(PKT_DATA, 0, comm_state[0].gen, comm_state[0].next_seq - 1, 10), 16'h2f,
                BAD_NONE);
    drain(2000);

    // line rate: back-to-back header-only packets and payload packets with free sinks
    count_tready = 1'b1;
    for (int i = 0; i < 300; i++) begin
      hdr = random_hdr();
      hdr.payload_bytes = 0;
      send_packet(hdr, 16'($urandom), BAD_NONE);
    end
    for (int i = 0; i < 40; i++) begin
      send_packet(random_hdr(), 16'($urandom), BAD_NONE);
    end
    drain(3000);
    count_tready = 1'b0;
    if (tready_low_cycles != 0) begin
      $error("rx: tready low for %0d cycles with free sinks", tready_low_cycles);
      errors++;
    end

    // random traffic with backpressure on both sinks
    ready_percent = 60;
    ctl_ready_percent = 40;
    for (int i = 0; i < 1500; i++) begin
      int unsigned bad;
      bad = ($urandom_range(0, 15) == 0) ? $urandom_range(1, 6) : BAD_NONE;
      hdr = random_hdr();
      if (bad != BAD_NONE && hdr.payload_bytes < 260)
        hdr.payload_bytes = 260 + $urandom_range(0, 300);
      if (bad != BAD_NONE) hdr.pkt_type = PKT_DATA;
      send_packet(hdr, 16'($urandom), bad);
      if (tx_queue.size() > 64) begin
        while (tx_queue.size() > 8) @(posedge clk);
      end
    end
    drain(100000);

    $display("tb_pkt_rx: %0d packets, %0d errors", packets, errors);
    $finish;
  end

endmodule
