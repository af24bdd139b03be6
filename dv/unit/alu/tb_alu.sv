// Reduction ALU unit test against the bit-level reference and stored vectors
module tb_alu;
  import erm_pkg::*;
  import tb_alu_model_pkg::*;

  localparam int unsigned RANDOM_LINES = 20000;
  localparam int unsigned VECTOR_W = 400;
  localparam int unsigned MAX_VECTORS = 16384;
  localparam string VECTOR_FILE = "dv/tests/cases/alu/vectors.hex";

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmb_alu_valid;
  erm_alu_ctl_t cmb_alu_ctl;
  line_t cmb_alu_left;
  line_t cmb_alu_right;
  erm_alu_tag_t cmb_alu_tag;
  logic alu_cmb_valid;
  line_t alu_cmb_result;
  erm_alu_tag_t alu_cmb_tag;

  always #1 clk = ~clk;

  erm_alu u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmb_alu_valid (cmb_alu_valid),
      .cmb_alu_ctl   (cmb_alu_ctl),
      .cmb_alu_left  (cmb_alu_left),
      .cmb_alu_right (cmb_alu_right),
      .cmb_alu_tag   (cmb_alu_tag),
      .alu_cmb_valid (alu_cmb_valid),
      .alu_cmb_result(alu_cmb_result),
      .alu_cmb_tag   (alu_cmb_tag)
  );

  // line offered to the driver, with an expected result when one is known
  typedef struct {
    erm_alu_ctl_t ctl;
    line_t left;
    line_t right;
    bit has_expected;
    line_t expected;
    string source;
  } stimulus_t;

  typedef struct {
    longint due;
    line_t result;
    erm_alu_tag_t tag;
    erm_alu_ctl_t ctl;
    line_t left;
    line_t right;
    string source;
  } expectation_t;

  stimulus_t pending[$];
  stimulus_t in_flight[$];
  expectation_t waiting[$];
  longint cycle = 0;
  int unsigned lines_checked = 0;
  int unsigned errors = 0;
  int unsigned model_errors = 0;
  int unsigned vectors_used = 0;
  int unsigned reported = 0;
  int unsigned random_lines;

  // coverage: lines per datatype and operation, float sum results by class
  localparam int unsigned CLASSES = 5;
  localparam string CLASS_NAME[CLASSES] = '{"zero", "subnormal", "normal", "infinity", "NaN"};
  int unsigned op_seen[8][11];
  int unsigned class_seen[8][CLASSES];
  int unsigned after_valid = 0;
  int unsigned after_gap = 0;
  logic last_valid = 1'b0;

  function automatic int float_class(format_t fmt, logic [63:0] value);
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    longint exponent = (value >> fmt.man_w) & exp_all;
    bit frac_set = (value & ((64'd1 << fmt.man_w) - 1)) != 0;
    if (exponent == 0) return frac_set ? 1 : 0;
    if (exponent == exp_all) return frac_set ? 4 : 3;
    return 2;
  endfunction

  function automatic void count_line(erm_alu_ctl_t ctl, line_t result);
    int bits;
    op_seen[ctl.dtype][ctl.op]++;
    if (ctl.op == OP_SUM && ctl.dtype inside {DT_FP64, DT_FP32, DT_FP16, DT_BF16}) begin
      bits = element_bits(ctl.dtype, ctl.op);
      for (int lane = 0; lane < DATA_W / bits; lane++) begin
        class_seen[ctl.dtype][float_class(format_of(ctl.dtype), 64'(result>>(lane*bits)))]++;
      end
    end
  endfunction

  function automatic void check_coverage();
    for (int dtype = 0; dtype < 8; dtype++) begin
      dtype_e dtype_name = dtype_e'(dtype);
      for (int op = 0; op < 11; op++) begin
        redop_e op_name = redop_e'(op);
        if (build_has(dtype_name, op_name) && op_seen[dtype][op] < 10) begin
          errors++;
          $error("tb_alu: only %0d lines of %s %s", op_seen[dtype][op], dtype_name.name(),
                 op_name.name());
        end
      end
      if (build_has(dtype_e'(dtype), OP_SUM) && dtype <= int'(DT_BF16)) begin
        for (int kind = 0; kind < CLASSES; kind++) begin
          if (class_seen[dtype][kind] < 10) begin
            errors++;
            $error("tb_alu: only %0d %s sums of %s", class_seen[dtype][kind], CLASS_NAME[kind],
                   dtype_name.name());
          end
        end
      end
    end
    if (after_valid < 1000 || after_gap < 1000) begin
      errors++;
      $error("tb_alu: %0d lines back to back, %0d after a gap", after_valid, after_gap);
    end
  endfunction

  function automatic bit build_has(dtype_e dtype, redop_e op);
    return model_supports(ERM_BUILD, dtype, op);
  endfunction

  function automatic string lane_diff(erm_alu_ctl_t ctl, line_t got, line_t want, line_t left,
                                      line_t right);
    int bits = element_bits(ctl.dtype, ctl.op);
    for (int lane = 0; lane < DATA_W / bits; lane++) begin
      element_t mask;
      element_t got_lane;
      element_t want_lane;
      mask = (bits == 128) ? '1 : (element_t'(1) << bits) - 1;
      got_lane = element_t'(got >> (lane * bits)) & mask;
      want_lane = element_t'(want >> (lane * bits)) & mask;
      if (got_lane != want_lane) begin
        return $sformatf(
            "lane %0d: %h op %h = %h, expected %h",
            lane,
            element_t'(left >> (lane * bits)) & mask,
            element_t'(right >> (lane * bits)) & mask,
            got_lane,
            want_lane
        );
      end
    end
    return "no lane differs";
  endfunction

  // monitor and scoreboard, both on sampled values
  always @(posedge clk) begin
    if (rst_n) begin
      if (cmb_alu_valid) begin
        expectation_t item;
        stimulus_t offered;
        offered = in_flight.pop_front();
        item.due = cycle + ALU_STAGES;
        item.result = model_line(ERM_BUILD, cmb_alu_ctl, cmb_alu_left, cmb_alu_right);
        item.tag = cmb_alu_tag;
        item.ctl = cmb_alu_ctl;
        item.left = cmb_alu_left;
        item.right = cmb_alu_right;
        item.source = offered.source;
        if (offered.has_expected && offered.expected != item.result) begin
          model_errors++;
          $error("tb_alu: model disagrees with %s (%s %s ftz %0d) %s", offered.source,
                 cmb_alu_ctl.dtype.name(), cmb_alu_ctl.op.name(), cmb_alu_ctl.ftz, lane_diff(
                 cmb_alu_ctl, item.result, offered.expected, cmb_alu_left, cmb_alu_right));
        end
        if (offered.has_expected) item.result = offered.expected;
        waiting.push_back(item);
        count_line(cmb_alu_ctl, item.result);
        if (last_valid) after_valid++;
        else after_gap++;
      end

      if (alu_cmb_valid) begin
        if (waiting.size() == 0 || waiting[0].due != cycle) begin
          errors++;
          $error("tb_alu: result at cycle %0d with none due", cycle);
        end else begin
          expectation_t item;
          item = waiting.pop_front();
          lines_checked++;
          if (alu_cmb_tag !== item.tag) begin
            errors++;
            $error("tb_alu: tag %h, expected %h", alu_cmb_tag, item.tag);
          end
          if (alu_cmb_result !== item.result) begin
            errors++;
            if (reported < 20) begin
              reported++;
              $error("tb_alu: %s %s %s ftz %0d, %s", item.source, item.ctl.dtype.name(),
                     item.ctl.op.name(), item.ctl.ftz, lane_diff(
                     item.ctl, alu_cmb_result, item.result, item.left, item.right));
            end
          end
        end
      end else if (waiting.size() != 0 && waiting[0].due == cycle) begin
        errors++;
        $error("tb_alu: result due at cycle %0d missing", cycle);
        void'(waiting.pop_front());
      end
      last_valid <= cmb_alu_valid;
      cycle++;
    end
  end

  // random operands with a bias to the corners of each format
  function automatic logic [63:0] random_float(format_t fmt, int kind);
    int width = 1 + fmt.exp_w + fmt.man_w;
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    logic [63:0] sign;
    logic [63:0] frac;
    logic [63:0] frac_mask;
    longint exponent;
    frac_mask = (64'd1 << fmt.man_w) - 1;
    sign = 64'($urandom_range(0, 1)) << (width - 1);
    frac = {$urandom, $urandom} & frac_mask;
    case (kind)
      0: exponent = 0;
      1: exponent = exp_all;
      2: exponent = exp_all - 1;
      3: exponent = $urandom_range(1, 3);
      4: exponent = (exp_all >> 1) + $urandom_range(0, 2) - 1;
      5: return sign;
      6: return sign | (64'(exp_all) << fmt.man_w);
      7: return sign | 64'($urandom_range(1, 3));
      default: exponent = $urandom_range(1, int'(exp_all - 1));
    endcase
    return sign | (64'(exponent) << fmt.man_w) | frac;
  endfunction

  // right operand, often related to the left one to reach cancellation,
  // ties and close exponents
  function automatic logic [63:0] related_float(format_t fmt, logic [63:0] left);
    int width = 1 + fmt.exp_w + fmt.man_w;
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    logic [63:0] sign_bit = 64'd1 << (width - 1);
    logic [63:0] sign = $urandom_range(0, 1) ? sign_bit : '0;
    logic [63:0] frac = {$urandom, $urandom} & ((64'd1 << fmt.man_w) - 1);
    longint exponent = (left >> fmt.man_w) & exp_all;
    longint shifted;
    int choice = $urandom_range(0, 5);
    case (choice)
      0: return left ^ sign_bit;
      1: return left ^ sign_bit ^ 64'($urandom_range(1, 7));
      2: begin
        shifted = exponent - longint'($urandom_range(0, fmt.man_w + 4));
        if (shifted < 0) shifted = 0;
        return sign | (64'(shifted) << fmt.man_w) | frac;
      end
      3: begin
        // exactly half or a quarter of an ulp of the left operand
        shifted = exponent - fmt.man_w - longint'($urandom_range(1, 2));
        if (shifted < 1) shifted = 1;
        return sign | (64'(shifted) << fmt.man_w);
      end
      4: return left;
      default: return random_float(fmt, $urandom_range(0, 12));
    endcase
  endfunction

  function automatic element_t random_int(int bits);
    element_t value;
    element_t mask = (bits >= 128) ? '1 : (element_t'(1) << bits) - 1;
    int choice = $urandom_range(0, 7);
    case (choice)
      0: value = '0;
      1: value = mask;
      2: value = element_t'(1) << (bits - 1);
      3: value = (element_t'(1) << (bits - 1)) - 1;
      4: value = element_t'($urandom_range(0, 3));
      default: value = {$urandom, $urandom, $urandom, $urandom};
    endcase
    return value & mask;
  endfunction

  function automatic stimulus_t random_line(bit supported_only);
    stimulus_t line;
    int bits;
    line.has_expected = 0;
    line.source = "random";
    line.ctl.ftz = $urandom_range(0, 1);
    forever begin
      line.ctl.dtype = dtype_e'($urandom_range(0, 7));
      line.ctl.op = redop_e'($urandom_range(0, 10));
      if (!supported_only || build_has(line.ctl.dtype, line.ctl.op)) break;
    end
    bits = element_bits(line.ctl.dtype, line.ctl.op);
    line.left = '0;
    line.right = '0;
    for (int lane = 0; lane < DATA_W / bits; lane++) begin
      element_t left;
      element_t right;
      if (line.ctl.dtype inside {DT_FP64, DT_FP32, DT_FP16, DT_BF16}) begin
        format_t fmt = format_of(line.ctl.dtype);
        left  = element_t'(random_float(fmt, $urandom_range(0, 12)));
        right = element_t'(related_float(fmt, left[63:0]));
        if ($urandom_range(0, 1)) begin
          element_t swap = left;
          left  = right;
          right = swap;
        end
      end else if (line.ctl.op inside {OP_MINLOC, OP_MAXLOC}) begin
        int half = bits / 2;
        element_t half_mask = (element_t'(1) << half) - 1;
        left  = (random_int(half) << half) | random_int(half);
        right = (random_int(half) << half) | random_int(half);
        if ($urandom_range(0, 2) == 0) right = (right & ~half_mask) | (left & half_mask);
        if ($urandom_range(0, 5) == 0) right = left;
      end else begin
        left  = random_int(bits);
        right = ($urandom_range(0, 5) == 0) ? left : random_int(bits);
      end
      line.left |= line_t'(left) << (lane * bits);
      line.right |= line_t'(right) << (lane * bits);
    end
    return line;
  endfunction

  // one directed case replicated into every lane
  function automatic stimulus_t directed(dtype_e dtype, redop_e op, bit ftz, element_t left,
                                         element_t right, element_t expected, string name);
    stimulus_t line;
    int bits = element_bits(dtype, op);
    line.ctl.dtype = dtype;
    line.ctl.op = op;
    line.ctl.ftz = ftz;
    line.left = '0;
    line.right = '0;
    line.expected = '0;
    for (int lane = 0; lane < DATA_W / bits; lane++) begin
      line.left |= line_t'(left) << (lane * bits);
      line.right |= line_t'(right) << (lane * bits);
      line.expected |= line_t'(expected) << (lane * bits);
    end
    line.has_expected = 1;
    line.source = name;
    return line;
  endfunction

  function automatic void add_directed(dtype_e dtype, redop_e op, bit ftz, element_t left,
                                       element_t right, element_t expected, string name);
    if (build_has(dtype, op))
      pending.push_back(directed(dtype, op, ftz, left, right, expected, name));
  endfunction

  task automatic queue_directed();
    // NaN order and quieting
    add_directed(DT_FP32, OP_SUM, 0, 'h7F800001, 'h7FC00002, 'h7FC00001, "left sNaN first");
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800000, 'hFF800005, 'hFFC00005, "right sNaN quieted");
    add_directed(DT_FP32, OP_SUM, 0, 'hFFC12345, 'h7F800000, 'hFFC12345, "NaN beats inf");
    add_directed(DT_FP32, OP_MIN, 0, 'h3F800000, 'h7F800003, 'h7FC00003, "min right NaN");
    add_directed(DT_FP32, OP_MAX, 0, 'h7FA00000, 'h7FC00001, 'h7FE00000, "max left NaN");
    add_directed(DT_FP64, OP_SUM, 0, 'h7FF0000000000001, 'h7FF8000000000002, 'h7FF8000000000001,
                 "FP64 left NaN");
    add_directed(DT_FP16, OP_SUM, 0, 'h3C00, 'hFC01, 'hFE01, "FP16 right NaN");
    add_directed(DT_BF16, OP_SUM, 0, 'h7F81, 'h7FC2, 'h7FC1, "BF16 left NaN");

    // infinities
    add_directed(DT_FP32, OP_SUM, 0, 'h7F800000, 'hFF800000, 'h7FC00000, "inf - inf");
    add_directed(DT_FP32, OP_SUM, 0, 'hFF800000, 'h7F800000, 'h7FC00000, "-inf + inf");
    add_directed(DT_FP64, OP_SUM, 0, 'hFFF0000000000000, 'h7FF0000000000000, 'h7FF8000000000000,
                 "FP64 inf - inf");
    add_directed(DT_FP16, OP_SUM, 0, 'h7C00, 'hFC00, 'h7E00, "FP16 inf - inf");
    add_directed(DT_BF16, OP_SUM, 0, 'hFF80, 'h7F80, 'h7FC0, "BF16 inf - inf");
    add_directed(DT_FP32, OP_SUM, 0, 'hFF800000, 'h7F7FFFFF, 'hFF800000, "-inf + max");

    // signed zeros
    add_directed(DT_FP32, OP_SUM, 0, 'h00000000, 'h00000000, 'h00000000, "+0 + +0");
    add_directed(DT_FP32, OP_SUM, 0, 'h80000000, 'h80000000, 'h80000000, "-0 + -0");
    add_directed(DT_FP32, OP_SUM, 0, 'h80000000, 'h00000000, 'h00000000, "-0 + +0");
    add_directed(DT_FP32, OP_SUM, 0, 'h00000000, 'h80000000, 'h00000000, "+0 + -0");
    add_directed(DT_FP32, OP_SUM, 0, 'hC0490FDB, 'h40490FDB, 'h00000000, "x - x");
    add_directed(DT_FP64, OP_SUM, 0, 'h8000000000000000, 'h8000000000000000, 'h8000000000000000,
                 "FP64 -0 + -0");
    add_directed(DT_FP16, OP_SUM, 0, 'h8001, 'h0001, 'h0000, "FP16 -sub + sub");
    add_directed(DT_FP32, OP_SUM, 0, 'h80000000, 'h3F800000, 'h3F800000, "-0 + 1");

    // min and max of zeros and equal values
    add_directed(DT_FP32, OP_MIN, 0, 'h00000000, 'h80000000, 'h80000000, "min(+0,-0)");
    add_directed(DT_FP32, OP_MIN, 0, 'h80000000, 'h00000000, 'h80000000, "min(-0,+0)");
    add_directed(DT_FP32, OP_MAX, 0, 'h80000000, 'h00000000, 'h00000000, "max(-0,+0)");
    add_directed(DT_FP32, OP_MAX, 0, 'h00000000, 'h80000000, 'h00000000, "max(+0,-0)");
    add_directed(DT_FP64, OP_MIN, 0, 'h0000000000000000, 'h8000000000000000, 'h8000000000000000,
                 "FP64 min(+0,-0)");
    add_directed(DT_BF16, OP_MAX, 0, 'h8000, 'h0000, 'h0000, "BF16 max(-0,+0)");
    add_directed(DT_FP32, OP_MIN, 0, 'hBF800000, 'h3F800000, 'hBF800000, "min(-1,1)");
    add_directed(DT_FP32, OP_MAX, 0, 'hFF800000, 'h7F800000, 'h7F800000, "max(-inf,inf)");
    add_directed(DT_FP32, OP_MIN, 1, 'h00000001, 'h80000000, 'h80000000, "min ftz sub vs -0");
    add_directed(DT_FP32, OP_MAX, 1, 'h00000005, 'h80000000, 'h00000000, "max ftz sub flushed");
    add_directed(DT_FP32, OP_MAX, 0, 'h00000005, 'h80000000, 'h00000005, "max sub vs -0");

    // subnormals with and without flush
    add_directed(DT_FP32, OP_SUM, 0, 'h00000001, 'h00000000, 'h00000001, "sub + 0");
    add_directed(DT_FP32, OP_SUM, 1, 'h00000001, 'h00000000, 'h00000000, "ftz sub + 0");
    add_directed(DT_FP32, OP_SUM, 1, 'h80000001, 'h00000000, 'h00000000, "ftz -sub + +0");
    add_directed(DT_FP32, OP_SUM, 1, 'h80000001, 'h80000000, 'h80000000, "ftz -sub + -0");
    add_directed(DT_FP32, OP_SUM, 0, 'h00400000, 'h00400000, 'h00800000, "sub + sub = normal");
    add_directed(DT_FP32, OP_SUM, 1, 'h00400000, 'h00400000, 'h00000000, "ftz sub inputs");
    add_directed(DT_FP32, OP_SUM, 0, 'h00800001, 'h80800000, 'h00000001, "cancel to sub");
    add_directed(DT_FP32, OP_SUM, 1, 'h00800001, 'h80800000, 'h00000000, "ftz result flushed");
    add_directed(DT_FP32, OP_SUM, 1, 'h80800001, 'h00800000, 'h80000000, "ftz keeps sign");
    add_directed(DT_FP64, OP_SUM, 0, 'h000FFFFFFFFFFFFF, 'h0000000000000001, 'h0010000000000000,
                 "FP64 sub to normal");
    add_directed(DT_FP16, OP_SUM, 0, 'h03FF, 'h0001, 'h0400, "FP16 sub to normal");
    add_directed(DT_BF16, OP_SUM, 0, 'h0001, 'h0001, 'h0002, "BF16 sub + sub");

    // rounding ties and overflow
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800000, 'h33800000, 'h3F800000, "tie to even down");
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800001, 'h33800000, 'h3F800002, "tie to even up");
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800000, 'h33800001, 'h3F800001, "above tie");
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800000, 'hB3800000, 'h3F7FFFFF, "below one exact");
    add_directed(DT_FP32, OP_SUM, 0, 'h3F800000, 'hB3000000, 'h3F800000, "quarter ulp down");
    add_directed(DT_FP32, OP_SUM, 0, 'h7F7FFFFF, 'h73000000, 'h7F800000, "overflow by tie");
    add_directed(DT_FP32, OP_SUM, 0, 'h7F7FFFFF, 'h72FFFFFF, 'h7F7FFFFF, "no overflow");
    add_directed(DT_FP32, OP_SUM, 0, 'h7F7FFFFF, 'h7F7FFFFF, 'h7F800000, "overflow");
    add_directed(DT_FP32, OP_SUM, 0, 'hFF7FFFFF, 'hFF7FFFFF, 'hFF800000, "negative overflow");
    add_directed(DT_FP64, OP_SUM, 0, 'h3FF0000000000000, 'h3CA0000000000000, 'h3FF0000000000000,
                 "FP64 tie down");
    add_directed(DT_FP64, OP_SUM, 0, 'h3FF0000000000001, 'h3CA0000000000000, 'h3FF0000000000002,
                 "FP64 tie up");
    add_directed(DT_FP64, OP_SUM, 0, 'h7FEFFFFFFFFFFFFF, 'h7FEFFFFFFFFFFFFF, 'h7FF0000000000000,
                 "FP64 overflow");
    add_directed(DT_FP16, OP_SUM, 0, 'h3C00, 'h1000, 'h3C00, "FP16 tie down");
    add_directed(DT_FP16, OP_SUM, 0, 'h3C01, 'h1000, 'h3C02, "FP16 tie up");
    add_directed(DT_FP16, OP_SUM, 0, 'h7BFF, 'h7BFF, 'h7C00, "FP16 overflow");
    add_directed(DT_FP16, OP_SUM, 0, 'h7BFF, 'h4BFF, 'h7BFF, "FP16 just below");
    add_directed(DT_FP16, OP_SUM, 0, 'h7BFF, 'h4C00, 'h7C00, "FP16 overflow by tie");
    add_directed(DT_BF16, OP_SUM, 0, 'h3F80, 'h3B80, 'h3F80, "BF16 tie down");
    add_directed(DT_BF16, OP_SUM, 0, 'h3F81, 'h3B80, 'h3F82, "BF16 tie up");
    add_directed(DT_BF16, OP_SUM, 0, 'h7F7F, 'h7F7F, 'h7F80, "BF16 overflow");
    add_directed(DT_FP32, OP_SUM, 0, 'h3FFFFFFF, 'h34000000, 'h40000000, "carry into exponent");

    // integers
    add_directed(DT_INT32, OP_SUM, 0, 'h7FFFFFFF, 'h00000001, 'h80000000, "INT32 wrap");
    add_directed(DT_UINT32, OP_SUM, 0, 'hFFFFFFFF, 'h00000001, 'h00000000, "UINT32 wrap");
    add_directed(DT_INT64, OP_SUM, 0, 'h7FFFFFFFFFFFFFFF, 'h1, 'h8000000000000000, "INT64 wrap");
    add_directed(DT_UINT64, OP_SUM, 0, 'hFFFFFFFFFFFFFFFF, 'h2, 'h1, "UINT64 wrap");
    add_directed(DT_UINT64, OP_SUM, 0, 'h00000000FFFFFFFF, 'h1, 'h0000000100000000, "UINT64 carry");
    add_directed(DT_INT32, OP_MIN, 0, 'hFFFFFFFF, 'h00000001, 'hFFFFFFFF, "INT32 min signed");
    add_directed(DT_UINT32, OP_MIN, 0, 'hFFFFFFFF, 'h00000001, 'h00000001, "UINT32 min");
    add_directed(DT_INT64, OP_MAX, 0, 'h8000000000000000, 'h7FFFFFFFFFFFFFFF, 'h7FFFFFFFFFFFFFFF,
                 "INT64 max signed");
    add_directed(DT_UINT64, OP_MAX, 0, 'h8000000000000000, 'h7FFFFFFFFFFFFFFF, 'h8000000000000000,
                 "UINT64 max");
    add_directed(DT_INT64, OP_MIN, 0, 'h00000001FFFFFFFF, 'h0000000200000000, 'h00000001FFFFFFFF,
                 "INT64 min low word unsigned");
    add_directed(DT_INT32, OP_LAND, 0, 'h00000100, 'h80000000, 'h1, "INT32 land");
    add_directed(DT_INT32, OP_LAND, 0, 'h00000100, 'h00000000, 'h0, "INT32 land zero");
    add_directed(DT_UINT64, OP_LOR, 0, 'h0, 'h0, 'h0, "UINT64 lor zero");
    add_directed(DT_UINT64, OP_LXOR, 0, 'h1000000000000000, 'h0, 'h1, "UINT64 lxor");
    add_directed(DT_INT64, OP_LXOR, 0, 'h1000000000000000, 'h1, 'h0, "INT64 lxor both");
    add_directed(DT_INT32, OP_BXOR, 0, 'hF0F0F0F0, 'hFF00FF00, 'h0FF00FF0, "INT32 bxor");

    // value and index pairs
    add_directed(DT_INT32, OP_MINLOC, 0, 'h00000005_00000007, 'h00000003_00000007,
                 'h00000003_00000007, "MINLOC tie smaller index");
    add_directed(DT_INT32, OP_MAXLOC, 0, 'h00000002_00000007, 'h00000009_00000007,
                 'h00000002_00000007, "MAXLOC tie keeps left");
    add_directed(DT_INT32, OP_MINLOC, 0, 'h00000001_FFFFFFFF, 'h00000000_00000001,
                 'h00000001_FFFFFFFF, "MINLOC signed value");
    add_directed(DT_INT32, OP_MAXLOC, 0, 'h00000001_FFFFFFFF, 'h00000000_00000001,
                 'h00000000_00000001, "MAXLOC signed value");
    add_directed(DT_INT32, OP_MINLOC, 0, 'h00000001_00000004, 'hFFFFFFFF_00000004,
                 'hFFFFFFFF_00000004, "MINLOC negative index");
    add_directed(DT_INT64, OP_MINLOC, 0, {64'd9, 64'hFFFFFFFFFFFFFFFE}, {64'd2, 64'hFFFFFFFFFFFFFFFE
                 }, {64'd2, 64'hFFFFFFFFFFFFFFFE}, "INT64 MINLOC tie");
    add_directed(DT_INT64, OP_MAXLOC, 0, {64'd1, 64'h8000000000000000}, {64'd0, 64'h7FFFFFFFFFFFFFFF
                 }, {64'd0, 64'h7FFFFFFFFFFFFFFF}, "INT64 MAXLOC signed");
    add_directed(DT_INT64, OP_MINLOC, 0, {64'd3, 64'h0000000100000000}, {64'd4, 64'h00000000FFFFFFFF
                 }, {64'd4, 64'h00000000FFFFFFFF}, "INT64 MINLOC low word");
  endtask

  // vectors from the softfloat and ml_dtypes generator, grouped by kind
  logic [VECTOR_W-1:0] vectors[MAX_VECTORS];

  task automatic queue_vectors();
    string path;
    int file;
    int count;
    int index;
    if (!$value$plusargs("vectors=%s", path)) path = VECTOR_FILE;
    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $error("tb_alu: cannot open %s, run from the repository root or give +vectors=", path);
      return;
    end
    $fclose(file);
    // all ones marks the end, as no datatype has code 15
    foreach (vectors[entry]) vectors[entry] = '1;
    $readmemh(path, vectors);
    count = 0;
    while (count < MAX_VECTORS && vectors[count] !== '1) count++;
    if (count == 0) begin
      errors++;
      $error("tb_alu: no vectors in %s", path);
    end
    index = 0;
    while (index < count) begin
      stimulus_t line;
      int bits;
      int lane;
      line.ctl.dtype = dtype_e'(vectors[index][399:396]);
      line.ctl.op = redop_e'(vectors[index][395:392]);
      line.ctl.ftz = vectors[index][388];
      bits = element_bits(line.ctl.dtype, line.ctl.op);
      line.left = '0;
      line.right = '0;
      line.expected = '0;
      line.has_expected = 1;
      line.source = $sformatf("vector %0d", index);
      lane = 0;
      while (lane < DATA_W / bits && index < count &&
             vectors[index][399:388] == {line.ctl.dtype, line.ctl.op, 3'b000, line.ctl.ftz}) begin
        line.left |= line_t'(vectors[index][383:256]) << (lane * bits);
        line.right |= line_t'(vectors[index][255:128]) << (lane * bits);
        line.expected |= line_t'(vectors[index][127:0]) << (lane * bits);
        lane++;
        index++;
      end
      // unused lanes repeat lane 0
      for (int rest = lane; rest < DATA_W / bits; rest++) begin
        line.left |= (line.left & ((line_t'(1) << bits) - 1)) << (rest * bits);
        line.right |= (line.right & ((line_t'(1) << bits) - 1)) << (rest * bits);
        line.expected |= (line.expected & ((line_t'(1) << bits) - 1)) << (rest * bits);
      end
      if (build_has(line.ctl.dtype, line.ctl.op)) begin
        pending.push_back(line);
        vectors_used += lane;
      end
    end
  endtask

  function automatic erm_alu_tag_t random_tag();
    logic [$bits(erm_alu_tag_t)-1:0] bits;
    for (int word = 0; word < $bits(erm_alu_tag_t); word += 32) begin
      bits = (bits << 32) | $bits(bits)'($urandom);
    end
    return erm_alu_tag_t'(bits);
  endfunction

  // driver: a line every cycle, with gaps, or alone
  task automatic drive(int gap_percent);
    while (pending.size() != 0) begin
      if ($urandom_range(0, 99) < gap_percent) begin
        cmb_alu_valid <= 1'b0;
        cmb_alu_ctl   <= erm_alu_ctl_t'(9'($urandom));
        cmb_alu_left  <= {(DATA_W / 32) {$urandom}};
        cmb_alu_right <= 'x;
        cmb_alu_tag   <= 'x;
      end else begin
        stimulus_t line;
        line = pending.pop_front();
        in_flight.push_back(line);
        cmb_alu_valid <= 1'b1;
        cmb_alu_ctl   <= line.ctl;
        cmb_alu_left  <= line.left;
        cmb_alu_right <= line.right;
        cmb_alu_tag   <= random_tag();
      end
      @(posedge clk);
    end
    cmb_alu_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic queue_random(int lines, int unsupported_percent);
    repeat (lines) pending.push_back(random_line($urandom_range(0, 99) >= unsupported_percent));
  endtask

  initial begin
    cmb_alu_valid = 1'b0;
    cmb_alu_ctl   = '0;
    cmb_alu_left  = '0;
    cmb_alu_right = '0;
    cmb_alu_tag   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    queue_directed();
    drive(0);
    queue_vectors();
    drive(0);
    if (!$value$plusargs("lines=%d", random_lines)) random_lines = RANDOM_LINES;
    queue_random(random_lines / 2, 5);
    drive(0);
    queue_random(random_lines / 2, 5);
    drive(40);
    queue_random(50, 20);
    drive(90);

    repeat (ALU_STAGES + 2) @(posedge clk);
    if (waiting.size() != 0 || in_flight.size() != 0) begin
      errors++;
      $error("tb_alu: %0d results never came", waiting.size() + in_flight.size());
    end
    check_coverage();
    if (errors == 0 && model_errors == 0 && vectors_used == 0) begin
      errors++;
      $error("tb_alu: no stored vector was checked");
    end
    $display(
        "tb_alu: %s build, %0d lines checked, %0d stored vectors, %0d errors, %0d model errors",
        ERM_BUILD.name(), lines_checked, vectors_used, errors, model_errors);
    $finish;
  end

endmodule
