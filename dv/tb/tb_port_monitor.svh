// Cycle-by-cycle record of one engine's transport and host memory ports

// one data packet as it crossed a transport port
class tb_port_packet;
  erm_hdr_t hdr;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
endclass

// a host memory range and the first and latest AXI responses that touched it
class tb_port_watch;
  longint unsigned first_line;
  longint unsigned last_line;
  longint unsigned first_response;
  longint unsigned last_response;
  int unsigned bursts;
  // latest AR handshake or first cycle of an AW valid that touched the range
  longint unsigned last_request;
endclass

// a run of cycles: an RX stall or a TX gap
class tb_port_run;
  longint unsigned first_cycle;
  int unsigned length;
endclass

class tb_port_monitor;
  int engine;
  virtual tb_axis_if tx_vif;
  virtual tb_axis_if rx_vif;
  virtual tb_axi_if axi_vif;

  tb_port_packet tx_packets[$];
  tb_port_packet rx_packets[$];

  // TX beats: payload of first sends, payload of resends, headers and control packets
  longint unsigned tx_first_payload;
  longint unsigned tx_last_payload;
  int unsigned tx_payload_beats;
  int unsigned tx_resend_beats;
  int unsigned tx_other_beats;

  // AXI data beats
  int unsigned read_beats;
  int unsigned write_beats;

  // RX runs of tvalid without tready, and TX runs without a handshake
  tb_port_run rx_stalls[$];
  tb_port_run tx_gaps[$];
  int unsigned shortest_run = 2;

  // host memory: first W beat of every line, responses of the watched ranges
  longint unsigned first_write[longint unsigned];
  tb_port_watch watches[$];

  // per-packet and per-burst state
  tb_port_packet tx_open;
  tb_port_packet rx_open;
  longint unsigned rx_stall_start;
  int unsigned rx_stall_length;
  longint unsigned tx_gap_start;
  int unsigned tx_gap_length;
  bit tx_seen;
  longint unsigned read_first[int];
  longint unsigned read_last[int];
  longint unsigned aw_first[$];
  int aw_len[$];
  int aw_beat;
  bit aw_offered;
  bit w_strobed[$];
  longint unsigned w_cycle_pending[$];
  longint unsigned b_first[int][$];
  longint unsigned b_last[int][$];

  function new(int engine, virtual tb_axis_if tx_vif, virtual tb_axis_if rx_vif,
               virtual tb_axi_if axi_vif);
    this.engine  = engine;
    this.tx_vif  = tx_vif;
    this.rx_vif  = rx_vif;
    this.axi_vif = axi_vif;
    clear();
  endfunction

  function void clear();
    tx_packets.delete();
    rx_packets.delete();
    tx_first_payload = 0;
    tx_last_payload  = 0;
    tx_payload_beats = 0;
    tx_other_beats   = 0;
    rx_stalls.delete();
    tx_gaps.delete();
    first_write.delete();
    watches.delete();
    tx_seen = 1'b0;
    tx_gap_length = 0;
    rx_stall_length = 0;
  endfunction

  task run();
    forever begin
      @(posedge tx_vif.clk);
      if (!tx_vif.rst_n) begin
        tx_open = null;
        rx_open = null;
        read_first.delete();
        read_last.delete();
        aw_first.delete();
        aw_len.delete();
        aw_beat = 0;
        aw_offered = 1'b0;
        w_strobed.delete();
        w_cycle_pending.delete();
        b_first.delete();
        b_last.delete();
        continue;
      end
      sample_tx();
      sample_rx();
      sample_reads();
      sample_writes();
    end
  endtask

  function void sample_tx();
    bit beat = tx_vif.tvalid === 1'b1 && tx_vif.tready === 1'b1;
    if (!beat) begin
      if (tx_seen) begin
        if (tx_gap_length == 0) tx_gap_start = tb_cycle;
        tx_gap_length++;
      end
      return;
    end
    if (tx_gap_length >= shortest_run) tx_gaps.push_back(make_run(tx_gap_start, tx_gap_length));
    tx_gap_length = 0;
    tx_seen = 1'b1;
    if (tx_open == null) begin
      tx_open = new();
      tx_open.hdr = tx_vif.tdata[HDR_W-1:0];
      tx_open.first_cycle = tb_cycle;
      tx_other_beats++;
    end else if (tx_open.hdr.pkt_type == PKT_DATA && !tx_open.hdr.flags[HDR_FLAG_RESEND]) begin
      if (tx_payload_beats == 0) tx_first_payload = tb_cycle;
      tx_last_payload = tb_cycle;
      tx_payload_beats++;
    end else if (tx_open.hdr.pkt_type == PKT_DATA) begin
      tx_resend_beats++;
    end else begin
      tx_other_beats++;
    end
    if (tx_vif.tlast) begin
      tx_open.last_cycle = tb_cycle;
      if (tx_open.hdr.pkt_type == PKT_DATA) tx_packets.push_back(tx_open);
      tx_open = null;
    end
  endfunction

  function void sample_rx();
    if (rx_vif.tvalid === 1'b1 && rx_vif.tready !== 1'b1) begin
      if (rx_stall_length == 0) rx_stall_start = tb_cycle;
      rx_stall_length++;
      return;
    end
    if (rx_stall_length >= shortest_run)
      rx_stalls.push_back(make_run(rx_stall_start, rx_stall_length));
    rx_stall_length = 0;
    if (rx_vif.tvalid !== 1'b1) return;
    if (rx_open == null) begin
      rx_open = new();
      rx_open.hdr = rx_vif.tdata[HDR_W-1:0];
      rx_open.first_cycle = tb_cycle;
    end
    if (rx_vif.tlast) begin
      rx_open.last_cycle = tb_cycle;
      if (rx_open.hdr.pkt_type == PKT_DATA) rx_packets.push_back(rx_open);
      rx_open = null;
    end
  endfunction

  static function tb_port_run make_run(longint unsigned start, int unsigned length);
    tb_port_run item = new();
    item.first_cycle = start;
    item.length = length;
    return item;
  endfunction

  // Every outstanding read has its own ID, so the ID finds the burst of each R beat.
  function void sample_reads();
    int id;
    if (axi_vif.arvalid === 1'b1 && axi_vif.arready === 1'b1) begin
      id = int'(axi_vif.arid);
      read_first[id] = axi_vif.araddr >> 7;
      read_last[id] = (axi_vif.araddr >> 7) + longint'(axi_vif.arlen);
      request(read_first[id], read_last[id]);
    end
    if (axi_vif.rvalid === 1'b1 && axi_vif.rready === 1'b1) read_beats++;
    if (axi_vif.rvalid === 1'b1 && axi_vif.rready === 1'b1 && axi_vif.rlast === 1'b1) begin
      id = int'(axi_vif.rid);
      if (read_first.exists(id)) begin
        retire(read_first[id], read_last[id]);
        read_first.delete(id);
        read_last.delete(id);
      end
    end
  endfunction

  // W beats follow the AW order and may come before their address. A write counts as issued
  // in the first cycle of its AW valid, because AW stays valid until the host takes it.
  function void sample_writes();
    int id;
    if (axi_vif.awvalid === 1'b1) begin
      if (!aw_offered) request(axi_vif.awaddr >> 7, (axi_vif.awaddr >> 7) + longint'(axi_vif.awlen));
      aw_offered = (axi_vif.awready !== 1'b1);
    end else begin
      aw_offered = 1'b0;
    end
    if (axi_vif.awvalid === 1'b1 && axi_vif.awready === 1'b1) begin
      id = int'(axi_vif.awid);
      aw_first.push_back(axi_vif.awaddr >> 7);
      aw_len.push_back(int'(axi_vif.awlen));
      b_first[id].push_back(axi_vif.awaddr >> 7);
      b_last[id].push_back((axi_vif.awaddr >> 7) + longint'(axi_vif.awlen));
    end
    if (axi_vif.wvalid === 1'b1 && axi_vif.wready === 1'b1) begin
      write_beats++;
      w_strobed.push_back(axi_vif.wstrb != '0);
      w_cycle_pending.push_back(tb_cycle);
    end
    while (aw_first.size() > 0 && w_cycle_pending.size() > 0) begin
      longint unsigned line = aw_first[0] + longint'(aw_beat);
      longint unsigned cycle = w_cycle_pending.pop_front();
      if (w_strobed.pop_front() && !first_write.exists(line)) first_write[line] = cycle;
      aw_beat++;
      if (aw_beat > aw_len[0]) begin
        void'(aw_first.pop_front());
        void'(aw_len.pop_front());
        aw_beat = 0;
        aw_offered = 1'b0;
      end
    end
    if (axi_vif.bvalid === 1'b1 && axi_vif.bready === 1'b1) begin
      id = int'(axi_vif.bid);
      if (b_first.exists(id) && b_first[id].size() > 0)
        retire(b_first[id].pop_front(), b_last[id].pop_front());
    end
  endfunction

  function void retire(longint unsigned first_line, longint unsigned last_line);
    foreach (watches[i]) begin
      if (first_line <= watches[i].last_line && last_line >= watches[i].first_line) begin
        if (watches[i].first_response == 0) watches[i].first_response = tb_cycle;
        watches[i].last_response = tb_cycle;
        watches[i].bursts++;
      end
    end
  endfunction

  function void request(longint unsigned first_line, longint unsigned last_line);
    foreach (watches[i]) begin
      if (first_line <= watches[i].last_line && last_line >= watches[i].first_line)
        watches[i].last_request = tb_cycle;
    end
  endfunction

  // queries
  function tb_port_watch watch(longint unsigned addr, int unsigned bytes);
    tb_port_watch item = new();
    item.first_line = addr >> 7;
    item.last_line  = (addr + longint'(bytes == 0 ? 1 : bytes) - 1) >> 7;
    watches.push_back(item);
    return item;
  endfunction

  function void unwatch(tb_port_watch item);
    foreach (watches[i]) begin
      if (watches[i] == item) begin
        watches.delete(i);
        return;
      end
    end
  endfunction

  // first W beat with strobes on a line of the range, 0 when none yet
  function longint unsigned first_write_in(longint unsigned addr, int unsigned bytes);
    longint unsigned earliest = 0;
    for (longint unsigned line = addr >> 7; line <= (addr + longint'(bytes) - 1) >> 7; line++) begin
      if (first_write.exists(line) && (earliest == 0 || first_write[line] < earliest))
        earliest = first_write[line];
    end
    return earliest;
  endfunction

  static function bit same_coll(erm_hdr_t hdr, int comm, int gen, int seq);
    return int'(hdr.comm) == comm && int'(hdr.gen) == gen && int'(hdr.seq) == seq;
  endfunction

  // longest RX stall or TX gap that overlaps the window, or that starts in it, 0 when none
  function int unsigned longest_run(bit of_tx, longint unsigned first, longint unsigned last,
                                    bit starts_inside = 1'b0);
    int unsigned longest = 0;
    int count = of_tx ? tx_gaps.size() : rx_stalls.size();
    for (int i = 0; i < count; i++) begin
      tb_port_run item = of_tx ? tx_gaps[i] : rx_stalls[i];
      longint unsigned item_last = item.first_cycle + item.length - 1;
      if (item.first_cycle > last || item_last < first || item.length <= longest) continue;
      if (!starts_inside || item.first_cycle >= first) longest = item.length;
    end
    return longest;
  endfunction
endclass
