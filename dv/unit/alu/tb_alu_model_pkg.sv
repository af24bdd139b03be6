// Bit-level reference for the reduction ALU, exact sums rounded once
package tb_alu_model_pkg;
  import erm_pkg::*;

  // An FP64 sum needs 2,046 bits of exponent span plus the significand, so
  // the sums are formed exactly in integers of this width.
  localparam int unsigned WIDE_W = 2112;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [127:0] element_t;

  typedef struct {
    int exp_w;
    int man_w;
  } format_t;

  localparam format_t FMT_FP64 = '{exp_w: 11, man_w: 52};
  localparam format_t FMT_FP32 = '{exp_w: 8, man_w: 23};
  localparam format_t FMT_FP16 = '{exp_w: 5, man_w: 10};
  localparam format_t FMT_BF16 = '{exp_w: 8, man_w: 7};

  // datatypes and operations of each build
  function automatic bit model_supports(erm_build_e build, dtype_e dtype, redop_e op);
    bit is_float;
    bit is_int;
    bit dtype_ok;
    is_float = dtype inside {DT_FP64, DT_FP32, DT_FP16, DT_BF16};
    is_int   = dtype inside {DT_INT32, DT_UINT32, DT_INT64, DT_UINT64};
    if (build == ERM_BUILD_AI) dtype_ok = dtype inside {DT_FP32, DT_FP16, DT_BF16};
    else dtype_ok = dtype inside {DT_FP64, DT_FP32, DT_INT32, DT_UINT32, DT_INT64, DT_UINT64};
    if (!dtype_ok) return 0;
    if (op inside {OP_SUM, OP_MIN, OP_MAX}) return is_float || is_int;
    if (op inside {OP_BAND, OP_BOR, OP_BXOR, OP_LAND, OP_LOR, OP_LXOR}) return is_int;
    if (op inside {OP_MINLOC, OP_MAXLOC}) return dtype inside {DT_INT32, DT_INT64};
    return 0;
  endfunction

  function automatic format_t format_of(dtype_e dtype);
    case (dtype)
      DT_FP64: return FMT_FP64;
      DT_FP16: return FMT_FP16;
      DT_BF16: return FMT_BF16;
      default: return FMT_FP32;
    endcase
  endfunction

  // bits of one element of the datatype and operation
  function automatic int element_bits(dtype_e dtype, redop_e op);
    case (dtype)
      DT_FP64, DT_UINT64: return 64;
      DT_INT64: return (op inside {OP_MINLOC, OP_MAXLOC}) ? 128 : 64;
      DT_INT32: return (op inside {OP_MINLOC, OP_MAXLOC}) ? 64 : 32;
      DT_FP16, DT_BF16: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic int msb_index(wide_t value);
    int index = 0;
    for (int step = 2048; step >= 1; step = step / 2) begin
      if (index + step < WIDE_W && (value >> (index + step)) != '0) index += step;
    end
    return index;
  endfunction

  function automatic logic [63:0] pack(format_t fmt, bit sign, longint exponent, wide_t fraction);
    logic [63:0] frac_mask;
    frac_mask = (64'd1 << fmt.man_w) - 1;
    return (64'(sign) << (fmt.exp_w + fmt.man_w)) | (64'(exponent) << fmt.man_w) |
        (64'(fraction) & frac_mask);
  endfunction

  function automatic bit is_nan(format_t fmt, logic [63:0] value);
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    return ((value >> fmt.man_w) & exp_all) == exp_all && (value & ((64'd1 << fmt.man_w) - 1)) != 0;
  endfunction

  function automatic bit is_inf(format_t fmt, logic [63:0] value);
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    return ((value >> fmt.man_w) & exp_all) == exp_all && (value & ((64'd1 << fmt.man_w) - 1)) == 0;
  endfunction

  function automatic logic [63:0] quieted(format_t fmt, logic [63:0] value);
    return value | (64'd1 << (fmt.man_w - 1));
  endfunction

  // subnormal to zero of the same sign
  function automatic logic [63:0] flushed(format_t fmt, logic [63:0] value);
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    if (((value >> fmt.man_w) & exp_all) == 0) return value & (64'd1 << (fmt.exp_w + fmt.man_w));
    return value;
  endfunction

  function automatic logic [63:0] float_sum(format_t fmt, bit ftz, logic [63:0] left,
                                            logic [63:0] right);
    int width = 1 + fmt.exp_w + fmt.man_w;
    longint exp_all = (longint'(1) << fmt.exp_w) - 1;
    bit sign[2];
    longint scale[2];
    wide_t value[2];
    logic [63:0] operand[2];
    longint low_scale;
    wide_t total;
    bit total_sign;
    int top;
    longint biased;
    int drop;
    wide_t kept;
    wide_t rest;
    wide_t half;
    logic [63:0] result;

    if (is_nan(fmt, left)) return quieted(fmt, left);
    if (is_nan(fmt, right)) return quieted(fmt, right);
    if (is_inf(fmt, left) && is_inf(fmt, right) && left[width-1] != right[width-1]) begin
      return pack(fmt, 0, exp_all, wide_t'(1) << (fmt.man_w - 1));
    end
    if (is_inf(fmt, left)) return left;
    if (is_inf(fmt, right)) return right;

    // exact operands: value * 2^(scale - bias - man_w)
    operand[0] = ftz ? flushed(fmt, left) : left;
    operand[1] = ftz ? flushed(fmt, right) : right;
    for (int side = 0; side < 2; side++) begin
      longint exponent;
      sign[side] = operand[side][width-1];
      exponent = (operand[side] >> fmt.man_w) & exp_all;
      value[side] = wide_t'(operand[side] & ((64'd1 << fmt.man_w) - 1));
      if (exponent == 0) begin
        scale[side] = 1;
      end else begin
        scale[side] = exponent;
        value[side] |= wide_t'(1) << fmt.man_w;
      end
    end
    low_scale = (scale[0] < scale[1]) ? scale[0] : scale[1];
    value[0]  = value[0] << (scale[0] - low_scale);
    value[1]  = value[1] << (scale[1] - low_scale);

    if (sign[0] == sign[1]) begin
      total = value[0] + value[1];
      total_sign = sign[0];
    end else if (value[0] > value[1]) begin
      total = value[0] - value[1];
      total_sign = sign[0];
    end else begin
      total = value[1] - value[0];
      total_sign = sign[1];
    end

    if (total == '0) begin
      return pack(fmt, (sign[0] == sign[1]) ? sign[0] : 1'b0, 0, '0);
    end

    top = msb_index(total);
    biased = top + low_scale - fmt.man_w;
    if (biased < 1) begin
      // below the normal range the sum is exact
      result = pack(fmt, total_sign, 0, total << (low_scale - 1));
    end else begin
      drop = top - fmt.man_w;
      if (drop <= 0) begin
        kept = total << (-drop);
      end else begin
        kept = total >> drop;
        rest = total & ((wide_t'(1) << drop) - 1);
        half = wide_t'(1) << (drop - 1);
        if (rest > half || (rest == half && kept[0])) kept = kept + 1;
        if ((kept >> (fmt.man_w + 1)) != '0) begin
          kept = kept >> 1;
          biased++;
        end
      end
      if (biased >= exp_all) result = pack(fmt, total_sign, exp_all, '0);
      else result = pack(fmt, total_sign, biased, kept);
    end

    if (ftz) result = flushed(fmt, result);
    return result;
  endfunction

  // order key: unsigned compare of keys is the numeric order, -0 below +0
  function automatic logic [63:0] order_key(format_t fmt, logic [63:0] value);
    int width = 1 + fmt.exp_w + fmt.man_w;
    logic [63:0] mask;
    mask = (width == 64) ? '1 : (64'd1 << width) - 1;
    if (value[width-1]) return ~value & mask;
    return value | (64'd1 << (width - 1));
  endfunction

  function automatic logic [63:0] float_pick(format_t fmt, bit ftz, bit pick_max, logic [63:0] left,
                                             logic [63:0] right);
    logic [63:0] left_value;
    logic [63:0] right_value;
    logic [63:0] left_key;
    logic [63:0] right_key;
    if (is_nan(fmt, left)) return quieted(fmt, left);
    if (is_nan(fmt, right)) return quieted(fmt, right);
    left_value = ftz ? flushed(fmt, left) : left;
    right_value = ftz ? flushed(fmt, right) : right;
    left_key = order_key(fmt, left_value);
    right_key = order_key(fmt, right_value);
    if (pick_max) return (right_key > left_key) ? right_value : left_value;
    return (right_key < left_key) ? right_value : left_value;
  endfunction

  function automatic element_t int_element(dtype_e dtype, redop_e op, element_t left,
                                           element_t right);
    bit is_signed = dtype inside {DT_INT32, DT_INT64};
    int bits = element_bits(dtype, op);
    element_t mask;
    bit left_set;
    bit right_set;
    bit left_less;
    mask = (bits == 128) ? '1 : (element_t'(1) << bits) - 1;
    left_set = (left & mask) != 0;
    right_set = (right & mask) != 0;
    if (bits == 32) begin
      left_less = is_signed ? $signed(left[31:0]) < $signed(right[31:0]) : left[31:0] < right[31:0];
    end else begin
      left_less = is_signed ? $signed(left[63:0]) < $signed(right[63:0]) : left[63:0] < right[63:0];
    end
    case (op)
      OP_SUM:  return (left + right) & mask;
      OP_MIN:  return left_less ? left : right;
      OP_MAX:  return left_less ? right : left;
      OP_BAND: return left & right;
      OP_BOR:  return left | right;
      OP_BXOR: return left ^ right;
      OP_LAND: return element_t'(left_set && right_set);
      OP_LOR:  return element_t'(left_set || right_set);
      OP_LXOR: return element_t'(left_set != right_set);
      OP_MINLOC, OP_MAXLOC: begin
        longint left_value;
        longint right_value;
        longint left_index;
        longint right_index;
        bit take_right;
        if (bits == 64) begin
          left_value  = longint'($signed(left[31:0]));
          right_value = longint'($signed(right[31:0]));
          left_index  = longint'($signed(left[63:32]));
          right_index = longint'($signed(right[63:32]));
        end else begin
          left_value  = $signed(left[63:0]);
          right_value = $signed(right[63:0]);
          left_index  = $signed(left[127:64]);
          right_index = $signed(right[127:64]);
        end
        if (left_value == right_value) take_right = right_index < left_index;
        else if (op == OP_MINLOC) take_right = right_value < left_value;
        else take_right = right_value > left_value;
        return take_right ? right : left;
      end
      default: return '0;
    endcase
  endfunction

  // one element, both operands in the low bits
  function automatic element_t model_element(dtype_e dtype, redop_e op, bit ftz, element_t left,
                                             element_t right);
    format_t fmt;
    if (dtype inside {DT_FP64, DT_FP32, DT_FP16, DT_BF16}) begin
      fmt = format_of(dtype);
      if (op == OP_SUM) return element_t'(float_sum(fmt, ftz, left[63:0], right[63:0]));
      return element_t'(float_pick(fmt, ftz, op == OP_MAX, left[63:0], right[63:0]));
    end
    return int_element(dtype, op, left, right);
  endfunction

  function automatic line_t model_line(erm_build_e build, erm_alu_ctl_t ctl, line_t left,
                                       line_t right);
    line_t result = '0;
    int bits;
    element_t mask;
    if (!model_supports(build, ctl.dtype, ctl.op)) return '0;
    bits = element_bits(ctl.dtype, ctl.op);
    mask = (bits == 128) ? '1 : (element_t'(1) << bits) - 1;
    for (int lane = 0; lane < DATA_W / bits; lane++) begin
      element_t value;
      value = model_element(
          ctl.dtype,
          ctl.op,
          ctl.ftz,
          element_t'(left >> (lane * bits)) & mask,
          element_t'(right >> (lane * bits)) & mask
      );
      result |= line_t'(value & mask) << (lane * bits);
    end
    return result;
  endfunction

endpackage
