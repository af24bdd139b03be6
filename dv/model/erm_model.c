/* Erromango reference model */
#include "erm_model.h"

#include <stdlib.h>
#include <string.h>

/* floating-point lanes, bit level */

struct fp_format {
    unsigned exp_bits;
    unsigned man_bits;
};

static const struct fp_format fp64_format = {11, 52};
static const struct fp_format fp32_format = {8, 23};
static const struct fp_format fp16_format = {5, 10};
static const struct fp_format bf16_format = {8, 7};

/* Extra bits below the mantissa while adding: round bit plus a wide sticky field. */
#define FP_EXTRA_BITS 8u

static const struct fp_format *fp_format_of(unsigned dtype)
{
    switch (dtype) {
    case ERM_DT_FP64: return &fp64_format;
    case ERM_DT_FP32: return &fp32_format;
    case ERM_DT_FP16: return &fp16_format;
    case ERM_DT_BF16: return &bf16_format;
    default: return NULL;
    }
}

static uint64_t fp_sign_bit(const struct fp_format *f) { return 1ull << (f->exp_bits + f->man_bits); }
static uint64_t fp_exp_max(const struct fp_format *f) { return (1ull << f->exp_bits) - 1u; }
static uint64_t fp_man_mask(const struct fp_format *f) { return (1ull << f->man_bits) - 1u; }
static uint64_t fp_exp(const struct fp_format *f, uint64_t x) { return (x >> f->man_bits) & fp_exp_max(f); }
static uint64_t fp_quiet_bit(const struct fp_format *f) { return 1ull << (f->man_bits - 1u); }

static int fp_is_nan(const struct fp_format *f, uint64_t x)
{
    return fp_exp(f, x) == fp_exp_max(f) && (x & fp_man_mask(f)) != 0;
}

static uint64_t fp_flush(const struct fp_format *f, uint64_t x)
{
    if (fp_exp(f, x) == 0)
        return x & fp_sign_bit(f);
    return x;
}

static uint64_t shift_right_jam(uint64_t x, unsigned shift)
{
    if (shift == 0)
        return x;
    if (shift >= 63)
        return x != 0;
    return (x >> shift) | ((x & ((1ull << shift) - 1u)) != 0);
}

static uint64_t fp_add_format(const struct fp_format *f, uint64_t a, uint64_t b, int ftz)
{
    const uint64_t sign_bit = fp_sign_bit(f);
    const uint64_t exp_max = fp_exp_max(f);
    const uint64_t man_mask = fp_man_mask(f);
    const uint64_t implicit = 1ull << (f->man_bits + FP_EXTRA_BITS);
    const uint64_t half = 1ull << (FP_EXTRA_BITS - 1u);
    uint64_t ea, eb, ma, mb, sum, round_bits, exp_field, result;
    int sa, sb;
    unsigned distance;

    /* NaN, left operand first */
    if (fp_is_nan(f, a))
        return a | fp_quiet_bit(f);
    if (fp_is_nan(f, b))
        return b | fp_quiet_bit(f);

    if (ftz) {
        a = fp_flush(f, a);
        b = fp_flush(f, b);
    }

    sa = (a & sign_bit) != 0;
    sb = (b & sign_bit) != 0;
    ea = fp_exp(f, a);
    eb = fp_exp(f, b);

    /* infinities */
    if (ea == exp_max) {
        if (eb == exp_max && sa != sb)
            return (exp_max << f->man_bits) | fp_quiet_bit(f);
        return a;
    }
    if (eb == exp_max)
        return b;

    /* zeros */
    if ((a & ~sign_bit) == 0 && (b & ~sign_bit) == 0)
        return (sa && sb) ? sign_bit : 0;
    if ((a & ~sign_bit) == 0)
        return b;
    if ((b & ~sign_bit) == 0)
        return a;

    /* significands with the hidden bit, subnormals at exponent 1 */
    ma = (a & man_mask) | (ea ? (1ull << f->man_bits) : 0);
    mb = (b & man_mask) | (eb ? (1ull << f->man_bits) : 0);
    if (ea == 0)
        ea = 1;
    if (eb == 0)
        eb = 1;
    ma <<= FP_EXTRA_BITS;
    mb <<= FP_EXTRA_BITS;

    /* larger magnitude in a */
    if (eb > ea || (eb == ea && mb > ma)) {
        uint64_t t;
        int s;
        t = ea; ea = eb; eb = t;
        t = ma; ma = mb; mb = t;
        s = sa; sa = sb; sb = s;
    }
    distance = (unsigned)(ea - eb);
    mb = shift_right_jam(mb, distance);

    sum = (sa == sb) ? ma + mb : ma - mb;
    if (sum == 0)
        return 0;

    /* normalise */
    if (sum >= (implicit << 1)) {
        sum = shift_right_jam(sum, 1);
        ea++;
    }
    while (sum < implicit && ea > 1) {
        sum <<= 1;
        ea--;
    }

    /* round to nearest even */
    round_bits = sum & ((1ull << FP_EXTRA_BITS) - 1u);
    sum >>= FP_EXTRA_BITS;
    if (round_bits > half || (round_bits == half && (sum & 1u)))
        sum++;
    if (sum >= (1ull << (f->man_bits + 1u))) {
        sum >>= 1;
        ea++;
    }

    if (ea >= exp_max)
        return (sa ? sign_bit : 0) | (exp_max << f->man_bits);

    exp_field = (sum >> f->man_bits) ? ea : 0;
    result = (sa ? sign_bit : 0) | (exp_field << f->man_bits) | (sum & man_mask);
    if (ftz && exp_field == 0)
        result &= sign_bit;
    return result;
}

static uint64_t fp_minmax_format(const struct fp_format *f, uint64_t a, uint64_t b, int ftz,
                                 int is_max)
{
    const uint64_t sign_bit = fp_sign_bit(f);
    int64_t key_a, key_b;

    if (fp_is_nan(f, a))
        return a | fp_quiet_bit(f);
    if (fp_is_nan(f, b))
        return b | fp_quiet_bit(f);

    if (ftz) {
        a = fp_flush(f, a);
        b = fp_flush(f, b);
    }

    /* zeros of opposite sign: min is -0, max is +0 */
    if ((a & ~sign_bit) == 0 && (b & ~sign_bit) == 0 && a != b) {
        if (is_max)
            return (a & sign_bit) ? b : a;
        return (a & sign_bit) ? a : b;
    }

    key_a = (int64_t)(a & ~sign_bit);
    key_b = (int64_t)(b & ~sign_bit);
    if (a & sign_bit)
        key_a = -key_a;
    if (b & sign_bit)
        key_b = -key_b;
    if (is_max)
        return key_b > key_a ? b : a;
    return key_b < key_a ? b : a;
}

uint64_t erm_fp_add(unsigned dtype, uint64_t a, uint64_t b, int ftz)
{
    const struct fp_format *f = fp_format_of(dtype);

    if (!f)
        return 0;
    return fp_add_format(f, a, b, ftz);
}

uint64_t erm_fp_minmax(unsigned dtype, uint64_t a, uint64_t b, int ftz, int is_max)
{
    const struct fp_format *f = fp_format_of(dtype);

    if (!f)
        return 0;
    return fp_minmax_format(f, a, b, ftz, is_max);
}

/* FP8 lanes */

struct fp8_format {
    unsigned man_bits;
    unsigned exp_max;
    int      bias;
    int      has_inf;
    uint32_t nan;       /* the NaN that narrowing gives, sign clear */
    uint32_t overflow;  /* the result beyond the largest finite value */
};

static const struct fp8_format e4m3_format = {3, 15, 7, 0, 0x7Fu, 0x7Eu};
static const struct fp8_format e5m2_format = {2, 31, 15, 1, 0x7Eu, 0x7Cu};

#define FP32_QUIET_NAN 0x7FC00000u

int erm_dtype_is_fp8(unsigned dtype)
{
    return dtype == ERM_DT_FP8_E4M3 || dtype == ERM_DT_FP8_E5M2;
}

static const struct fp8_format *fp8_format_of(unsigned dtype)
{
    return dtype == ERM_DT_FP8_E5M2 ? &e5m2_format : &e4m3_format;
}

uint32_t erm_fp8_widen(unsigned dtype, uint32_t bits)
{
    const struct fp8_format *f = fp8_format_of(dtype);
    uint32_t sign = (bits & 0x80u) << 24;
    uint32_t exponent = (bits >> f->man_bits) & f->exp_max;
    uint32_t mantissa = bits & ((1u << f->man_bits) - 1u);
    int scale;

    /* E4M3 spends only S.1111.111 on NaN, E5M2 its whole top exponent */
    if (exponent == f->exp_max && (f->has_inf || mantissa == (1u << f->man_bits) - 1u)) {
        if (f->has_inf && mantissa == 0)
            return sign | 0x7F800000u;
        return sign | FP32_QUIET_NAN;
    }
    if (exponent == 0 && mantissa == 0)
        return sign;

    /* subnormals become FP32 normals */
    scale = (int)exponent - f->bias;
    if (exponent == 0) {
        scale = 1 - f->bias;
        while (!(mantissa & (1u << f->man_bits))) {
            mantissa <<= 1;
            scale--;
        }
        mantissa &= (1u << f->man_bits) - 1u;
    }
    return sign | ((uint32_t)(scale + 127) << 23) | (mantissa << (23u - f->man_bits));
}

uint32_t erm_fp8_narrow(unsigned dtype, uint32_t bits)
{
    const struct fp8_format *f = fp8_format_of(dtype);
    uint32_t sign = (bits >> 24) & 0x80u;
    uint32_t exponent = (bits >> 23) & 0xFFu;
    uint64_t significand = (bits & 0x7FFFFFu) | 0x800000u;
    int scale = (int)exponent - 127;
    int kept_scale = scale;
    unsigned shift;
    uint64_t kept, rest, half;
    uint32_t result;

    if (exponent == 0xFFu) {
        if ((bits & 0x7FFFFFu) == 0 && f->has_inf)
            return sign | f->overflow;
        return sign | f->nan;
    }

    /* FP32 subnormals lie far below half the smallest FP8 subnormal */
    if (exponent == 0)
        return sign;

    /* below the normal range the kept bits are the subnormal mantissa */
    if (kept_scale < 1 - f->bias)
        kept_scale = 1 - f->bias;
    shift = 23u - f->man_bits + (unsigned)(kept_scale - scale);
    if (shift > 40u)
        shift = 40u;
    kept = significand >> shift;
    rest = significand & ((1ull << shift) - 1u);
    half = 1ull << (shift - 1u);
    if (rest > half || (rest == half && (kept & 1u)))
        kept++;

    /* a carry out of the mantissa moves into the exponent field by itself */
    result = (uint32_t)(((uint64_t)(kept_scale + f->bias - 1) << f->man_bits) + kept);
    if (result >= f->overflow + (f->has_inf ? 0u : 1u))
        result = f->overflow;
    return sign | result;
}

/* element sizes and build support */

static unsigned dtype_bytes(unsigned dtype)
{
    switch (dtype) {
    case ERM_DT_FP64:
    case ERM_DT_INT64:
    case ERM_DT_UINT64: return 8;
    case ERM_DT_FP32:
    case ERM_DT_INT32:
    case ERM_DT_UINT32: return 4;
    case ERM_DT_FP16:
    case ERM_DT_BF16: return 2;
    case ERM_DT_FP8_E4M3:
    case ERM_DT_FP8_E5M2: return 1;
    default: return 0;
    }
}

static int dtype_is_int(unsigned dtype)
{
    return dtype == ERM_DT_INT32 || dtype == ERM_DT_UINT32 || dtype == ERM_DT_INT64 ||
           dtype == ERM_DT_UINT64;
}

unsigned erm_elem_bytes(unsigned dtype, unsigned op)
{
    unsigned size = dtype_bytes(dtype);

    switch (op) {
    case ERM_OP_SUM:
    case ERM_OP_MIN:
    case ERM_OP_MAX: return size;
    case ERM_OP_BAND:
    case ERM_OP_BOR:
    case ERM_OP_BXOR:
    case ERM_OP_LAND:
    case ERM_OP_LOR:
    case ERM_OP_LXOR: return dtype_is_int(dtype) ? size : 0;
    case ERM_OP_MINLOC:
    case ERM_OP_MAXLOC:
        if (dtype == ERM_DT_INT32)
            return 8;
        if (dtype == ERM_DT_INT64)
            return 16;
        return 0;
    default: return 0;
    }
}

int erm_supported(int ai_build, unsigned dtype, unsigned op)
{
    int dtype_ok;

    if (ai_build)
        dtype_ok = dtype == ERM_DT_FP32 || dtype == ERM_DT_FP16 || dtype == ERM_DT_BF16 ||
                   (ai_build == ERM_MODEL_AI_FP8 && erm_dtype_is_fp8(dtype));
    else
        dtype_ok = dtype == ERM_DT_FP64 || dtype == ERM_DT_FP32 || dtype_is_int(dtype);
    return dtype_ok && erm_elem_bytes(dtype, op) != 0;
}

/* integer lanes */

static uint64_t load_le(const uint8_t *p, unsigned bytes)
{
    uint64_t v = 0;
    unsigned i;

    for (i = 0; i < bytes; i++)
        v |= (uint64_t)p[i] << (8u * i);
    return v;
}

static void store_le(uint8_t *p, uint64_t v, unsigned bytes)
{
    unsigned i;

    for (i = 0; i < bytes; i++)
        p[i] = (uint8_t)(v >> (8u * i));
}

static int64_t sign_extend(uint64_t v, unsigned bytes)
{
    if (bytes == 8)
        return (int64_t)v;
    return (int64_t)(int32_t)(uint32_t)v;
}

static uint64_t int_lane(unsigned dtype, unsigned op, uint64_t a, uint64_t b)
{
    unsigned bytes = dtype_bytes(dtype);
    int is_signed = dtype == ERM_DT_INT32 || dtype == ERM_DT_INT64;
    uint64_t mask = bytes == 8 ? ~0ull : 0xFFFFFFFFull;
    int a_less_b, b_less_a;

    if (is_signed) {
        a_less_b = sign_extend(a, bytes) < sign_extend(b, bytes);
        b_less_a = sign_extend(b, bytes) < sign_extend(a, bytes);
    } else {
        a_less_b = a < b;
        b_less_a = b < a;
    }

    switch (op) {
    case ERM_OP_SUM: return (a + b) & mask;
    case ERM_OP_MIN: return b_less_a ? b : a;
    case ERM_OP_MAX: return a_less_b ? b : a;
    case ERM_OP_BAND: return a & b;
    case ERM_OP_BOR: return a | b;
    case ERM_OP_BXOR: return a ^ b;
    case ERM_OP_LAND: return (a != 0) && (b != 0);
    case ERM_OP_LOR: return (a != 0) || (b != 0);
    case ERM_OP_LXOR: return (a != 0) != (b != 0);
    default: return a;
    }
}

static void loc_lane(unsigned op, unsigned half, const uint8_t *a, const uint8_t *b, uint8_t *out)
{
    int64_t va = sign_extend(load_le(a, half), half);
    int64_t vb = sign_extend(load_le(b, half), half);
    int64_t ia = sign_extend(load_le(a + half, half), half);
    int64_t ib = sign_extend(load_le(b + half, half), half);
    const uint8_t *pick;

    if (va == vb)
        pick = ib < ia ? b : a;
    else if (op == ERM_OP_MINLOC)
        pick = vb < va ? b : a;
    else
        pick = vb > va ? b : a;
    memmove(out, pick, 2u * half);
}

void erm_combine(unsigned dtype, unsigned op, int ftz, const uint8_t *left, const uint8_t *right,
                 uint8_t *out, uint32_t bytes)
{
    unsigned elem;
    const struct fp_format *f;
    uint32_t offset;

    /* an FP8 collective combines its widened FP32 lanes */
    if (erm_dtype_is_fp8(dtype))
        dtype = ERM_DT_FP32;
    elem = erm_elem_bytes(dtype, op);
    f = fp_format_of(dtype);
    if (elem == 0) {
        memmove(out, left, bytes);
        return;
    }
    for (offset = 0; offset + elem <= bytes; offset += elem) {
        const uint8_t *a = left + offset;
        const uint8_t *b = right + offset;
        uint64_t va, vb, r;

        if (op == ERM_OP_MINLOC || op == ERM_OP_MAXLOC) {
            loc_lane(op, elem / 2u, a, b, out + offset);
            continue;
        }
        va = load_le(a, elem);
        vb = load_le(b, elem);
        if (f) {
            if (op == ERM_OP_SUM)
                r = fp_add_format(f, va, vb, ftz);
            else
                r = fp_minmax_format(f, va, vb, ftz, op == ERM_OP_MAX);
        } else {
            r = int_lane(dtype, op, va, vb);
        }
        store_le(out + offset, r, elem);
    }
}

/* schedule */

uint32_t erm_pow2_floor(uint32_t p)
{
    uint32_t q = 1;

    while (q * 2u <= p)
        q *= 2u;
    return q;
}

static unsigned log2_exact(uint32_t q)
{
    unsigned k = 0;

    while ((1u << k) < q)
        k++;
    return k;
}

/* original rank of survivor s */
uint32_t erm_survivor_rank(uint32_t nranks, uint32_t survivor)
{
    uint32_t folded = nranks - erm_pow2_floor(nranks);

    return survivor < folded ? 2u * survivor : survivor + folded;
}

uint32_t erm_coll_wire_bytes(const struct erm_coll *c)
{
    return erm_dtype_is_fp8(c->dtype) ? 4u * c->length : c->length;
}

uint32_t erm_coll_dst_bytes(const struct erm_coll *c)
{
    if (c->barrier)
        return 0;
    return erm_dtype_is_fp8(c->dtype) && c->narrow ? c->length : erm_coll_wire_bytes(c);
}

uint32_t erm_coll_chunks(const struct erm_coll *c)
{
    uint32_t wire = erm_coll_wire_bytes(c);

    if (c->barrier || wire == 0)
        return 1;
    return (wire + c->chunk_bytes - 1u) / c->chunk_bytes;
}

/* whole chunks of a collective that runs halving-doubling, 0 when it runs none */
uint32_t erm_coll_hd_chunks(const struct erm_coll *c)
{
    uint32_t pp = erm_pow2_floor(c->nranks);
    uint32_t wire = erm_coll_wire_bytes(c);

    if (c->barrier || wire <= c->hd_threshold || pp < 2 || c->chunk_bytes < 128u * pp)
        return 0;
    return wire / c->chunk_bytes;
}

int erm_coll_chunk_hd(const struct erm_coll *c, uint32_t chunk)
{
    return chunk < erm_coll_hd_chunks(c);
}

int erm_coll_uses_hd(const struct erm_coll *c)
{
    return erm_coll_hd_chunks(c) != 0;
}

static uint32_t pages_of(uint32_t bytes)
{
    return (bytes + ERM_MODEL_PAGE_BYTES - 1u) / ERM_MODEL_PAGE_BYTES;
}

static uint32_t min_u32(uint32_t a, uint32_t b)
{
    return a < b ? a : b;
}

uint32_t erm_coll_pages(const struct erm_coll *c, uint32_t rank)
{
    uint32_t chunks = erm_coll_chunks(c);
    uint32_t folded = c->nranks - erm_pow2_floor(c->nranks);
    uint32_t hd_chunks = erm_coll_hd_chunks(c);
    uint32_t wire = erm_coll_wire_bytes(c);
    uint32_t buffer = pages_of(min_u32(c->chunk_bytes, wire));
    uint32_t trailing = wire - hd_chunks * c->chunk_bytes;
    uint32_t buffers, trailing_buffers;

    if (c->barrier)
        return 1;
    if (c->nranks == 1)
        return min_u32(c->window, chunks) * buffer;
    if (hd_chunks == 0 || (rank < 2u * folded && (rank & 1u)))
        return min_u32(c->window, 2u * chunks) * buffer;

    /* halving-doubling: one buffer per chunk, half a chunk unless the rank takes a fold */
    buffers = min_u32(c->window, hd_chunks);
    if (rank < 2u * folded) {
        trailing_buffers = trailing ? 2u : 0u;
        buffer = pages_of(c->chunk_bytes);
    } else {
        trailing_buffers = trailing == 0 ? 0u : trailing <= c->chunk_bytes / 2u ? 2u : 4u;
        buffer = pages_of(c->chunk_bytes / 2u);
    }
    if (buffers < trailing_buffers)
        buffers = trailing_buffers;
    return buffers * buffer;
}

struct tree_ctx {
    const struct erm_coll *c;
    const uint8_t *const  *inputs;
    uint32_t               folded;
};

static void tree_leaf(const struct tree_ctx *t, uint32_t survivor, uint32_t offset, uint32_t bytes,
                      uint8_t *out)
{
    if (survivor < t->folded)
        erm_combine(t->c->dtype, t->c->op, t->c->ftz, t->inputs[2u * survivor] + offset,
                    t->inputs[2u * survivor + 1u] + offset, out, bytes);
    else
        memcpy(out, t->inputs[survivor + t->folded] + offset, bytes);
}

/*
 * Partial of survivor base after the steps that combined over the given bits,
 * order[0] being combined first. The operand whose survivor index has the bit
 * clear is on the left.
 */
static void tree_reduce(const struct tree_ctx *t, uint32_t base, const unsigned *order,
                        unsigned depth, uint32_t offset, uint32_t bytes, uint8_t *out)
{
    uint8_t *low, *high;
    uint32_t bit;

    if (bytes == 0)
        return;
    if (depth == 0) {
        tree_leaf(t, base, offset, bytes, out);
        return;
    }
    bit = 1u << order[depth - 1u];
    low = (uint8_t *)malloc(bytes);
    high = (uint8_t *)malloc(bytes);
    tree_reduce(t, base & ~bit, order, depth - 1u, offset, bytes, low);
    tree_reduce(t, base | bit, order, depth - 1u, offset, bytes, high);
    erm_combine(t->c->dtype, t->c->op, t->c->ftz, low, high, out, bytes);
    free(low);
    free(high);
}

struct chunk_span {
    uint32_t offset;
    uint32_t bytes;
};

/* chunk bytes on the wire */
static struct chunk_span chunk_span_of(const struct erm_coll *c, uint32_t chunk)
{
    struct chunk_span s = {0, 0};
    uint32_t wire = erm_coll_wire_bytes(c);

    if (c->barrier || wire == 0)
        return s;
    s.offset = chunk * c->chunk_bytes;
    s.bytes = wire - s.offset < c->chunk_bytes ? wire - s.offset : c->chunk_bytes;
    return s;
}

static void make_orders(unsigned steps, unsigned *rd_order, unsigned *hd_order)
{
    unsigned k;

    for (k = 0; k < steps; k++) {
        rd_order[k] = k;
        hd_order[k] = steps - 1u - k;
    }
}

static void allreduce_wire(const struct erm_coll *c, const uint8_t *const *inputs, uint8_t *out)
{
    struct tree_ctx t;
    uint32_t pp = erm_pow2_floor(c->nranks);
    unsigned steps = log2_exact(pp);
    unsigned rd_order[16], hd_order[16];
    uint32_t chunks = erm_coll_chunks(c);
    uint32_t hd_chunks = erm_coll_hd_chunks(c);
    uint32_t chunk;

    if (c->barrier || c->length == 0)
        return;
    if (c->nranks == 1) {
        memcpy(out, inputs[0], c->length);
        return;
    }

    t.c = c;
    t.inputs = inputs;
    t.folded = c->nranks - pp;
    make_orders(steps, rd_order, hd_order);
    for (chunk = 0; chunk < chunks; chunk++) {
        struct chunk_span s = chunk_span_of(c, chunk);

        tree_reduce(&t, 0, chunk < hd_chunks ? hd_order : rd_order, steps, s.offset, s.bytes,
                    out + s.offset);
    }
}

/* An FP8 collective runs as an FP32 one on its widened inputs. */
struct wire_coll {
    struct erm_coll       c;
    const uint8_t *const *inputs;
    uint8_t             **widened;
    uint32_t              nranks;
};

static void wire_close(struct wire_coll *w)
{
    uint32_t r;

    if (w->widened)
        for (r = 0; r < w->nranks; r++)
            free(w->widened[r]);
    free(w->widened);
    w->widened = NULL;
}

static int wire_open(struct wire_coll *w, const struct erm_coll *c, const uint8_t *const *inputs)
{
    uint32_t r, i;

    w->c = *c;
    w->inputs = inputs;
    w->widened = NULL;
    w->nranks = c->nranks;
    if (!erm_dtype_is_fp8(c->dtype) || c->barrier)
        return 0;

    w->c.dtype = ERM_DT_FP32;
    w->c.length = erm_coll_wire_bytes(c);
    w->c.narrow = 0;
    w->widened = (uint8_t **)calloc(c->nranks, sizeof(uint8_t *));
    if (!w->widened)
        return -1;
    for (r = 0; r < c->nranks; r++) {
        w->widened[r] = (uint8_t *)malloc(w->c.length ? w->c.length : 1u);
        if (!w->widened[r]) {
            wire_close(w);
            return -1;
        }
        for (i = 0; i < c->length; i++)
            store_le(w->widened[r] + 4u * i, erm_fp8_widen(c->dtype, inputs[r][i]), 4);
    }
    w->inputs = (const uint8_t *const *)w->widened;
    return 0;
}

static void store_destination(const struct erm_coll *c, const uint8_t *wire, uint8_t *out)
{
    uint32_t i;

    if (!erm_dtype_is_fp8(c->dtype) || !c->narrow) {
        memcpy(out, wire, erm_coll_dst_bytes(c));
        return;
    }
    for (i = 0; i < c->length; i++)
        out[i] = (uint8_t)erm_fp8_narrow(c->dtype, (uint32_t)load_le(wire + 4u * i, 4));
}

void erm_allreduce(const struct erm_coll *c, const uint8_t *const *inputs, uint8_t *out)
{
    struct wire_coll w;
    uint8_t *wire;

    if (c->barrier || c->length == 0)
        return;
    if (!erm_dtype_is_fp8(c->dtype)) {
        allreduce_wire(c, inputs, out);
        return;
    }
    wire = (uint8_t *)malloc(erm_coll_wire_bytes(c));
    if (wire && wire_open(&w, c, inputs) == 0) {
        allreduce_wire(&w.c, w.inputs, wire);
        store_destination(c, wire, out);
        wire_close(&w);
    }
    free(wire);
}

/* packets of one rank */

struct plan_builder {
    const struct erm_coll *c;     /* as it runs on the wire */
    const struct erm_coll *coll;  /* as commanded */
    const uint8_t         *final; /* result as it travels on the wire */
    struct tree_ctx        tree;
    struct erm_plan       *plan;
    uint32_t               rank;
    int                    failed;
};

/* one packet of a chunk, its payload the wire bytes offset to offset + bytes - 1 */
struct plan_span {
    uint32_t chunk;
    uint32_t offset;
    uint32_t bytes;
};

static struct plan_span whole_chunk(const struct erm_coll *c, uint32_t chunk)
{
    struct chunk_span s = chunk_span_of(c, chunk);
    struct plan_span span = {chunk, s.offset, s.bytes};

    return span;
}

static struct plan_span chunk_blocks(const struct erm_coll *c, uint32_t chunk, uint32_t first,
                                     uint32_t count)
{
    uint32_t block = c->chunk_bytes / erm_pow2_floor(c->nranks);
    struct plan_span span;

    span.chunk = chunk;
    span.offset = chunk * c->chunk_bytes + first * block;
    span.bytes = count * block;
    return span;
}

static struct erm_pkt *plan_add(struct plan_builder *b, int outgoing, uint32_t peer, unsigned step,
                                unsigned slot, struct plan_span span)
{
    struct erm_plan *plan = b->plan;
    struct erm_pkt *pkt;

    if (plan->count == plan->capacity) {
        uint32_t capacity = plan->capacity ? 2u * plan->capacity : 64u;
        struct erm_pkt *grown =
            (struct erm_pkt *)realloc(plan->pkts, capacity * sizeof(struct erm_pkt));

        if (!grown) {
            b->failed = 1;
            return NULL;
        }
        plan->pkts = grown;
        plan->capacity = capacity;
    }
    pkt = &plan->pkts[plan->count++];
    memset(pkt, 0, sizeof(*pkt));
    pkt->outgoing = outgoing;
    pkt->peer = peer;
    pkt->slot = slot;
    pkt->offset = span.offset;
    pkt->hdr.type = ERM_PKT_DATA;
    if (!b->coll->barrier && b->coll->ftz)
        pkt->hdr.flags |= ERM_HDR_FLAG_FTZ;
    if (!b->coll->barrier && erm_dtype_is_fp8(b->coll->dtype) && b->coll->narrow)
        pkt->hdr.flags |= ERM_HDR_FLAG_NARROW;
    pkt->hdr.comm = b->coll->comm;
    pkt->hdr.gen = b->coll->gen;
    pkt->hdr.step = (uint8_t)step;
    pkt->hdr.seq = b->coll->seq;
    pkt->hdr.chunk = (uint16_t)span.chunk;
    pkt->hdr.dtype_op = b->coll->barrier ? 0u : (uint8_t)(b->coll->dtype | (b->coll->op << 4));
    pkt->hdr.src_rank = (uint16_t)(outgoing ? b->rank : peer);
    pkt->hdr.payload_bytes = span.bytes;
    pkt->payload = span.bytes ? (uint8_t *)malloc(span.bytes) : NULL;
    if (span.bytes && !pkt->payload)
        b->failed = 1;
    return pkt;
}

static void plan_input(struct plan_builder *b, int outgoing, uint32_t peer, unsigned step,
                       unsigned slot, struct plan_span span, uint32_t owner)
{
    struct erm_pkt *pkt = plan_add(b, outgoing, peer, step, slot, span);

    if (pkt && pkt->payload)
        memcpy(pkt->payload, b->tree.inputs[owner] + span.offset, span.bytes);
}

/* the FP32 result, also on a post-fold packet to a narrowed destination */
static void plan_final(struct plan_builder *b, int outgoing, uint32_t peer, unsigned step,
                       unsigned slot, struct plan_span span)
{
    struct erm_pkt *pkt = plan_add(b, outgoing, peer, step, slot, span);

    if (pkt && pkt->payload)
        memcpy(pkt->payload, b->final + span.offset, span.bytes);
}

static void plan_partial(struct plan_builder *b, int outgoing, uint32_t peer, unsigned step,
                         unsigned slot, struct plan_span span, uint32_t survivor,
                         const unsigned *order, unsigned depth)
{
    struct erm_pkt *pkt = plan_add(b, outgoing, peer, step, slot, span);

    if (pkt && pkt->payload)
        tree_reduce(&b->tree, survivor, order, depth, span.offset, span.bytes, pkt->payload);
}

static int pkt_compare(const void *x, const void *y)
{
    const struct erm_pkt *a = (const struct erm_pkt *)x;
    const struct erm_pkt *b = (const struct erm_pkt *)y;

    if (a->hdr.step != b->hdr.step)
        return a->hdr.step < b->hdr.step ? -1 : 1;
    if (a->outgoing != b->outgoing)
        return a->outgoing ? -1 : 1;
    if (a->hdr.chunk != b->hdr.chunk)
        return a->hdr.chunk < b->hdr.chunk ? -1 : 1;
    return 0;
}

static void plan_doubling(struct plan_builder *b, uint32_t survivor, uint32_t chunk,
                          const unsigned *order, unsigned steps)
{
    const struct erm_coll *c = b->c;
    struct plan_span span = whole_chunk(c, chunk);
    unsigned k;

    for (k = 0; k < steps; k++) {
        uint32_t partner = survivor ^ (1u << k);
        uint32_t peer = erm_survivor_rank(c->nranks, partner);
        unsigned step = ERM_STEP_DOUBLING + k;

        plan_partial(b, 1, peer, step, 1u + k, span, survivor, order, k);
        plan_partial(b, 0, peer, step, 1u + k, span, partner, order, k);
    }
}

/* one packet each way per step, blocks of C / p' bytes */
static void plan_halving_doubling(struct plan_builder *b, uint32_t survivor, uint32_t chunk,
                                  const unsigned *order, unsigned steps)
{
    const struct erm_coll *c = b->c;
    uint32_t pp = erm_pow2_floor(c->nranks);
    uint32_t low = 0, high = pp;
    unsigned k;

    for (k = 0; k < steps; k++) {
        uint32_t mask = pp >> (k + 1u);
        uint32_t partner = survivor ^ mask;
        uint32_t peer = erm_survivor_rank(c->nranks, partner);
        uint32_t half = (high - low) / 2u;
        uint32_t keep = (survivor & mask) == 0 ? low : low + half;
        uint32_t give = (survivor & mask) == 0 ? low + half : low;
        unsigned step = ERM_STEP_DOUBLING + k;
        unsigned slot = steps - k;

        plan_partial(b, 1, peer, step, slot, chunk_blocks(c, chunk, give, half), survivor, order,
                     k);
        plan_partial(b, 0, peer, step, slot, chunk_blocks(c, chunk, keep, half), partner, order,
                     k);
        low = keep;
        high = keep + half;
    }

    for (k = 0; k < steps; k++) {
        uint32_t mask = 1u << k;
        uint32_t partner = survivor ^ mask;
        uint32_t peer = erm_survivor_rank(c->nranks, partner);
        unsigned step = ERM_STEP_ALLGATHER + k;

        plan_final(b, 1, peer, step, 1u + k, chunk_blocks(c, chunk, survivor & ~(mask - 1u), mask));
        plan_final(b, 0, peer, step, 1u + k, chunk_blocks(c, chunk, partner & ~(mask - 1u), mask));
    }
}

static void plan_survivor(struct plan_builder *b, uint32_t survivor, uint32_t chunks)
{
    unsigned steps = log2_exact(erm_pow2_floor(b->c->nranks));
    unsigned rd_order[16], hd_order[16];
    uint32_t chunk;

    make_orders(steps, rd_order, hd_order);
    for (chunk = 0; chunk < chunks; chunk++) {
        if (erm_coll_chunk_hd(b->c, chunk))
            plan_halving_doubling(b, survivor, chunk, hd_order, steps);
        else
            plan_doubling(b, survivor, chunk, rd_order, steps);
    }
}

static void plan_packets(struct plan_builder *b, uint32_t chunks, uint32_t folded)
{
    uint32_t rank = b->rank;
    uint32_t chunk;

    if (rank < 2u * folded && (rank & 1u)) {
        /* odd fold rank: send the input, receive the result */
        for (chunk = 0; chunk < chunks; chunk++)
            plan_input(b, 1, rank - 1u, ERM_STEP_FOLD, 0, whole_chunk(b->c, chunk), rank);
        for (chunk = 0; chunk < chunks; chunk++)
            plan_final(b, 0, rank - 1u, ERM_STEP_POSTFOLD, 0, whole_chunk(b->c, chunk));
    } else {
        uint32_t survivor = rank < 2u * folded ? rank / 2u : rank - folded;

        if (rank < 2u * folded)
            for (chunk = 0; chunk < chunks; chunk++)
                plan_input(b, 0, rank + 1u, ERM_STEP_FOLD, 0, whole_chunk(b->c, chunk), rank + 1u);
        plan_survivor(b, survivor, chunks);
        if (rank < 2u * folded)
            for (chunk = 0; chunk < chunks; chunk++)
                plan_final(b, 1, rank + 1u, ERM_STEP_POSTFOLD, 0, whole_chunk(b->c, chunk));
    }
}

int erm_plan_rank(const struct erm_coll *c, uint32_t rank, const uint8_t *const *inputs,
                  struct erm_plan *plan)
{
    struct plan_builder b;
    struct wire_coll w;
    uint32_t pp = erm_pow2_floor(c->nranks);
    uint32_t folded = c->nranks - pp;
    uint32_t chunks = erm_coll_chunks(c);
    uint32_t i;
    unsigned pair_out[64], pair_in[64];
    uint8_t *final;
    int fp8 = erm_dtype_is_fp8(c->dtype) && !c->barrier;

    memset(plan, 0, sizeof(*plan));
    if (rank >= c->nranks)
        return -1;
    plan->length = erm_coll_dst_bytes(c);
    plan->result = (uint8_t *)calloc(plan->length ? plan->length : 1u, 1);
    if (!plan->result)
        return -1;
    if (wire_open(&w, c, inputs) != 0) {
        erm_plan_free(plan);
        return -1;
    }
    final = fp8 ? (uint8_t *)calloc(w.c.length ? w.c.length : 1u, 1) : plan->result;
    if (!final) {
        wire_close(&w);
        erm_plan_free(plan);
        return -1;
    }
    if (!c->barrier && c->length)
        allreduce_wire(&w.c, w.inputs, final);
    if (fp8)
        store_destination(c, final, plan->result);

    b.c = &w.c;
    b.coll = c;
    b.final = final;
    b.tree.c = &w.c;
    b.tree.inputs = w.inputs;
    b.tree.folded = folded;
    b.plan = plan;
    b.rank = rank;
    b.failed = 0;
    if (c->nranks > 1)
        plan_packets(&b, chunks, folded);
    wire_close(&w);
    if (fp8)
        free(final);
    if (b.failed) {
        erm_plan_free(plan);
        return -1;
    }

    /* pair numbers, ascending chunk order within a step and direction */
    qsort(plan->pkts, plan->count, sizeof(struct erm_pkt), pkt_compare);
    memset(pair_out, 0, sizeof(pair_out));
    memset(pair_in, 0, sizeof(pair_in));
    for (i = 0; i < plan->count; i++) {
        struct erm_pkt *pkt = &plan->pkts[i];
        unsigned *counter = pkt->outgoing ? pair_out : pair_in;

        pkt->pair = counter[pkt->hdr.step]++;
    }
    return 0;
}

void erm_plan_free(struct erm_plan *plan)
{
    uint32_t i;

    for (i = 0; i < plan->count; i++)
        free(plan->pkts[i].payload);
    free(plan->pkts);
    free(plan->result);
    memset(plan, 0, sizeof(*plan));
}

/* commands of one engine */

int erm_gen_ahead(uint8_t from, uint8_t to)
{
    uint8_t diff = (uint8_t)(to - from);

    return diff != 0 && diff < 128u;
}

void erm_engine_reset(struct erm_engine_model *e, int ai_build)
{
    memset(e, 0, sizeof(*e));
    e->ai_build = ai_build;
}

int erm_engine_shadow(struct erm_engine_model *e, unsigned comm, const struct erm_comm_entry *entry)
{
    uint32_t chunk_bytes;

    if (comm >= ERM_MODEL_N_COMM)
        return 1;
    if (entry->nranks < 1 || entry->nranks > ERM_MODEL_MAX_RANKS)
        return 1;
    if (entry->rank >= entry->nranks)
        return 1;
    if (entry->chunk_code > 4)
        return 1;
    if (entry->window < 2 || entry->window > 32)
        return 1;
    chunk_bytes = 1024u << entry->chunk_code;
    if (entry->window * chunk_bytes > ERM_MODEL_SCRATCH)
        return 1;
    if (entry->quota > 64)
        return 1;
    e->comm[comm].shadow = *entry;
    e->comm[comm].shadow_written = 1;
    return 0;
}

void erm_engine_destroy(struct erm_engine_model *e, unsigned comm)
{
    if (comm >= ERM_MODEL_N_COMM)
        return;
    e->comm[comm].valid = 0;
    e->comm[comm].shadow_written = 0;
}

static void coll_from_entry(struct erm_coll *coll, const struct erm_comm_state *s, unsigned comm)
{
    memset(coll, 0, sizeof(*coll));
    coll->nranks = s->active.nranks;
    coll->chunk_bytes = 1024u << s->active.chunk_code;
    coll->window = s->active.window;
    coll->hd_threshold = s->active.hd_threshold;
    coll->comm = (uint16_t)comm;
    coll->gen = s->gen;
    coll->seq = s->next_seq;
}

int erm_engine_command(struct erm_engine_model *e, const struct erm_cmd *cmd,
                       struct erm_cpl *cpl, struct erm_coll *coll)
{
    unsigned comm = cmd->comm & 0x3FFu;
    unsigned dtype = cmd->dtype_op & 0xFu;
    unsigned op = cmd->dtype_op >> 4;
    struct erm_comm_state *s = &e->comm[comm];
    unsigned elem;
    uint64_t wire;
    int fp8, narrow;
    int flags = ERM_CMD_GEN_KNOWN;

    memset(cpl, 0, sizeof(*cpl));
    cpl->user_tag = cmd->user_tag;

    switch (cmd->opcode) {
    case ERM_OPC_NOP:
        cpl->status = ERM_ST_OK;
        return flags;

    case ERM_OPC_ALLREDUCE:
        elem = erm_elem_bytes(dtype, op);
        if (!erm_supported(e->ai_build, dtype, op)) {
            cpl->status = ERM_ST_UNSUPPORTED;
            return flags;
        }

        /* FP8 sources are counted in FP32 wire bytes, and in place needs equal element sizes */
        fp8 = erm_dtype_is_fp8(dtype);
        narrow = fp8 && (cmd->flags & ERM_CMD_FLAG_NARROW);
        wire = fp8 ? 4u * (uint64_t)cmd->length : cmd->length;
        if (cmd->length == 0 || cmd->length % elem != 0 ||
            wire > (uint64_t)ERM_MODEL_MAX_CHUNKS * (1024u << 4) ||
            (fp8 && !narrow && cmd->src_addr == cmd->dst_addr)) {
            cpl->status = ERM_ST_BAD_COMMAND;
            return flags;
        }
        if (!s->valid) {
            cpl->status = ERM_ST_INVALID_COMM;
            return flags;
        }
        if ((wire + (1024u << s->active.chunk_code) - 1u) / (1024u << s->active.chunk_code) >
            ERM_MODEL_MAX_CHUNKS) {
            cpl->status = ERM_ST_BAD_COMMAND;
            return flags;
        }
        coll_from_entry(coll, s, comm);
        coll->length = cmd->length;
        coll->dtype = dtype;
        coll->op = op;
        coll->ftz = cmd->flags & ERM_CMD_FLAG_FTZ;
        coll->narrow = narrow;
        break;

    case ERM_OPC_BARRIER:
        if (!s->valid) {
            cpl->status = ERM_ST_INVALID_COMM;
            return flags;
        }
        coll_from_entry(coll, s, comm);
        coll->barrier = 1;
        break;

    case ERM_OPC_COMMIT:
        if (!s->valid) {
            if (!s->shadow_written) {
                cpl->status = ERM_ST_INVALID_COMM;
                return flags;
            }
        } else if (!s->shadow_written) {
            cpl->status = ERM_ST_BAD_COMMAND;
            cpl->gen = s->gen;
            return flags;
        } else if (!erm_gen_ahead(s->gen, cmd->new_gen)) {
            cpl->status = ERM_ST_GEN_BUSY;
            cpl->gen = s->gen;
            return flags;
        }
        if (!s->valid)
            s->creations++;
        s->valid = 1;
        s->shadow_written = 0;
        s->active = s->shadow;
        s->gen = cmd->new_gen;
        s->next_seq = 0;
        cpl->status = ERM_ST_OK;
        cpl->gen = cmd->new_gen;
        return ERM_CMD_GEN_KNOWN;

    default:
        cpl->status = ERM_ST_BAD_COMMAND;
        return flags;
    }

    cpl->status = ERM_ST_OK;
    cpl->seq = s->next_seq;
    cpl->gen = s->gen;
    s->next_seq++;
    return ERM_CMD_COLLECTIVE | ERM_CMD_GEN_KNOWN;
}

/* unexpected data */

/* a header-only packet still takes one block */
uint32_t erm_pool_blocks(uint32_t payload_bytes)
{
    uint32_t blocks = (payload_bytes + ERM_MODEL_PAGE_BYTES - 1u) / ERM_MODEL_PAGE_BYTES;

    return blocks ? blocks : 1u;
}

/* The rank comes from the communicator's active entry as it stands now, 0 when invalid. */
void erm_engine_retry(const struct erm_engine_model *e, const struct erm_hdr *refused,
                      struct erm_hdr *retry)
{
    const struct erm_comm_state *s = &e->comm[refused->comm & 0x3FFu];

    memset(retry, 0, sizeof(*retry));
    retry->type = ERM_PKT_RETRY;
    retry->comm = refused->comm & 0x3FFu;
    retry->gen = refused->gen;
    retry->step = refused->step & 0x3Fu;
    retry->seq = refused->seq;
    retry->chunk = refused->chunk;
    retry->dtype_op = refused->dtype_op;
    retry->src_rank = s->valid ? (uint16_t)s->active.rank : 0u;
}

/* host memory errors */

/* A read of a buffer fills scratch or a packet, and a write of one is a write-back or
 * received payload, depending on the schedule, so either client is accepted. */
unsigned erm_host_err_clients(unsigned area, int write)
{
    switch (area) {
    case ERM_ERR_AREA_RING: return write ? 0u : 1u << ERM_ERR_CLIENT_FETCH;
    case ERM_ERR_AREA_QUEUE: return write ? 1u << ERM_ERR_CLIENT_CPL : 0u;
    case ERM_ERR_AREA_BUFFER:
        if (write)
            return (1u << ERM_ERR_CLIENT_WB) | (1u << ERM_ERR_CLIENT_HOSTWR);
        return (1u << ERM_ERR_CLIENT_LOAD) | (1u << ERM_ERR_CLIENT_SEND);
    default: return 0u;
    }
}

void erm_engine_host_error(struct erm_engine_model *e, unsigned clients, unsigned index, int write,
                           int decerr, uint64_t addr)
{
    struct erm_host_err *h = &e->host_err;

    h->count++;
    if (h->valid) {
        h->more = 1;
    } else {
        h->valid = 1;
        h->write = write != 0;
        h->decerr = decerr != 0;
        h->clients = clients;
        h->index = (clients & ((1u << ERM_ERR_CLIENT_FETCH) | (1u << ERM_ERR_CLIENT_CPL))) ?
                       index & 0xFu : 0u;
        h->addr = addr;
    }
    if (clients == 1u << ERM_ERR_CLIENT_FETCH)
        h->ring_error |= (uint16_t)(1u << (index & 0xFu));
    if (clients == 1u << ERM_ERR_CLIENT_CPL) {
        h->cq_error |= (uint16_t)(1u << (index & 0xFu));
        h->cpl_drops++;
    }
}

void erm_engine_host_err_clear(struct erm_engine_model *e)
{
    struct erm_host_err *h = &e->host_err;

    h->valid = 0;
    h->more = 0;
    h->write = 0;
    h->decerr = 0;
    h->clients = 0;
    h->index = 0;
    h->addr = 0;
}

void erm_engine_ring_restart(struct erm_engine_model *e, unsigned ring)
{
    e->host_err.ring_error &= (uint16_t)~(1u << (ring & 0xFu));
}

void erm_engine_cq_disable(struct erm_engine_model *e, unsigned cq)
{
    e->host_err.cq_error &= (uint16_t)~(1u << (cq & 0xFu));
}

/* A completion for a queue in its error state is dropped and counted. */
int erm_engine_cpl_dropped(struct erm_engine_model *e, unsigned cq)
{
    if (!(e->host_err.cq_error & (1u << (cq & 0xFu))))
        return 0;
    e->host_err.cpl_drops++;
    return 1;
}

/* HOST_ERR_STATUS as the model expects it, naming the lowest client it accepts */
uint32_t erm_engine_host_err_status(const struct erm_engine_model *e)
{
    const struct erm_host_err *h = &e->host_err;
    unsigned client = 0;

    if (!h->valid)
        return 0;
    while (client < 7u && !(h->clients & (1u << client)))
        client++;
    return ERM_HOST_ERR_VALID | (h->write ? ERM_HOST_ERR_WRITE : 0u) |
           (h->decerr ? ERM_HOST_ERR_DECERR : 0u) | (h->more ? ERM_HOST_ERR_MORE : 0u) |
           ((client & ERM_HOST_ERR_CLIENT_MASK) << ERM_HOST_ERR_CLIENT_SHIFT) |
           ((h->index & ERM_HOST_ERR_INDEX_MASK) << ERM_HOST_ERR_INDEX_SHIFT);
}

/* 1 when a HOST_ERR_STATUS read agrees with the model, any accepted client allowed */
int erm_engine_host_err_match(const struct erm_engine_model *e, uint32_t status)
{
    const uint32_t client_field = ERM_HOST_ERR_CLIENT_MASK << ERM_HOST_ERR_CLIENT_SHIFT;
    unsigned client = (status >> ERM_HOST_ERR_CLIENT_SHIFT) & ERM_HOST_ERR_CLIENT_MASK;
    uint32_t expected = erm_engine_host_err_status(e);

    if ((status & ~client_field) != (expected & ~client_field))
        return 0;
    if (!e->host_err.valid)
        return (status & client_field) == 0;
    return (e->host_err.clients & (1u << client)) != 0;
}

/* A context keeps the first abort reason that reached it. */
unsigned erm_abort_status(unsigned first, unsigned next)
{
    return first != ERM_ST_OK ? first : next;
}
