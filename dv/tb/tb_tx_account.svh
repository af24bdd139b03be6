// Where one engine's TX cycles go, and how its chunks overlap

// one chunk, from its start to the release of its buffer
class tb_tx_chunk;
  int unsigned ctx;
  int unsigned base;
  int unsigned chunk;
  longint unsigned started;
  longint unsigned last_load;
  longint unsigned ended;
  int unsigned loads;
  string marks;
  tb_port_watch destination;
endclass

class tb_tx_account;
  typedef enum int {
    TX_PAYLOAD,
    TX_RESEND,
    TX_HEADER,
    TX_NO_SEND,
    TX_HOST_DATA,
    TX_HOST_BLOCKING,
    TX_HOST_BYPASS,
    TX_ROB_REFUSED,
    TX_HOLDOFF,
    TX_SCRATCH,
    TX_BUILDER,
    TX_TREADY_LOW,
    TX_UNKNOWN,
    TX_CLASSES
  } tx_class_e;

  localparam int unsigned HIST_BINS = 33;

  // scratch port cycles over the span
  typedef enum int {
    PORT_CMB_WRITE,
    PORT_LOAD_WRITE,
    PORT_LOAD_REFUSED,
    PORT_CMB_READ,
    PORT_DMA_READ,
    PORT_DMA_READ_REFUSED,
    PORT_TX_READ,
    PORT_CLASSES
  } port_class_e;

  // scheduler phases and events, as numbered in the sequencer
  localparam int unsigned PHASE_FINAL = 5;
  localparam int unsigned PHASE_HALVE = 3;
  localparam int unsigned PHASE_GATHER = 4;
  localparam int unsigned PHASE_POSTFOLD = 8;
  localparam int unsigned EVENT_LOAD = 0;
  localparam int unsigned EVENT_PAIR = 2;
  localparam int unsigned EVENT_START = 3;

  int engine;
  virtual tb_axis_if tx_vif;
  virtual tb_probe_if probe;

  // running counts from the first payload beat, and their copy at the latest payload beat
  longint unsigned first_payload;
  longint unsigned last_payload;
  bit seen_payload;
  int unsigned running[TX_CLASSES];
  int unsigned counts[TX_CLASSES];
  int unsigned units_running[HIST_BINS];
  int unsigned units_hist[HIST_BINS];
  int unsigned buffers_running[HIST_BINS];
  int unsigned buffers_hist[HIST_BINS];
  int unsigned ports_running[PORT_CLASSES];
  int unsigned ports[PORT_CLASSES];

  // packet builder state seen at the previous edge
  tx_class_e idle_next;
  bit packet_open;
  bit packet_data;
  bit packet_resend;
  longint unsigned host_grants;
  longint unsigned host_starts;

  tb_tx_chunk open_chunks[$];
  tb_tx_chunk chunks[$];

  // destination ranges of the chunks, watched on the host memory ports
  tb_port_monitor monitor;
  longint unsigned dst_base;
  int unsigned chunk_bytes;
  int unsigned length;

  // Idle cycles before the first send of a later step (fill) and after the last chunk start
  // (tail), as counts of every idle class taken when each mark was passed.
  longint unsigned idle_running;
  longint unsigned idle_total;
  longint unsigned fill_idle;
  longint unsigned fill_cycle;
  bit fill_done;
  longint unsigned idle_at_last_start;
  longint unsigned last_start;

  function new(int engine, virtual tb_axis_if tx_vif, virtual tb_probe_if probe);
    this.engine = engine;
    this.tx_vif = tx_vif;
    this.probe  = probe;
    clear();
  endfunction

  function void clear();
    seen_payload  = 1'b0;
    first_payload = 0;
    last_payload  = 0;
    foreach (running[i]) begin
      running[i] = 0;
      counts[i]  = 0;
    end
    foreach (ports_running[i]) begin
      ports_running[i] = 0;
      ports[i] = 0;
    end
    foreach (units_running[i]) begin
      units_running[i] = 0;
      units_hist[i] = 0;
      buffers_running[i] = 0;
      buffers_hist[i] = 0;
    end
    idle_next   = TX_NO_SEND;
    packet_open = 1'b0;
    host_grants = 0;
    host_starts = 0;
    open_chunks.delete();
    chunks.delete();
    idle_running = 0;
    idle_total = 0;
    fill_idle = 0;
    fill_cycle = 0;
    fill_done = 1'b0;
    idle_at_last_start = 0;
    last_start = 0;
  endfunction

  // Chunk j's destination write is the last host write response into its range.
  function void watch_destination(tb_port_monitor monitor, longint unsigned dst_base,
                                  int unsigned chunk_bytes, int unsigned length);
    this.monitor = monitor;
    this.dst_base = dst_base;
    this.chunk_bytes = chunk_bytes;
    this.length = length;
  endfunction

  static function bit idle_class(tx_class_e c);
    return c inside {TX_NO_SEND, TX_HOST_DATA, TX_HOST_BLOCKING, TX_HOST_BYPASS, TX_ROB_REFUSED,
                     TX_HOLDOFF, TX_SCRATCH, TX_BUILDER};
  endfunction

  static function string class_name(tx_class_e c);
    case (c)
      TX_PAYLOAD: return "payload";
      TX_RESEND: return "resent payload";
      TX_HEADER: return "header or control beat";
      TX_NO_SEND: return "idle, no send released";
      TX_HOST_DATA: return "idle, host send waits for read data";
      TX_HOST_BLOCKING: return "idle, host send waits, later host sends";
      TX_HOST_BYPASS: return "idle, host send waits, local not ready";
      TX_ROB_REFUSED: return "idle, reorder-buffer reservation refused";
      TX_HOLDOFF: return "idle, retry or resend holdoff";
      TX_SCRATCH: return "idle, send waits for scratch data";
      TX_BUILDER: return "idle, arbitration or builder gap";
      TX_TREADY_LOW: return "tready low";
      default: return "unclassified";
    endcase
  endfunction

  task run();
    forever begin
      @(posedge tx_vif.clk);
      if (!tx_vif.rst_n) begin
        packet_open = 1'b0;
        idle_next   = TX_NO_SEND;
        continue;
      end
      sample_tx();
      sample_chunks();
    end
  endtask

  function void sample_tx();
    tx_class_e now;
    bit beat = tx_vif.tvalid === 1'b1 && tx_vif.tready === 1'b1;
    erm_hdr_t hdr;

    // this cycle on the port
    if (tx_vif.tvalid === 1'b1 && tx_vif.tready !== 1'b1) begin
      now = TX_TREADY_LOW;
    end else if (beat && !packet_open) begin
      now = TX_HEADER;
      hdr = tx_vif.tdata[HDR_W-1:0];
      packet_data = hdr.pkt_type == PKT_DATA;
      packet_resend = hdr.flags[HDR_FLAG_RESEND];
      packet_open = tx_vif.tlast !== 1'b1;
      if (packet_data && !packet_resend && int'(hdr.step) != 1 && seen_payload && !fill_done) begin
        fill_done  = 1'b1;
        fill_idle  = idle_running;
        fill_cycle = tb_cycle;
      end
    end else if (beat) begin
      if (!packet_data) now = TX_HEADER;
      else if (packet_resend) now = TX_RESEND;
      else now = TX_PAYLOAD;
      packet_open = tx_vif.tlast !== 1'b1;
    end else if (tx_vif.tvalid === 1'b0) begin
      now = idle_next;
    end else begin
      now = TX_UNKNOWN;
    end

    if (now == TX_PAYLOAD && !seen_payload) begin
      seen_payload  = 1'b1;
      first_payload = tb_cycle;
    end
    if (seen_payload) begin
      running[now]++;
      if (idle_class(now)) idle_running++;
      units_running[bin(probe.seq_units)]++;
      if (probe.scr_cmb_write === 1'b1) ports_running[PORT_CMB_WRITE]++;
      if (probe.scr_load_write === 1'b1) ports_running[PORT_LOAD_WRITE]++;
      if (probe.scr_load_refused === 1'b1) ports_running[PORT_LOAD_REFUSED]++;
      if (probe.scr_cmb_read === 1'b1) ports_running[PORT_CMB_READ]++;
      if (probe.scr_dma_read === 1'b1) ports_running[PORT_DMA_READ]++;
      if (probe.scr_dma_read_refused === 1'b1) ports_running[PORT_DMA_READ_REFUSED]++;
      if (probe.scr_tx_read === 1'b1) ports_running[PORT_TX_READ]++;
      buffers_running[bin(probe.seq_buffers)]++;
    end
    if (now == TX_PAYLOAD) begin
      last_payload = tb_cycle;
      counts = running;
      units_hist = units_running;
      buffers_hist = buffers_running;
      ports = ports_running;
      idle_total = idle_running;
    end

    // The output register delays every beat by one cycle, so the builder's state
    // now explains an idle port in the next cycle.
    if (probe.dma_tx_grant === 1'b1) host_grants++;
    if (probe.tx_start_send === 1'b1 && probe.tx_head_host === 1'b1 && probe.tx_head_empty === 1'b0)
      host_starts++;
    idle_next = builder_cause();
  endfunction

  function tx_class_e builder_cause();
    if ($isunknown(
            {
              probe.tx_out_push,
              probe.tx_in_packet,
              probe.tx_ctl_valid,
              probe.tx_head_valid,
              probe.uxp_resend_waiting
            }
        ))
      return TX_UNKNOWN;
    if (probe.tx_out_push || probe.tx_ctl_valid) return TX_BUILDER;
    if (probe.tx_in_packet) return probe.tx_packet_host ? TX_HOST_DATA : TX_SCRATCH;
    if (!probe.tx_head_valid) return probe.uxp_resend_waiting ? TX_HOLDOFF : TX_NO_SEND;
    if (!probe.tx_stamp_ok) return TX_HOLDOFF;
    if (probe.tx_head_empty) return TX_BUILDER;
    if (probe.tx_head_host && host_grants <= host_starts) return TX_ROB_REFUSED;
    if (probe.tx_head_host && probe.tx_local_valid) return TX_HOST_BYPASS;
    if (probe.tx_head_host && probe.tx_queued > 1) return TX_HOST_BLOCKING;
    if (probe.tx_head_host) return TX_HOST_DATA;
    return probe.tx_head_ready ? TX_BUILDER : TX_SCRATCH;
  endfunction

  static function string port_name(port_class_e c);
    case (c)
      PORT_CMB_WRITE: return "write port, combine or store";
      PORT_LOAD_WRITE: return "write port, load";
      PORT_LOAD_REFUSED: return "write port, load beat refused";
      PORT_CMB_READ: return "read port A, combine operand";
      PORT_DMA_READ: return "read port A, write-back";
      PORT_DMA_READ_REFUSED: return "read port A, write-back refused";
      PORT_TX_READ: return "read port B, send payload";
      default: return "unknown";
    endcase
  endfunction

  static function string padded(string text);
    string result = text;
    while (result.len() < 42) result = {result, " "};
    return result;
  endfunction

  static function int unsigned bin(int unsigned value);
    return (value < HIST_BINS) ? value : HIST_BINS - 1;
  endfunction

  // chunk starts, scheduler events and the release of the chunk's buffer
  function void sample_chunks();
    tb_tx_chunk unit;
    if (probe.seq_start === 1'b1) begin
      unit = new();
      unit.ctx = probe.seq_start_ctx;
      unit.base = probe.seq_start_base;
      unit.chunk = probe.seq_start_chunk;
      unit.started = tb_cycle;
      unit.marks = "";
      if (monitor != null && chunk_bytes != 0) begin
        longint unsigned first = longint'(unit.chunk) * chunk_bytes;
        longint unsigned bytes = first + chunk_bytes > length ? length - first : chunk_bytes;
        unit.destination = monitor.watch(dst_base + first, int'(bytes));
      end
      open_chunks.push_back(unit);
      chunks.push_back(unit);
      last_start = tb_cycle;
      idle_at_last_start = idle_running;
    end

    if (probe.seq_event === 1'b1 && probe.seq_event_kind != EVENT_START) begin
      foreach (open_chunks[i]) begin
        unit = open_chunks[i];
        if (unit.ctx != probe.seq_event_ctx || unit.chunk != probe.seq_event_chunk) continue;
        if (probe.seq_event_kind == EVENT_LOAD) begin
          unit.loads++;
          unit.last_load = tb_cycle;
        end else if (probe.seq_event_kind == EVENT_PAIR &&
                     (probe.seq_phase_new != probe.seq_phase_old ||
                      probe.seq_step_new != probe.seq_step_old)) begin
          unit.marks = {
            unit.marks,
            $sformatf(" %s%0d +%0d", phase_name(probe.seq_phase_old), probe.seq_step_old,
                      tb_cycle - unit.started)
          };
        end
        break;
      end
    end

    if (probe.seq_free === 1'b1) begin
      foreach (open_chunks[i]) begin
        unit = open_chunks[i];
        if (unit.ctx == probe.seq_free_ctx && probe.seq_free_buf_mask[unit.base] &&
            (probe.seq_free_buf_mask & ((32'd1 << unit.base) - 1)) == 0) begin
          unit.ended = tb_cycle;
          open_chunks.delete(i);
          break;
        end
      end
    end
  endfunction

  static function string phase_name(int unsigned phase);
    case (phase)
      PHASE_HALVE: return "halve";
      PHASE_GATHER: return "gather";
      PHASE_POSTFOLD: return "postfold";
      PHASE_FINAL: return "final";
      default: return $sformatf("phase%0d_", phase);
    endcase
  endfunction

  function longint unsigned span();
    return seen_payload ? last_payload - first_payload + 1 : 0;
  endfunction

  // Prints the table and returns 0 when the classes do not add up to the span.
  function bit report(string tag, int rank);
    longint unsigned total = 0;
    longint unsigned cycles = span();
    string line;
    real mean;
    int unsigned samples;
    foreach (counts[i]) total += counts[i];
    for (int c = 0; c < TX_CLASSES; c++) begin
      if (c == TX_UNKNOWN && counts[c] == 0) continue;
      $display("%s rank %0d %s %6d cycles %5.1f%%", tag, rank, padded(class_name(tx_class_e'(c))),
               counts[c], cycles == 0 ? 0.0 : 100.0 * counts[c] / cycles);
    end
    $display("%s rank %0d %s %6d cycles, span %0d", tag, rank, padded("sum of the classes"), total,
             cycles);
    for (int c = 0; c < PORT_CLASSES; c++) begin
      $display("%s rank %0d %s %6d cycles %5.1f%% (scratch port)", tag, rank,
               padded(port_name(port_class_e'(c))), ports[c],
               cycles == 0 ? 0.0 : 100.0 * ports[c] / cycles);
    end

    line = "";
    mean = 0.0;
    samples = 0;
    foreach (units_hist[i]) begin
      samples += units_hist[i];
      mean += i * units_hist[i];
      if (units_hist[i] != 0) line = {line, $sformatf(" %0d:%0d", i, units_hist[i])};
    end
    $display("%s rank %0d units in flight, cycles at each count:%s (mean %0.2f)", tag, rank, line,
             samples == 0 ? 0.0 : mean / samples);
    line = "";
    mean = 0.0;
    foreach (buffers_hist[i]) begin
      mean += i * buffers_hist[i];
      if (buffers_hist[i] != 0) line = {line, $sformatf(" %0d:%0d", i, buffers_hist[i])};
    end
    $display("%s rank %0d buffers held, cycles at each count:%s (mean %0.2f)", tag, rank, line,
             samples == 0 ? 0.0 : mean / samples);

    foreach (chunks[i]) begin
      tb_tx_chunk unit = chunks[i];
      longint unsigned written = unit.destination == null ? 0 : unit.destination.last_response;
      $display(
          "CHUNK %s rank %0d chunk %0d buffer %0d starts %0d, load done +%0d, step ends%s, destination written +%0d, buffer freed +%0d",
          tag, rank, unit.chunk, unit.base, longint'(unit.started) - longint'(first_payload),
          unit.loads == 0 ? 0 : unit.last_load - unit.started, unit.marks,
          written > unit.started ? written - unit.started : 0,
          unit.ended == 0 ? 0 : unit.ended - unit.started);
    end
    report_fill_tail(tag, rank);
    return total == cycles && counts[TX_UNKNOWN] == 0;
  endfunction

  // Fill and tail side by side with the idle classes that make them up over the whole span.
  function void report_fill_tail(string tag, int rank);
    longint unsigned tail = last_start <= last_payload ? idle_total - idle_at_last_start : 0;
    int unsigned host = counts[TX_HOST_DATA] + counts[TX_HOST_BLOCKING] + counts[TX_HOST_BYPASS] +
        counts[TX_ROB_REFUSED];
    $display(
        "FILL_TAIL %s rank %0d fill %0d idle cycles to the first later step at %0d, tail %0d idle cycles from the last chunk start at %0d, host waits %0d, scratch waits %0d, headers %0d, idle in all %0d, span %0d",
        tag, rank, fill_done ? fill_idle : idle_total,
        fill_done ? longint'(fill_cycle) - longint'(first_payload) : -1, tail,
        longint'(last_start) - longint'(first_payload), host, counts[TX_SCRATCH], counts[TX_HEADER],
        idle_total, span());
  endfunction

  function int unsigned payload_permille();
    longint unsigned cycles = span();
    return cycles == 0 ? 0 : int'((longint'(counts[TX_PAYLOAD]) * 1000) / cycles);
  endfunction
endclass
