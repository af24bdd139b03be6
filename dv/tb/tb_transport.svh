// Reliable transport shared by the engine copies and the peer model

typedef class tb_scoreboard;
typedef class tb_peer;

class tb_transport;
  tb_cfg cfg;
  int n_engines;
  virtual tb_axis_if tx_vif[MAX_ENGINES];
  virtual tb_axis_if rx_vif[MAX_ENGINES];
  tb_scoreboard sb;
  tb_peer peer;

  // more peer models for collectives that run at once, each playing one of them
  tb_peer peers[$];

  // connection queues, sender by receiver; peers sit at PEER_BASE and above
  tb_packet conn_q[PEER_BASE+16][MAX_ENGINES][$];
  tb_packet tx_partial[MAX_ENGINES];
  longint unsigned tx_offered[MAX_ENGINES];
  tb_packet rx_current[MAX_ENGINES];
  int rx_beat[MAX_ENGINES];

  // test knobs: hold an engine's TX ready or RX valid low
  bit tx_hold[MAX_ENGINES];
  bit rx_hold[MAX_ENGINES];

  // more test knobs: RX held from the next header on, percent of TX cycles with ready low,
  // idle cycles after every RX beat
  bit rx_hold_header[MAX_ENGINES];
  int unsigned tx_stall[MAX_ENGINES];
  int unsigned rx_gap[MAX_ENGINES];
  int unsigned rx_wait[MAX_ENGINES];

  // up to this many cycles more per packet; a connection still delivers in order
  int unsigned latency_jitter;

  // every packet the engines send, in TX order, while log_tx is set
  bit log_tx;
  tb_packet tx_log[$];

  // cycles with RX valid held against a low ready
  int unsigned rx_stall_cycles[MAX_ENGINES];

  int unsigned packets_sent;
  int unsigned packets_delivered;

  function new(tb_cfg cfg);
    this.cfg = cfg;
    this.n_engines = int'(cfg.n_engines);
  endfunction

  task run();
    forever begin
      @(posedge tx_vif[0].clk);
      for (int e = 0; e < n_engines; e++) begin
        step_tx(e);
        step_rx(e);
      end
    end
  endtask

  function void flush(int e);
    tx_partial[e] = null;
    tx_offered[e] = 0;
    rx_current[e] = null;
    rx_beat[e] = 0;
    rx_wait[e] = 0;
    for (int s = 0; s < PEER_BASE + 16; s++) conn_q[s][e].delete();
    for (int d = 0; d < MAX_ENGINES; d++) conn_q[e][d].delete();
  endfunction

  // Engine to transport. The ports are named through the arrays on purpose: a non-blocking
  // write through a local virtual interface variable lands on the wrong port in Verilator 5.052.
  function void step_tx(int e);
    if (!tx_vif[e].rst_n) begin
      flush(e);
      tx_vif[e].tready <= 1'b0;
      return;
    end
    if (tx_vif[e].tvalid && tx_partial[e] == null && tx_offered[e] == 0) tx_offered[e] = tb_cycle;
    if (tx_vif[e].tvalid && tx_vif[e].tready) begin
      if (tx_partial[e] == null) begin
        tx_partial[e] = new();
        tx_partial[e].src = e;
        tx_partial[e].handle = tx_vif[e].tuser;
        tx_partial[e].hdr = tx_vif[e].tdata[HDR_W-1:0];
        tx_partial[e].sent_cycle = tb_cycle;
        tx_partial[e].offered_cycle = tx_offered[e];
        tx_offered[e] = 0;
      end else if (tx_vif[e].tuser != tx_partial[e].handle) begin
        tb_report::fail($sformatf("engine %0d changed tuser inside a packet", e));
      end
      tx_partial[e].data.push_back(tx_vif[e].tdata);
      tx_partial[e].keep.push_back(tx_vif[e].tkeep);
      if (tx_vif[e].tlast) begin
        tx_partial[e].last_tx_cycle = tb_cycle;
        finish_tx(e, tx_partial[e]);
        tx_partial[e] = null;
      end
    end
    tx_vif[e].tready <= !tx_hold[e] && !cfg.stalled() && !tx_stalled(e);
  endfunction

  function bit tx_stalled(int e);
    return tx_stall[e] != 0 && $urandom_range(99) < tx_stall[e];
  endfunction

  function void finish_tx(int e, tb_packet pkt);
    string reason = pkt.format_error();
    int dst = handle_other(pkt.handle, e);
    packets_sent++;
    if (log_tx) tx_log.push_back(pkt);
    if (reason != "") begin
      tb_report::fail($sformatf(
                      "engine %0d sent a bad packet (%s): %s", e, reason, hdr_string(pkt.hdr)));
      return;
    end
    if (dst < 0 || (dst >= n_engines && dst < PEER_BASE)) begin
      tb_report::fail($sformatf(
                      "engine %0d sent on handle %04h: %s", e, pkt.handle, hdr_string(pkt.hdr)));
      return;
    end
    pkt.dst = dst;
    pkt.ready_cycle = tb_cycle + cfg.transport_latency;
    if (latency_jitter != 0) pkt.ready_cycle += $urandom_range(latency_jitter);
    if (sb != null) sb.tx_packet(pkt);
    if (dst >= PEER_BASE) peer_of(pkt.hdr).receive(pkt);
    else conn_q[e][dst].push_back(pkt);
  endfunction

  function tb_peer peer_of(erm_hdr_t hdr);
    foreach (peers[i]) if (peers[i].plays(hdr)) return peers[i];
    return peer;
  endfunction

  // a packet from a peer, or one the test makes up
  function void inject(tb_packet pkt, int dst, int unsigned delay);
    pkt.dst = dst;
    pkt.ready_cycle = tb_cycle + delay;
    conn_q[pkt.src][dst].push_back(pkt);
  endfunction

  function tb_packet pick(int e);
    int sources[$];
    int src;
    for (int s = 0; s < PEER_BASE + 16; s++) begin
      if (conn_q[s][e].size() > 0 && conn_q[s][e][0].ready_cycle <= tb_cycle) sources.push_back(s);
    end
    if (sources.size() == 0) return null;
    src = sources[$urandom_range(sources.size()-1)];
    return conn_q[src][e].pop_front();
  endfunction

  // transport to engine
  function void step_rx(int e);
    tb_packet pkt;
    if (!rx_vif[e].rst_n) begin
      rx_vif[e].tvalid <= 1'b0;
      return;
    end
    if (rx_current[e] != null && rx_vif[e].tvalid) begin
      if (!rx_vif[e].tready) begin
        rx_stall_cycles[e]++;
        return;
      end
      if (rx_beat[e] == 0) rx_current[e].header_cycle = tb_cycle;
      rx_beat[e]++;
      rx_wait[e] = rx_gap[e];
      if (rx_beat[e] == rx_current[e].data.size()) begin
        rx_current[e].delivered_cycle = tb_cycle;
        packets_delivered++;
        if (sb != null) sb.rx_packet(e, rx_current[e]);
        rx_current[e] = null;
      end
    end
    if (rx_current[e] == null) begin
      rx_current[e] = pick(e);
      rx_beat[e] = 0;
    end
    pkt = rx_current[e];
    if (pkt != null && rx_wait[e] != 0) begin
      rx_wait[e]--;
      rx_vif[e].tvalid <= 1'b0;
      return;
    end
    if (pkt == null || rx_hold[e] || (rx_hold_header[e] && rx_beat[e] == 0) || cfg.stalled()) begin
      rx_vif[e].tvalid <= 1'b0;
      return;
    end
    rx_vif[e].tvalid <= 1'b1;
    rx_vif[e].tdata  <= pkt.data[rx_beat[e]];
    rx_vif[e].tkeep  <= pkt.keep[rx_beat[e]];
    rx_vif[e].tlast  <= rx_beat[e] == pkt.data.size() - 1;
    rx_vif[e].tuser  <= make_handle(e, pkt.src);
  endfunction

  function int unsigned in_flight();
    int unsigned count = 0;
    for (int s = 0; s < PEER_BASE + 16; s++) begin
      for (int d = 0; d < MAX_ENGINES; d++) count += conn_q[s][d].size();
    end
    for (int e = 0; e < MAX_ENGINES; e++) if (rx_current[e] != null) count++;
    return count;
  endfunction
endclass
