// Widening unit test against the reference model over DPI
module tb_fp8_widen;
  import erm_pkg::*;

  import "DPI-C" function int unsigned erm_fp8_widen(
    input int unsigned dtype,
    input int unsigned bits
  );

  localparam int unsigned QUARTER_W = 2;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned RANDOM_LINES = 4000;
  localparam int unsigned STEADY_LINES = 200;

  typedef logic [15:0] tag_t;

  typedef struct {
    line_t                line;
    dtype_e               dtype;
    logic [QUARTER_W-1:0] last_quarter;
    int unsigned          phase;
  } stimulus_t;

  typedef struct {
    line_t                line;
    logic [QUARTER_W-1:0] quarter;
    logic                 last;
    tag_t                 tag;
  } expected_t;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   rd_widen_valid;
  logic                   rd_widen_ready;
  line_t                  rd_widen_line;
  dtype_e                 rd_widen_dtype;
  logic   [QUARTER_W-1:0] rd_widen_last_quarter;
  tag_t                   rd_widen_tag;
  logic                   widen_rd_valid;
  logic                   widen_rd_ready;
  line_t                  widen_rd_line;
  logic   [QUARTER_W-1:0] widen_rd_quarter;
  logic                   widen_rd_last;
  tag_t                   widen_rd_tag;
  logic                   widen_rd_empty;

  always #1 clk = ~clk;

  erm_fp8_widen #(
      .tag_t(tag_t)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rd_widen_valid       (rd_widen_valid),
      .rd_widen_ready       (rd_widen_ready),
      .rd_widen_line        (rd_widen_line),
      .rd_widen_dtype       (rd_widen_dtype),
      .rd_widen_last_quarter(rd_widen_last_quarter),
      .rd_widen_tag         (rd_widen_tag),
      .widen_rd_valid       (widen_rd_valid),
      .widen_rd_ready       (widen_rd_ready),
      .widen_rd_line        (widen_rd_line),
      .widen_rd_quarter     (widen_rd_quarter),
      .widen_rd_last        (widen_rd_last),
      .widen_rd_tag         (widen_rd_tag),
      .widen_rd_empty       (widen_rd_empty)
  );

  stimulus_t   stimuli           [$];
  expected_t   waiting           [$];
  int unsigned next_index = 0;
  int unsigned errors = 0;
  int unsigned lines_in = 0;
  int unsigned lines_out = 0;
  int unsigned values_seen       [2] [256];
  longint      cycle = 0;
  longint      steady_first = -1;
  longint      steady_last = -1;
  int unsigned steady_lines = 0;
  int unsigned empty_cycles = 0;

  `include "tb_fp8_phases.svh"

  function automatic dtype_e fp8_type(int unsigned index);
    return index[0] ? DT_FP8_E5M2 : DT_FP8_E4M3;
  endfunction

  // Line k of a type holds value (k + lane byte) mod 256 in each byte, so 256 lines put every
  // value in every byte position.
  task automatic build_stimuli();
    stimulus_t item;
    for (int kind = 0; kind < 2; kind++) begin
      for (int shift = 0; shift < 256; shift++) begin
        for (int index = 0; index < DATA_W / 8; index++) begin
          item.line[index*8+:8] = 8'(shift + index);
        end
        item.dtype = fp8_type(kind);
        item.last_quarter = 2'd3;
        item.phase = (shift < 64) ? 3 : (shift < 160) ? 1 : 2;
        stimuli.push_back(item);
      end
    end
    for (int count = 0; count < STEADY_LINES; count++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        item.line[word*32+:32] = $urandom;
      end
      item.dtype = fp8_type($urandom_range(0, 1));
      item.last_quarter = 2'd3;
      item.phase = 0;
      stimuli.push_back(item);
    end
    for (int count = 0; count < RANDOM_LINES; count++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        item.line[word*32+:32] = $urandom;
      end
      item.dtype = fp8_type($urandom_range(0, 1));
      item.last_quarter = ($urandom_range(0, 3) == 0) ? QUARTER_W'($urandom_range(0, 2)) : 2'd3;
      item.phase = $urandom_range(1, 3);
      stimuli.push_back(item);
    end
  endtask

  // driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_widen_valid <= 1'b0;
      widen_rd_ready <= 1'b0;
    end else begin
      int unsigned phase;
      phase = stimuli[(next_index<stimuli.size())?next_index : stimuli.size()-1].phase;
      if (!rd_widen_valid || rd_widen_ready) begin
        if (next_index < stimuli.size() && $urandom_range(0, 99) >= gap_percent(phase)) begin
          rd_widen_valid        <= 1'b1;
          rd_widen_line         <= stimuli[next_index].line;
          rd_widen_dtype        <= stimuli[next_index].dtype;
          rd_widen_last_quarter <= stimuli[next_index].last_quarter;
          rd_widen_tag          <= tag_t'(next_index);
          next_index            <= next_index + 1;
        end else begin
          rd_widen_valid <= 1'b0;
        end
      end
      if (waiting.size() != 0) phase = stimuli[waiting[0].tag].phase;
      widen_rd_ready <= $urandom_range(0, 99) >= stall_percent(phase);
    end
  end

  // scoreboard, on the values sampled at the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // empty while no source line has FP32 lines still to come
    if (rst_n && widen_rd_empty !== (waiting.size() == 0)) begin
      errors++;
      if (errors <= 20) begin
        $error("tb_fp8_widen: empty %0b with %0d FP32 lines to come", widen_rd_empty,
               waiting.size());
      end
    end
    if (rst_n && widen_rd_empty) empty_cycles++;

    if (rst_n && rd_widen_valid && rd_widen_ready) begin
      lines_in++;
      for (int quarter = 0; quarter <= int'(rd_widen_last_quarter); quarter++) begin
        expected_t item;
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int unsigned value = rd_widen_line[(quarter*LANES+lane)*8+:8];
          item.line[lane*32+:32] = erm_fp8_widen(rd_widen_dtype, value);
          values_seen[rd_widen_dtype==DT_FP8_E5M2][value]++;
        end
        item.quarter = QUARTER_W'(quarter);
        item.last = quarter == int'(rd_widen_last_quarter);
        item.tag = rd_widen_tag;
        waiting.push_back(item);
      end
    end
    if (rst_n && widen_rd_valid && widen_rd_ready) begin
      expected_t item;
      lines_out++;
      if (waiting.size() == 0) begin
        errors++;
        $error("tb_fp8_widen: FP32 line out with none expected");
      end else begin
        item = waiting.pop_front();
        if ({widen_rd_line, widen_rd_quarter, widen_rd_last, widen_rd_tag} !==
            {item.line, item.quarter, item.last, item.tag}) begin
          errors++;
          if (errors <= 20) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (widen_rd_line[lane*32+:32] !== item.line[lane*32+:32]) begin
                $error("tb_fp8_widen: line %0d quarter %0d lane %0d: %h, expected %h", item.tag,
                       item.quarter, lane, widen_rd_line[lane*32+:32], item.line[lane*32+:32]);
                break;
              end
            end
            $error(
                "tb_fp8_widen: line %0d quarter %0d last %0b, expected line %0d quarter %0d last %0b",
                widen_rd_tag, widen_rd_quarter, widen_rd_last, item.tag, item.quarter, item.last);
          end
        end
        if (stimuli[item.tag].phase == 0) begin
          if (steady_first < 0) steady_first = cycle;
          steady_last = cycle;
          steady_lines++;
        end
      end
    end
  end

  initial begin
    build_stimuli();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (next_index == stimuli.size() && !rd_widen_valid && waiting.size() == 0);
    repeat (8) @(posedge clk);

    for (int kind = 0; kind < 2; kind++) begin
      for (int value = 0; value < 256; value++) begin
        if (values_seen[kind][value] < DATA_W / 8) begin
          errors++;
          $error("tb_fp8_widen: %s value %h widened only %0d times", fp8_type(kind).name(), value,
                 values_seen[kind][value]);
        end
      end
    end

    if (empty_cycles == 0) begin
      errors++;
      $error("tb_fp8_widen: the unit never showed empty");
    end

    // streaming: one FP32 line every cycle
    if (steady_last - steady_first + 1 != steady_lines) begin
      errors++;
      $error("tb_fp8_widen: %0d FP32 lines took %0d cycles while streaming", steady_lines,
             steady_last - steady_first + 1);
    end
    $display(
        "tb_fp8_widen: %0d source lines in, %0d FP32 lines out, %0d streaming lines in %0d cycles",
        lines_in, lines_out, steady_lines, steady_last - steady_first + 1);
    if (errors == 0 && waiting.size() == 0) $display("TEST tb_fp8_widen PASS");
    else $display("TEST tb_fp8_widen FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST tb_fp8_widen FAIL (timeout)");
    $finish;
  end

endmodule
