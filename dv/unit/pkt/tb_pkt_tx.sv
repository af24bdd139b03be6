// Packet builder test: header fields, tkeep, scratch and host payload, control priority, stamps,
// line rate, failed host payloads, local sends passing a host send that waits for its data,
// scratch packets behind a slow read port
module tb_pkt_tx;
  import erm_pkg::*;

  localparam int unsigned N_CTL_SOURCES = 3;

  typedef struct {
    erm_scr_addr_t addr;
    int unsigned   due;
  } read_t;

  typedef struct {
    erm_txrd_req_t req;
    int unsigned   due;
  } host_t;

  logic clk = 1'b0;
  logic rst_n;
  logic uxp_tx_host_send_valid;
  logic tx_uxp_host_send_ready;
  erm_send_t uxp_tx_host_send;
  logic uxp_tx_local_send_valid;
  logic tx_uxp_local_send_ready;
  erm_send_t uxp_tx_local_send;
  send_ahead_t uxp_tx_local_ahead;
  logic tx_uxp_host_start;
  logic [N_CTX-1:0] uxp_tx_ctx_queued = '0;
  logic tx_uxp_send_done_valid;
  erm_dma_done_t tx_uxp_send_done;
  logic [N_CTL_SOURCES-1:0] ctl_valid;
  logic [N_CTL_SOURCES-1:0] ctl_ready;
  erm_ctl_pkt_t ctl_data[N_CTL_SOURCES];
  logic tx_scr_rd_valid;
  logic scr_tx_rd_ready;
  erm_scr_addr_t tx_scr_rd_addr;
  logic scr_tx_rd_data_valid;
  line_t scr_tx_rd_data;
  logic tx_dma_rd_valid;
  logic dma_tx_rd_ready;
  erm_txrd_req_t tx_dma_rd;
  logic dma_tx_beat_valid;
  logic tx_dma_beat_ready;
  erm_txrd_beat_t dma_tx_beat;
  line_t m_axis_tx_tdata;
  keep_t m_axis_tx_tkeep;
  logic m_axis_tx_tlast;
  handle_t m_axis_tx_tuser;
  logic m_axis_tx_tvalid;
  logic m_axis_tx_tready;

  // stimulus queues
  erm_send_t send_queue[$];

  // release paths as the match pipeline keeps them, each local send with the host sends
  // released before it and not started
  erm_send_t host_path[$];
  erm_send_t local_path[$];
  int unsigned local_path_ahead[$];
  int unsigned host_open = 0;
  bit host_path_hold = 1'b0;
  // data packets in the order they left, 1 for a host send
  bit kinds_seen[$];
  erm_ctl_pkt_t ctl_queue[N_CTL_SOURCES][$];
  // expectations
  erm_send_t expect_host_data[$];
  erm_send_t expect_local_data[$];
  int unsigned expect_host_order[$];
  int unsigned expect_local_order[$];
  int unsigned released = 0;
  erm_ctl_pkt_t expect_ctl[N_CTL_SOURCES][$];
  int unsigned ctl_accept_time[N_CTL_SOURCES][$];
  erm_scr_addr_t expect_reads[$];
  erm_send_t expect_host[$];
  erm_dma_done_t expect_done[$];
  erm_dma_done_t expect_skip[$];
  bit host_fail[addr_t];
  int unsigned skipped = 0;
  read_t reads[$];
  host_t host_reqs[$];
  int unsigned host_beat = 0;
  int unsigned host_shown = 0;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned data_packets = 0;
  int unsigned ctl_packets = 0;
  int unsigned retries_out = 0;
  int unsigned retries_decided = 0;
  int unsigned tready_percent = 100;
  int unsigned scr_ready_percent = 100;
  int unsigned send_valid_percent = 100;
  int unsigned ctl_valid_percent = 100;
  int unsigned uxp_ctl_hold = 0;
  bit check_priority = 1'b0;
  bit measure = 1'b0;
  int unsigned idle_cycles = 0;
  int unsigned busy_cycles = 0;
  int unsigned held_from = 0;
  int unsigned host_latency_min = 3;
  int unsigned host_latency_max = 30;
  int unsigned local_passes = 0;

  // packet assembly
  bit in_packet = 1'b0;
  erm_send_t cur_send;
  int unsigned cur_beat;

  always #1 clk = ~clk;

  // cycle watchdog
  localparam int unsigned CYCLE_LIMIT = 500000;

  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $error("tb_pkt_tx: still running after %0d cycles, %0d errors so far", CYCLE_LIMIT, errors);
      $finish;
    end
  end

  // every context live, with the tag the sends carry
  erm_ctx_key_t [N_CTX-1:0] tx_ctx_keys = '0;
  logic [N_CTX-1:0] tx_uxp_ctx_busy;
  logic [N_CTX-1:0] tx_seq_ctx_dead;
  erm_send_t last_send;

  erm_pkt_tx u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .uxp_tx_host_send_valid (uxp_tx_host_send_valid),
      .tx_uxp_host_send_ready (tx_uxp_host_send_ready),
      .uxp_tx_host_send       (uxp_tx_host_send),
      .uxp_tx_local_send_valid(uxp_tx_local_send_valid),
      .tx_uxp_local_send_ready(tx_uxp_local_send_ready),
      .uxp_tx_local_send      (uxp_tx_local_send),
      .uxp_tx_local_ahead     (uxp_tx_local_ahead),
      .tx_uxp_host_start      (tx_uxp_host_start),
      .uxp_tx_ctx_queued      (uxp_tx_ctx_queued),
      .tx_uxp_send_done_valid (tx_uxp_send_done_valid),
      .tx_uxp_send_done       (tx_uxp_send_done),
      .uxp_tx_ctl_valid       (ctl_valid[0]),
      .tx_uxp_ctl_ready       (ctl_ready[0]),
      .uxp_tx_ctl             (ctl_data[0]),
      .rx_tx_ctl_valid        (ctl_valid[1]),
      .tx_rx_ctl_ready        (ctl_ready[1]),
      .rx_tx_ctl              (ctl_data[1]),
      .seq_tx_ctl_valid       (ctl_valid[2]),
      .tx_seq_ctl_ready       (ctl_ready[2]),
      .seq_tx_ctl             (ctl_data[2]),
      .tx_scr_rd_valid        (tx_scr_rd_valid),
      .scr_tx_rd_ready        (scr_tx_rd_ready),
      .tx_scr_rd_addr         (tx_scr_rd_addr),
      .scr_tx_rd_data_valid   (scr_tx_rd_data_valid),
      .scr_tx_rd_data         (scr_tx_rd_data),
      .tx_dma_rd_valid        (tx_dma_rd_valid),
      .dma_tx_rd_ready        (dma_tx_rd_ready),
      .tx_dma_rd              (tx_dma_rd),
      .dma_tx_beat_valid      (dma_tx_beat_valid),
      .tx_dma_beat_ready      (tx_dma_beat_ready),
      .dma_tx_beat            (dma_tx_beat),
      .m_axis_tx_tdata        (m_axis_tx_tdata),
      .m_axis_tx_tkeep        (m_axis_tx_tkeep),
      .m_axis_tx_tlast        (m_axis_tx_tlast),
      .m_axis_tx_tuser        (m_axis_tx_tuser),
      .m_axis_tx_tvalid       (m_axis_tx_tvalid),
      .m_axis_tx_tready       (m_axis_tx_tready),
      .tx_uxp_ctx_busy        (tx_uxp_ctx_busy),
      .tx_seq_ctx_dead        (tx_seq_ctx_dead),
      .seq_tx_ctx_keys        (tx_ctx_keys)
  );

  function automatic line_t scratch_line(erm_scr_addr_t addr);
    line_t line;
    for (int w = 0; w < DATA_W / 32; w++) begin
      line[w*32+:32] = {addr.ctx, addr.vline, 8'(w), 6'h15} ^ 32'h9e37_79b9 * (w + 1);
    end
    return line;
  endfunction

  function automatic line_t host_line(addr_t addr, int unsigned beat);
    line_t line;
    for (int w = 0; w < DATA_W / 32; w++) begin
      line[w*32+:32] = addr[31:0] ^ (beat * 32'h0101_0101) ^ (w * 32'h7654_3210);
    end
    return line;
  endfunction

  function automatic erm_hdr_t data_header(erm_send_t send);
    erm_hdr_t hdr;
    hdr = '0;
    hdr.pkt_type = PKT_DATA;
    hdr.flags[HDR_FLAG_RESEND] = send.resend;
    hdr.flags[HDR_FLAG_FTZ] = send.ftz;
    hdr.comm = send.comm;
    hdr.gen = send.gen;
    hdr.seq = send.seq;
    hdr.step = send.step;
    hdr.chunk = send.chunk;
    hdr.dtype = send.dtype;
    hdr.op = send.op;
    hdr.src_rank = send.src_rank;
    hdr.payload_bytes = 32'(send.bytes);
    return hdr;
  endfunction

  function automatic int unsigned beats_of(int unsigned bytes);
    return (bytes + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  function automatic keep_t tail_keep(int unsigned bytes);
    return (bytes % LINE_BYTES == 0) ? '1 : ~('1 << (bytes % LINE_BYTES));
  endfunction

  // drivers: pop what was taken, then offer the next item
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (uxp_tx_host_send_valid && tx_uxp_host_send_ready) void'(host_path.pop_front());
    if (uxp_tx_local_send_valid && tx_uxp_local_send_ready) begin
      void'(local_path.pop_front());
      void'(local_path_ahead.pop_front());
    end
    if (tx_uxp_host_start) begin
      if (host_open != 0) host_open--;
      foreach (local_path_ahead[i]) if (local_path_ahead[i] != 0) local_path_ahead[i]--;
    end
    // one release a cycle
    if (send_queue.size() != 0) begin
      erm_send_t released_send;
      released_send = send_queue.pop_front();
      if (released_send.src == SRC_HOST && released_send.bytes != 0) begin
        host_path.push_back(released_send);
        host_open++;
      end else begin
        local_path.push_back(released_send);
        local_path_ahead.push_back(host_open);
      end
    end
    for (int s = 0; s < N_CTL_SOURCES; s++) begin
      if (ctl_valid[s] && ctl_ready[s]) begin
        void'(ctl_queue[s].pop_front());
        ctl_accept_time[s].push_back(cycle);
      end
    end
    if (!uxp_tx_host_send_valid || tx_uxp_host_send_ready) begin
      uxp_tx_host_send_valid <= (host_path.size() != 0) && !host_path_hold && ($urandom_range(
          1, 100
      ) <= send_valid_percent);
      uxp_tx_host_send <= (host_path.size() != 0) ? host_path[0] : '0;
    end
    if (!uxp_tx_local_send_valid || tx_uxp_local_send_ready) begin
      uxp_tx_local_send_valid <= (local_path.size() != 0) && ($urandom_range(
          1, 100
      ) <= send_valid_percent);
      uxp_tx_local_send <= (local_path.size() != 0) ? local_path[0] : '0;
    end
    uxp_tx_local_ahead <= (local_path.size() != 0) ? 6'(local_path_ahead[0]) : 6'(host_open);
    for (int s = 0; s < N_CTL_SOURCES; s++) begin
      if (!ctl_valid[s] || ctl_ready[s]) begin
        ctl_valid[s] <= (ctl_queue[s].size() != 0) && ($urandom_range(
            1, 100
        ) <= ctl_valid_percent) && (s != 0 || uxp_ctl_hold == 0);
        ctl_data[s] <= (ctl_queue[s].size() != 0) ? ctl_queue[s][0] : '0;
      end
    end
    m_axis_tx_tready <= ($urandom_range(1, 100) <= tready_percent);
    scr_tx_rd_ready  <= ($urandom_range(1, 100) <= scr_ready_percent);
    dma_tx_rd_ready  <= ($urandom_range(0, 3) != 0);
  end

  // scratch model: in order, exactly two cycles as the scratch unit answers
  always @(posedge clk) begin
    scr_tx_rd_data_valid <= 1'b0;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      scr_tx_rd_data_valid <= 1'b1;
      scr_tx_rd_data <= scratch_line(reads[0].addr);
      void'(reads.pop_front());
    end
    if (rst_n && tx_scr_rd_valid && scr_tx_rd_ready) begin
      read_t read;
      read.addr = tx_scr_rd_addr;
      read.due  = cycle + 1;
      reads.push_back(read);
      if (expect_reads.size() == 0 || tx_scr_rd_addr !== expect_reads[0]) begin
        $error("tx: scratch read %p out of order, expected %p (%0d left)", tx_scr_rd_addr,
               (expect_reads.size() != 0) ? expect_reads[0] : '0, expect_reads.size());
        errors++;
      end
      if (expect_reads.size() != 0) void'(expect_reads.pop_front());
    end
  end

  // DMA model: the first beat shows once the payload is in, then one beat a cycle
  always @(posedge clk) begin
    if (rst_n && tx_dma_rd_valid && dma_tx_rd_ready) begin
      host_t req;
      req.req = tx_dma_rd;
      req.due = cycle + $urandom_range(host_latency_min, host_latency_max);
      host_reqs.push_back(req);
      if (expect_host.size() == 0 || tx_dma_rd.src_addr !== expect_host[0].src_addr ||
          tx_dma_rd.bytes !== expect_host[0].bytes || tx_dma_rd.ctx !== expect_host[0].ctx) begin
        $error("tx: host read out of order");
        errors++;
      end
      if (expect_host.size() != 0) void'(expect_host.pop_front());
    end
    if (dma_tx_beat_valid && tx_dma_beat_ready) begin
      if (dma_tx_beat.last) begin
        void'(host_reqs.pop_front());
        host_beat = 0;
      end else begin
        host_beat++;
      end
    end
    dma_tx_beat_valid <= (host_reqs.size() != 0) && (host_reqs[0].due <= cycle + 1);
    dma_tx_beat <= '0;
    if (host_reqs.size() != 0) begin
      dma_tx_beat.data <= host_line(host_reqs[0].req.src_addr, host_beat);
      dma_tx_beat.last <= (host_beat + 1 == beats_of(host_reqs[0].req.bytes));
      dma_tx_beat.err  <= host_fail.exists(host_reqs[0].req.src_addr);
    end
  end

  // stream monitor
  always @(posedge clk) begin
    if (rst_n && measure) begin
      if (m_axis_tx_tvalid) busy_cycles++;
      else idle_cycles++;
    end
    if (rst_n && m_axis_tx_tvalid && m_axis_tx_tready) begin
      if (!in_packet) begin
        erm_hdr_t hdr;
        hdr = erm_hdr_t'(m_axis_tx_tdata[HDR_W-1:0]);
        if (m_axis_tx_tkeep != '1) begin
          $error("tx: header tkeep %h", m_axis_tx_tkeep);
          errors++;
        end
        if (hdr.pkt_type == PKT_DATA) begin
          erm_hdr_t exp;
          logic [15:0] diff;
          // host and local sends each leave in release order, and either may pass the other
          bit matched;
          matched = 1'b0;
          if (expect_host_data.size() != 0 && m_axis_tx_tdata === line_t'(data_header(
                  expect_host_data[0]
              )) && m_axis_tx_tuser === expect_host_data[0].handle) begin
            cur_send = expect_host_data.pop_front();
            kinds_seen.push_back(1'b1);
            void'(expect_host_order.pop_front());
            matched = 1'b1;
          end else if (expect_local_data.size() != 0) begin
            if (expect_host_order.size() != 0 && expect_host_order[0] < expect_local_order[0])
              local_passes++;
            kinds_seen.push_back(1'b0);
            cur_send = expect_local_data.pop_front();
            void'(expect_local_order.pop_front());
            matched = 1'b1;
          end
          if (!matched) begin
            $error("tx: data packet not expected");
            errors++;
          end else begin
            exp = data_header(cur_send);
            if (m_axis_tx_tdata !== line_t'(exp) || m_axis_tx_tuser !== cur_send.handle ||
                m_axis_tx_tlast !== (cur_send.bytes == 0)) begin
              $error("tx: data header %p, expected %p", hdr, exp);
              errors++;
            end
            diff = 16'(retries_out) - cur_send.stamp;
            if (diff[15]) begin
              $error("tx: data packet with stamp %0d left after %0d retries", cur_send.stamp,
                     retries_out);
              errors++;
            end
            if (check_priority) begin
              for (int s = 0; s < N_CTL_SOURCES; s++) begin
                if (ctl_accept_time[s].size() != 0 && ctl_accept_time[s][0] + 2 <= cycle) begin
                  $error("tx: data packet started while control packet of source %0d waited", s);
                  errors++;
                end
              end
            end
            data_packets++;
            cur_beat  = 0;
            in_packet = !m_axis_tx_tlast;
            if (m_axis_tx_tlast) expect_done.push_back('{ctx: cur_send.ctx, pair: cur_send.pair});
          end
        end else begin
          int found;
          found = -1;
          for (int s = 0; s < N_CTL_SOURCES; s++) begin
            if (found < 0 && expect_ctl[s].size() != 0 && m_axis_tx_tdata === line_t'(expect_ctl[s][0].hdr) &&
                m_axis_tx_tuser === expect_ctl[s][0].handle) begin
              found = s;
            end
          end
          if (found < 0 || !m_axis_tx_tlast) begin
            $error("tx: control packet %p not expected", hdr);
            errors++;
          end else begin
            void'(expect_ctl[found].pop_front());
            void'(ctl_accept_time[found].pop_front());
            if (found == 0) retries_out++;
            ctl_packets++;
          end
        end
      end else begin
        line_t exp_data;
        logic  exp_last;
        cur_beat++;
        exp_last = (cur_beat == beats_of(cur_send.bytes));
        if (cur_send.src == SRC_HOST) exp_data = host_line(cur_send.src_addr, cur_beat - 1);
        else
          exp_data = scratch_line(
            '{ctx: cur_send.ctx, vline: cur_send.src_vline + vline_t'(cur_beat - 1)}
          );
        if (m_axis_tx_tdata !== exp_data || m_axis_tx_tlast !== exp_last ||
            m_axis_tx_tkeep !== (exp_last ? tail_keep(
                cur_send.bytes
            ) : '1) || m_axis_tx_tuser !== cur_send.handle) begin
          $error("tx: payload beat %0d of a %0d-byte packet wrong", cur_beat, cur_send.bytes);
          errors++;
        end
        if (m_axis_tx_tlast) begin
          in_packet = 1'b0;
          expect_done.push_back('{ctx: cur_send.ctx, pair: cur_send.pair});
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && tx_uxp_send_done_valid) begin
      int found;
      found = -1;
      foreach (expect_skip[i]) begin
        if (found < 0 && tx_uxp_send_done === expect_skip[i]) found = i;
      end
      // a skipped send reports done without a packet, so it may pass sends still on the stream
      if (expect_done.size() != 0 && tx_uxp_send_done === expect_done[0]) begin
        void'(expect_done.pop_front());
      end else if (found >= 0) begin
        expect_skip.delete(found);
        skipped++;
      end else begin
        $error("tx: send done %p not expected", tx_uxp_send_done);
        errors++;
      end
    end
  end

  task automatic add_send(send_src_e src, int unsigned bytes, bit fail = 1'b0, bit dead = 1'b0);
    erm_send_t send;
    send = '0;
    send.valid = 1'b1;
    send.ctx = ctx_id_t'($urandom);
    send.pair = pair_id_t'($urandom);
    send.handle = handle_t'($urandom);
    send.comm = comm_id_t'($urandom);
    send.gen = gen_t'($urandom);
    send.seq = seq_t'($urandom);
    send.step = step_t'($urandom);
    send.chunk = chunk_t'($urandom);
    send.dtype = dtype_e'($urandom_range(0, 7));
    send.op = redop_e'($urandom_range(0, 10));
    send.ftz = 1'($urandom);
    send.src_rank = rank_t'($urandom);
    send.bytes = pkt_bytes_t'(bytes);
    send.src = src;
    send.src_vline = vline_t'($urandom);
    send.src_addr = {$urandom, $urandom};
    send.stamp = 16'(retries_decided);
    send.resend = 1'($urandom);
    send.inc = dead ? 8'd1 : 8'd0;
    send_queue.push_back(send);
    last_send = send;
    if (dead) begin
      // a dead send still has its host payload read, and nothing else
      if (src == SRC_HOST && bytes != 0) expect_host.push_back(send);
      released++;
      return;
    end
    if (src == SRC_HOST && bytes != 0 && fail) begin
      host_fail[send.src_addr] = 1'b1;
      expect_skip.push_back('{ctx: send.ctx, pair: send.pair});
    end else if (src == SRC_HOST && bytes != 0) begin
      expect_host_data.push_back(send);
      expect_host_order.push_back(released);
    end else begin
      expect_local_data.push_back(send);
      expect_local_order.push_back(released);
    end
    released++;
    if (src == SRC_HOST && bytes != 0) expect_host.push_back(send);
    if (src == SRC_SCRATCH) begin
      for (int unsigned i = 0; i < beats_of(bytes); i++) begin
        expect_reads.push_back('{ctx: send.ctx, vline: send.src_vline + vline_t'(i)});
      end
    end
  endtask

  // a started send keeps its context busy until its last beat has left
  always @(posedge clk) begin
    if (rst_n && in_packet && !tx_uxp_ctx_busy[cur_send.ctx]) begin
      $error("tx: context %0d not busy while its packet is on the stream", cur_send.ctx);
      errors++;
    end
  end

  task automatic add_ctl(int unsigned source);
    erm_ctl_pkt_t pkt;
    pkt = '0;
    pkt.handle = handle_t'($urandom);
    pkt.hdr.pkt_type = (source == 0) ? PKT_RETRY : PKT_ABORT;
    pkt.hdr.comm = comm_id_t'($urandom);
    pkt.hdr.gen = gen_t'($urandom);
    pkt.hdr.seq = seq_t'($urandom);
    pkt.hdr.step = step_t'($urandom);
    pkt.hdr.chunk = chunk_t'($urandom);
    pkt.hdr.src_rank = rank_t'($urandom);
    pkt.hdr.reason = 8'(source);
    ctl_queue[source].push_back(pkt);
    expect_ctl[source].push_back(pkt);
    if (source == 0) retries_decided++;
  endtask

  function automatic send_src_e random_src();
    return ($urandom_range(0, 1) == 0) ? SRC_SCRATCH : SRC_HOST;
  endfunction

  function automatic int unsigned random_bytes();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 2) return 0;
    if (pick < 8) return $urandom_range(1, 700);
    return $urandom_range(1, 16384);
  endfunction

  function automatic int unsigned pending_sends();
    return send_queue.size() + host_path.size() + local_path.size();
  endfunction

  task automatic wait_empty(int unsigned limit);
    int unsigned cycles;
    cycles = 0;
    while ((pending_sends() != 0 || (expect_host_data.size() + expect_local_data.size()) != 0 || expect_done.size() != 0 ||
            expect_skip.size() != 0 || in_packet ||
            expect_ctl[0].size() != 0 || expect_ctl[1].size() != 0 || expect_ctl[2].size() != 0) &&
           cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    repeat (4) @(posedge clk);
    if (pending_sends() != 0 || (expect_host_data.size() + expect_local_data.size()) != 0 || expect_done.size() != 0 ||
        expect_skip.size() != 0 || expect_ctl[0].size() != 0 || expect_ctl[1].size() != 0 ||
        expect_ctl[2].size() != 0) begin
      $error("tx: packets missing (data %0d, control %0d %0d %0d, done %0d, skipped %0d)",
             expect_host_data.size() + expect_local_data.size(), expect_ctl[0].size(),
             expect_ctl[1].size(), expect_ctl[2].size(), expect_done.size(), expect_skip.size());
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    uxp_tx_host_send_valid = 1'b0;
    uxp_tx_local_send_valid = 1'b0;
    uxp_tx_local_ahead = '0;
    ctl_valid = '0;
    m_axis_tx_tready = 1'b0;
    scr_tx_rd_ready = 1'b0;
    dma_tx_rd_ready = 1'b0;
    scr_tx_rd_data_valid = 1'b0;
    dma_tx_beat_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // latency from a released send to its header on the stream
    begin
      int unsigned accepted;
      add_send(SRC_SCRATCH, 0);
      while (!(uxp_tx_local_send_valid && tx_uxp_local_send_ready)) @(posedge clk);
      accepted = cycle;
      @(posedge clk);
      while (!m_axis_tx_tvalid) @(posedge clk);
      $display("tx latency: header-only send taken at %0d, header offered at %0d (%0d cycles)",
               accepted, cycle, cycle - accepted);
      wait_empty(100);
    end

    // header fields, tkeep and both sources
    add_send(SRC_SCRATCH, 0);
    add_send(SRC_SCRATCH, 1);
    add_send(SRC_SCRATCH, 128);
    add_send(SRC_SCRATCH, 129);
    add_send(SRC_HOST, 300);
    add_send(SRC_HOST, 0);
    add_send(SRC_HOST, 16384);
    add_send(SRC_SCRATCH, 16383);
    wait_empty(2000);


    // control packets first at packet boundaries, with a free stream
    check_priority = 1'b1;
    for (int i = 0; i < 200; i++) begin
      add_send(random_src(), random_bytes() % 600);
      if ($urandom_range(0, 2) == 0) add_ctl($urandom_range(1, 2));
    end
    wait_empty(50000);


    // stamps: retries decided but held back, sends stamped behind them
    check_priority = 1'b0;
    uxp_ctl_hold = 1;
    held_from = data_packets;
    for (int i = 0; i < 20; i++) begin
      add_ctl(0);
      add_send(random_src(), random_bytes() % 400);
    end
    repeat (300) @(posedge clk);
    if (data_packets != held_from) begin
      $error("tx: %0d data packets left before their retries", data_packets - held_from);
      errors++;
    end
    uxp_ctl_hold = 0;
    wait_empty(20000);

    // line rate: back-to-back packets with the payload ready
    check_priority = 1'b1;
    for (int i = 0; i < 300; i++) begin
      add_send(SRC_SCRATCH, ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 1024));
    end
    for (int i = 0; i < 100; i++) add_ctl($urandom_range(0, 2));
    repeat (40) @(posedge clk);
    measure = 1'b1;
    while (pending_sends() > 4 || expect_local_data.size() > 12) @(posedge clk);
    measure = 1'b0;
    wait_empty(20000);
    if (idle_cycles != 0) begin
      $error("tx: %0d idle cycles of %0d at line rate", idle_cycles, idle_cycles + busy_cycles);
      errors++;
    end
    $display("tx line rate: %0d busy, %0d idle cycles", busy_cycles, idle_cycles);

    // random traffic with backpressure everywhere
    check_priority = 1'b0;
    tready_percent = 70;
    scr_ready_percent = 60;
    send_valid_percent = 50;
    ctl_valid_percent = 50;
    for (int i = 0; i < 600; i++) begin
      add_send(random_src(), random_bytes(), $urandom_range(0, 9) == 0);
      if ($urandom_range(0, 1) == 0) add_ctl($urandom_range(0, 2));
      if (pending_sends() > 16) while (pending_sends() > 4) @(posedge clk);
    end
    wait_empty(400000);

    // failed host payloads leave no packet, and the sends around them are untouched
    tready_percent = 100;
    for (int i = 0; i < 100; i++) begin
      add_send(random_src(), random_bytes() % 2000, $urandom_range(0, 2) == 0);
      if ($urandom_range(0, 3) == 0) add_ctl($urandom_range(0, 2));
    end
    wait_empty(100000);

    // dead sends leave nothing but their host payload reads
    for (int i = 0; i < 200; i++) begin
      add_send(random_src(), random_bytes() % 2000, $urandom_range(0, 5) == 0, $urandom_range(0, 2
               ) == 0);
      if ($urandom_range(0, 3) == 0) add_ctl($urandom_range(0, 2));
    end
    wait_empty(100000);

    // A local send read ahead while its stamp holds it dies before its header. Its lines are
    // thrown away, and the next local send carries its own.
    uxp_ctl_hold = 1;
    add_ctl(0);
    add_send(SRC_SCRATCH, 256);
    repeat (50) @(posedge clk);
    if (expect_reads.size() != 0) begin
      $error("tx: %0d lines of the held send not read ahead", expect_reads.size());
      errors++;
    end
    tx_ctx_keys[last_send.ctx].aborting = 1'b1;
    void'(expect_local_data.pop_back());
    void'(expect_local_order.pop_back());
    repeat (5) @(posedge clk);
    tx_ctx_keys[last_send.ctx].aborting = 1'b0;
    add_send(SRC_SCRATCH, 384);
    uxp_ctl_hold = 0;
    wait_empty(5000);

    // local sends pass a host send that waits for its data
    host_latency_min = 300;
    host_latency_max = 300;
    local_passes = 0;
    add_send(SRC_HOST, 1024);
    for (int i = 0; i < 6; i++) add_send(SRC_SCRATCH, 128);
    add_send(SRC_HOST, 256);
    add_send(SRC_SCRATCH, 0);
    wait_empty(5000);
    if (local_passes != 7) begin
      $error("tx: %0d of 7 local sends passed the waiting host send", local_passes);
      errors++;
    end
    host_latency_min   = 3;
    host_latency_max   = 30;

    // With both heads ready at one packet boundary, the one released first starts first.
    send_valid_percent = 100;
    for (int older_host = 0; older_host < 2; older_host++) begin
      kinds_seen.delete();
      uxp_ctl_hold = 1;
      add_ctl(0);
      add_send(older_host ? SRC_HOST : SRC_SCRATCH, 256);
      add_send(older_host ? SRC_SCRATCH : SRC_HOST, 256);
      repeat (200) @(posedge clk);
      uxp_ctl_hold = 0;
      wait_empty(5000);
      if (kinds_seen.size() != 2 || kinds_seen[0] != 1'(older_host)) begin
        $error("tx: the younger head started first with both ready (older is %s)",
               older_host ? "host" : "local");
        errors++;
      end
    end

    // A host path that takes nothing holds back no local send released after its sends.
    begin
      int unsigned packets_before;
      host_path_hold = 1'b1;
      packets_before = data_packets;
      for (int i = 0; i < 3; i++) add_send(SRC_HOST, 512);
      for (int i = 0; i < 5; i++) add_send(SRC_SCRATCH, 256);
      add_send(SRC_NONE, 0);
      repeat (400) @(posedge clk);
      if (data_packets - packets_before != 6 || host_path.size() != 3) begin
        $error("tx: %0d local packets left while the host path held, 6 expected",
               data_packets - packets_before);
        errors++;
      end
      host_path_hold = 1'b0;
      wait_empty(5000);
    end

    // scratch sends one at a time behind a port B that refuses most reads
    scr_ready_percent  = 25;
    send_valid_percent = 100;
    for (int i = 0; i < 24; i++) begin
      add_send(SRC_SCRATCH, $urandom_range(1, 16384));
      wait_empty(100000);
    end

    // a send of an aborted life still in the match pipeline keeps its slot dead
    tx_ctx_keys[5].aborting = 1'b1;
    uxp_tx_ctx_queued[5] = 1'b1;
    @(posedge clk);
    if (!tx_seq_ctx_dead[5]) begin
      $error("tx: slot with a send waiting in the match pipeline not shown dead");
      errors++;
    end
    uxp_tx_ctx_queued[5] = 1'b0;
    @(posedge clk);
    if (tx_seq_ctx_dead[5]) begin
      $error("tx: slot shown dead with no send of it waiting");
      errors++;
    end
    tx_ctx_keys[5].aborting = 1'b0;

    $display(
        "tb_pkt_tx: %0d data packets, %0d control packets, %0d sends skipped, %0d errors in %0d cycles",
        data_packets, ctl_packets, skipped, errors, cycle);
    $finish;
  end

endmodule
