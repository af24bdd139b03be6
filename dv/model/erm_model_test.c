/* Reference model checks against hand-computed cases */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "erm_model.h"

static int failures;
static int checks;

#define CHECK_EQ(what, seen, expected)                                                        \
    do {                                                                                      \
        unsigned long long seen_value = (unsigned long long)(seen);                           \
        unsigned long long expected_value = (unsigned long long)(expected);                   \
        checks++;                                                                             \
        if (seen_value != expected_value) {                                                   \
            failures++;                                                                       \
            printf("FAIL %s: seen 0x%llx expected 0x%llx\n", what, seen_value, expected_value); \
        }                                                                                     \
    } while (0)

static uint32_t f32_bits(float x)
{
    uint32_t u;

    memcpy(&u, &x, 4);
    return u;
}

static void test_fp_add(void)
{
    /* FP32 */
    CHECK_EQ("fp32 1+2", erm_fp_add(ERM_DT_FP32, 0x3F800000, 0x40000000, 0), 0x40400000);
    CHECK_EQ("fp32 tie even down", erm_fp_add(ERM_DT_FP32, 0x3F800000, 0x33800000, 0), 0x3F800000);
    CHECK_EQ("fp32 tie even up", erm_fp_add(ERM_DT_FP32, 0x3F800001, 0x33800000, 0), 0x3F800002);
    CHECK_EQ("fp32 above tie", erm_fp_add(ERM_DT_FP32, 0x3F800000, 0x33800001, 0), 0x3F800001);
    CHECK_EQ("fp32 overflow", erm_fp_add(ERM_DT_FP32, 0x7F7FFFFF, 0x7F7FFFFF, 0), 0x7F800000);
    CHECK_EQ("fp32 -overflow", erm_fp_add(ERM_DT_FP32, 0xFF7FFFFF, 0xFF7FFFFF, 0), 0xFF800000);
    CHECK_EQ("fp32 inf-inf", erm_fp_add(ERM_DT_FP32, 0x7F800000, 0xFF800000, 0), 0x7FC00000);
    CHECK_EQ("fp32 -inf+inf", erm_fp_add(ERM_DT_FP32, 0xFF800000, 0x7F800000, 0), 0x7FC00000);
    CHECK_EQ("fp32 inf+1", erm_fp_add(ERM_DT_FP32, 0x3F800000, 0xFF800000, 0), 0xFF800000);
    CHECK_EQ("fp32 nan left", erm_fp_add(ERM_DT_FP32, 0x7F800001, 0x7FC00002, 0), 0x7FC00001);
    CHECK_EQ("fp32 nan right", erm_fp_add(ERM_DT_FP32, 0x3F800000, 0xFF800001, 0), 0xFFC00001);
    CHECK_EQ("fp32 nan vs inf", erm_fp_add(ERM_DT_FP32, 0x7F800000, 0x7F812345, 0), 0x7FC12345);
    CHECK_EQ("fp32 -0+-0", erm_fp_add(ERM_DT_FP32, 0x80000000, 0x80000000, 0), 0x80000000);
    CHECK_EQ("fp32 +0+-0", erm_fp_add(ERM_DT_FP32, 0x00000000, 0x80000000, 0), 0x00000000);
    CHECK_EQ("fp32 -0++0", erm_fp_add(ERM_DT_FP32, 0x80000000, 0x00000000, 0), 0x00000000);
    CHECK_EQ("fp32 x-x", erm_fp_add(ERM_DT_FP32, 0xC0490FDB, 0x40490FDB, 0), 0x00000000);
    CHECK_EQ("fp32 -0+x", erm_fp_add(ERM_DT_FP32, 0x80000000, 0x80000007, 0), 0x80000007);
    CHECK_EQ("fp32 sub+sub", erm_fp_add(ERM_DT_FP32, 0x00000001, 0x00000001, 0), 0x00000002);
    CHECK_EQ("fp32 sub to normal", erm_fp_add(ERM_DT_FP32, 0x007FFFFF, 0x00000001, 0), 0x00800000);
    CHECK_EQ("fp32 ftz in", erm_fp_add(ERM_DT_FP32, 0x00000001, 0x00000001, 1), 0x00000000);
    CHECK_EQ("fp32 ftz in sign", erm_fp_add(ERM_DT_FP32, 0x80000001, 0x80000003, 1), 0x80000000);
    CHECK_EQ("fp32 ftz keeps normal", erm_fp_add(ERM_DT_FP32, 0x00800000, 0x80000001, 1), 0x00800000);
    CHECK_EQ("fp32 underflow exact", erm_fp_add(ERM_DT_FP32, 0x00800001, 0x80800000, 0), 0x00000001);
    CHECK_EQ("fp32 ftz out", erm_fp_add(ERM_DT_FP32, 0x00800001, 0x80800000, 1), 0x00000000);
    CHECK_EQ("fp32 ftz out neg", erm_fp_add(ERM_DT_FP32, 0x80800001, 0x00800000, 1), 0x80000000);
    CHECK_EQ("fp32 cancel", erm_fp_add(ERM_DT_FP32, 0x3F800001, 0xBF800000, 0), 0x34000000);
    CHECK_EQ("fp32 host 0.1+0.2", erm_fp_add(ERM_DT_FP32, f32_bits(0.1f), f32_bits(0.2f), 0),
             f32_bits(0.1f + 0.2f));

    /* FP16 */
    CHECK_EQ("fp16 1+1", erm_fp_add(ERM_DT_FP16, 0x3C00, 0x3C00, 0), 0x4000);
    CHECK_EQ("fp16 tie to inf", erm_fp_add(ERM_DT_FP16, 0x7BFF, 0x4C00, 0), 0x7C00);
    CHECK_EQ("fp16 below tie", erm_fp_add(ERM_DT_FP16, 0x7BFF, 0x4BFF, 0), 0x7BFF);
    CHECK_EQ("fp16 inf-inf", erm_fp_add(ERM_DT_FP16, 0xFC00, 0x7C00, 0), 0x7E00);
    CHECK_EQ("fp16 sub", erm_fp_add(ERM_DT_FP16, 0x0001, 0x03FF, 0), 0x0400);
    CHECK_EQ("fp16 nan left", erm_fp_add(ERM_DT_FP16, 0xFC01, 0x7C02, 0), 0xFE01);

    /* BF16 */
    CHECK_EQ("bf16 tie down", erm_fp_add(ERM_DT_BF16, 0x3F80, 0x3B80, 0), 0x3F80);
    CHECK_EQ("bf16 tie up", erm_fp_add(ERM_DT_BF16, 0x3F81, 0x3B80, 0), 0x3F82);
    CHECK_EQ("bf16 inf-inf", erm_fp_add(ERM_DT_BF16, 0x7F80, 0xFF80, 0), 0x7FC0);
    CHECK_EQ("bf16 ftz", erm_fp_add(ERM_DT_BF16, 0x0040, 0x0040, 1), 0x0000);
    CHECK_EQ("bf16 sub", erm_fp_add(ERM_DT_BF16, 0x0040, 0x0040, 0), 0x0080);

    /* FP64 */
    CHECK_EQ("fp64 1+2", erm_fp_add(ERM_DT_FP64, 0x3FF0000000000000ull, 0x4000000000000000ull, 0),
             0x4008000000000000ull);
    CHECK_EQ("fp64 tie up",
             erm_fp_add(ERM_DT_FP64, 0x3FF0000000000001ull, 0x3CA0000000000000ull, 0),
             0x3FF0000000000002ull);
    CHECK_EQ("fp64 tie down",
             erm_fp_add(ERM_DT_FP64, 0x3FF0000000000000ull, 0x3CA0000000000000ull, 0),
             0x3FF0000000000000ull);
    CHECK_EQ("fp64 inf-inf", erm_fp_add(ERM_DT_FP64, 0x7FF0000000000000ull, 0xFFF0000000000000ull, 0),
             0x7FF8000000000000ull);
    CHECK_EQ("fp64 overflow",
             erm_fp_add(ERM_DT_FP64, 0x7FEFFFFFFFFFFFFFull, 0x7FEFFFFFFFFFFFFFull, 0),
             0x7FF0000000000000ull);
    CHECK_EQ("fp64 far apart",
             erm_fp_add(ERM_DT_FP64, 0x4340000000000000ull, 0x0000000000000001ull, 0),
             0x4340000000000000ull);
}

static void test_fp_minmax(void)
{
    CHECK_EQ("min -0 +0", erm_fp_minmax(ERM_DT_FP32, 0x80000000, 0x00000000, 0, 0), 0x80000000);
    CHECK_EQ("min +0 -0", erm_fp_minmax(ERM_DT_FP32, 0x00000000, 0x80000000, 0, 0), 0x80000000);
    CHECK_EQ("max -0 +0", erm_fp_minmax(ERM_DT_FP32, 0x80000000, 0x00000000, 0, 1), 0x00000000);
    CHECK_EQ("max +0 -0", erm_fp_minmax(ERM_DT_FP32, 0x00000000, 0x80000000, 0, 1), 0x00000000);
    CHECK_EQ("min 1 -2", erm_fp_minmax(ERM_DT_FP32, 0x3F800000, 0xC0000000, 0, 0), 0xC0000000);
    CHECK_EQ("max 1 -2", erm_fp_minmax(ERM_DT_FP32, 0x3F800000, 0xC0000000, 0, 1), 0x3F800000);
    CHECK_EQ("min -inf", erm_fp_minmax(ERM_DT_FP32, 0xFF800000, 0xC0000000, 0, 0), 0xFF800000);
    CHECK_EQ("min nan right", erm_fp_minmax(ERM_DT_FP32, 0x3F800000, 0x7F800005, 0, 0), 0x7FC00005);
    CHECK_EQ("max nan left", erm_fp_minmax(ERM_DT_FP16, 0xFD00, 0x7E00, 0, 1), 0xFF00);
    CHECK_EQ("min ftz", erm_fp_minmax(ERM_DT_FP32, 0x80000001, 0x00000000, 1, 0), 0x80000000);
    CHECK_EQ("min sub", erm_fp_minmax(ERM_DT_FP32, 0x80000001, 0x00000000, 0, 0), 0x80000001);
    CHECK_EQ("max bf16", erm_fp_minmax(ERM_DT_BF16, 0xBF80, 0x3F80, 0, 1), 0x3F80);
    CHECK_EQ("min fp64",
             erm_fp_minmax(ERM_DT_FP64, 0xBFF0000000000000ull, 0x3FF0000000000000ull, 0, 0),
             0xBFF0000000000000ull);
}

static uint64_t lane(unsigned dtype, unsigned op, uint64_t a, uint64_t b)
{
    uint8_t left[8], right[8], out[8];
    unsigned bytes = erm_elem_bytes(dtype, op);
    uint64_t r = 0;
    unsigned i;

    for (i = 0; i < 8; i++) {
        left[i] = (uint8_t)(a >> (8 * i));
        right[i] = (uint8_t)(b >> (8 * i));
    }
    erm_combine(dtype, op, 0, left, right, out, bytes);
    for (i = 0; i < bytes; i++)
        r |= (uint64_t)out[i] << (8 * i);
    return r;
}

static void test_integer(void)
{
    CHECK_EQ("int32 wrap", lane(ERM_DT_INT32, ERM_OP_SUM, 0x7FFFFFFF, 1), 0x80000000);
    CHECK_EQ("uint32 wrap", lane(ERM_DT_UINT32, ERM_OP_SUM, 0xFFFFFFFF, 2), 1);
    CHECK_EQ("int32 min", lane(ERM_DT_INT32, ERM_OP_MIN, 1, 0xFFFFFFFF), 0xFFFFFFFF);
    CHECK_EQ("uint32 min", lane(ERM_DT_UINT32, ERM_OP_MIN, 1, 0xFFFFFFFF), 1);
    CHECK_EQ("int64 max", lane(ERM_DT_INT64, ERM_OP_MAX, 0x8000000000000000ull, 5), 5);
    CHECK_EQ("uint64 max", lane(ERM_DT_UINT64, ERM_OP_MAX, 0x8000000000000000ull, 5),
             0x8000000000000000ull);
    CHECK_EQ("band", lane(ERM_DT_UINT32, ERM_OP_BAND, 0xF0F0, 0xFF00), 0xF000);
    CHECK_EQ("bor", lane(ERM_DT_INT64, ERM_OP_BOR, 0xF0F0, 0xFF00), 0xFFF0);
    CHECK_EQ("bxor", lane(ERM_DT_INT32, ERM_OP_BXOR, 0xF0F0, 0xFF00), 0x0FF0);
    CHECK_EQ("land", lane(ERM_DT_INT32, ERM_OP_LAND, 5, 0), 0);
    CHECK_EQ("land both", lane(ERM_DT_INT32, ERM_OP_LAND, 5, 0x80000000), 1);
    CHECK_EQ("lor", lane(ERM_DT_UINT64, ERM_OP_LOR, 0, 0x100000000ull), 1);
    CHECK_EQ("lxor", lane(ERM_DT_INT32, ERM_OP_LXOR, 3, 4), 0);
    CHECK_EQ("lxor one", lane(ERM_DT_INT32, ERM_OP_LXOR, 0, 4), 1);

    /* MINLOC and MAXLOC on INT32 pairs: value low, index high */
    CHECK_EQ("minloc tie index", lane(ERM_DT_INT32, ERM_OP_MINLOC, 0x0000000300000005ull,
                                      0x0000000100000005ull), 0x0000000100000005ull);
    CHECK_EQ("minloc value", lane(ERM_DT_INT32, ERM_OP_MINLOC, 0x0000000000000003ull,
                                  0x00000007FFFFFFFEull), 0x00000007FFFFFFFEull);
    CHECK_EQ("maxloc value", lane(ERM_DT_INT32, ERM_OP_MAXLOC, 0x0000000000000003ull,
                                  0x00000007FFFFFFFEull), 0x0000000000000003ull);
    CHECK_EQ("maxloc signed index", lane(ERM_DT_INT32, ERM_OP_MAXLOC, 0x0000000100000009ull,
                                         0xFFFFFFFF00000009ull), 0xFFFFFFFF00000009ull);
    CHECK_EQ("elem minloc64", erm_elem_bytes(ERM_DT_INT64, ERM_OP_MINLOC), 16);
    CHECK_EQ("elem band fp32", erm_elem_bytes(ERM_DT_FP32, ERM_OP_BAND), 0);
    CHECK_EQ("elem minloc uint32", erm_elem_bytes(ERM_DT_UINT32, ERM_OP_MINLOC), 0);
    CHECK_EQ("hpc fp16", erm_supported(0, ERM_DT_FP16, ERM_OP_SUM), 0);
    CHECK_EQ("ai int32", erm_supported(1, ERM_DT_INT32, ERM_OP_SUM), 0);
    CHECK_EQ("ai bf16 max", erm_supported(1, ERM_DT_BF16, ERM_OP_MAX), 1);
    CHECK_EQ("hpc minloc64", erm_supported(0, ERM_DT_INT64, ERM_OP_MAXLOC), 1);
}

static void test_minloc64(void)
{
    uint8_t left[16], right[16], out[16];

    memset(left, 0, 16);
    memset(right, 0, 16);
    left[0] = 4;   /* value 4, index 9 */
    left[8] = 9;
    right[0] = 4;  /* value 4, index 2 */
    right[8] = 2;
    erm_combine(ERM_DT_INT64, ERM_OP_MINLOC, 0, left, right, out, 16);
    CHECK_EQ("minloc64 tie", out[8], 2);
    right[7] = 0x80; /* right value negative */
    erm_combine(ERM_DT_INT64, ERM_OP_MAXLOC, 0, left, right, out, 16);
    CHECK_EQ("maxloc64 value", out[8], 9);
}

static void set_f32(uint8_t *p, uint32_t v) { memcpy(p, &v, 4); }
static uint32_t get_f32(const uint8_t *p)
{
    uint32_t v;

    memcpy(&v, p, 4);
    return v;
}

static void test_trees(void)
{
    struct erm_coll c;
    uint8_t in[8][1024 * 4];
    const uint8_t *inputs[8];
    uint8_t out[1024 * 4];
    unsigned i;

    memset(&c, 0, sizeof(c));
    c.dtype = ERM_DT_FP32;
    c.op = ERM_OP_SUM;
    c.chunk_bytes = 1024;
    c.window = 8;
    c.hd_threshold = 0xFFFFFFFFu;
    for (i = 0; i < 8; i++)
        inputs[i] = in[i];

    /* p = 3: (a + b) + c, 1 + 2^24 rounds to 2^24 */
    c.nranks = 3;
    c.length = 4;
    set_f32(in[0], 0x3F800000);
    set_f32(in[1], 0x4B800000);
    set_f32(in[2], 0xCB800000);
    erm_allreduce(&c, inputs, out);
    CHECK_EQ("p3 fold order", get_f32(out), 0x00000000);

    /* p = 4: doubling gives (x0 + x1) + (x2 + x3), halving-doubling (x0 + x2) + (x1 + x3) */
    c.nranks = 4;
    c.length = 4096;
    memset(in, 0, sizeof(in));
    for (i = 0; i < 4; i++) {
        unsigned chunk;

        for (chunk = 0; chunk < 4; chunk++) {
            uint8_t *p = in[i] + chunk * 1024;

            set_f32(p, i == 0 ? 0x4B800000 : i == 2 ? 0xCB800000 : 0x3F800000);
        }
    }
    erm_allreduce(&c, inputs, out);
    CHECK_EQ("p4 doubling", get_f32(out), 0x3F800000);
    c.hd_threshold = 0;
    CHECK_EQ("p4 uses hd", erm_coll_uses_hd(&c), 1);
    erm_allreduce(&c, inputs, out);
    CHECK_EQ("p4 halving chunk 0", get_f32(out), 0x40000000);
    CHECK_EQ("p4 halving chunk 3", get_f32(out + 3072), 0x40000000);
    c.window = 2;
    CHECK_EQ("p4 window too small", erm_coll_uses_hd(&c), 0);
    c.window = 8;
    c.length = 4096 + 8;
    CHECK_EQ("p4 chunks", erm_coll_chunks(&c), 5);

    /* p = 1 copies */
    c.nranks = 1;
    c.length = 12;
    set_f32(in[0] + 8, 0x12345678);
    erm_allreduce(&c, inputs, out);
    CHECK_EQ("p1 copy", get_f32(out + 8), 0x12345678);

    /* reservations */
    c.nranks = 2;
    c.hd_threshold = 0xFFFFFFFFu;
    c.chunk_bytes = 16384;
    c.length = 128;
    c.window = 4;
    CHECK_EQ("pages small", erm_coll_pages(&c), 2);
    c.length = 65536;
    CHECK_EQ("pages big", erm_coll_pages(&c), 64);
    c.barrier = 1;
    CHECK_EQ("pages barrier", erm_coll_pages(&c), 2);
}

static void test_plan_small(void)
{
    struct erm_coll c;
    uint8_t in[3][256];
    const uint8_t *inputs[3];
    struct erm_plan plan;
    unsigned i;

    memset(&c, 0, sizeof(c));
    c.nranks = 3;
    c.dtype = ERM_DT_FP32;
    c.op = ERM_OP_SUM;
    c.chunk_bytes = 1024;
    c.window = 4;
    c.hd_threshold = 0xFFFFFFFFu;
    c.length = 256;
    c.comm = 7;
    c.gen = 9;
    c.seq = 11;
    for (i = 0; i < 3; i++) {
        unsigned j;

        for (j = 0; j < 64; j++)
            set_f32(in[i] + 4 * j, 0x3F800000 + i);
        inputs[i] = in[i];
    }

    /* rank 1 folds into rank 0 and gets the result back */
    CHECK_EQ("plan r1", erm_plan_rank(&c, 1, inputs, &plan), 0);
    CHECK_EQ("plan r1 count", plan.count, 2);
    CHECK_EQ("plan r1 out step", plan.pkts[0].hdr.step, ERM_STEP_FOLD);
    CHECK_EQ("plan r1 out", plan.pkts[0].outgoing, 1);
    CHECK_EQ("plan r1 out peer", plan.pkts[0].peer, 0);
    CHECK_EQ("plan r1 out src", plan.pkts[0].hdr.src_rank, 1);
    CHECK_EQ("plan r1 out bytes", plan.pkts[0].hdr.payload_bytes, 256);
    CHECK_EQ("plan r1 out data", get_f32(plan.pkts[0].payload), 0x3F800001);
    CHECK_EQ("plan r1 in step", plan.pkts[1].hdr.step, ERM_STEP_POSTFOLD);
    CHECK_EQ("plan r1 in src", plan.pkts[1].hdr.src_rank, 0);
    CHECK_EQ("plan r1 key", plan.pkts[1].hdr.comm | (plan.pkts[1].hdr.gen << 16), 7 | (9 << 16));
    CHECK_EQ("plan r1 seq", plan.pkts[1].hdr.seq, 11);
    CHECK_EQ("plan r1 dtype_op", plan.pkts[1].hdr.dtype_op, 0x01);
    CHECK_EQ("plan r1 result", get_f32(plan.pkts[1].payload), get_f32(plan.result));
    erm_plan_free(&plan);

    /* rank 0: fold in, one doubling step with rank 2, post-fold out */
    CHECK_EQ("plan r0", erm_plan_rank(&c, 0, inputs, &plan), 0);
    CHECK_EQ("plan r0 count", plan.count, 4);
    CHECK_EQ("plan r0 fold in", plan.pkts[0].hdr.step | (plan.pkts[0].outgoing << 8), 0);
    CHECK_EQ("plan r0 step1 out peer", plan.pkts[1].peer, 2);
    CHECK_EQ("plan r0 step1 slot", plan.pkts[1].slot, 1);
    CHECK_EQ("plan r0 step1 data", get_f32(plan.pkts[1].payload),
             erm_fp_add(ERM_DT_FP32, 0x3F800000, 0x3F800001, 0));
    CHECK_EQ("plan r0 step1 in data", get_f32(plan.pkts[2].payload), 0x3F800002);
    CHECK_EQ("plan r0 postfold", plan.pkts[3].hdr.step, ERM_STEP_POSTFOLD);
    erm_plan_free(&plan);

    /* barrier: header only */
    c.barrier = 1;
    c.length = 0;
    CHECK_EQ("plan barrier", erm_plan_rank(&c, 2, inputs, &plan), 0);
    CHECK_EQ("plan barrier count", plan.count, 2);
    CHECK_EQ("plan barrier bytes", plan.pkts[0].hdr.payload_bytes, 0);
    CHECK_EQ("plan barrier chunk", plan.pkts[0].hdr.chunk, 0);
    erm_plan_free(&plan);
}

/* every packet a rank sends is one its peer expects, with the same key and payload */
static void test_plan_consistency(void)
{
    static const uint32_t rank_counts[] = {2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 17, 31, 32};
    unsigned n;

    srand(1);
    for (n = 0; n < sizeof(rank_counts) / sizeof(rank_counts[0]); n++) {
        unsigned variant;

        for (variant = 0; variant < 3; variant++) {
            struct erm_coll c;
            uint32_t p = rank_counts[n];
            uint8_t **in = (uint8_t **)calloc(p, sizeof(uint8_t *));
            struct erm_plan *plans = (struct erm_plan *)calloc(p, sizeof(struct erm_plan));
            uint32_t r, i, total_out = 0, matched = 0;

            memset(&c, 0, sizeof(c));
            c.nranks = p;
            c.dtype = ERM_DT_FP32;
            c.op = ERM_OP_SUM;
            c.chunk_bytes = 1024;
            c.window = 32;
            c.hd_threshold = variant == 0 ? 0xFFFFFFFFu : 0;
            c.length = variant == 2 ? 0 : 1024u * (1u + (unsigned)rand() % 40u) - 4u * (unsigned)(rand() % 3);
            c.barrier = variant == 2;
            for (r = 0; r < p; r++) {
                in[r] = (uint8_t *)malloc(c.length + 1u);
                for (i = 0; i < c.length; i += 4)
                    set_f32(in[r] + i, 0x3F000000u + ((unsigned)rand() & 0xFFFFFu));
            }
            for (r = 0; r < p; r++)
                erm_plan_rank(&c, r, (const uint8_t *const *)in, &plans[r]);
            for (r = 0; r < p; r++) {
                for (i = 0; i < plans[r].count; i++) {
                    struct erm_pkt *out = &plans[r].pkts[i];
                    struct erm_plan *peer = &plans[out->peer];
                    uint32_t j;

                    if (!out->outgoing)
                        continue;
                    total_out++;
                    for (j = 0; j < peer->count; j++) {
                        struct erm_pkt *in_pkt = &peer->pkts[j];

                        if (in_pkt->outgoing || in_pkt->peer != r ||
                            memcmp(&in_pkt->hdr, &out->hdr, sizeof(out->hdr)) != 0)
                            continue;
                        if (out->hdr.payload_bytes &&
                            memcmp(in_pkt->payload, out->payload, out->hdr.payload_bytes) != 0)
                            continue;
                        matched++;
                        break;
                    }
                }
                if (r > 0 && plans[r].length &&
                    memcmp(plans[r].result, plans[0].result, plans[r].length) != 0)
                    CHECK_EQ("plan results equal", r, 0);
            }
            CHECK_EQ("plan sends matched", matched, total_out);
            for (r = 0; r < p; r++) {
                uint32_t count_in = 0, count_out = 0;

                for (i = 0; i < plans[r].count; i++) {
                    if (plans[r].pkts[i].outgoing)
                        count_out++;
                    else
                        count_in++;
                }
                CHECK_EQ("plan in equals out", count_in, count_out);
                erm_plan_free(&plans[r]);
                free(in[r]);
            }
            free(in);
            free(plans);
        }
    }
}

static void test_engine(void)
{
    static struct erm_engine_model e;
    struct erm_comm_entry entry;
    struct erm_cmd cmd;
    struct erm_cpl cpl;
    struct erm_coll coll;
    int flags;

    erm_engine_reset(&e, 0);
    memset(&entry, 0, sizeof(entry));
    entry.nranks = 2;
    entry.rank = 1;
    entry.chunk_code = 2;
    entry.window = 8;
    entry.quota = 16;

    memset(&cmd, 0, sizeof(cmd));
    cmd.opcode = ERM_OPC_ALLREDUCE;
    cmd.dtype_op = ERM_DT_FP32 | (ERM_OP_SUM << 4);
    cmd.comm = 5;
    cmd.length = 64;
    cmd.user_tag = 0xABCD;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("invalid comm", cpl.status, ERM_ST_INVALID_COMM);
    CHECK_EQ("tag", cpl.user_tag, 0xABCD);

    cmd.opcode = ERM_OPC_COMMIT;
    cmd.new_gen = 3;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit no shadow", cpl.status, ERM_ST_INVALID_COMM);

    CHECK_EQ("shadow ok", erm_engine_shadow(&e, 5, &entry), 0);
    entry.window = 32;
    entry.chunk_code = 4;
    CHECK_EQ("shadow too big", erm_engine_shadow(&e, 5, &entry), 1);
    entry.window = 16;
    CHECK_EQ("shadow 256 KiB", erm_engine_shadow(&e, 5, &entry), 0);
    entry.chunk_code = 5;
    entry.window = 2;
    CHECK_EQ("shadow chunk code", erm_engine_shadow(&e, 5, &entry), 1);
    entry.chunk_code = 2;
    entry.window = 1;
    CHECK_EQ("shadow window 1", erm_engine_shadow(&e, 5, &entry), 1);
    entry.window = 8;
    entry.rank = 2;
    CHECK_EQ("shadow rank", erm_engine_shadow(&e, 5, &entry), 1);
    entry.rank = 1;
    entry.quota = 65;
    CHECK_EQ("shadow quota", erm_engine_shadow(&e, 5, &entry), 1);
    entry.quota = 16;
    CHECK_EQ("shadow again", erm_engine_shadow(&e, 5, &entry), 0);

    flags = erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("create", cpl.status, ERM_ST_OK);
    CHECK_EQ("create gen", cpl.gen, 3);
    CHECK_EQ("create flags", flags, ERM_CMD_GEN_KNOWN);

    cmd.opcode = ERM_OPC_ALLREDUCE;
    flags = erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("allreduce ok", cpl.status, ERM_ST_OK);
    CHECK_EQ("allreduce flags", flags, ERM_CMD_COLLECTIVE | ERM_CMD_GEN_KNOWN);
    CHECK_EQ("seq 0", cpl.seq, 0);
    CHECK_EQ("coll chunk", coll.chunk_bytes, 4096);
    cmd.opcode = ERM_OPC_BARRIER;
    cmd.dtype_op = 0xFF;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("barrier seq 1", cpl.seq, 1);
    CHECK_EQ("barrier status", cpl.status, ERM_ST_OK);

    cmd.opcode = ERM_OPC_ALLREDUCE;
    cmd.dtype_op = ERM_DT_FP16 | (ERM_OP_SUM << 4);
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("unsupported", cpl.status, ERM_ST_UNSUPPORTED);
    CHECK_EQ("unsupported gen and seq", cpl.gen | cpl.seq, 0);
    cmd.dtype_op = ERM_DT_FP32 | (ERM_OP_BAND << 4);
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("unsupported op", cpl.status, ERM_ST_UNSUPPORTED);
    cmd.dtype_op = ERM_DT_FP64 | (ERM_OP_SUM << 4);
    cmd.length = 12;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("length not multiple", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.length = 0;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("length 0", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.length = 65536u * 4096u + 8u;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("too many chunks", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.length = 65536u * 4096u;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("most chunks", cpl.status, ERM_ST_OK);
    CHECK_EQ("seq 2", cpl.seq, 2);
    cmd.opcode = 0x7F;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("bad opcode", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.opcode = ERM_OPC_NOP;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("nop", cpl.status | cpl.seq, ERM_ST_OK);

    /* commits */
    cmd.opcode = ERM_OPC_COMMIT;
    cmd.new_gen = 4;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit without shadow", cpl.status, ERM_ST_BAD_COMMAND);
    CHECK_EQ("commit without shadow gen", cpl.gen, 3);
    erm_engine_shadow(&e, 5, &entry);
    cmd.new_gen = 3;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit same gen", cpl.status, ERM_ST_GEN_BUSY);
    cmd.new_gen = 3 + 128;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit 128 ahead", cpl.status, ERM_ST_GEN_BUSY);
    cmd.new_gen = 3 + 127;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit 127 ahead", cpl.status, ERM_ST_OK);
    CHECK_EQ("commit gen", cpl.gen, 130);
    cmd.opcode = ERM_OPC_BARRIER;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("seq restarts", cpl.seq, 0);
    CHECK_EQ("seq gen", cpl.gen, 130);
    CHECK_EQ("wrap ahead", erm_gen_ahead(250, 3), 1);
    CHECK_EQ("wrap behind", erm_gen_ahead(3, 250), 0);

    erm_engine_destroy(&e, 5);
    cmd.opcode = ERM_OPC_COMMIT;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("commit after destroy", cpl.status, ERM_ST_INVALID_COMM);
}


static void test_fp8_convert(void)
{
    /* E4M3 widening */
    CHECK_EQ("e4m3 +0", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x00), 0x00000000);
    CHECK_EQ("e4m3 -0", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x80), 0x80000000);
    CHECK_EQ("e4m3 min sub", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x01), 0x3B000000);
    CHECK_EQ("e4m3 max sub", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x07), 0x3C600000);
    CHECK_EQ("e4m3 min normal", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x08), 0x3C800000);
    CHECK_EQ("e4m3 one", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x38), 0x3F800000);
    CHECK_EQ("e4m3 max", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x7E), 0x43E00000);
    CHECK_EQ("e4m3 -max", erm_fp8_widen(ERM_DT_FP8_E4M3, 0xFE), 0xC3E00000);
    CHECK_EQ("e4m3 top exponent", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x78), 0x43800000);
    CHECK_EQ("e4m3 nan", erm_fp8_widen(ERM_DT_FP8_E4M3, 0x7F), 0x7FC00000);
    CHECK_EQ("e4m3 -nan", erm_fp8_widen(ERM_DT_FP8_E4M3, 0xFF), 0xFFC00000);

    /* E5M2 widening */
    CHECK_EQ("e5m2 min sub", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x01), 0x37800000);
    CHECK_EQ("e5m2 max sub", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x03), 0x38400000);
    CHECK_EQ("e5m2 min normal", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x04), 0x38800000);
    CHECK_EQ("e5m2 one", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x3C), 0x3F800000);
    CHECK_EQ("e5m2 max", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x7B), 0x47600000);
    CHECK_EQ("e5m2 inf", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x7C), 0x7F800000);
    CHECK_EQ("e5m2 -inf", erm_fp8_widen(ERM_DT_FP8_E5M2, 0xFC), 0xFF800000);
    CHECK_EQ("e5m2 nan 1", erm_fp8_widen(ERM_DT_FP8_E5M2, 0x7D), 0x7FC00000);
    CHECK_EQ("e5m2 -nan 3", erm_fp8_widen(ERM_DT_FP8_E5M2, 0xFF), 0xFFC00000);

    /* E4M3 narrowing */
    CHECK_EQ("e4m3 n one", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x3F800000), 0x38);
    CHECK_EQ("e4m3 n -0", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x80000000), 0x80);
    CHECK_EQ("e4m3 n 400 tie down", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x43C80000), 0x7C);
    CHECK_EQ("e4m3 n 416 exact", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x43D00000), 0x7D);
    CHECK_EQ("e4m3 n 432 tie up", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x43D80000), 0x7E);
    CHECK_EQ("e4m3 n 464 tie to max", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x43E80000), 0x7E);
    CHECK_EQ("e4m3 n above 464 saturates", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x43E80001), 0x7E);
    CHECK_EQ("e4m3 n fp32 max", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x7F7FFFFF), 0x7E);
    CHECK_EQ("e4m3 n -fp32 max", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0xFF7FFFFF), 0xFE);
    CHECK_EQ("e4m3 n inf", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x7F800000), 0x7F);
    CHECK_EQ("e4m3 n -inf", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0xFF800000), 0xFF);
    CHECK_EQ("e4m3 n snan", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x7F800001), 0x7F);
    CHECK_EQ("e4m3 n -qnan", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0xFFC00000), 0xFF);
    CHECK_EQ("e4m3 n half min sub", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x3A800000), 0x00);
    CHECK_EQ("e4m3 n above half min sub", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x3A800001), 0x01);
    CHECK_EQ("e4m3 n sub tie even", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x3B400000), 0x02);
    CHECK_EQ("e4m3 n sub to normal", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x3C700000), 0x08);
    CHECK_EQ("e4m3 n fp32 sub", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x00000001), 0x00);
    CHECK_EQ("e4m3 n -fp32 sub", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x807FFFFF), 0x80);
    CHECK_EQ("e4m3 n fp32 min normal", erm_fp8_narrow(ERM_DT_FP8_E4M3, 0x80800000), 0x80);

    /* E5M2 narrowing */
    CHECK_EQ("e5m2 n one", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x3F800000), 0x3C);
    CHECK_EQ("e5m2 n 1.125 tie down", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x3F900000), 0x3C);
    CHECK_EQ("e5m2 n 1.375 tie up", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x3FB00000), 0x3E);
    CHECK_EQ("e5m2 n below overflow", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x476FFFFF), 0x7B);
    CHECK_EQ("e5m2 n tie to inf", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x47700000), 0x7C);
    CHECK_EQ("e5m2 n -fp32 max", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0xFF7FFFFF), 0xFC);
    CHECK_EQ("e5m2 n inf", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x7F800000), 0x7C);
    CHECK_EQ("e5m2 n nan", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x7FC12345), 0x7E);
    CHECK_EQ("e5m2 n -snan", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0xFF800001), 0xFE);
    CHECK_EQ("e5m2 n half min sub", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x37000000), 0x00);
    CHECK_EQ("e5m2 n above half min sub", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x37000001), 0x01);
    CHECK_EQ("e5m2 n fp32 sub", erm_fp8_narrow(ERM_DT_FP8_E5M2, 0x80000001), 0x80);
}

/* every FP8 value comes back, and narrow(widen(narrow(x))) = narrow(x) for every sampled x */
static void test_fp8_round_trip(void)
{
    static const unsigned types[] = {ERM_DT_FP8_E4M3, ERM_DT_FP8_E5M2};
    unsigned t;

    for (t = 0; t < 2; t++) {
        unsigned dtype = types[t];
        uint32_t x, back_failures = 0, stable_failures = 0;
        uint64_t step;

        for (x = 0; x < 256; x++) {
            uint32_t expected = x;

            if (dtype == ERM_DT_FP8_E5M2 && (x & 0x7Fu) > 0x7Cu)
                expected = (x & 0x80u) | 0x7Eu;
            if (erm_fp8_narrow(dtype, erm_fp8_widen(dtype, x)) != expected)
                back_failures++;
        }
        for (step = 0; step <= 0xFFFFFFFFull; step += 1021u) {
            uint32_t narrow = erm_fp8_narrow(dtype, (uint32_t)step);

            if (erm_fp8_narrow(dtype, erm_fp8_widen(dtype, narrow)) != narrow)
                stable_failures++;
        }
        CHECK_EQ(dtype == ERM_DT_FP8_E4M3 ? "e4m3 round trip" : "e5m2 round trip", back_failures, 0);
        CHECK_EQ(dtype == ERM_DT_FP8_E4M3 ? "e4m3 narrow stable" : "e5m2 narrow stable",
                 stable_failures, 0);
    }
}

/* two ranks by hand, then every rank count against a widened FP32 run of the same tree */
static void test_fp8_collective(void)
{
    static const uint32_t rank_counts[] = {2, 3, 4, 5, 8, 6, 12, 7};
    struct erm_coll c;
    uint8_t in[2][4] = {{0x38, 0x7E, 0x7F, 0x01}, {0x38, 0x7E, 0x38, 0x81}};
    const uint8_t *inputs[2] = {in[0], in[1]};
    struct erm_plan plan;
    unsigned n, variant;

    memset(&c, 0, sizeof(c));
    c.nranks = 2;
    c.dtype = ERM_DT_FP8_E4M3;
    c.op = ERM_OP_SUM;
    c.chunk_bytes = 1024;
    c.window = 4;
    c.hd_threshold = 0xFFFFFFFFu;
    c.length = 4;
    c.narrow = 1;
    c.ftz = 1;
    CHECK_EQ("fp8 wire bytes", erm_coll_wire_bytes(&c), 16);
    CHECK_EQ("fp8 narrowed bytes", erm_coll_dst_bytes(&c), 4);
    CHECK_EQ("fp8 plan", erm_plan_rank(&c, 0, inputs, &plan), 0);
    CHECK_EQ("fp8 plan length", plan.length, 4);
    CHECK_EQ("fp8 1+1", plan.result[0], 0x40);
    CHECK_EQ("fp8 448+448 saturates", plan.result[1], 0x7E);
    CHECK_EQ("fp8 nan+1", plan.result[2], 0x7F);
    CHECK_EQ("fp8 x-x", plan.result[3], 0x00);
    CHECK_EQ("fp8 header dtype", plan.pkts[0].hdr.dtype_op, ERM_DT_FP8_E4M3);
    CHECK_EQ("fp8 header flags", plan.pkts[0].hdr.flags, ERM_HDR_FLAG_FTZ | ERM_HDR_FLAG_NARROW);
    CHECK_EQ("fp8 payload bytes", plan.pkts[0].hdr.payload_bytes, 16);
    CHECK_EQ("fp8 payload widened", get_f32(plan.pkts[0].payload + 4), 0x43E00000);
    erm_plan_free(&plan);
    c.narrow = 0;
    CHECK_EQ("fp8 plan fp32", erm_plan_rank(&c, 1, inputs, &plan), 0);
    CHECK_EQ("fp8 fp32 length", plan.length, 16);
    CHECK_EQ("fp8 fp32 896", get_f32(plan.result + 4), 0x44600000);
    CHECK_EQ("fp8 fp32 nan", get_f32(plan.result + 8), 0x7FC00000);
    CHECK_EQ("fp8 fp32 header flags", plan.pkts[0].hdr.flags, ERM_HDR_FLAG_FTZ);
    erm_plan_free(&plan);

    srand(2);
    for (n = 0; n < sizeof(rank_counts) / sizeof(rank_counts[0]); n++) {
        for (variant = 0; variant < 8; variant++) {
            uint32_t p = rank_counts[n];
            uint8_t **src = (uint8_t **)calloc(p, sizeof(uint8_t *));
            uint8_t **wide = (uint8_t **)calloc(p, sizeof(uint8_t *));
            struct erm_plan *plans = (struct erm_plan *)calloc(p, sizeof(struct erm_plan));
            struct erm_coll fp32;
            uint8_t *expected;
            uint32_t r, i, total_out = 0, matched = 0, wrong = 0, resent = 0;

            memset(&c, 0, sizeof(c));
            c.nranks = p;
            c.dtype = (variant & 1) ? ERM_DT_FP8_E5M2 : ERM_DT_FP8_E4M3;
            c.op = (variant & 4) ? ERM_OP_MAX : ERM_OP_SUM;
            c.narrow = (variant >> 1) & 1;
            c.chunk_bytes = 1024;
            c.window = 32;
            c.hd_threshold = n & 1 ? 0 : 0xFFFFFFFFu;
            c.length = 256u * (1u + (unsigned)rand() % 40u) - (unsigned)(rand() % 7);
            fp32 = c;
            fp32.dtype = ERM_DT_FP32;
            fp32.length = 4u * c.length;
            fp32.narrow = 0;
            for (r = 0; r < p; r++) {
                src[r] = (uint8_t *)malloc(c.length);
                wide[r] = (uint8_t *)malloc(fp32.length);
                for (i = 0; i < c.length; i++) {
                    src[r][i] = (uint8_t)rand();
                    set_f32(wide[r] + 4u * i, erm_fp8_widen(c.dtype, src[r][i]));
                }
            }
            expected = (uint8_t *)malloc(fp32.length);
            erm_allreduce(&fp32, (const uint8_t *const *)wide, expected);
            if (c.narrow)
                for (i = 0; i < c.length; i++)
                    expected[i] = (uint8_t)erm_fp8_narrow(c.dtype, get_f32(expected + 4u * i));
            for (r = 0; r < p; r++)
                erm_plan_rank(&c, r, (const uint8_t *const *)src, &plans[r]);

            for (r = 0; r < p; r++) {
                if (plans[r].length != erm_coll_dst_bytes(&c) ||
                    memcmp(plans[r].result, expected, plans[r].length) != 0)
                    wrong++;
                for (i = 0; i < plans[r].count; i++) {
                    struct erm_pkt *out = &plans[r].pkts[i];
                    struct erm_plan *peer = &plans[out->peer];
                    uint32_t j;

                    if (!out->outgoing)
                        continue;
                    total_out++;
                    if (out->hdr.step == ERM_STEP_POSTFOLD && c.narrow)
                        for (j = 0; j + 4u <= out->hdr.payload_bytes; j += 4u) {
                            uint32_t v = get_f32(out->payload + j);

                            resent += v != erm_fp8_widen(c.dtype, erm_fp8_narrow(c.dtype, v));
                        }
                    for (j = 0; j < peer->count; j++) {
                        struct erm_pkt *in_pkt = &peer->pkts[j];

                        if (in_pkt->outgoing || in_pkt->peer != r ||
                            memcmp(&in_pkt->hdr, &out->hdr, sizeof(out->hdr)) != 0)
                            continue;
                        if (memcmp(in_pkt->payload, out->payload, out->hdr.payload_bytes) != 0)
                            continue;
                        matched++;
                        break;
                    }
                }
            }
            CHECK_EQ("fp8 results", wrong, 0);
            CHECK_EQ("fp8 sends matched", matched, total_out);
            /* kept blocks leave from scratch unrounded, so only the others are fixed points */
            if (p == 3 && c.hd_threshold == 0 && c.op == ERM_OP_SUM && c.narrow)
                CHECK_EQ("fp8 post-fold mixes scratch and destination", resent != 0, 1);
            for (r = 0; r < p; r++) {
                erm_plan_free(&plans[r]);
                free(src[r]);
                free(wide[r]);
            }
            free(expected);
            free(src);
            free(wide);
            free(plans);
        }
    }
}

static void test_fp8_engine(void)
{
    static struct erm_engine_model e;
    struct erm_comm_entry entry;
    struct erm_cmd cmd;
    struct erm_cpl cpl;
    struct erm_coll coll;

    memset(&entry, 0, sizeof(entry));
    entry.nranks = 2;
    entry.chunk_code = 2;
    entry.window = 8;
    entry.quota = 16;
    memset(&cmd, 0, sizeof(cmd));
    cmd.opcode = ERM_OPC_COMMIT;
    cmd.comm = 9;
    cmd.new_gen = 1;

    /* builds without FP8 */
    erm_engine_reset(&e, 1);
    erm_engine_shadow(&e, 9, &entry);
    erm_engine_command(&e, &cmd, &cpl, &coll);
    cmd.opcode = ERM_OPC_ALLREDUCE;
    cmd.dtype_op = ERM_DT_FP8_E4M3 | (ERM_OP_SUM << 4);
    cmd.length = 100;
    cmd.src_addr = 0x1000;
    cmd.dst_addr = 0x2000;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 rejected by ai", cpl.status, ERM_ST_UNSUPPORTED);
    CHECK_EQ("fp8 ai support", erm_supported(1, ERM_DT_FP8_E5M2, ERM_OP_MIN), 0);
    CHECK_EQ("fp8 hpc support", erm_supported(0, ERM_DT_FP8_E5M2, ERM_OP_SUM), 0);
    CHECK_EQ("fp8 band", erm_supported(ERM_MODEL_AI_FP8, ERM_DT_FP8_E4M3, ERM_OP_BAND), 0);
    CHECK_EQ("fp8 element", erm_elem_bytes(ERM_DT_FP8_E5M2, ERM_OP_MAX), 1);

    /* the AI build with FP8 */
    erm_engine_reset(&e, ERM_MODEL_AI_FP8);
    cmd.opcode = ERM_OPC_COMMIT;
    erm_engine_shadow(&e, 9, &entry);
    erm_engine_command(&e, &cmd, &cpl, &coll);
    cmd.opcode = ERM_OPC_ALLREDUCE;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 ok", cpl.status, ERM_ST_OK);
    CHECK_EQ("fp8 coll length", coll.length, 100);
    CHECK_EQ("fp8 coll fp32 destination", coll.narrow, 0);
    CHECK_EQ("fp8 coll chunks", erm_coll_chunks(&coll), 1);
    cmd.dst_addr = cmd.src_addr;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 in place to fp32", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.flags = ERM_CMD_FLAG_NARROW;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 in place narrowed", cpl.status, ERM_ST_OK);
    CHECK_EQ("fp8 coll narrowed", coll.narrow, 1);
    cmd.dtype_op = ERM_DT_FP32 | (ERM_OP_SUM << 4);
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("narrow ignored for fp32", coll.narrow, 0);
    cmd.dtype_op = ERM_DT_FP8_E5M2 | (ERM_OP_SUM << 4);
    cmd.length = 65536u * 1024u;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 most chunks", cpl.status, ERM_ST_OK);
    CHECK_EQ("fp8 chunk count", erm_coll_chunks(&coll), 65536);
    cmd.length++;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 too many chunks", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.comm = 10;
    cmd.length = 256u * 1024u * 1024u + 1u;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 over 1 GiB on the wire", cpl.status, ERM_ST_BAD_COMMAND);
    cmd.length = 256u * 1024u * 1024u;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("fp8 invalid comm", cpl.status, ERM_ST_INVALID_COMM);
}

/* the example of Host memory errors, then the ring and queue error states */
static void test_host_errors(void)
{
    static struct erm_engine_model e;
    unsigned buffer_read = erm_host_err_clients(ERM_ERR_AREA_BUFFER, 0);

    erm_engine_reset(&e, 0);
    CHECK_EQ("no error", erm_engine_host_err_status(&e), 0);
    erm_engine_host_error(&e, buffer_read, 0, 0, 0, 0x10800);
    CHECK_EQ("first error status", erm_engine_host_err_status(&e), 0x11);
    CHECK_EQ("load accepted", erm_engine_host_err_match(&e, 0x11), 1);
    CHECK_EQ("send accepted", erm_engine_host_err_match(&e, 0x21), 1);
    CHECK_EQ("write-back refused", erm_engine_host_err_match(&e, 0x31), 0);
    CHECK_EQ("first error address", e.host_err.addr, 0x10800);
    CHECK_EQ("one error", e.host_err.count, 1);
    CHECK_EQ("abort reason", erm_abort_status(ERM_ST_OK, ERM_ST_HOST_ERROR), ERM_ST_HOST_ERROR);
    CHECK_EQ("first reason kept", erm_abort_status(ERM_ST_PEER_ABORT, ERM_ST_HOST_ERROR),
             ERM_ST_PEER_ABORT);

    /* a later write DECERR only sets MORE */
    erm_engine_host_error(&e, erm_host_err_clients(ERM_ERR_AREA_BUFFER, 1), 0, 1, 1, 0x20000);
    CHECK_EQ("more", erm_engine_host_err_status(&e), 0x19);
    CHECK_EQ("two errors", e.host_err.count, 2);
    erm_engine_host_err_clear(&e);
    CHECK_EQ("cleared", erm_engine_host_err_status(&e), 0);
    CHECK_EQ("count kept", e.host_err.count, 2);

    /* ring 3 fetch, then queue 5 entry */
    erm_engine_host_error(&e, erm_host_err_clients(ERM_ERR_AREA_RING, 0), 3, 0, 1, 0x4000);
    CHECK_EQ("fetch status", erm_engine_host_err_status(&e), 0x305);
    CHECK_EQ("ring in error", e.host_err.ring_error, 0x8);
    erm_engine_ring_restart(&e, 3);
    CHECK_EQ("ring restarted", e.host_err.ring_error, 0);
    erm_engine_host_err_clear(&e);
    erm_engine_host_error(&e, erm_host_err_clients(ERM_ERR_AREA_QUEUE, 1), 5, 1, 0, 0x8010);
    CHECK_EQ("entry status", erm_engine_host_err_status(&e), 0x553);
    CHECK_EQ("failed entry dropped", e.host_err.cpl_drops, 1);
    CHECK_EQ("queue 5 drops", erm_engine_cpl_dropped(&e, 5), 1);
    CHECK_EQ("queue 4 writes", erm_engine_cpl_dropped(&e, 4), 0);
    CHECK_EQ("drop count", e.host_err.cpl_drops, 2);
    erm_engine_cq_disable(&e, 5);
    CHECK_EQ("queue 5 writes again", erm_engine_cpl_dropped(&e, 5), 0);
}

int main(void)
{
    test_fp_add();
    test_fp_minmax();
    test_integer();
    test_minloc64();
    test_trees();
    test_plan_small();
    test_plan_consistency();
    test_engine();
    test_host_errors();
    test_fp8_convert();
    test_fp8_round_trip();
    test_fp8_collective();
    test_fp8_engine();
    printf("%d passed, %d failed\n", checks - failures, failures);
    return failures != 0;
}
