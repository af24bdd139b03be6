// Load widening wrapper test against the reference model over DPI
module tb_dma_fp8_load;
  import erm_pkg::*;
  import erm_dma_pkg::*;

  import "DPI-C" function int unsigned erm_fp8_widen(
    input int unsigned dtype,
    input int unsigned bits
  );

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned STALL_CYCLES = 5000;
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned RANDOM_LOADS = 900;
  localparam int unsigned STEADY_LINES = 150;
  localparam int unsigned STEADY_SEGMENTS = 3;
  localparam int unsigned SCRATCH_QUEUE = 2;
  // A source line's acknowledgement may trail the scratch acknowledgement of its last quarter
  // by this many cycles.
  localparam int unsigned DONE_DELAY = 1;

  typedef struct {
    erm_scr_wr_t line;
    inc_t        inc;
    widen_t      widen;
    int unsigned phase;
    int unsigned segment;
  } stimulus_t;

  typedef struct {
    erm_scr_wr_t line;
    inc_t        inc;
    logic        closing;
    int unsigned source;
  } expected_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        load_fp8_valid;
  logic        fp8_load_ready;
  erm_scr_wr_t load_fp8_line;
  inc_t        load_fp8_inc;
  widen_t      load_fp8_widen;
  logic        fp8_load_done;
  logic        dma_scr_wr_valid;
  logic        scr_dma_wr_ready;
  erm_scr_wr_t dma_scr_wr;
  inc_t        dma_scr_wr_inc;
  logic        scr_dma_wr_done;

  always #1 clk = ~clk;

  erm_dma_fp8_load u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_fp8_valid  (load_fp8_valid),
      .fp8_load_ready  (fp8_load_ready),
      .load_fp8_line   (load_fp8_line),
      .load_fp8_inc    (load_fp8_inc),
      .load_fp8_widen  (load_fp8_widen),
      .fp8_load_done   (fp8_load_done),
      .dma_scr_wr_valid(dma_scr_wr_valid),
      .scr_dma_wr_ready(scr_dma_wr_ready),
      .dma_scr_wr      (dma_scr_wr),
      .dma_scr_wr_inc  (dma_scr_wr_inc),
      .scr_dma_wr_done (scr_dma_wr_done)
  );

  stimulus_t   stimuli              [                $];
  expected_t   waiting              [                $];
  logic        unacknowledged       [                $];
  longint      done_due             [                $];
  int unsigned next_index = 0;
  int unsigned scratch_queued = 0;
  int unsigned errors = 0;
  int unsigned lines_in = 0;
  int unsigned lines_out = 0;
  int unsigned fp8_lines_in = 0;
  int unsigned partial_lines_in = 0;
  int unsigned dones_checked = 0;
  int unsigned most_delay = 0;
  int unsigned values_seen          [                2] [256];
  longint      cycle = 0;
  longint      last_progress = 0;
  longint      segment_first        [STEADY_SEGMENTS+1];
  longint      segment_last         [STEADY_SEGMENTS+1];
  int unsigned segment_lines        [STEADY_SEGMENTS+1];
  logic        held_valid = 1'b0;
  erm_scr_wr_t held_line;
  inc_t        held_inc;

  `include "tb_fp8_phases.svh"

  // One load as the load path hands it over. An FP8 source line takes four scratch lines and
  // names the last quarter to write, which is short only on the load's last line.
  task automatic push_load(dtype_e dtype, int unsigned bytes, int unsigned phase,
                           int unsigned segment);
    stimulus_t item;
    int unsigned source_lines = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    int unsigned step = is_fp8(dtype) ? QUARTERS : 1;
    int unsigned pages = (source_lines * step + PAGE_LINES - 1) / PAGE_LINES;
    int unsigned base = PAGE_LINES * $urandom_range(0, N_PAGES - pages);
    logic [1:0] tail_quarter = 2'((bytes - 1) / (LINE_BYTES / QUARTERS));

    item.line.addr.ctx = ctx_id_t'($urandom);
    item.inc = inc_t'($urandom);
    for (int index = 0; index < int'(source_lines); index++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        item.line.data[word*32+:32] = $urandom;
      end
      item.line.addr.vline = vline_t'(base + index * step);
      item.widen.dtype = dtype;
      if (!is_fp8(dtype)) item.widen.last_quarter = 2'($urandom);
      else if (index == int'(source_lines) - 1) item.widen.last_quarter = tail_quarter;
      else item.widen.last_quarter = 2'd3;
      item.phase   = phase;
      item.segment = segment;
      stimuli.push_back(item);
    end
  endtask

  task automatic build_stimuli();
    int unsigned count;

    // streaming: FP8 loads, then FP32 loads, then short FP8 loads
    count = 0;
    while (count < STEADY_LINES) begin
      int unsigned bytes = $urandom_range(1, 8 * LINE_BYTES);
      push_load(random_dtype(100), bytes, 0, 1);
      count += (bytes + LINE_BYTES - 1) / LINE_BYTES;
    end
    count = 0;
    while (count < STEADY_LINES) begin
      int unsigned bytes = $urandom_range(1, 8 * LINE_BYTES);
      push_load(DT_FP32, bytes, 0, 2);
      count += (bytes + LINE_BYTES - 1) / LINE_BYTES;
    end
    for (int index = 0; index < 20; index++) begin
      push_load(random_dtype(100), $urandom_range(1, 4 * LINE_BYTES), 0, 3);
    end

    // random loads, mostly FP8
    for (int index = 0; index < RANDOM_LOADS; index++) begin
      int unsigned bytes = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          1, LINE_BYTES
      ) : $urandom_range(
          1, 12 * LINE_BYTES
      );
      push_load(random_dtype(70), bytes, $urandom_range(1, 3), 0);
    end
  endtask

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("tb_dma_fp8_load: %s", text);
  endtask

  always @(posedge clk) begin
    int unsigned phase;
    logic        bank_write;

    cycle <= cycle + 1;
    if (!rst_n) begin
      load_fp8_valid   <= 1'b0;
      scr_dma_wr_ready <= 1'b0;
      scr_dma_wr_done  <= 1'b0;
    end else begin

      // source lines in
      if (load_fp8_valid && fp8_load_ready) begin
        lines_in++;
        if (is_fp8(load_fp8_widen.dtype)) begin
          fp8_lines_in++;
          if (load_fp8_widen.last_quarter != 2'd3) partial_lines_in++;
          for (int quarter = 0; quarter <= int'(load_fp8_widen.last_quarter); quarter++) begin
            expected_t item;
            item.line.addr.ctx   = load_fp8_line.addr.ctx;
            item.line.addr.vline = load_fp8_line.addr.vline + vline_t'(quarter);
            for (int lane = 0; lane < LANES; lane++) begin
              automatic int unsigned value = load_fp8_line.data[(quarter*LANES+lane)*8+:8];
              item.line.data[lane*32+:32] = erm_fp8_widen(load_fp8_widen.dtype, value);
              values_seen[load_fp8_widen.dtype==DT_FP8_E5M2][value]++;
            end
            item.inc = load_fp8_inc;
            item.closing = quarter == int'(load_fp8_widen.last_quarter);
            item.source = next_index - 1;
            waiting.push_back(item);
          end
        end else begin
          expected_t item;
          item.line = load_fp8_line;
          item.inc = load_fp8_inc;
          item.closing = 1'b1;
          item.source = next_index - 1;
          waiting.push_back(item);
        end
      end

      // handshake rule on the scratch side
      if (held_valid && (!dma_scr_wr_valid || {dma_scr_wr, dma_scr_wr_inc} !== {held_line, held_inc}))
      begin
        fail("scratch write withdrawn or changed before it was taken");
      end
      held_valid = dma_scr_wr_valid && !scr_dma_wr_ready;
      held_line  = dma_scr_wr;
      held_inc   = dma_scr_wr_inc;

      // FP32 lines out
      if (dma_scr_wr_valid && scr_dma_wr_ready) begin
        lines_out++;
        scratch_queued++;
        if (waiting.size() == 0) begin
          fail("scratch write with none expected");
          unacknowledged.push_back(1'b0);
        end else begin
          automatic expected_t   item = waiting.pop_front();
          automatic int unsigned segment = stimuli[item.source].segment;
          if ({dma_scr_wr, dma_scr_wr_inc} !== {item.line, item.inc}) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (dma_scr_wr.data[lane*32+:32] !== item.line.data[lane*32+:32]) begin
                fail($sformatf(
                     "source line %0d lane %0d: %h, expected %h",
                     item.source,
                     lane,
                     dma_scr_wr.data[lane*32+:32],
                     item.line.data[lane*32+:32]
                     ));
                break;
              end
            end
            fail($sformatf(
                 "source line %0d: ctx %0d vline %0d inc %0d, expected ctx %0d vline %0d inc %0d",
                 item.source,
                 dma_scr_wr.addr.ctx,
                 dma_scr_wr.addr.vline,
                 dma_scr_wr_inc,
                 item.line.addr.ctx,
                 item.line.addr.vline,
                 item.inc
                 ));
          end
          unacknowledged.push_back(item.closing);
          if (segment != 0) begin
            if (segment_lines[segment] == 0) segment_first[segment] = cycle;
            segment_last[segment] = cycle;
            segment_lines[segment]++;
          end
        end
      end

      // scratch acknowledgements, one per FP32 line in write order
      if (scr_dma_wr_done) begin
        if (unacknowledged.size() == 0) fail("scratch acknowledgement with no line written");
        else if (unacknowledged.pop_front()) done_due.push_back(cycle);
      end
      if (fp8_load_done) begin
        if (done_due.size() == 0) begin
          fail("load acknowledgement ahead of its last scratch acknowledgement");
        end else begin
          automatic longint delay = cycle - done_due.pop_front();
          if (delay > most_delay) most_delay = delay;
          dones_checked++;
        end
      end
      if (done_due.size() != 0 && cycle - done_due[0] > DONE_DELAY) begin
        fail($sformatf(
             "no load acknowledgement %0d cycles after its last scratch one", cycle - done_due[0]));
        void'(done_due.pop_front());
      end

      // stall watchdog
      if (load_fp8_valid && fp8_load_ready || dma_scr_wr_valid && scr_dma_wr_ready)
        last_progress = cycle;
      if (cycle - last_progress > STALL_CYCLES) begin
        fail($sformatf("no line moved for %0d cycles", STALL_CYCLES));
        $display("TEST tb_dma_fp8_load FAIL (stalled)");
        $finish;
      end

      // load path
      phase = stimuli[(next_index<stimuli.size())?next_index : stimuli.size()-1].phase;
      if (!load_fp8_valid || fp8_load_ready) begin
        if (next_index < stimuli.size() && $urandom_range(0, 99) >= gap_percent(phase)) begin
          load_fp8_valid <= 1'b1;
          load_fp8_line  <= stimuli[next_index].line;
          load_fp8_inc   <= stimuli[next_index].inc;
          load_fp8_widen <= stimuli[next_index].widen;
          next_index++;
        end else begin
          load_fp8_valid <= 1'b0;
        end
      end

      // Scratch takes lines into a two-entry load queue and acknowledges each one in the
      // cycle after it reaches its bank.
      if (waiting.size() != 0) phase = stimuli[waiting[0].source].phase;
      bank_write = scratch_queued != 0 && $urandom_range(0, 99) >= stall_percent(phase);
      if (bank_write) scratch_queued--;
      scr_dma_wr_done <= bank_write;
      scr_dma_wr_ready <= scratch_queued < SCRATCH_QUEUE && $urandom_range(
          0, 99
      ) >= stall_percent(
          phase
      );
    end
  end

  initial begin
    build_stimuli();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (next_index == stimuli.size() && !load_fp8_valid && waiting.size() == 0 &&
          unacknowledged.size() == 0 && done_due.size() == 0);
    repeat (8) @(posedge clk);

    for (int kind = 0; kind < 2; kind++) begin
      for (int value = 0; value < 256; value++) begin
        if (values_seen[kind][value] == 0) begin
          fail($sformatf("FP8 value %h of type %0d never widened", value, kind));
        end
      end
    end
    if (partial_lines_in < 100) fail($sformatf("only %0d short FP8 lines", partial_lines_in));

    // streaming: one FP32 line every cycle
    for (int segment = 1; segment <= STEADY_SEGMENTS; segment++) begin
      automatic longint span = segment_last[segment] - segment_first[segment] + 1;
      if (segment_lines[segment] == 0 || span != segment_lines[segment]) begin
        fail($sformatf(
             "streaming run %0d: %0d FP32 lines took %0d cycles",
             segment,
             segment_lines[segment],
             span
             ));
      end
      $display("tb_dma_fp8_load: streaming run %0d, %0d FP32 lines in %0d cycles", segment,
               segment_lines[segment], span);
    end
    if (dones_checked != lines_in) begin
      fail($sformatf("%0d load acknowledgements for %0d source lines", dones_checked, lines_in));
    end
    $display(
        "tb_dma_fp8_load: %0d source lines in (%0d FP8, %0d short), %0d beats checked, %0d acknowledgements checked, longest acknowledgement delay %0d",
        lines_in, fp8_lines_in, partial_lines_in, lines_out, dones_checked, most_delay);
    if (lines_out == 0) fail("no beat checked");
    if (errors == 0) $display("TEST tb_dma_fp8_load PASS");
    else $display("TEST tb_dma_fp8_load FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST tb_dma_fp8_load FAIL (timeout)");
    $finish;
  end

endmodule
