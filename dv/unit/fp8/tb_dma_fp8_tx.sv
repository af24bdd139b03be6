// Payload widening wrapper test against the reference model over DPI
module tb_dma_fp8_tx;
  import erm_pkg::*;
  import erm_dma_pkg::*;

  import "DPI-C" function int unsigned erm_fp8_widen(
    input int unsigned dtype,
    input int unsigned bits
  );

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned STALL_CYCLES = 5000;
  localparam int unsigned QUARTER_BYTES = LINE_BYTES / QUARTERS;
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned RANDOM_PAYLOADS = 1500;
  localparam int unsigned STEADY_PAYLOADS = 60;
  // Cycles from a request to the first beat of its payload, far fewer than a host read takes.
  localparam int unsigned LEAD = 2;

  typedef struct {
    dtype_e      dtype;
    pkt_bytes_t  bytes;
    int unsigned beats;
    logic        err;
    int unsigned phase;
  } payload_t;

  // An FP8 payload in error may leave as any run of beats with err set, up to its full
  // widened length, so it is checked as one group.
  typedef struct {
    logic           group;
    erm_txrd_beat_t beat;
    int unsigned    payload;
    int unsigned    allowance;
    int unsigned    count;
  } expected_t;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           request_want;
  logic           request_valid;
  dtype_e         request_dtype;
  pkt_bytes_t     request_bytes;
  logic           request_space;
  logic           path_fp8_valid;
  logic           fp8_path_ready;
  erm_txrd_beat_t path_fp8_beat;
  logic           dma_tx_beat_valid;
  logic           tx_dma_beat_ready;
  erm_txrd_beat_t dma_tx_beat;

  always #1 clk = ~clk;

  assign request_valid = request_want && request_space;

  erm_dma_fp8_tx u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .request_valid    (request_valid),
      .request_dtype    (request_dtype),
      .request_bytes    (request_bytes),
      .request_space    (request_space),
      .path_fp8_valid   (path_fp8_valid),
      .fp8_path_ready   (fp8_path_ready),
      .path_fp8_beat    (path_fp8_beat),
      .dma_tx_beat_valid(dma_tx_beat_valid),
      .tx_dma_beat_ready(tx_dma_beat_ready),
      .dma_tx_beat      (dma_tx_beat)
  );

  payload_t       payloads               [$];
  longint         request_cycle          [$];
  expected_t      waiting                [$];
  int unsigned    next_request = 0;
  int unsigned    drive_payload = 0;
  int unsigned    drive_beat = 0;
  int unsigned    in_payload = 0;
  int unsigned    in_beat = 0;
  int unsigned    errors = 0;
  int unsigned    beats_in = 0;
  int unsigned    beats_out = 0;
  int unsigned    fp8_payloads = 0;
  int unsigned    error_payloads = 0;
  int unsigned    error_groups_whole = 0;
  int unsigned    error_groups_short = 0;
  int unsigned    space_waits = 0;
  int unsigned    steady_beats = 0;
  longint         steady_cycles = 0;
  longint         payload_first = 0;
  int unsigned    payload_beats = 0;
  int unsigned    values_seen            [2] [256];
  longint         cycle = 0;
  longint         last_progress = 0;
  logic           out_open = 1'b0;
  logic           held_valid = 1'b0;
  erm_txrd_beat_t held_beat;

  `include "tb_fp8_phases.svh"

  function automatic int unsigned last_quarter(pkt_bytes_t bytes);
    return ((int'(bytes) - 1) % LINE_BYTES) / QUARTER_BYTES;
  endfunction

  // A dead payload read returns one beat with err and last whatever its size, and a failed
  // one err on every beat.
  task automatic push_payload(dtype_e dtype, int unsigned bytes, int unsigned phase, logic err);
    payload_t item;
    item.dtype = dtype;
    item.bytes = pkt_bytes_t'(bytes);
    item.beats = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    item.err   = err;
    if (err && $urandom_range(0, 1)) item.beats = 1;
    item.phase = phase;
    payloads.push_back(item);
  endtask

  task automatic build_payloads();
    for (int index = 0; index < STEADY_PAYLOADS; index++) begin
      push_payload(random_dtype(75), $urandom_range(1, 16 * LINE_BYTES), 0, 1'b0);
    end
    for (int index = 0; index < RANDOM_PAYLOADS; index++) begin
      automatic dtype_e dtype = random_dtype(70);
      automatic int unsigned most = is_fp8(dtype) ? 8 * LINE_BYTES : 32 * LINE_BYTES;
      automatic
      int unsigned
      bytes = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          1, LINE_BYTES
      ) : $urandom_range(
          1, most
      );
      if ($urandom_range(0, 49) == 0) bytes = is_fp8(dtype) ? 4096 : 16384;
      push_payload(dtype, bytes, $urandom_range(1, 3), $urandom_range(0, 19) == 0);
    end
  endtask

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("tb_dma_fp8_tx: %s", text);
  endtask

  always @(posedge clk) begin
    int unsigned phase;
    logic        offer;

    cycle <= cycle + 1;
    if (!rst_n) begin
      request_want      <= 1'b0;
      path_fp8_valid    <= 1'b0;
      tx_dma_beat_ready <= 1'b0;
    end else begin

      // requests as the DMA engine takes them
      if (request_valid) request_cycle.push_back(cycle);
      if (request_want && !request_space) space_waits++;

      // source beats in
      if (path_fp8_valid && fp8_path_ready) begin
        automatic payload_t item = payloads[in_payload];
        automatic logic last = in_beat == item.beats - 1;
        automatic int unsigned top = last ? last_quarter(item.bytes) : QUARTERS - 1;
        beats_in++;
        if (path_fp8_beat.last !== last) fail("testbench beat order lost");
        if (is_fp8(item.dtype) && item.err) begin
          if (waiting.size() != 0 && waiting[$].group && waiting[$].payload == in_payload) begin
            waiting[$].allowance += top + 1;
          end else begin
            expected_t entry;
            entry.group = 1'b1;
            entry.payload = in_payload;
            entry.allowance = top + 1;
            entry.count = 0;
            waiting.push_back(entry);
          end
        end else if (is_fp8(item.dtype)) begin
          for (int quarter = 0; quarter <= int'(top); quarter++) begin
            expected_t entry;
            entry.group = 1'b0;
            for (int lane = 0; lane < LANES; lane++) begin
              automatic int unsigned value = path_fp8_beat.data[(quarter*LANES+lane)*8+:8];
              entry.beat.data[lane*32+:32] = erm_fp8_widen(item.dtype, value);
              values_seen[item.dtype==DT_FP8_E5M2][value]++;
            end
            entry.beat.err  = 1'b0;
            entry.beat.last = last && quarter == int'(top);
            entry.payload   = in_payload;
            waiting.push_back(entry);
          end
        end else begin
          expected_t entry;
          entry.group = 1'b0;
          entry.beat = path_fp8_beat;
          entry.payload = in_payload;
          waiting.push_back(entry);
        end
        in_beat++;
        if (in_beat == item.beats) begin
          in_payload++;
          in_beat = 0;
        end
      end

      // handshake rule, and no bubble inside a payload
      if (held_valid && (!dma_tx_beat_valid || dma_tx_beat !== held_beat)) begin
        fail("payload beat withdrawn or changed before it was taken");
      end
      held_valid = dma_tx_beat_valid && !tx_dma_beat_ready;
      held_beat  = dma_tx_beat;
      if (out_open && !dma_tx_beat_valid) fail($sformatf("bubble in payload %0d", in_payload));

      // FP32 beats out
      if (dma_tx_beat_valid && tx_dma_beat_ready) begin
        beats_out++;
        if (waiting.size() == 0) begin
          fail("payload beat with none expected");
        end else if (waiting[0].group) begin
          if (!dma_tx_beat.err) fail($sformatf("payload %0d lost err", waiting[0].payload));
          waiting[0].count++;
          if (dma_tx_beat.last) begin
            if (waiting[0].count > waiting[0].allowance || in_payload <= waiting[0].payload) begin
              fail($sformatf(
                   "payload %0d in error ended after %0d beats, at most %0d",
                   waiting[0].payload,
                   waiting[0].count,
                   waiting[0].allowance
                   ));
            end
            if (waiting[0].count == waiting[0].allowance) error_groups_whole++;
            else error_groups_short++;
            void'(waiting.pop_front());
          end
          out_open = !dma_tx_beat.last;
        end else begin
          automatic expected_t entry = waiting.pop_front();
          automatic payload_t  item = payloads[entry.payload];
          if (dma_tx_beat !== entry.beat) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (dma_tx_beat.data[lane*32+:32] !== entry.beat.data[lane*32+:32]) begin
                fail($sformatf(
                     "payload %0d (%s) lane %0d: %h, expected %h",
                     entry.payload,
                     item.dtype.name(),
                     lane,
                     dma_tx_beat.data[lane*32+:32],
                     entry.beat.data[lane*32+:32]
                     ));
                break;
              end
            end
            fail($sformatf(
                 "payload %0d: err %0b last %0b, expected err %0b last %0b",
                 entry.payload,
                 dma_tx_beat.err,
                 dma_tx_beat.last,
                 entry.beat.err,
                 entry.beat.last
                 ));
          end
          if (payload_beats == 0) payload_first = cycle;
          payload_beats++;
          if (dma_tx_beat.last) begin
            if (item.phase == 0) begin
              steady_beats += payload_beats;
              steady_cycles += cycle - payload_first + 1;
            end
            payload_beats = 0;
          end
          out_open = !dma_tx_beat.last;
        end
      end

      // stall watchdog
      if (path_fp8_valid && fp8_path_ready || dma_tx_beat_valid && tx_dma_beat_ready)
        last_progress = cycle;
      if (cycle - last_progress > STALL_CYCLES) begin
        fail($sformatf("no line moved for %0d cycles", STALL_CYCLES));
        $display("TEST tb_dma_fp8_tx FAIL (stalled)");
        $finish;
      end

      // request intake
      if (!request_want || request_valid) begin
        phase = payloads[(next_request<payloads.size())?next_request : payloads.size()-1].phase;
        if (next_request < payloads.size() && $urandom_range(0, 99) >= gap_percent(phase)) begin
          request_want  <= 1'b1;
          request_dtype <= payloads[next_request].dtype;
          request_bytes <= payloads[next_request].bytes;
          next_request++;
        end else begin
          request_want <= 1'b0;
        end
      end

      // The payload path offers a payload once all of it is at hand, then a beat every cycle.
      if (!path_fp8_valid || fp8_path_ready) begin
        offer = 1'b0;
        if (drive_payload < payloads.size()) begin
          phase = payloads[drive_payload].phase;
          offer = drive_beat != 0 || (request_cycle.size() > drive_payload &&
                                      cycle >= request_cycle[drive_payload] + LEAD &&
                                      $urandom_range(0, 99) >= gap_percent(phase));
        end
        if (offer) begin
          for (int word = 0; word < DATA_W / 32; word++) begin
            path_fp8_beat.data[word*32+:32] <= $urandom;
          end
          path_fp8_valid <= 1'b1;
          path_fp8_beat.err <= payloads[drive_payload].err;
          path_fp8_beat.last <= drive_beat == payloads[drive_payload].beats - 1;
          drive_beat++;
          if (drive_beat == payloads[drive_payload].beats) begin
            drive_payload++;
            drive_beat = 0;
          end
        end else begin
          path_fp8_valid <= 1'b0;
        end
      end

      // packet builder
      if (waiting.size() != 0) phase = payloads[waiting[0].payload].phase;
      else if (in_payload < payloads.size()) phase = payloads[in_payload].phase;
      else phase = 3;
      tx_dma_beat_ready <= $urandom_range(0, 99) >= stall_percent(phase);
    end
  end

  initial begin
    build_payloads();
    foreach (payloads[index]) begin
      if (is_fp8(payloads[index].dtype)) fp8_payloads++;
      if (payloads[index].err) error_payloads++;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (in_payload == payloads.size() && waiting.size() == 0);
    repeat (8) @(posedge clk);

    for (int kind = 0; kind < 2; kind++) begin
      for (int value = 0; value < 256; value++) begin
        if (values_seen[kind][value] == 0) begin
          fail($sformatf("FP8 value %h of type %0d never widened", value, kind));
        end
      end
    end

    // streaming: one FP32 beat every cycle inside each payload
    if (steady_beats == 0 || steady_cycles != steady_beats) begin
      fail($sformatf("%0d streaming beats took %0d cycles", steady_beats, steady_cycles));
    end
    $display(
        "tb_dma_fp8_tx: %0d payloads (%0d FP8, %0d in error), %0d source beats in, %0d beats checked, %0d streaming beats in %0d cycles",
        payloads.size(), fp8_payloads, error_payloads, beats_in, beats_out, steady_beats,
        steady_cycles);
    $display(
        "tb_dma_fp8_tx: FP8 payloads in error left %0d whole and %0d shorter, requests waited %0d cycles for space",
        error_groups_whole, error_groups_short, space_waits);
    if (beats_out == 0) fail("no beat checked");
    if (errors == 0) $display("TEST tb_dma_fp8_tx PASS");
    else $display("TEST tb_dma_fp8_tx FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #8000000;
    $display("TEST tb_dma_fp8_tx FAIL (timeout)");
    $finish;
  end

endmodule
