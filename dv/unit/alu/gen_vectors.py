#!/usr/bin/env python3
"""Writes reduction ALU test vectors computed with softfloatpy and ml_dtypes."""

import argparse
import random
import sys
from importlib import metadata
from pathlib import Path

import ml_dtypes
import numpy as np
import softfloatpy as sf

DTYPE = {"FP64": 0, "FP32": 1, "FP16": 2, "BF16": 3,
         "INT32": 4, "UINT32": 5, "INT64": 6, "UINT64": 7}
OP = {"SUM": 0, "MIN": 1, "MAX": 2, "BAND": 3, "BOR": 4, "BXOR": 5,
      "LAND": 6, "LOR": 7, "LXOR": 8, "MINLOC": 9, "MAXLOC": 10}

OUTPUT = Path("dv/tests/cases/alu/vectors.hex")
FLOAT_VECTORS = 128
INT_VECTORS = 64


class Format:
    """An IEEE binary format and the library that adds and orders it."""

    def __init__(self, name, exp_w, man_w):
        self.name = name
        self.exp_w = exp_w
        self.man_w = man_w
        self.width = 1 + exp_w + man_w
        self.exp_all = (1 << exp_w) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.quiet_bit = 1 << (man_w - 1)
        self.canonical_nan = (self.exp_all << man_w) | self.quiet_bit

    def exponent(self, bits):
        return (bits >> self.man_w) & self.exp_all

    def fraction(self, bits):
        return bits & ((1 << self.man_w) - 1)

    def is_nan(self, bits):
        return self.exponent(bits) == self.exp_all and self.fraction(bits) != 0

    def is_zero(self, bits):
        return bits & ~self.sign_bit == 0

    def flush(self, bits):
        return bits & self.sign_bit if self.exponent(bits) == 0 else bits

    # library arithmetic on raw bits
    def add(self, left, right):
        raise NotImplementedError

    def less(self, left, right):
        raise NotImplementedError


class SoftFloat(Format):
    def __init__(self, name, exp_w, man_w, cls, add, lt):
        super().__init__(name, exp_w, man_w)
        self.cls = cls
        self.add_fn = add
        self.lt_fn = lt
        self.nbytes = self.width // 8

    def value(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.nbytes, "big"))

    def add(self, left, right):
        result = self.add_fn(self.value(left), self.value(right))
        return int.from_bytes(result.to_bytes(), "big")

    def less(self, left, right):
        return bool(self.lt_fn(self.value(left), self.value(right)))


class BFloat16(Format):
    def __init__(self):
        super().__init__("BF16", 8, 7)

    @staticmethod
    def value(bits):
        return np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)

    def add(self, left, right):
        with np.errstate(all="ignore"):
            result = int((self.value(left) + self.value(right)).view(np.uint16)[0])
        # same sum through softfloat: an FP32 add of two BF16 values and one
        # rounding to BF16 must agree with ml_dtypes
        wide = sf.f32_add(sf.bf16_to_f32(sf.BFloat16.from_bytes(left.to_bytes(2, "big"))),
                          sf.bf16_to_f32(sf.BFloat16.from_bytes(right.to_bytes(2, "big"))))
        check = int.from_bytes(sf.f32_to_bf16(wide).to_bytes(), "big")
        if not self.is_nan(result):
            assert result == check, (hex(left), hex(right), hex(result), hex(check))
        return result

    def less(self, left, right):
        return bool(self.value(left).astype(np.float32)[0] < self.value(right).astype(np.float32)[0])


FORMATS = {
    "FP64": SoftFloat("FP64", 11, 52, sf.Float64, sf.f64_add, sf.f64_lt_quiet),
    "FP32": SoftFloat("FP32", 8, 23, sf.Float32, sf.f32_add, sf.f32_lt_quiet),
    "FP16": SoftFloat("FP16", 5, 10, sf.Float16, sf.f16_add, sf.f16_lt_quiet),
    "BF16": BFloat16(),
}


def float_sum(fmt, ftz, left, right):
    if fmt.is_nan(left):
        return left | fmt.quiet_bit
    if fmt.is_nan(right):
        return right | fmt.quiet_bit
    if ftz:
        left, right = fmt.flush(left), fmt.flush(right)
    result = fmt.add(left, right)
    # with no NaN operand only inf - inf makes a NaN
    if fmt.is_nan(result):
        return fmt.canonical_nan
    return fmt.flush(result) if ftz else result


def float_pick(fmt, ftz, pick_max, left, right):
    if fmt.is_nan(left):
        return left | fmt.quiet_bit
    if fmt.is_nan(right):
        return right | fmt.quiet_bit
    if ftz:
        left, right = fmt.flush(left), fmt.flush(right)
    # -0 orders below +0
    if fmt.is_zero(left) and fmt.is_zero(right):
        if pick_max:
            return left & right & fmt.sign_bit
        return (left | right) & fmt.sign_bit
    if pick_max:
        return right if fmt.less(left, right) else left
    return right if fmt.less(right, left) else left


def random_float(rng, fmt):
    sign = rng.getrandbits(1) << (fmt.width - 1)
    frac = rng.getrandbits(fmt.man_w)
    kind = rng.randrange(12)
    if kind == 0:
        return sign | frac                                  # subnormal
    if kind == 1:
        return sign | (fmt.exp_all << fmt.man_w) | frac     # NaN or inf
    if kind == 2:
        return sign | ((fmt.exp_all - 1) << fmt.man_w) | frac
    if kind == 3:
        return sign
    if kind == 4:
        return sign | rng.randrange(1, 4)
    if kind == 5:
        return sign | (rng.randrange(1, 4) << fmt.man_w) | frac
    return sign | (rng.randrange(1, fmt.exp_all) << fmt.man_w) | frac


def partner_float(rng, fmt, left):
    kind = rng.randrange(6)
    exponent = fmt.exponent(left)
    if kind == 0:
        return left ^ fmt.sign_bit
    if kind == 1:
        return (left ^ fmt.sign_bit) ^ rng.randrange(1, 8)
    if kind == 2:
        shifted = max(exponent - rng.randrange(fmt.man_w + 5), 0)
        return (rng.getrandbits(1) << (fmt.width - 1)) | (shifted << fmt.man_w) \
            | rng.getrandbits(fmt.man_w)
    if kind == 3:
        shifted = max(exponent - fmt.man_w - rng.randrange(1, 3), 1)
        return (rng.getrandbits(1) << (fmt.width - 1)) | (shifted << fmt.man_w)
    return random_float(rng, fmt)


def random_int(rng, bits):
    kind = rng.randrange(8)
    mask = (1 << bits) - 1
    if kind == 0:
        return 0
    if kind == 1:
        return mask
    if kind == 2:
        return 1 << (bits - 1)
    if kind == 3:
        return (1 << (bits - 1)) - 1
    if kind == 4:
        return rng.randrange(4)
    return rng.getrandbits(bits)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def int_result(dtype, op, left, right):
    bits = 64 if dtype in ("INT64", "UINT64") else 32
    mask = (1 << bits) - 1
    if dtype.startswith("INT"):
        left_order, right_order = signed(left, bits), signed(right, bits)
    else:
        left_order, right_order = left, right
    if op == "SUM":
        return (left + right) & mask
    if op == "MIN":
        return left if left_order <= right_order else right
    if op == "MAX":
        return left if left_order >= right_order else right
    if op == "BAND":
        return left & right
    if op == "BOR":
        return left | right
    if op == "BXOR":
        return left ^ right
    if op == "LAND":
        return int(left != 0 and right != 0)
    if op == "LOR":
        return int(left != 0 or right != 0)
    return int((left != 0) != (right != 0))


def pair_result(half, op, left, right):
    mask = (1 << half) - 1
    left_value, left_index = signed(left & mask, half), signed(left >> half, half)
    right_value, right_index = signed(right & mask, half), signed(right >> half, half)
    if left_value == right_value:
        return right if right_index < left_index else left
    if op == "MINLOC":
        return right if right_value < left_value else left
    return right if right_value > left_value else left


def random_pair(rng, half):
    return (random_int(rng, half) << half) | random_int(rng, half)


def line(dtype, op, ftz, left, right, expected):
    header = (DTYPE[dtype] << 12) | (OP[op] << 8) | (int(ftz) << 4)
    return f"{header:04x}{left:032x}{right:032x}{expected:032x}"


def generate(rng):
    lines = []
    for name, fmt in FORMATS.items():
        for op, ftz in (("SUM", 0), ("SUM", 1), ("MIN", 0), ("MAX", 0), ("MIN", 1), ("MAX", 1)):
            for _ in range(FLOAT_VECTORS):
                left = random_float(rng, fmt)
                right = partner_float(rng, fmt, left)
                if rng.getrandbits(1):
                    left, right = right, left
                if op == "SUM":
                    expected = float_sum(fmt, ftz, left, right)
                else:
                    expected = float_pick(fmt, ftz, op == "MAX", left, right)
                lines.append(line(name, op, ftz, left, right, expected))
    for dtype in ("INT32", "UINT32", "INT64", "UINT64"):
        bits = 64 if dtype in ("INT64", "UINT64") else 32
        for op in ("SUM", "MIN", "MAX", "BAND", "BOR", "BXOR", "LAND", "LOR", "LXOR"):
            for _ in range(INT_VECTORS):
                left = random_int(rng, bits)
                right = left if rng.randrange(6) == 0 else random_int(rng, bits)
                lines.append(line(dtype, op, 0, left, right, int_result(dtype, op, left, right)))
    for dtype, half in (("INT32", 32), ("INT64", 64)):
        for op in ("MINLOC", "MAXLOC"):
            for _ in range(INT_VECTORS):
                left = random_pair(rng, half)
                right = random_pair(rng, half)
                if rng.randrange(3) == 0:
                    right = (right >> half << half) | (left & ((1 << half) - 1))
                lines.append(line(dtype, op, 0, left, right, pair_result(half, op, left, right)))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", type=Path, default=OUTPUT)
    parser.add_argument("--check", action="store_true",
                        help="compare with the file instead of writing it")
    args = parser.parse_args()

    lines = generate(random.Random(args.seed))
    versions = ", ".join(f"{name} {metadata.version(name)}" for name in ("softfloatpy", "ml-dtypes"))
    header = [
        f"// Generated by dv/unit/alu/gen_vectors.py --seed {args.seed} ({versions})",
        "// dtype, op, ftz, reserved (16 bits), left, right, expected (128 bits each)",
    ]
    text = "\n".join(header + lines) + "\n"
    if args.check:
        if not args.output.exists() or args.output.read_text() != text:
            print(f"{args.output}: differs from a fresh run")
            return 1
        print(f"{args.output}: {len(lines)} vectors, unchanged")
        return 0
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(text)
    print(f"{args.output}: {len(lines)} vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main())
