// Host-write narrowing wrapper test against the reference model over DPI
module tb_dma_fp8_hostwr;
  import erm_pkg::*;

  import "DPI-C" function int unsigned erm_fp8_widen(
    input int unsigned dtype,
    input int unsigned bits
  );
  import "DPI-C" function int unsigned erm_fp8_narrow(
    input int unsigned dtype,
    input int unsigned bits
  );

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned STALL_CYCLES = 5000;
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned RANDOM_PAIRS = 1400;
  localparam int unsigned STEADY_BEATS = 300;
  localparam int unsigned STEADY_SEGMENTS = 2;

  typedef struct {
    dtype_e      dtype;
    ctx_id_t     ctx;
    pair_id_t    pair;
    inc_t        inc;
    addr_t       base;
    int unsigned beats;
    int unsigned sent;
    int unsigned phase;
    int unsigned segment;
  } pair_t;

  typedef struct {
    erm_hostwr_beat_t beat;
    logic             narrowed;
    int unsigned      pair;
  } expected_t;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             cmb_fp8_valid;
  logic             fp8_cmb_ready;
  erm_hostwr_beat_t cmb_fp8_beat;
  logic             fp8_hostwr_valid;
  logic             hostwr_fp8_ready;
  erm_hostwr_beat_t fp8_hostwr_beat;

  always #1 clk = ~clk;

  erm_dma_fp8_hostwr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmb_fp8_valid   (cmb_fp8_valid),
      .fp8_cmb_ready   (fp8_cmb_ready),
      .cmb_fp8_beat    (cmb_fp8_beat),
      .fp8_hostwr_valid(fp8_hostwr_valid),
      .hostwr_fp8_ready(hostwr_fp8_ready),
      .fp8_hostwr_beat (fp8_hostwr_beat)
  );

  pair_t            pairs             [                $];
  expected_t        waiting           [                $];
  int unsigned      drive_pair = 0;
  int unsigned      drive_beat = 0;
  int unsigned      in_pair = 0;
  int unsigned      in_beat = 0;
  erm_hostwr_beat_t open_line;
  expected_t        cut_entry;
  logic             cut_open = 1'b0;
  int unsigned      cut_lines = 0;
  int unsigned      errors = 0;
  int unsigned      beats_in = 0;
  int unsigned      beats_out = 0;
  int unsigned      fp8_pairs = 0;
  int unsigned      partial_lines = 0;
  int unsigned      codes_seen        [                2] [256];
  longint           cycle = 0;
  longint           last_progress = 0;
  longint           segment_first     [STEADY_SEGMENTS+1];
  longint           segment_last      [STEADY_SEGMENTS+1];
  int unsigned      segment_beats     [STEADY_SEGMENTS+1];
  logic             held_valid = 1'b0;
  erm_hostwr_beat_t held_beat;

  `include "tb_fp8_phases.svh"

  // FP32 values around the FP8 ranges: any bits, moderate values, and FP8 values and the
  // midpoints above them with small offsets
  function automatic logic [31:0] random_value(dtype_e dtype);
    int unsigned code = $urandom_range(0, 255);
    logic [31:0] low = erm_fp8_widen(dtype, code);
    logic [31:0] high = erm_fp8_widen(dtype, code + 1);
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom;
      1: return {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
      2: return low + 32'($urandom_range(0, 2)) - 32'd1;
      default: return ((low + high) >> 1) + 32'($urandom_range(0, 2)) - 32'd1;
    endcase
  endfunction

  task automatic push_pair(dtype_e dtype, int unsigned beats, int unsigned phase,
                           int unsigned segment);
    pair_t item;
    item.dtype = dtype;
    item.ctx = ctx_id_t'($urandom);
    item.pair = pair_id_t'($urandom);
    item.inc = inc_t'($urandom);
    item.base = {16'd0, $urandom, 16'($urandom)};
    item.beats = beats;
    item.sent = beats;
    item.phase = phase;
    item.segment = segment;
    pairs.push_back(item);
  endtask

  task automatic build_pairs();
    int unsigned count;
    count = 0;
    while (count < STEADY_BEATS) begin
      automatic int unsigned beats = $urandom_range(1, 24);
      push_pair(random_dtype(100), beats, 0, 1);
      count += beats;
    end
    count = 0;
    while (count < STEADY_BEATS) begin
      automatic int unsigned beats = $urandom_range(1, 24);
      push_pair(random_dtype(0), beats, 0, 2);
      count += beats;
    end
    for (int index = 0; index < RANDOM_PAIRS; index++) begin
      automatic
      int unsigned
      beats = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          1, 4
      ) : $urandom_range(
          1, 40
      );
      if ($urandom_range(0, 49) == 0) beats = 128;
      push_pair(random_dtype(70), beats, $urandom_range(1, 3), 0);

      // now and then a kill cuts the payload short, never on the last pair
      if (index != RANDOM_PAIRS - 1 && beats > 1 && $urandom_range(0, 19) == 0) begin
        if (is_fp8(pairs[$].dtype)) pairs[$].sent = $urandom_range(1, beats - 1);
      end
    end
  endtask

  // Beat k of a pair. FP8 beats name their destination line and quarter. Received payload is
  // line-aligned in the vector, so only the last beat enables fewer elements, a prefix of
  // them. Other formats pass unchanged, and now and then a beat of theirs enables any bytes.
  function automatic erm_hostwr_beat_t make_beat(pair_t item, int unsigned index);
    erm_hostwr_beat_t beat;
    logic fp8 = is_fp8(item.dtype);
    beat.ctx = item.ctx;
    beat.pair = item.pair;
    beat.inc = item.inc;
    beat.dst_dtype = item.dtype;
    beat.last = index == item.beats - 1;
    beat.dst_addr = item.base + LINE_BYTES * (fp8 ? index / QUARTERS : index);
    beat.quarter = fp8 ? quarter_t'(index % QUARTERS) : quarter_t'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      beat.data[lane*32+:32] = fp8 ? random_value(item.dtype) : $urandom;
    end
    beat.keep = '1;
    if (beat.last) begin
      automatic int unsigned elements = $urandom_range(1, LANES);
      for (int lane = 0; lane < LANES; lane++) begin
        beat.keep[lane*4+:4] = (lane < int'(elements)) ? 4'hF : 4'h0;
      end
    end
    if (!fp8 && $urandom_range(0, 9) == 0) begin
      for (int word = 0; word < KEEP_W / 32; word++) begin
        beat.keep[word*32+:32] = $urandom;
      end
    end
    return beat;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("tb_dma_fp8_hostwr: %s", text);
  endtask

  always @(posedge clk) begin
    int unsigned phase;

    cycle <= cycle + 1;
    if (!rst_n) begin
      cmb_fp8_valid    <= 1'b0;
      hostwr_fp8_ready <= 1'b0;
    end else begin

      // A line left open by a payload cut short leaves once the next beat is offered, ahead
      // of that beat.
      if (cut_open && cmb_fp8_valid) begin
        waiting.push_back(cut_entry);
        cut_open = 1'b0;
        cut_lines++;
      end

      // received beats in
      if (cmb_fp8_valid && fp8_cmb_ready) begin
        automatic pair_t item = pairs[in_pair];
        automatic int unsigned segment = item.segment;
        beats_in++;
        if (is_fp8(item.dtype)) begin
          automatic int unsigned quarter = in_beat % QUARTERS;
          if (quarter == 0) begin
            open_line.data = '0;
            open_line.keep = '0;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            automatic
            int unsigned
            code = erm_fp8_narrow(
                item.dtype, cmb_fp8_beat.data[lane*32+:32]
            );
            open_line.data[(quarter*LANES+lane)*8+:8] = 8'(code);
            open_line.keep[quarter*LANES+lane] = cmb_fp8_beat.keep[lane*4];
            codes_seen[item.dtype==DT_FP8_E5M2][code&'hFF]++;
          end
          if (cmb_fp8_beat.last || quarter == QUARTERS - 1) begin
            expected_t entry;
            entry.beat = cmb_fp8_beat;
            entry.beat.data = open_line.data;
            entry.beat.keep = open_line.keep;
            entry.narrowed = 1'b1;
            entry.pair = in_pair;
            waiting.push_back(entry);
            if (quarter != QUARTERS - 1) partial_lines++;
          end else if (in_beat == item.sent - 1 && item.sent != item.beats) begin
            cut_entry.beat = cmb_fp8_beat;
            cut_entry.beat.data = open_line.data;
            cut_entry.beat.keep = open_line.keep;
            cut_entry.narrowed = 1'b1;
            cut_entry.pair = in_pair;
            cut_open = 1'b1;
          end
        end else begin
          expected_t entry;
          entry.beat = cmb_fp8_beat;
          entry.narrowed = 1'b0;
          entry.pair = in_pair;
          waiting.push_back(entry);
        end
        if (segment != 0) begin
          if (segment_beats[segment] == 0) segment_first[segment] = cycle;
          segment_last[segment] = cycle;
          segment_beats[segment]++;
        end
        in_beat++;
        if (in_beat == item.sent) begin
          in_pair++;
          in_beat = 0;
        end
      end

      // handshake rule on the host-write side
      if (held_valid && (!fp8_hostwr_valid || fp8_hostwr_beat !== held_beat)) begin
        fail("host-write beat withdrawn or changed before it was taken");
      end
      held_valid = fp8_hostwr_valid && !hostwr_fp8_ready;
      held_beat  = fp8_hostwr_beat;

      // beats out
      if (fp8_hostwr_valid && hostwr_fp8_ready) begin
        beats_out++;
        if (waiting.size() == 0) begin
          fail("host-write beat with none expected");
        end else begin
          automatic expected_t entry = waiting.pop_front();
          automatic erm_hostwr_beat_t seen = fp8_hostwr_beat;
          automatic logic same;
          if (entry.narrowed) begin
            // The format and quarter of a narrowed line are left to the wrapper, and bytes it
            // does not write are free.
            seen.quarter   = entry.beat.quarter;
            seen.dst_dtype = entry.beat.dst_dtype;
            for (int index = 0; index < int'(KEEP_W); index++) begin
              if (!entry.beat.keep[index]) seen.data[index*8+:8] = entry.beat.data[index*8+:8];
            end
          end
          same = seen === entry.beat;
          if (!same) begin
            for (int index = 0; index < int'(LINE_BYTES); index++) begin
              if (seen.data[index*8+:8] !== entry.beat.data[index*8+:8]) begin
                fail($sformatf(
                     "pair %0d (%s) byte %0d: %h, expected %h",
                     entry.pair,
                     pairs[entry.pair].dtype.name(),
                     index,
                     seen.data[index*8+:8],
                     entry.beat.data[index*8+:8]
                     ));
                break;
              end
            end
            fail($sformatf(
                 "pair %0d: ctx %0d pair %0d inc %0d addr %h last %0b keep %h type %s, expected ctx %0d pair %0d inc %0d addr %h last %0b keep %h type %s",
                 entry.pair,
                 seen.ctx,
                 seen.pair,
                 seen.inc,
                 seen.dst_addr,
                 seen.last,
                 seen.keep,
                 seen.dst_dtype.name(),
                 entry.beat.ctx,
                 entry.beat.pair,
                 entry.beat.inc,
                 entry.beat.dst_addr,
                 entry.beat.last,
                 entry.beat.keep,
                 entry.beat.dst_dtype.name()
                 ));
          end
        end
      end

      // stall watchdog
      if (cmb_fp8_valid && fp8_cmb_ready || fp8_hostwr_valid && hostwr_fp8_ready)
        last_progress = cycle;
      if (cycle - last_progress > STALL_CYCLES) begin
        fail($sformatf("no line moved for %0d cycles", STALL_CYCLES));
        $display("TEST tb_dma_fp8_hostwr FAIL (stalled)");
        $finish;
      end

      // combine path
      if (!cmb_fp8_valid || fp8_cmb_ready) begin
        phase = pairs[(drive_pair<pairs.size())?drive_pair : pairs.size()-1].phase;
        if (drive_pair < pairs.size() && $urandom_range(0, 99) >= gap_percent(phase)) begin
          cmb_fp8_valid <= 1'b1;
          cmb_fp8_beat  <= make_beat(pairs[drive_pair], drive_beat);
          drive_beat++;
          if (drive_beat == pairs[drive_pair].sent) begin
            drive_pair++;
            drive_beat = 0;
          end
        end else begin
          cmb_fp8_valid <= 1'b0;
        end
      end

      // host-write unit
      if (waiting.size() != 0) phase = pairs[waiting[0].pair].phase;
      else if (in_pair < pairs.size()) phase = pairs[in_pair].phase;
      else phase = 3;
      hostwr_fp8_ready <= $urandom_range(0, 99) >= stall_percent(phase);
    end
  end

  initial begin
    build_pairs();
    foreach (pairs[index]) begin
      if (is_fp8(pairs[index].dtype)) fp8_pairs++;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (in_pair == pairs.size() && waiting.size() == 0);
    repeat (8) @(posedge clk);

    // every code that narrowing can give: all but E5M2's other NaN payloads
    for (int kind = 0; kind < 2; kind++) begin
      for (int code = 0; code < 256; code++) begin
        automatic bit other_nan = kind == 1 && (code & 'h7F) > 'h7C && (code & 'h7F) != 'h7E;
        if (!other_nan && codes_seen[kind][code] == 0) begin
          fail($sformatf("FP8 code %h of type %0d never produced", code, kind));
        end
      end
    end
    if (partial_lines < 100) fail($sformatf("only %0d short destination lines", partial_lines));
    if (cut_lines < 10) fail($sformatf("only %0d lines cut short", cut_lines));

    // streaming: one FP32 beat taken every cycle
    for (int segment = 1; segment <= STEADY_SEGMENTS; segment++) begin
      automatic longint span = segment_last[segment] - segment_first[segment] + 1;
      if (segment_beats[segment] == 0 || span != segment_beats[segment]) begin
        fail($sformatf(
             "streaming run %0d: %0d beats took %0d cycles", segment, segment_beats[segment], span
             ));
      end
      $display("tb_dma_fp8_hostwr: streaming run %0d, %0d beats in %0d cycles", segment,
               segment_beats[segment], span);
    end
    $display(
        "tb_dma_fp8_hostwr: %0d pairs (%0d FP8), %0d beats in, %0d beats checked (%0d short destination lines, %0d cut short)",
        pairs.size(), fp8_pairs, beats_in, beats_out, partial_lines, cut_lines);
    if (beats_out == 0) fail("no beat checked");
    if (errors == 0) $display("TEST tb_dma_fp8_hostwr PASS");
    else $display("TEST tb_dma_fp8_hostwr FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #8000000;
    $display("TEST tb_dma_fp8_hostwr FAIL (timeout)");
    $finish;
  end

endmodule
