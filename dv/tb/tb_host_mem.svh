// Host memory behind one engine's AXI4 port

// A byte range the engine may write, with the bytes whose write response has been sent
class tb_region;
  longint unsigned base;
  int unsigned length;
  longint unsigned tag;
  bit is_cq;
  bit acked[];
  int unsigned acked_count;
  // queue regions: write responses per 16-byte slot
  int unsigned slot_acks[longint unsigned];

  function new(longint unsigned base, int unsigned length, longint unsigned tag, bit is_cq);
    this.base = base;
    this.length = length;
    this.tag = tag;
    this.is_cq = is_cq;
    acked = new[length];
    acked_count = 0;
  endfunction

  function bit contains(longint unsigned addr);
    return addr >= base && addr < base + length;
  endfunction

  function bit overlaps(longint unsigned first, longint unsigned last);
    return first < base + length && last >= base;
  endfunction

  function void ack(longint unsigned addr);
    int unsigned index = int'(addr - base);
    if (!acked[index]) begin
      acked[index] = 1'b1;
      acked_count++;
    end
  endfunction

  function void unack(longint unsigned addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      int index = int'(addr + i - base);
      if (addr + i < base || index >= int'(length)) continue;
      if (acked[index]) begin
        acked[index] = 1'b0;
        acked_count--;
      end
    end
  endfunction

  function bit all_acked(longint unsigned addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      int index = int'(addr + i - base);
      if (addr + i < base || index >= int'(length)) return 1'b0;
      if (!acked[index]) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass

class tb_axi_burst;
  int id;
  longint unsigned addr;
  int len;
  int beat;
  longint unsigned due;
  bit is_write;
  bit [1:0] resp;
  longint unsigned accept_cycle;
  longint unsigned resp_cycle;
  longint unsigned lines[$];
  keep_t strobes[$];
  longint unsigned beat_cycles[$];
endclass

// An error response for the next bursts that touch a byte range
class tb_axi_fault;
  bit is_write;
  longint unsigned first;
  longint unsigned last;
  bit [1:0] resp;
  int unsigned count = 1;
  int unsigned hits;
  tb_axi_burst bursts[$];
endclass

class tb_host_mem;
  virtual tb_axi_if vif;
  tb_cfg cfg;
  int engine;

  localparam line_t ERROR_DATA = {16{64'hDEAD_0BAD_DEAD_0BAD}};
  localparam bit [1:0] AXI_RESP_OKAY = 2'b00;
  localparam bit [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam bit [1:0] AXI_RESP_DECERR = 2'b11;

  line_t lines[longint unsigned];
  tb_region regions[$];
  tb_region dst_by_tag[longint unsigned];
  longint unsigned cpl_write_cycle[longint unsigned];
  longint unsigned cpl_ack_cycle[longint unsigned];

  // read side
  tb_axi_burst read_q[64][$];
  tb_axi_burst r_shown;
  int reads_outstanding;
  longint unsigned read_due_last[64];

  // write side
  tb_axi_burst aw_q[$];
  line_t w_data_q[$];
  keep_t w_strb_q[$];
  bit w_last_q[$];
  tb_axi_burst b_q[64][$];
  tb_axi_burst b_shown;
  longint unsigned write_due_last[64];

  longint unsigned aw_last;

  // write bursts in AW order, while log_writes is set
  bit log_writes;
  tb_axi_burst write_log[$];

  // read bursts in AR order, while log_reads is set
  bit log_reads;
  longint unsigned read_log_addr[$];
  longint unsigned read_log_cycle[$];

  // error responses: directed faults, and a random share of bursts given in 1/10,000
  tb_axi_fault faults[$];
  int unsigned error_rate;
  bit [1:0] error_resp = AXI_RESP_SLVERR;
  bit error_mixed;
  longint unsigned skip_first[$];
  longint unsigned skip_last[$];
  tb_axi_burst error_log[$];

  // ranges whose reads take longer by the given cycles
  longint unsigned slow_first[$];
  longint unsigned slow_last[$];
  int unsigned slow_extra[$];

  // read data of the ready bursts by turns, one beat each, when rotate_reads is set
  bit rotate_reads;
  int last_read_id;
  int unsigned id_switches;

  // statistics
  int unsigned read_bursts;
  int unsigned write_bursts;
  int unsigned max_reads_outstanding;

  localparam line_t UNWRITTEN = {16{64'hA5A5_5A5A_C3C3_3C3C}};

  function new(int engine, tb_cfg cfg);
    this.engine = engine;
    this.cfg = cfg;
  endfunction

  // backdoor
  function line_t read_line(longint unsigned index);
    if (lines.exists(index)) return lines[index];
    return UNWRITTEN;
  endfunction

  function void write_line(longint unsigned index, line_t data, keep_t strobe);
    line_t mask = tb_packet::keep_to_mask(strobe);
    lines[index] = (read_line(index) & ~mask) | (data & mask);
  endfunction

  function void write_span(longint unsigned addr, line_t data, int bytes);
    int offset = int'(addr[6:0]);
    logic [2*DATA_W-1:0] wide_data;
    logic [2*KEEP_W-1:0] wide_keep;
    if (bytes <= 0) return;
    wide_data = {{DATA_W{1'b0}}, data} << (8 * offset);
    wide_keep = {{KEEP_W{1'b0}}, keep_low(bytes)} << offset;
    write_line(addr >> 7, wide_data[DATA_W-1:0], wide_keep[KEEP_W-1:0]);
    if (wide_keep[2*KEEP_W-1:KEEP_W] != '0)
      write_line((addr >> 7) + 1, wide_data[2*DATA_W-1:DATA_W], wide_keep[2*KEEP_W-1:KEEP_W]);
  endfunction

  function line_t read_span(longint unsigned addr);
    int offset = int'(addr[6:0]);
    logic [2*DATA_W-1:0] wide_data;
    wide_data = {read_line((addr >> 7) + 1), read_line(addr >> 7)};
    wide_data = wide_data >> (8 * offset);
    return wide_data[DATA_W-1:0];
  endfunction

  function void fill(longint unsigned addr, int unsigned bytes, bit [7:0] value);
    for (int unsigned done = 0; done < bytes; done += LINE_BYTES) begin
      int chunk = (bytes - done) < LINE_BYTES ? int'(bytes - done) : LINE_BYTES;
      write_span(addr + done, {LINE_BYTES{value}}, chunk);
    end
  endfunction

  // regions
  function tb_region add_region(longint unsigned base, int unsigned length, longint unsigned tag,
                                bit is_cq);
    tb_region region = new(base, length, tag, is_cq);
    regions.push_back(region);
    if (!is_cq) dst_by_tag[tag] = region;
    return region;
  endfunction

  function void remove_region(tb_region region);
    foreach (regions[i]) begin
      if (regions[i] == region) begin
        regions.delete(i);
        break;
      end
    end
    if (!region.is_cq && dst_by_tag.exists(region.tag) && dst_by_tag[region.tag] == region)
      dst_by_tag.delete(region.tag);
  endfunction

  function bit byte_allowed(longint unsigned addr);
    foreach (regions[i]) if (regions[i].contains(addr)) return 1'b1;
    return 1'b0;
  endfunction

  // error injection
  function tb_axi_fault add_fault(bit is_write, longint unsigned addr, int unsigned bytes,
                                  bit [1:0] resp, int unsigned count = 1);
    tb_axi_fault fault = new();
    fault.is_write = is_write;
    fault.first = addr;
    fault.last = addr + longint'(bytes == 0 ? 1 : bytes) - 1;
    fault.resp = resp;
    fault.count = count;
    faults.push_back(fault);
    return fault;
  endfunction

  function void clear_faults();
    faults.delete();
    error_rate = 0;
    skip_first.delete();
    skip_last.delete();
  endfunction

  function void add_slow(longint unsigned addr, int unsigned bytes, int unsigned extra);
    slow_first.push_back(addr);
    slow_last.push_back(addr + longint'(bytes) - 1);
    slow_extra.push_back(extra);
  endfunction

  // Reads of the range lose their extra latency. Bursts already accepted are answered after the
  // plain read latency from now, and the per-ID floor is lowered with them so that later
  // bursts of the same ID are not held to the old due cycle.
  function void end_slow(longint unsigned addr, int unsigned bytes);
    for (int i = slow_first.size() - 1; i >= 0; i--) begin
      if (slow_first[i] > addr + longint'(bytes) - 1 || slow_last[i] < addr) continue;
      slow_first.delete(i);
      slow_last.delete(i);
      slow_extra.delete(i);
    end
    foreach (read_q[id]) begin
      longint unsigned latest = tb_cycle;
      for (int k = 0; k < read_q[id].size(); k++) begin
        tb_axi_burst burst = read_q[id][k];
        if (burst_touches(burst, addr, bytes) && burst.due > tb_cycle + cfg.read_latency)
          burst.due = tb_cycle + cfg.read_latency;
        if (k > 0 && burst.due < read_q[id][k-1].due) burst.due = read_q[id][k-1].due;
        if (burst.due > latest) latest = burst.due;
      end
      read_due_last[id] = latest;
    end
  endfunction

  // a range that random errors leave alone
  function void random_skip(longint unsigned addr, int unsigned bytes);
    skip_first.push_back(addr);
    skip_last.push_back(addr + longint'(bytes) - 1);
  endfunction

  // the response of a new burst: the first directed fault it touches, else perhaps a random one
  function bit [1:0] decide_resp(tb_axi_burst burst);
    longint unsigned first = {burst.addr[63:7], 7'd0};
    longint unsigned last = first + longint'(burst.len + 1) * LINE_BYTES - 1;
    foreach (faults[i]) begin
      tb_axi_fault fault = faults[i];
      if (fault.is_write != burst.is_write || fault.hits >= fault.count) continue;
      if (first > fault.last || last < fault.first) continue;
      fault.hits++;
      fault.bursts.push_back(burst);
      return fault.resp;
    end
    foreach (skip_first[i])
    if (first <= skip_last[i] && last >= skip_first[i]) return AXI_RESP_OKAY;
    if (error_rate != 0 && $urandom_range(9999) < error_rate)
      return error_mixed ? ($urandom_range(1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR) : error_resp;
    return AXI_RESP_OKAY;
  endfunction

  function void note_error(tb_axi_burst burst);
    if (burst.resp == AXI_RESP_OKAY) return;
    error_log.push_back(burst);
  endfunction

  function bit burst_touches(tb_axi_burst burst, longint unsigned addr, int unsigned bytes);
    longint unsigned first = {burst.addr[63:7], 7'd0};
    longint unsigned last = first + longint'(burst.len + 1) * LINE_BYTES - 1;
    return first <= addr + longint'(bytes == 0 ? 1 : bytes) - 1 && last >= addr;
  endfunction

  // bus process
  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        flush();
        continue;
      end
      step_read_address();
      step_read_data();
      step_write_address();
      step_write_data();
      pair_writes();
      step_write_response();
    end
  endtask

  function void flush();
    foreach (read_q[i]) read_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    r_shown = null;
    b_shown = null;
    reads_outstanding = 0;
    foreach (read_due_last[i]) read_due_last[i] = 0;
    foreach (write_due_last[i]) write_due_last[i] = 0;
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
  endfunction

  function string burst_error(longint unsigned addr, int len, int size, int burst);
    longint unsigned first = {addr[63:7], 7'd0};
    longint unsigned last = first + longint'(len + 1) * LINE_BYTES - 1;
    if (len + 1 > AXI_MAX_BEATS) return $sformatf("burst of %0d beats", len + 1);
    if (size != 7) return $sformatf("AxSIZE %0d", size);
    if (burst != 1) return $sformatf("AxBURST %0d", burst);
    if ((first >> 12) != (last >> 12)) return $sformatf("burst at %0h crosses 4 KiB", addr);
    return "";
  endfunction

  function void step_read_address();
    if (vif.arvalid && vif.arready) begin
      tb_axi_burst burst = new();
      string reason = burst_error(vif.araddr, int'(vif.arlen), int'(vif.arsize), int'(vif.arburst));
      longint unsigned due;
      if (reason != "") tb_report::fail($sformatf("engine %0d read: %s", engine, reason));
      burst.id = int'(vif.arid);
      burst.addr = vif.araddr;
      burst.len = int'(vif.arlen);
      burst.beat = 0;
      burst.is_write = 1'b0;
      burst.accept_cycle = tb_cycle;
      burst.resp = decide_resp(burst);
      note_error(burst);
      if (log_reads) begin
        read_log_addr.push_back(vif.araddr);
        read_log_cycle.push_back(tb_cycle);
      end
      due = tb_cycle + cfg.read_latency +
          (cfg.reorder || cfg.in_order ? $urandom_range(cfg.read_jitter) : 0);
      foreach (slow_first[i]) begin
        if (burst_touches(burst, slow_first[i], int'(slow_last[i] - slow_first[i] + 1)))
          due += slow_extra[i];
      end
      if (!cfg.reorder || cfg.in_order) begin
        foreach (read_due_last[i]) if (read_due_last[i] > due) due = read_due_last[i];
      end
      if (read_due_last[burst.id] > due) due = read_due_last[burst.id];
      burst.due = due;
      read_due_last[burst.id] = due;
      read_q[burst.id].push_back(burst);
      reads_outstanding++;
      read_bursts++;
      if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
      if (reads_outstanding > AXI_MAX_READS)
        tb_report::fail($sformatf("engine %0d has %0d reads outstanding", engine, reads_outstanding
                        ));
    end
    vif.arready <= !cfg.stalled();
  endfunction

  function tb_axi_burst pick_read();
    tb_axi_burst ready[$];
    foreach (read_q[i]) begin
      if (read_q[i].size() > 0 && read_q[i][0].due <= tb_cycle) ready.push_back(read_q[i][0]);
    end
    if (ready.size() == 0) return null;
    if (rotate_reads) begin
      tb_axi_burst next = ready[0];
      foreach (ready[i]) begin
        if (((ready[i].id - last_read_id - 1) & 63) < ((next.id - last_read_id - 1) & 63))
          next = ready[i];
      end
      return next;
    end
    if (!cfg.reorder || cfg.in_order) begin
      tb_axi_burst oldest = ready[0];
      foreach (ready[i]) if (ready[i].due < oldest.due) oldest = ready[i];
      return oldest;
    end
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function void step_read_data();
    if (r_shown != null && vif.rvalid) begin
      if (!vif.rready) return;
      if (r_shown.resp != AXI_RESP_OKAY && r_shown.resp_cycle == 0) r_shown.resp_cycle = tb_cycle;
      r_shown.beat++;
      if (r_shown.beat > r_shown.len) begin
        void'(read_q[r_shown.id].pop_front());
        reads_outstanding--;
        r_shown = null;
      end else if (cfg.interleave) begin
        r_shown = null;
      end
    end
    if (r_shown == null) r_shown = pick_read();
    if (r_shown == null || cfg.stalled()) begin
      vif.rvalid <= 1'b0;
      if (cfg.interleave) r_shown = null;
      return;
    end
    if (r_shown.id != last_read_id) id_switches++;
    last_read_id = r_shown.id;
    vif.rvalid <= 1'b1;
    vif.rid <= r_shown.id[AXI_ID_W-1:0];
    vif.rdata <= r_shown.resp == AXI_RESP_OKAY ? read_line(
        (r_shown.addr >> 7) + longint'(r_shown.beat)
    ) : ERROR_DATA;
    vif.rresp <= r_shown.resp;
    vif.rlast <= r_shown.beat == r_shown.len;
  endfunction

  function void step_write_address();
    if (vif.awvalid && vif.awready) begin
      tb_axi_burst burst = new();
      string reason = burst_error(vif.awaddr, int'(vif.awlen), int'(vif.awsize), int'(vif.awburst));
      if (reason != "") tb_report::fail($sformatf("engine %0d write: %s", engine, reason));
      burst.id = int'(vif.awid);
      burst.addr = vif.awaddr;
      burst.len = int'(vif.awlen);
      burst.beat = 0;
      burst.is_write = 1'b1;
      burst.accept_cycle = tb_cycle;
      burst.resp = decide_resp(burst);
      note_error(burst);
      aw_q.push_back(burst);
      if (log_writes) write_log.push_back(burst);
      write_bursts++;
      aw_last = tb_cycle;
    end
    vif.awready <= !cfg.stalled() &&
        (cfg.aw_interval == 0 || tb_cycle + 1 >= aw_last + cfg.aw_interval);
  endfunction

  function void step_write_data();
    if (vif.wvalid && vif.wready) begin
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
      w_last_q.push_back(vif.wlast);
    end
    vif.wready <= !cfg.stalled();
  endfunction

  // W beats belong to the AW bursts in their order
  function void pair_writes();
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      tb_axi_burst burst = aw_q[0];
      line_t data = w_data_q.pop_front();
      keep_t strobe = w_strb_q.pop_front();
      bit last = w_last_q.pop_front();
      longint unsigned index = (burst.addr >> 7) + longint'(burst.beat);
      if (last != (burst.beat == burst.len))
        tb_report::fail($sformatf(
                        "engine %0d write at %0h: WLAST %0b on beat %0d of %0d",
                        engine,
                        burst.addr,
                        last,
                        burst.beat,
                        burst.len + 1
                        ));
      if (burst.beat == 0 && strobe != '0 && (strobe & keep_low(int'(burst.addr[6:0]))) != '0)
        tb_report::fail(
            $sformatf("engine %0d write at %0h: strobes below the start address", engine, burst.addr
            ));
      check_strobes(index, strobe);
      unack_queue_entries(index, strobe);
      // a burst answered with an error leaves memory as it was
      if (burst.resp == AXI_RESP_OKAY) begin
        write_line(index, data, strobe);
        check_completion_entries(index, data, strobe);
      end
      burst.lines.push_back(index);
      burst.strobes.push_back(strobe);
      burst.beat_cycles.push_back(tb_cycle);
      burst.beat++;
      if (burst.beat > burst.len) begin
        longint unsigned due = tb_cycle + cfg.write_latency;
        void'(aw_q.pop_front());
        if (cfg.reorder) due += $urandom_range(cfg.write_latency);
        if (write_due_last[burst.id] > due) due = write_due_last[burst.id];
        write_due_last[burst.id] = due;
        burst.due = due;
        b_q[burst.id].push_back(burst);
      end
    end
  endfunction

  function void check_strobes(longint unsigned index, keep_t strobe);
    longint unsigned first = index << 7;
    if (strobe == '0) return;
    foreach (regions[i]) begin
      if (regions[i].contains(first) && regions[i].contains(first + LINE_BYTES - 1)) return;
    end
    for (int i = 0; i < KEEP_W; i++) begin
      if (strobe[i] && !byte_allowed(first + i)) begin
        tb_report::fail($sformatf(
                        "engine %0d wrote byte %0h outside every buffer", engine, first + i));
        return;
      end
    end
  endfunction

  // a queue entry waits for the response of its newest write
  function void unack_queue_entries(longint unsigned index, keep_t strobe);
    longint unsigned first = index << 7;
    foreach (regions[i]) begin
      if (!regions[i].is_cq || !regions[i].overlaps(first, first + LINE_BYTES - 1)) continue;
      for (int b = 0; b < KEEP_W; b++) if (strobe[b]) regions[i].unack(first + b, 1);
    end
  endfunction

  // A completion entry may be written only when its collective's data has every write response.
  function void check_completion_entries(longint unsigned index, line_t data, keep_t strobe);
    longint unsigned first = index << 7;
    foreach (regions[i]) begin
      if (!regions[i].is_cq || !regions[i].overlaps(first, first + LINE_BYTES - 1)) continue;
      for (int slot = 0; slot < LINE_BYTES / CPL_BYTES; slot++) begin
        erm_cpl_t entry;
        longint unsigned tag;
        if (strobe[slot*CPL_BYTES+:CPL_BYTES] != '1) continue;
        if (!regions[i].contains(first + slot * CPL_BYTES)) continue;
        entry = data[slot*CPL_BYTES*8+:CPL_BYTES*8];
        tag   = entry.user_tag;
        if (!cpl_write_cycle.exists(tag)) begin
          cpl_write_cycle[tag] = tb_cycle;
          if (tb_cov::current != null) tb_cov::current.entry_written(engine, tag);
        end
        if (entry.status == ST_OK && dst_by_tag.exists(tag)) begin
          tb_region dst = dst_by_tag[tag];
          if (dst.acked_count != dst.length)
            tb_report::fail($sformatf(
                            "engine %0d completion of tag %0h written with %0d of %0d result bytes acknowledged",
                            engine,
                            tag,
                            dst.acked_count,
                            dst.length
                            ));
        end
      end
    end
  endfunction

  function tb_axi_burst pick_write_response();
    tb_axi_burst ready[$];
    foreach (b_q[i]) begin
      if (b_q[i].size() > 0 && b_q[i][0].due <= tb_cycle) ready.push_back(b_q[i][0]);
    end
    if (ready.size() == 0) return null;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function void acknowledge(tb_axi_burst burst);
    foreach (burst.lines[beat]) begin
      longint unsigned first = burst.lines[beat] << 7;
      foreach (regions[i]) begin
        if (!regions[i].overlaps(first, first + LINE_BYTES - 1)) continue;
        for (int b = 0; b < KEEP_W; b++) begin
          if (!burst.strobes[beat][b] || !regions[i].contains(first + b)) continue;
          regions[i].ack(first + b);
          if (regions[i].is_cq && (first + b - regions[i].base) % CPL_BYTES == 0) begin
            regions[i].slot_acks[(first + b - regions[i].base) / CPL_BYTES]++;
            note_entry_ack(first + b);
          end
        end
      end
    end
  endfunction

  // the first write response of each completion entry, by its tag
  function void note_entry_ack(longint unsigned addr);
    line_t line = read_line(addr >> 7);
    erm_cpl_t entry = line[8*int'(addr[6:0])+:CPL_BYTES*8];
    if (!cpl_ack_cycle.exists(entry.user_tag)) cpl_ack_cycle[entry.user_tag] = tb_cycle;
  endfunction

  // The first cycle at or after a given one in which a logged write puts a strobed byte into a
  // range. A burst whose AW touches the range and whose beats are still to come counts as now.
  function longint unsigned write_into(longint unsigned addr, int unsigned bytes,
                                       longint unsigned after);
    longint unsigned found = 0;
    foreach (write_log[i]) begin
      tb_axi_burst burst = write_log[i];
      if (!burst_touches(burst, addr, bytes)) continue;
      if (burst.beat <= burst.len) begin
        if (found == 0 || tb_cycle < found) found = tb_cycle;
      end
      foreach (burst.lines[beat]) begin
        longint unsigned first = burst.lines[beat] << 7;
        if (burst.beat_cycles[beat] < after) continue;
        for (int b = 0; b < KEEP_W; b++) begin
          if (!burst.strobes[beat][b] || first + b < addr || first + b >= addr + bytes) continue;
          if (found == 0 || burst.beat_cycles[beat] < found) found = burst.beat_cycles[beat];
          break;
        end
      end
    end
    return found;
  endfunction

  function void step_write_response();
    if (b_shown != null && vif.bvalid) begin
      if (!vif.bready) return;
      b_shown.resp_cycle = tb_cycle;
      if (b_shown.resp == AXI_RESP_OKAY) acknowledge(b_shown);
      void'(b_q[b_shown.id].pop_front());
      b_shown = null;
    end
    if (!cfg.stalled()) b_shown = pick_write_response();
    if (b_shown == null) begin
      vif.bvalid <= 1'b0;
      return;
    end
    vif.bvalid <= 1'b1;
    vif.bid <= b_shown.id[AXI_ID_W-1:0];
    vif.bresp <= b_shown.resp;
  endfunction

  function int unsigned writes_pending();
    int unsigned count = aw_q.size();
    foreach (b_q[i]) count += b_q[i].size();
    return count;
  endfunction
endclass
