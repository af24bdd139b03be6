// Narrowing unit test against the reference model over DPI
module tb_fp8_narrow;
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
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned QUARTER_BYTES = KEEP_W / QUARTERS;
  localparam int unsigned RANDOM_VALUES = 40000;
  localparam int unsigned STEADY_LINES = 400;

  typedef logic [15:0] tag_t;

  typedef struct {
    line_t       line;
    dtype_e      dtype;
    logic        last;
    int unsigned phase;
  } stimulus_t;

  typedef struct {
    line_t line;
    keep_t keep;
    tag_t  tag;
  } expected_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   wr_narrow_valid;
  logic   wr_narrow_ready;
  line_t  wr_narrow_line;
  dtype_e wr_narrow_dtype;
  logic   wr_narrow_last;
  tag_t   wr_narrow_tag;
  logic   narrow_wr_valid;
  logic   narrow_wr_ready;
  line_t  narrow_wr_line;
  keep_t  narrow_wr_keep;
  tag_t   narrow_wr_tag;

  always #1 clk = ~clk;

  erm_fp8_narrow #(
      .tag_t(tag_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_narrow_valid(wr_narrow_valid),
      .wr_narrow_ready(wr_narrow_ready),
      .wr_narrow_line (wr_narrow_line),
      .wr_narrow_dtype(wr_narrow_dtype),
      .wr_narrow_last (wr_narrow_last),
      .wr_narrow_tag  (wr_narrow_tag),
      .narrow_wr_valid(narrow_wr_valid),
      .narrow_wr_ready(narrow_wr_ready),
      .narrow_wr_line (narrow_wr_line),
      .narrow_wr_keep (narrow_wr_keep),
      .narrow_wr_tag  (narrow_wr_tag)
  );

  stimulus_t   stimuli           [$];
  expected_t   waiting           [$];
  int unsigned next_index = 0;
  int unsigned errors = 0;
  int unsigned elements = 0;
  int unsigned lines_in = 0;
  int unsigned lines_out = 0;
  int unsigned partial_lines = 0;
  int unsigned codes_seen        [2] [256];
  line_t       open_line;
  int unsigned open_quarter = 0;
  longint      cycle = 0;
  longint      steady_first = -1;
  longint      steady_last = -1;
  int unsigned steady_lines = 0;

  `include "tb_fp8_phases.svh"

  function automatic dtype_e fp8_type(int unsigned index);
    return index[0] ? DT_FP8_E5M2 : DT_FP8_E4M3;
  endfunction

  // FP32 values of one type's directed set
  function automatic void directed_values(dtype_e dtype, ref logic [31:0] values[$]);
    int unsigned largest = (dtype == DT_FP8_E5M2) ? 'h7B : 'h7E;
    logic [31:0] anchors[$];
    logic [31:0] low;
    logic [31:0] high;

    // every FP8 value, and the midpoint above each finite one
    for (int code = 0; code < 256; code++) begin
      values.push_back(erm_fp8_widen(dtype, code));
    end
    for (int code = 0; code <= int'(largest); code++) begin
      low  = erm_fp8_widen(dtype, code);
      high = erm_fp8_widen(dtype, code + 1);
      anchors.push_back(low);
      if (code == 0) begin
        anchors.push_back(erm_fp8_widen(dtype, 1) - 32'h0080_0000);
      end else if (code < int'(largest)) begin
        anchors.push_back((low + high) >> 1);
      end
    end

    // overflow: past the largest value by half a step, a step and far beyond
    low  = erm_fp8_widen(dtype, largest);
    high = erm_fp8_widen(dtype, largest - 1);
    anchors.push_back(low + ((low - high) >> 1));
    anchors.push_back(low + (low - high));
    anchors.push_back(low + 32'h0080_0000);
    foreach (anchors[index]) begin
      for (int delta = -2; delta <= 2; delta++) begin
        values.push_back(anchors[index] + delta);
        values.push_back((anchors[index] + delta) ^ 32'h8000_0000);
      end
    end

    // every FP32 binade at its edges and at the FP8 half steps
    for (int exponent = 0; exponent < 256; exponent++) begin
      logic [22:0] fractions[] = '{
          23'h000000,
          23'h000001,
          23'h7FFFFF,
          23'h7FFFFE,
          23'h400000,
          23'h3FFFFF,
          23'h400001,
          23'h080000,
          23'h07FFFF,
          23'h080001,
          23'h180000,
          23'h100000,
          23'h0FFFFF,
          23'h100001,
          23'h300000
      };
      foreach (fractions[index]) begin
        values.push_back({1'b0, 8'(exponent), fractions[index]});
        values.push_back({1'b1, 8'(exponent), fractions[index]});
      end
    end
  endfunction

  function automatic logic [31:0] random_value();
    if ($urandom_range(0, 1)) return $urandom;
    return {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
  endfunction

  // destination lines of one to four FP32 lines, one type each
  task automatic push_destination_lines(dtype_e dtype, ref logic [31:0] values[$],
                                        input int unsigned phase, input bit partial);
    while (values.size() != 0) begin
      int unsigned quarters = (partial && $urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : 4;
      for (int quarter = 0; quarter < int'(quarters); quarter++) begin
        stimulus_t item;
        for (int lane = 0; lane < LANES; lane++) begin
          item.line[lane*32+:32] = (values.size() != 0) ? values.pop_front() : random_value();
        end
        item.dtype = dtype;
        item.last  = (quarter == int'(quarters) - 1) && (quarters < 4 || $urandom_range(0, 1));
        item.phase = phase;
        stimuli.push_back(item);
      end
    end
  endtask

  task automatic build_stimuli();
    logic [31:0] values[$];

    // Streaming goes first, so no stalled line from another phase holds it back.
    for (int count = 0; count < STEADY_LINES * LANES; count++) begin
      values.push_back(random_value());
    end
    push_destination_lines(DT_FP8_E4M3, values, 0, 1'b0);
    for (int kind = 0; kind < 2; kind++) begin
      directed_values(fp8_type(kind), values);
      push_destination_lines(fp8_type(kind), values, 1 + kind, 1'b0);
    end
    for (int kind = 0; kind < 2; kind++) begin
      for (int count = 0; count < RANDOM_VALUES / 2; count++) begin
        values.push_back(random_value());
      end
      push_destination_lines(fp8_type(kind), values, 3 - kind, 1'b1);
    end
  endtask

  // driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_narrow_valid <= 1'b0;
      narrow_wr_ready <= 1'b0;
    end else begin
      int unsigned phase;
      phase = stimuli[(next_index<stimuli.size())?next_index : stimuli.size()-1].phase;
      if (!wr_narrow_valid || wr_narrow_ready) begin
        if (next_index < stimuli.size() && $urandom_range(0, 99) >= gap_percent(phase)) begin
          wr_narrow_valid <= 1'b1;
          wr_narrow_line  <= stimuli[next_index].line;
          wr_narrow_dtype <= stimuli[next_index].dtype;
          wr_narrow_last  <= stimuli[next_index].last;
          wr_narrow_tag   <= tag_t'(next_index);
          next_index      <= next_index + 1;
        end else begin
          wr_narrow_valid <= 1'b0;
        end
      end
      if (waiting.size() != 0) phase = stimuli[waiting[0].tag].phase;
      narrow_wr_ready <= $urandom_range(0, 99) >= stall_percent(phase);
    end
  end

  // scoreboard, on the values sampled at the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && wr_narrow_valid && wr_narrow_ready) begin
      lines_in++;
      if (open_quarter == 0) open_line = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int unsigned code = erm_fp8_narrow(wr_narrow_dtype, wr_narrow_line[lane*32+:32]);
        open_line[(open_quarter*LANES+lane)*8+:8] = 8'(code);
        codes_seen[wr_narrow_dtype==DT_FP8_E5M2][code&'hFF]++;
        elements++;
      end
      if (stimuli[wr_narrow_tag].phase == 0) begin
        if (steady_first < 0) steady_first = cycle;
        steady_last = cycle;
        steady_lines++;
      end
      if (wr_narrow_last || open_quarter == QUARTERS - 1) begin
        expected_t item;
        item.line = open_line;
        item.keep = '0;
        for (int quarter = 0; quarter <= int'(open_quarter); quarter++) begin
          item.keep[quarter*QUARTER_BYTES+:QUARTER_BYTES] = '1;
        end
        item.tag = wr_narrow_tag;
        waiting.push_back(item);
        if (open_quarter != QUARTERS - 1) partial_lines++;
        open_quarter = 0;
      end else begin
        open_quarter++;
      end
    end
    if (rst_n && narrow_wr_valid && narrow_wr_ready) begin
      expected_t item;
      lines_out++;
      if (waiting.size() == 0) begin
        errors++;
        $error("tb_fp8_narrow: destination line out with none expected");
      end else begin
        item = waiting.pop_front();
        if ({narrow_wr_line, narrow_wr_keep, narrow_wr_tag} !== {item.line, item.keep, item.tag})
        begin
          errors++;
          if (errors <= 20) begin
            for (int lane = 0; lane < LANES * QUARTERS; lane++) begin
              if (narrow_wr_line[lane*8+:8] !== item.line[lane*8+:8]) begin
                $error("tb_fp8_narrow: line closed by %0d byte %0d: %h, expected %h", item.tag,
                       lane, narrow_wr_line[lane*8+:8], item.line[lane*8+:8]);
                break;
              end
            end
            $error("tb_fp8_narrow: tag %0d keep %h, expected tag %0d keep %h", narrow_wr_tag,
                   narrow_wr_keep, item.tag, item.keep);
          end
        end
      end
    end
  end

  initial begin
    build_stimuli();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (next_index == stimuli.size() && !wr_narrow_valid && waiting.size() == 0);
    repeat (8) @(posedge clk);

    // every code that narrowing can give: all but E5M2's other NaN payloads
    for (int kind = 0; kind < 2; kind++) begin
      for (int code = 0; code < 256; code++) begin
        automatic bit other_nan = kind == 1 && (code & 'h7F) > 'h7C && (code & 'h7F) != 'h7E;
        if (!other_nan && codes_seen[kind][code] == 0) begin
          errors++;
          $error("tb_fp8_narrow: %s code %h never produced", fp8_type(kind).name(), code);
        end
      end
    end
    if (partial_lines < 100) begin
      errors++;
      $error("tb_fp8_narrow: only %0d partial destination lines", partial_lines);
    end

    // streaming: one FP32 line taken every cycle
    if (steady_last - steady_first + 1 != steady_lines) begin
      errors++;
      $error("tb_fp8_narrow: %0d FP32 lines took %0d cycles while streaming", steady_lines,
             steady_last - steady_first + 1);
    end
    $display(
        "tb_fp8_narrow: %0d elements in %0d FP32 lines, %0d destination lines (%0d partial), %0d streaming lines in %0d cycles",
        elements, lines_in, lines_out, partial_lines, steady_lines, steady_last - steady_first + 1);
    if (errors == 0 && waiting.size() == 0) $display("TEST tb_fp8_narrow PASS");
    else $display("TEST tb_fp8_narrow FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST tb_fp8_narrow FAIL (timeout)");
    $finish;
  end

endmodule
