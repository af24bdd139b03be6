#!/usr/bin/env python3
"""Cross-check of the reference model's lane arithmetic and FP8 conversions against softfloatpy
and ml-dtypes."""

import argparse
import ctypes
import pathlib
import random
import subprocess
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

ROOT = pathlib.Path(__file__).resolve().parents[2]

DT_FP64, DT_FP32, DT_FP16, DT_BF16 = 0, 1, 2, 3
DT_INT32, DT_UINT32, DT_INT64, DT_UINT64 = 4, 5, 6, 7
DT_FP8_E4M3, DT_FP8_E5M2 = 8, 9
OP_SUM, OP_MIN, OP_MAX = 0, 1, 2
OP_BAND, OP_BOR, OP_BXOR, OP_LAND, OP_LOR, OP_LXOR = 3, 4, 5, 6, 7, 8
OP_MINLOC, OP_MAXLOC = 9, 10

# exponent bits, mantissa bits
FORMATS = {
    DT_FP64: ("fp64", 11, 52),
    DT_FP32: ("fp32", 8, 23),
    DT_FP16: ("fp16", 5, 10),
    DT_BF16: ("bf16", 8, 7),
}


def build_model(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "liberm_model.so"
    sources = [ROOT / "dv/model/erm_model.c"]
    subprocess.run(
        ["cc", "-std=c99", "-O2", "-shared", "-fPIC", "-I", str(ROOT / "include"),
         "-I", str(ROOT / "dv/model"), "-o", str(library)] + [str(s) for s in sources],
        check=True)
    model = ctypes.CDLL(str(library))
    model.erm_combine.argtypes = [ctypes.c_uint, ctypes.c_uint, ctypes.c_int, ctypes.c_char_p,
                                  ctypes.c_char_p, ctypes.c_char_p, ctypes.c_uint32]
    model.erm_combine.restype = None
    for name in ("erm_fp8_widen", "erm_fp8_narrow"):
        function = getattr(model, name)
        function.argtypes = [ctypes.c_uint, ctypes.c_uint32]
        function.restype = ctypes.c_uint32
    return model


class Format:
    def __init__(self, dtype):
        self.name, self.exp_bits, self.man_bits = FORMATS[dtype]
        self.dtype = dtype
        self.width = 1 + self.exp_bits + self.man_bits
        self.bytes = self.width // 8
        self.sign = 1 << (self.width - 1)
        self.exp_max = (1 << self.exp_bits) - 1
        self.man_mask = (1 << self.man_bits) - 1
        self.quiet = 1 << (self.man_bits - 1)

    def exponent(self, x):
        return (x >> self.man_bits) & self.exp_max

    def is_nan(self, x):
        return self.exponent(x) == self.exp_max and (x & self.man_mask) != 0

    def is_inf(self, x):
        return self.exponent(x) == self.exp_max and (x & self.man_mask) == 0

    def is_zero(self, x):
        return (x & ~self.sign) == 0

    def flush(self, x):
        return x & self.sign if self.exponent(x) == 0 else x

    def canonical_nan(self):
        return (self.exp_max << self.man_bits) | self.quiet

    def corners(self):
        values = [
            0, 1, 2, 3, self.man_mask, self.man_mask - 1, 1 << self.man_bits,
            (1 << self.man_bits) + 1, (self.exp_max - 1) << self.man_bits | self.man_mask,
            (self.exp_max - 1) << self.man_bits, self.exp_max << self.man_bits,
            self.exp_max << self.man_bits | 1, self.canonical_nan(),
            self.canonical_nan() | 1, self.exp_max << self.man_bits | self.man_mask,
            (self.exp_max >> 1) << self.man_bits, ((self.exp_max >> 1) << self.man_bits) | 1,
            ((self.exp_max >> 1) - 1) << self.man_bits | self.man_mask,
            (self.exp_max >> 1) + self.man_bits << self.man_bits,
            (self.exp_max >> 1) + self.man_bits + 1 << self.man_bits,
            (self.exp_max >> 1) - self.man_bits - 1 << self.man_bits,
        ]
        return sorted({v | s for v in values for s in (0, self.sign)})


# softfloatpy for the IEEE formats it has, ml-dtypes for BF16
class SoftFloat:
    TYPES = {DT_FP64: (sf.Float64, sf.f64_add, sf.f64_lt_quiet),
             DT_FP32: (sf.Float32, sf.f32_add, sf.f32_lt_quiet),
             DT_FP16: (sf.Float16, sf.f16_add, sf.f16_lt_quiet)}

    def __init__(self, fmt):
        self.fmt = fmt
        self.kind, self.add_fn, self.lt_fn = self.TYPES[fmt.dtype]

    def value(self, bits):
        return self.kind.from_bytes(bits.to_bytes(self.fmt.bytes, "big"))

    def add(self, a, b):
        return int.from_bytes(self.add_fn(self.value(a), self.value(b)).to_bytes(), "big")

    def less(self, a, b):
        return self.lt_fn(self.value(a), self.value(b))


class MlDtypes:
    def __init__(self, fmt):
        self.fmt = fmt

    @staticmethod
    def value(bits):
        return np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)

    def add(self, a, b):
        # a float64 sum of two bfloat16 values rounds once more, which is innocuous at 53 bits
        total = self.value(a).astype(np.float64) + self.value(b).astype(np.float64)
        with np.errstate(over="ignore"):
            return int(total.astype(ml_dtypes.bfloat16).view(np.uint16)[0])

    def less(self, a, b):
        return bool(self.value(a).astype(np.float64)[0] < self.value(b).astype(np.float64)[0])


def reference(fmt, lib, op, ftz, a, b):
    if fmt.is_nan(a):
        return a | fmt.quiet
    if fmt.is_nan(b):
        return b | fmt.quiet
    if ftz:
        a, b = fmt.flush(a), fmt.flush(b)
    if op == OP_SUM:
        if fmt.is_inf(a) and fmt.is_inf(b) and (a ^ b) & fmt.sign:
            return fmt.canonical_nan()
        result = lib.add(a, b)
        if ftz:
            result = fmt.flush(result)
        return result
    if fmt.is_zero(a) and fmt.is_zero(b) and a != b:
        negative, positive = (a, b) if a & fmt.sign else (b, a)
        return positive if op == OP_MAX else negative
    if op == OP_MIN:
        return b if lib.less(b, a) else a
    return b if lib.less(a, b) else a


def random_operands(fmt, rng, count):
    pairs = []
    for _ in range(count):
        mode = rng.randrange(4)
        a = rng.getrandbits(fmt.width)
        if mode == 0:
            b = rng.getrandbits(fmt.width)
        elif mode == 1:
            # nearby exponents, to exercise cancellation and ties
            b = (a & ~fmt.man_mask) ^ rng.getrandbits(fmt.man_bits) ^ (rng.getrandbits(1) * fmt.sign)
            b ^= rng.randrange(4) << fmt.man_bits
        elif mode == 2:
            # small values around the subnormal range
            a &= fmt.sign | (3 << fmt.man_bits) | fmt.man_mask
            b = rng.getrandbits(fmt.width) & (fmt.sign | (3 << fmt.man_bits) | fmt.man_mask)
        else:
            b = a ^ fmt.sign ^ rng.randrange(1 << min(8, fmt.man_bits))
        pairs.append((a & ((1 << fmt.width) - 1), b & ((1 << fmt.width) - 1)))
    return pairs


def model_lanes(model, fmt, op, ftz, pairs):
    left = b"".join(a.to_bytes(fmt.bytes, "little") for a, _ in pairs)
    right = b"".join(b.to_bytes(fmt.bytes, "little") for _, b in pairs)
    out = ctypes.create_string_buffer(len(left))
    model.erm_combine(fmt.dtype, op, ftz, left, right, out, len(left))
    raw = out.raw
    return [int.from_bytes(raw[i:i + fmt.bytes], "little") for i in range(0, len(raw), fmt.bytes)]


def check_float(model, dtype, rng, count):
    fmt = Format(dtype)
    lib = MlDtypes(fmt) if dtype == DT_BF16 else SoftFloat(fmt)
    corners = fmt.corners()
    pairs = [(a, b) for a in corners for b in corners] + random_operands(fmt, rng, count)
    failures = 0
    checked = 0
    for op in (OP_SUM, OP_MIN, OP_MAX):
        for ftz in (0, 1):
            seen = model_lanes(model, fmt, op, ftz, pairs)
            for (a, b), got in zip(pairs, seen):
                expected = reference(fmt, lib, op, ftz, a, b)
                checked += 1
                if got != expected:
                    failures += 1
                    if failures <= 10:
                        print(f"FAIL {fmt.name} op {op} ftz {ftz}: {a:#x}, {b:#x} "
                              f"seen {got:#x} expected {expected:#x}")
    print(f"{fmt.name}: {checked} lanes, {failures} mismatches")
    return checked, failures


def int_reference(dtype, op, a, b):
    bits = 64 if dtype in (DT_INT64, DT_UINT64) else 32
    mask = (1 << bits) - 1

    def signed(x):
        return x - (1 << bits) if dtype in (DT_INT32, DT_INT64) and x >> (bits - 1) else x

    results = {
        OP_SUM: (a + b) & mask,
        OP_MIN: b if signed(b) < signed(a) else a,
        OP_MAX: b if signed(b) > signed(a) else a,
        OP_BAND: a & b, OP_BOR: a | b, OP_BXOR: a ^ b,
        OP_LAND: int(bool(a) and bool(b)), OP_LOR: int(bool(a) or bool(b)),
        OP_LXOR: int(bool(a) != bool(b)),
    }
    return results[op]


def check_integer(model, rng, count):
    failures = 0
    checked = 0
    for dtype in (DT_INT32, DT_UINT32, DT_INT64, DT_UINT64):
        bits = 64 if dtype in (DT_INT64, DT_UINT64) else 32
        size = bits // 8
        edges = [0, 1, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1]
        pairs = [(a, b) for a in edges for b in edges]
        pairs += [(rng.getrandbits(bits) >> rng.randrange(bits), rng.getrandbits(bits))
                  for _ in range(count)]
        for op in range(OP_SUM, OP_LXOR + 1):
            left = b"".join(a.to_bytes(size, "little") for a, _ in pairs)
            right = b"".join(b.to_bytes(size, "little") for _, b in pairs)
            out = ctypes.create_string_buffer(len(left))
            model.erm_combine(dtype, op, 0, left, right, out, len(left))
            for i, (a, b) in enumerate(pairs):
                got = int.from_bytes(out.raw[i * size:(i + 1) * size], "little")
                checked += 1
                if got != int_reference(dtype, op, a, b):
                    failures += 1
                    if failures <= 10:
                        print(f"FAIL int dtype {dtype} op {op}: {a:#x}, {b:#x} seen {got:#x}")
    print(f"integer: {checked} lanes, {failures} mismatches")
    return checked, failures


# ml-dtypes type, largest finite value and the magnitude up to which narrowing rounds to it
FP8_TYPES = {
    DT_FP8_E4M3: ("e4m3", ml_dtypes.float8_e4m3fn, 448.0, 464.0),
    DT_FP8_E5M2: ("e5m2", ml_dtypes.float8_e5m2, 57344.0, 61440.0),
}


def fp32_bits(values):
    return [int(v) for v in np.asarray(values, dtype=np.float64).astype(np.float32).view(np.uint32)]


def narrow_cases(kind, largest, rng, count):
    """FP32 bit patterns around every FP8 value and boundary, then random ones."""
    finite = np.arange(256, dtype=np.uint8).view(kind).astype(np.float64)
    positive = np.unique(finite[np.isfinite(finite) & (finite >= 0)])
    middles = (positive[:-1] + positive[1:]) / 2
    anchors = fp32_bits(np.concatenate([positive, middles, [largest * 1.0625, largest * 1.125]]))
    cases = set()
    for bits in anchors:
        for delta in (-2, -1, 0, 1, 2):
            cases.add((bits + delta) & 0x7FFFFFFF)
    for exponent in range(256):
        for mantissa in (0, 1, 0x200000, 0x400000, 0x400001, 0x7FFFFF):
            cases.add(exponent << 23 | mantissa)
    cases.update([0x00000001, 0x007FFFFF, 0x7F800000, 0x7F800001, 0x7FC00000, 0x7FC12345,
                  0x7FFFFFFF, 0x7FA00000])
    cases = sorted(cases | {c | 0x80000000 for c in cases})
    top = int(fp32_bits([largest * 4])[0])
    for _ in range(count):
        if rng.randrange(2):
            cases.append(rng.getrandbits(32))
        else:
            cases.append(rng.getrandbits(1) << 31 | rng.randrange(0x30000000, top))
    return cases


def check_fp8(model, rng, count):
    """Widening bit for bit on every FP8 value, narrowing on edge cases and random FP32 values.

    Narrowing to E4M3 saturates a finite magnitude above 464 to 448, where ml-dtypes gives NaN.
    Those cases are counted apart and must show exactly that difference.
    """
    checked = failures = 0
    for dtype, (name, kind, largest, limit) in FP8_TYPES.items():
        fp8 = np.arange(256, dtype=np.uint8)
        widened = fp8.view(kind).astype(np.float32).view(np.uint32)
        for value, expected in zip(range(256), widened):
            got = model.erm_fp8_widen(dtype, value)
            checked += 1
            if got != int(expected):
                failures += 1
                print(f"FAIL widen {name} {value:#04x}: seen {got:#010x} expected {int(expected):#010x}")

        cases = narrow_cases(kind, largest, rng, count)
        values = np.array(cases, dtype=np.uint32).view(np.float32)
        with np.errstate(all="ignore"):
            reference = values.astype(kind).view(np.uint8)
        saturated = 0
        for bits, value, expected in zip(cases, values, reference):
            got = model.erm_fp8_narrow(dtype, bits)
            expected = int(expected)
            checked += 1
            if dtype == DT_FP8_E4M3 and np.isfinite(value) and abs(float(value)) > limit:
                saturated += 1
                if got != (bits >> 24 & 0x80 | 0x7E) or expected & 0x7F != 0x7F:
                    failures += 1
                    print(f"FAIL narrow {name} {bits:#010x}: seen {got:#04x}, "
                          f"ml-dtypes {expected:#04x}, expected saturation against NaN")
            elif got != expected:
                failures += 1
                if failures <= 10:
                    print(f"FAIL narrow {name} {bits:#010x}: seen {got:#04x} expected {expected:#04x}")
        print(f"{name}: 256 widened, {len(cases)} narrowed ({saturated} saturated where ml-dtypes "
              f"gives NaN)")
    return checked, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build/dv/model"))
    parser.add_argument("--count", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    model = build_model(pathlib.Path(args.build))
    rng = random.Random(args.seed)
    checked = failures = 0
    for dtype in (DT_FP64, DT_FP32, DT_FP16, DT_BF16):
        c, f = check_float(model, dtype, rng, args.count)
        checked += c
        failures += f
    c, f = check_integer(model, rng, args.count // 10)
    checked += c
    failures += f
    c, f = check_fp8(model, rng, args.count)
    checked += c
    failures += f
    print(f"{checked - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
