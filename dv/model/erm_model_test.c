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
    CHECK_EQ("p4 window 2 halving", erm_coll_uses_hd(&c), 1);
    c.window = 8;
    c.length = 4096 + 8;
    CHECK_EQ("p4 chunks", erm_coll_chunks(&c), 5);
    CHECK_EQ("p4 whole chunks halving", erm_coll_hd_chunks(&c), 4);
    CHECK_EQ("p4 trailing chunk doubling", erm_coll_chunk_hd(&c, 4), 0);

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
    CHECK_EQ("pages small", erm_coll_pages(&c, 0), 2);
    c.length = 65536;
    CHECK_EQ("pages big", erm_coll_pages(&c, 1), 64);
    c.barrier = 1;
    CHECK_EQ("pages barrier", erm_coll_pages(&c, 0), 1);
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

        for (variant = 0; variant < 4; variant++) {
            struct erm_coll c;
            uint32_t p = rank_counts[n];
            uint8_t **in = (uint8_t **)calloc(p, sizeof(uint8_t *));
            struct erm_plan *plans = (struct erm_plan *)calloc(p, sizeof(struct erm_plan));
            uint32_t r, i, total_out = 0, matched = 0;

            memset(&c, 0, sizeof(c));
            c.nranks = p;
            c.dtype = ERM_DT_FP32;
            c.op = ERM_OP_SUM;
            c.chunk_bytes = variant == 3 ? 4096 : 1024;
            c.window = variant == 3 ? 2 : 32;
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

/* one expected packet of a plan, every payload element equal to value */
struct want_pkt {
    int      outgoing;
    unsigned step;
    uint32_t chunk;
    uint32_t peer;
    unsigned slot;
    uint32_t offset;
    uint32_t bytes;
    uint32_t value;
};

static const struct erm_pkt *find_pkt(const struct erm_plan *plan, int outgoing, unsigned step,
                                      uint32_t chunk)
{
    uint32_t i;

    for (i = 0; i < plan->count; i++) {
        const struct erm_pkt *pkt = &plan->pkts[i];

        if (pkt->outgoing == outgoing && pkt->hdr.step == step && pkt->hdr.chunk == chunk)
            return pkt;
    }
    return NULL;
}

/* drops the packets of every other chunk */
static void only_chunk(struct erm_plan *plan, uint32_t chunk)
{
    uint32_t i, kept = 0;

    for (i = 0; i < plan->count; i++) {
        if (plan->pkts[i].hdr.chunk == chunk) {
            struct erm_pkt keep = plan->pkts[i];

            plan->pkts[i] = plan->pkts[kept];
            plan->pkts[kept++] = keep;
        }
    }
    for (i = kept; i < plan->count; i++)
        free(plan->pkts[i].payload);
    plan->count = kept;
}

static void check_plan(const char *name, const struct erm_plan *plan, const struct want_pkt *want,
                       unsigned count, uint32_t rank)
{
    char what[96];
    unsigned i;

    snprintf(what, sizeof(what), "%s count", name);
    CHECK_EQ(what, plan->count, count);
    for (i = 0; i < count; i++) {
        const struct want_pkt *w = &want[i];
        const struct erm_pkt *pkt = find_pkt(plan, w->outgoing, w->step, w->chunk);
        uint32_t j, odd = 0;

        snprintf(what, sizeof(what), "%s %s step %u chunk %u", name, w->outgoing ? "send" : "receive",
                 w->step, (unsigned)w->chunk);
        CHECK_EQ(what, pkt != NULL, 1);
        if (!pkt)
            continue;
        CHECK_EQ(what, pkt->peer, w->peer);
        CHECK_EQ(what, pkt->slot, w->slot);
        CHECK_EQ(what, pkt->offset, w->offset);
        CHECK_EQ(what, pkt->hdr.payload_bytes, w->bytes);
        CHECK_EQ(what, pkt->hdr.src_rank, w->outgoing ? rank : w->peer);
        for (j = 0; j + 4u <= pkt->hdr.payload_bytes; j += 4u)
            odd += get_f32(pkt->payload + j) != w->value;
        snprintf(what, sizeof(what), "%s %s step %u chunk %u payload", name,
                 w->outgoing ? "send" : "receive", w->step, (unsigned)w->chunk);
        CHECK_EQ(what, odd, 0);
        if (odd)
            printf("  first element 0x%x expected 0x%x\n", get_f32(pkt->payload), w->value);
    }
}

/* UINT32 sums of rank weights 1 << rank, so a partial names the ranks it holds */
struct weighted {
    struct erm_coll c;
    uint8_t       **in;
    uint32_t        nranks;
};

static void weighted_open(struct weighted *w, uint32_t nranks, uint32_t chunk_bytes,
                          uint32_t length, int unit)
{
    uint32_t r, i;

    memset(&w->c, 0, sizeof(w->c));
    w->c.nranks = nranks;
    w->c.chunk_bytes = chunk_bytes;
    w->c.window = 4;
    w->c.hd_threshold = 0;
    w->c.length = length;
    w->c.dtype = ERM_DT_UINT32;
    w->c.op = ERM_OP_SUM;
    w->nranks = nranks;
    w->in = (uint8_t **)calloc(nranks, sizeof(uint8_t *));
    for (r = 0; r < nranks; r++) {
        w->in[r] = (uint8_t *)malloc(length);
        for (i = 0; i < length; i += 4)
            set_f32(w->in[r] + i, unit ? 1u : 1u << r);
    }
}

static void weighted_plan(struct weighted *w, const char *name, uint32_t rank,
                          const struct want_pkt *want, unsigned count)
{
    struct erm_plan plan;

    CHECK_EQ(name, erm_plan_rank(&w->c, rank, (const uint8_t *const *)w->in, &plan), 0);
    check_plan(name, &plan, want, count, rank);
    erm_plan_free(&plan);
}

static void weighted_close(struct weighted *w)
{
    uint32_t r;

    for (r = 0; r < w->nranks; r++)
        free(w->in[r]);
    free(w->in);
}

#define COUNT_OF(a) (sizeof(a) / sizeof((a)[0]))

static void test_hd_plans(void)
{
    struct weighted w;

    /* p = 2, two whole chunks of two 512-byte blocks and a 512-byte chunk by doubling */
    static const struct want_pkt p2_rank0[] = {
        {1, 1, 0, 1, 1, 512, 512, 0x1},     {0, 1, 0, 1, 1, 0, 512, 0x2},
        {1, 33, 0, 1, 1, 0, 512, 0x3},      {0, 33, 0, 1, 1, 512, 512, 0x3},
        {1, 1, 1, 1, 1, 1536, 512, 0x1},    {0, 1, 1, 1, 1, 1024, 512, 0x2},
        {1, 33, 1, 1, 1, 1024, 512, 0x3},   {0, 33, 1, 1, 1, 1536, 512, 0x3},
        {1, 1, 2, 1, 1, 2048, 512, 0x1},    {0, 1, 2, 1, 1, 2048, 512, 0x2},
    };
    /* p = 3, rank 1 folds into rank 0 */
    static const struct want_pkt p3_rank0[] = {
        {0, 0, 0, 1, 0, 0, 1024, 0x2},      {1, 1, 0, 2, 1, 512, 512, 0x3},
        {0, 1, 0, 2, 1, 0, 512, 0x4},       {1, 33, 0, 2, 1, 0, 512, 0x7},
        {0, 33, 0, 2, 1, 512, 512, 0x7},    {1, 63, 0, 1, 0, 0, 1024, 0x7},
    };
    static const struct want_pkt p3_rank1[] = {
        {1, 0, 0, 0, 0, 0, 1024, 0x2},      {0, 63, 0, 0, 0, 0, 1024, 0x7},
    };
    static const struct want_pkt p3_rank2[] = {
        {1, 1, 0, 0, 1, 0, 512, 0x4},       {0, 1, 0, 0, 1, 512, 512, 0x3},
        {1, 33, 0, 0, 1, 512, 512, 0x7},    {0, 33, 0, 0, 1, 0, 512, 0x7},
    };
    /* p = 5, rank 3 is survivor 2, blocks of 256 bytes */
    static const struct want_pkt p5_rank3[] = {
        {1, 1, 0, 0, 2, 0, 512, 0x08},      {0, 1, 0, 0, 2, 512, 512, 0x03},
        {1, 2, 0, 4, 1, 768, 256, 0x0B},    {0, 2, 0, 4, 1, 512, 256, 0x14},
        {1, 33, 0, 4, 1, 512, 256, 0x1F},   {0, 33, 0, 4, 1, 768, 256, 0x1F},
        {1, 34, 0, 0, 2, 512, 512, 0x1F},   {0, 34, 0, 0, 2, 0, 512, 0x1F},
    };
    /* p = 8, rank 5, chunk 1 of two, blocks of 128 bytes */
    static const struct want_pkt p8_rank5[] = {
        {1, 1, 1, 1, 3, 1024, 512, 0x20},   {0, 1, 1, 1, 3, 1536, 512, 0x02},
        {1, 2, 1, 7, 2, 1792, 256, 0x22},   {0, 2, 1, 7, 2, 1536, 256, 0x88},
        {1, 3, 1, 4, 1, 1536, 128, 0xAA},   {0, 3, 1, 4, 1, 1664, 128, 0x55},
        {1, 33, 1, 4, 1, 1664, 128, 0xFF},  {0, 33, 1, 4, 1, 1536, 128, 0xFF},
        {1, 34, 1, 7, 2, 1536, 256, 0xFF},  {0, 34, 1, 7, 2, 1792, 256, 0xFF},
        {1, 35, 1, 1, 3, 1536, 512, 0xFF},  {0, 35, 1, 1, 3, 1024, 512, 0xFF},
    };
    /* p = 9, the fold survivor rank 0 */
    static const struct want_pkt p9_rank0[] = {
        {0, 0, 0, 1, 0, 0, 1024, 0x002},    {1, 1, 0, 5, 3, 512, 512, 0x003},
        {0, 1, 0, 5, 3, 0, 512, 0x020},     {1, 2, 0, 3, 2, 256, 256, 0x023},
        {0, 2, 0, 3, 2, 0, 256, 0x088},     {1, 3, 0, 2, 1, 128, 128, 0x0AB},
        {0, 3, 0, 2, 1, 0, 128, 0x154},     {1, 33, 0, 2, 1, 0, 128, 0x1FF},
        {0, 33, 0, 2, 1, 128, 128, 0x1FF},  {1, 34, 0, 3, 2, 0, 256, 0x1FF},
        {0, 34, 0, 3, 2, 256, 256, 0x1FF},  {1, 35, 0, 5, 3, 0, 512, 0x1FF},
        {0, 35, 0, 5, 3, 512, 512, 0x1FF},  {1, 63, 0, 1, 0, 0, 1024, 0x1FF},
    };
    /* p = 17, rank 16 is survivor 15, 2 KiB chunks of sixteen lines */
    static const struct want_pkt p17_rank16[] = {
        {1, 1, 0, 8, 4, 0, 1024, 0x10000},     {0, 1, 0, 8, 4, 1024, 1024, 0x00100},
        {1, 2, 0, 12, 3, 1024, 512, 0x10100},  {0, 2, 0, 12, 3, 1536, 512, 0x01010},
        {1, 3, 0, 14, 2, 1536, 256, 0x11110},  {0, 3, 0, 14, 2, 1792, 256, 0x04444},
        {1, 4, 0, 15, 1, 1792, 128, 0x15554},  {0, 4, 0, 15, 1, 1920, 128, 0x0AAAB},
        {1, 33, 0, 15, 1, 1920, 128, 0x1FFFF}, {0, 33, 0, 15, 1, 1792, 128, 0x1FFFF},
        {1, 34, 0, 14, 2, 1792, 256, 0x1FFFF}, {0, 34, 0, 14, 2, 1536, 256, 0x1FFFF},
        {1, 35, 0, 12, 3, 1536, 512, 0x1FFFF}, {0, 35, 0, 12, 3, 1024, 512, 0x1FFFF},
        {1, 36, 0, 8, 4, 1024, 1024, 0x1FFFF}, {0, 36, 0, 8, 4, 0, 1024, 0x1FFFF},
    };
    struct erm_plan plan;
    const struct erm_pkt *pkt;

    weighted_open(&w, 2, 1024, 2560, 0);
    CHECK_EQ("p2 hd chunks", erm_coll_hd_chunks(&w.c), 2);
    weighted_plan(&w, "p2 rank 0", 0, p2_rank0, COUNT_OF(p2_rank0));
    weighted_close(&w);

    weighted_open(&w, 3, 1024, 1024, 0);
    weighted_plan(&w, "p3 rank 0", 0, p3_rank0, COUNT_OF(p3_rank0));
    weighted_plan(&w, "p3 rank 1", 1, p3_rank1, COUNT_OF(p3_rank1));
    weighted_plan(&w, "p3 rank 2", 2, p3_rank2, COUNT_OF(p3_rank2));
    weighted_close(&w);

    weighted_open(&w, 5, 1024, 1024, 0);
    weighted_plan(&w, "p5 rank 3", 3, p5_rank3, COUNT_OF(p5_rank3));
    weighted_close(&w);

    /* chunk 1 is the pair after chunk 0 at every step */
    weighted_open(&w, 8, 1024, 2048, 0);
    CHECK_EQ("p8 plan", erm_plan_rank(&w.c, 5, (const uint8_t *const *)w.in, &plan), 0);
    CHECK_EQ("p8 rank 5 count", plan.count, 24);
    pkt = find_pkt(&plan, 1, 3, 1);
    CHECK_EQ("p8 chunk 1 pair", pkt ? pkt->pair : 99, 1);
    pkt = find_pkt(&plan, 0, 35, 1);
    CHECK_EQ("p8 chunk 1 receive pair", pkt ? pkt->pair : 99, 1);
    only_chunk(&plan, 1);
    check_plan("p8 rank 5 chunk 1", &plan, p8_rank5, COUNT_OF(p8_rank5), 5);
    erm_plan_free(&plan);
    weighted_close(&w);

    weighted_open(&w, 9, 1024, 1024, 0);
    weighted_plan(&w, "p9 rank 0", 0, p9_rank0, COUNT_OF(p9_rank0));
    weighted_close(&w);

    weighted_open(&w, 17, 2048, 2048, 0);
    weighted_plan(&w, "p17 rank 16", 16, p17_rank16, COUNT_OF(p17_rank16));
    weighted_close(&w);
}

/* p' = 128 on 16 KiB chunks: blocks of one line, survivor 0 keeps the low half throughout */
static void test_hd_one_line_blocks(void)
{
    struct weighted w;
    struct want_pkt want[28];
    unsigned k, n = 0;

    for (k = 0; k < 7; k++) {
        uint32_t bytes = 16384u >> (k + 1u);
        uint32_t partner = 64u >> k;

        want[n++] = (struct want_pkt){1, 1u + k, 0, partner, 7u - k, bytes, bytes, 1u << k};
        want[n++] = (struct want_pkt){0, 1u + k, 0, partner, 7u - k, 0, bytes, 1u << k};
    }
    for (k = 0; k < 7; k++) {
        uint32_t bytes = 128u << k;

        want[n++] = (struct want_pkt){1, 33u + k, 0, 1u << k, 1u + k, 0, bytes, 128};
        want[n++] = (struct want_pkt){0, 33u + k, 0, 1u << k, 1u + k, bytes, bytes, 128};
    }
    weighted_open(&w, 128, 16384, 16384, 1);
    CHECK_EQ("p128 halving", erm_coll_hd_chunks(&w.c), 1);
    weighted_plan(&w, "p128 rank 0", 0, want, n);
    CHECK_EQ("p128 pages", erm_coll_pages(&w.c, 0), 1u * 8u);
    weighted_close(&w);
}

/* p' above C / 128: every chunk by recursive doubling, whole chunks at steps 1 to log2 p' */
static void test_hd_too_many_ranks(void)
{
    static const struct want_pkt p17_rank16[] = {
        {1, 1, 1, 15, 1, 1024, 1024, 0x10000}, {0, 1, 1, 15, 1, 1024, 1024, 0x08000},
        {1, 2, 1, 14, 2, 1024, 1024, 0x18000}, {0, 2, 1, 14, 2, 1024, 1024, 0x06000},
        {1, 3, 1, 12, 3, 1024, 1024, 0x1E000}, {0, 3, 1, 12, 3, 1024, 1024, 0x01E00},
        {1, 4, 1, 8, 4, 1024, 1024, 0x1FE00},  {0, 4, 1, 8, 4, 1024, 1024, 0x001FF},
    };
    struct weighted w;
    struct erm_plan plan;
    unsigned i, late = 0;

    weighted_open(&w, 17, 1024, 2048, 0);
    CHECK_EQ("p17 1k doubling", erm_coll_uses_hd(&w.c), 0);
    CHECK_EQ("p17 1k pages", erm_coll_pages(&w.c, 16), 4);
    erm_plan_rank(&w.c, 16, (const uint8_t *const *)w.in, &plan);
    CHECK_EQ("p17 1k count", plan.count, 16);
    for (i = 0; i < plan.count; i++)
        late += plan.pkts[i].hdr.step >= ERM_STEP_ALLGATHER;
    CHECK_EQ("p17 1k no allgather", late, 0);
    for (i = 0; i < COUNT_OF(p17_rank16); i++) {
        const struct erm_pkt *pkt = find_pkt(&plan, p17_rank16[i].outgoing, p17_rank16[i].step, 1);

        CHECK_EQ("p17 1k packet", pkt != NULL, 1);
        if (!pkt)
            continue;
        CHECK_EQ("p17 1k peer", pkt->peer, p17_rank16[i].peer);
        CHECK_EQ("p17 1k slot", pkt->slot, p17_rank16[i].slot);
        CHECK_EQ("p17 1k bytes", pkt->hdr.payload_bytes, 1024);
        CHECK_EQ("p17 1k value", get_f32(pkt->payload + 1020), p17_rank16[i].value);
    }
    erm_plan_free(&plan);

    /* C = 128 p' exactly still splits */
    w.c.nranks = 16;
    w.c.chunk_bytes = 2048;
    CHECK_EQ("p16 2k halving", erm_coll_hd_chunks(&w.c), 1);
    w.c.chunk_bytes = 1024;
    w.c.nranks = 8;
    CHECK_EQ("p8 1k halving", erm_coll_hd_chunks(&w.c), 2);
    weighted_close(&w);
}

static uint32_t pages_for(uint32_t nranks, uint32_t rank, uint32_t window, uint32_t length)
{
    struct erm_coll c;

    memset(&c, 0, sizeof(c));
    c.nranks = nranks;
    c.chunk_bytes = 16384;
    c.window = window;
    c.hd_threshold = 0;
    c.length = length;
    c.dtype = ERM_DT_FP32;
    c.op = ERM_OP_SUM;
    return erm_coll_pages(&c, rank);
}

static void test_hd_reservation(void)
{
    struct erm_coll c;

    /* trailing 9 KiB and 13 KiB need four half-chunk buffers off a fold, two whole ones on it */
    CHECK_EQ("9k w2 p8", pages_for(8, 3, 2, 16384 + 9216), 4 * 8);
    CHECK_EQ("9k w2 p8 two chunks", pages_for(8, 7, 2, 2 * 16384 + 9216), 4 * 8);
    CHECK_EQ("9k w2 p5 fold survivor", pages_for(5, 0, 2, 16384 + 9216), 2 * 16);
    CHECK_EQ("9k w2 p5 fold partner", pages_for(5, 1, 2, 16384 + 9216), 2 * 16);
    CHECK_EQ("9k w2 p5 survivor", pages_for(5, 4, 2, 16384 + 9216), 4 * 8);
    CHECK_EQ("9k w3 p8", pages_for(8, 0, 3, 16384 + 9216), 4 * 8);
    CHECK_EQ("13k w3 p8", pages_for(8, 0, 3, 3 * 16384 + 13312), 4 * 8);
    CHECK_EQ("13k w3 p8 five chunks", pages_for(8, 0, 3, 5 * 16384 + 13312), 4 * 8);
    CHECK_EQ("13k w2 p8", pages_for(8, 2, 2, 3 * 16384 + 13312), 4 * 8);
    CHECK_EQ("13k w3 p5 fold survivor", pages_for(5, 0, 3, 3 * 16384 + 13312), 3 * 16);
    CHECK_EQ("13k w3 p5 fold partner", pages_for(5, 1, 3, 3 * 16384 + 13312), 3 * 16);
    CHECK_EQ("13k w2 p3 fold survivor", pages_for(3, 0, 2, 3 * 16384 + 13312), 2 * 16);
    CHECK_EQ("13k w3 p3 survivor", pages_for(3, 2, 3, 3 * 16384 + 13312), 4 * 8);

    /* a trailing half chunk fits two half-chunk buffers, none without a trailing chunk */
    CHECK_EQ("8k w3 p8", pages_for(8, 0, 3, 3 * 16384 + 8192), 3 * 8);
    CHECK_EQ("8k w2 p8 one chunk", pages_for(8, 0, 2, 16384 + 8192), 2 * 8);
    CHECK_EQ("whole w3 p8", pages_for(8, 0, 3, 5 * 16384), 3 * 8);
    CHECK_EQ("whole w3 p8 one chunk", pages_for(8, 0, 3, 16384), 1 * 8);
    CHECK_EQ("whole w3 p5 fold survivor", pages_for(5, 0, 3, 5 * 16384), 3 * 16);
    CHECK_EQ("whole w3 p5 fold partner", pages_for(5, 1, 3, 5 * 16384), 3 * 16);
    CHECK_EQ("whole w2 p5 one chunk fold survivor", pages_for(5, 0, 2, 16384), 1 * 16);
    CHECK_EQ("whole w2 p5 one chunk fold partner", pages_for(5, 1, 2, 16384), 2 * 16);

    /* the example of Admission and scratch, and one of p' = 4 */
    CHECK_EQ("example p8 1 MiB + 9000", pages_for(8, 6, 2, 1048576 + 9000), 4 * 8);
    memset(&c, 0, sizeof(c));
    c.nranks = 4;
    c.chunk_bytes = 4096;
    c.window = 2;
    c.length = 10240;
    c.dtype = ERM_DT_FP32;
    c.op = ERM_OP_SUM;
    CHECK_EQ("example p4 10 KiB", erm_coll_pages(&c, 1), 2 * 2);
    c.window = 8;
    CHECK_EQ("example p4 10 KiB w8", erm_coll_pages(&c, 1), 2 * 2);

    /* below the threshold, p = 1 and the barrier keep their rules */
    c.hd_threshold = 10240;
    CHECK_EQ("p4 doubling", erm_coll_pages(&c, 1), 6 * 4);
    c.nranks = 1;
    c.hd_threshold = 0;
    CHECK_EQ("p1", erm_coll_pages(&c, 0), 3 * 4);
    c.nranks = 4;
    c.barrier = 1;
    c.length = 0;
    CHECK_EQ("barrier", erm_coll_pages(&c, 0), 1);
}

static void test_hd_threshold(void)
{
    struct erm_coll c;

    memset(&c, 0, sizeof(c));
    c.nranks = 4;
    c.chunk_bytes = 1024;
    c.window = 4;
    c.length = 4096;
    c.dtype = ERM_DT_FP32;
    c.op = ERM_OP_SUM;
    c.hd_threshold = 4096;
    CHECK_EQ("at threshold", erm_coll_hd_chunks(&c), 0);
    CHECK_EQ("at threshold pages", erm_coll_pages(&c, 0), 4);
    c.hd_threshold = 4095;
    CHECK_EQ("one byte above", erm_coll_hd_chunks(&c), 4);
    CHECK_EQ("one byte above pages", erm_coll_pages(&c, 0), 4);
    c.barrier = 1;
    c.length = 0;
    c.hd_threshold = 0;
    CHECK_EQ("barrier never halves", erm_coll_uses_hd(&c), 0);

    /* FP8 lengths count FP32 wire bytes */
    c.barrier = 0;
    c.dtype = ERM_DT_FP8_E5M2;
    c.length = 1024;
    c.hd_threshold = 4096;
    CHECK_EQ("fp8 at threshold", erm_coll_hd_chunks(&c), 0);
    c.hd_threshold = 4095;
    CHECK_EQ("fp8 one byte above", erm_coll_hd_chunks(&c), 4);
    c.hd_threshold = 1024;
    CHECK_EQ("fp8 source bytes at threshold", erm_coll_hd_chunks(&c), 4);
}

/* E4M3 on three ranks: the post-fold packet carries the FP32 sum, not its narrowed value */
static void test_hd_fp8(void)
{
    struct erm_coll c;
    uint8_t in[3][512];
    const uint8_t *inputs[3] = {in[0], in[1], in[2]};
    static const struct want_pkt rank0[] = {
        {0, 0, 1, 1, 0, 1024, 1024, 0x3E000000}, {1, 1, 1, 2, 1, 1536, 512, 0x3F900000},
        {0, 1, 1, 2, 1, 1024, 512, 0x3D800000},  {1, 33, 1, 2, 1, 1024, 512, 0x3F980000},
        {0, 33, 1, 2, 1, 1536, 512, 0x3F980000}, {1, 63, 1, 1, 0, 1024, 1024, 0x3F980000},
    };
    struct erm_plan plan;
    unsigned i, narrowed = 0;

    memset(in[0], 0x38, 512);
    memset(in[1], 0x20, 512);
    memset(in[2], 0x18, 512);
    memset(&c, 0, sizeof(c));
    c.nranks = 3;
    c.chunk_bytes = 1024;
    c.window = 4;
    c.length = 512;
    c.dtype = ERM_DT_FP8_E4M3;
    c.op = ERM_OP_SUM;
    c.narrow = 1;
    CHECK_EQ("fp8 hd chunks", erm_coll_hd_chunks(&c), 2);
    CHECK_EQ("fp8 fold survivor pages", erm_coll_pages(&c, 0), 2);
    CHECK_EQ("fp8 fold partner pages", erm_coll_pages(&c, 1), 4);
    CHECK_EQ("fp8 survivor pages", erm_coll_pages(&c, 2), 2);

    erm_plan_rank(&c, 0, inputs, &plan);
    CHECK_EQ("fp8 rank 0 count", plan.count, 12);
    for (i = 0; i < plan.count; i++)
        narrowed += plan.pkts[i].hdr.flags == ERM_HDR_FLAG_NARROW &&
                    plan.pkts[i].hdr.dtype_op == ERM_DT_FP8_E4M3;
    CHECK_EQ("fp8 headers", narrowed, 12);
    only_chunk(&plan, 1);
    check_plan("fp8 rank 0 chunk 1", &plan, rank0, COUNT_OF(rank0), 0);
    CHECK_EQ("fp8 rank 0 length", plan.length, 512);
    CHECK_EQ("fp8 1.1875 ties to 1.25", plan.result[300], 0x3A);
    erm_plan_free(&plan);

    erm_plan_rank(&c, 1, inputs, &plan);
    CHECK_EQ("fp8 rank 1 count", plan.count, 4);
    CHECK_EQ("fp8 rank 1 post-fold", get_f32(find_pkt(&plan, 0, 63, 1)->payload + 1020), 0x3F980000);
    CHECK_EQ("fp8 rank 1 fold send", get_f32(find_pkt(&plan, 1, 0, 0)->payload), 0x3E000000);
    CHECK_EQ("fp8 rank 1 result", plan.result[511], 0x3A);
    erm_plan_free(&plan);

    c.narrow = 0;
    erm_plan_rank(&c, 2, inputs, &plan);
    CHECK_EQ("fp8 fp32 length", plan.length, 2048);
    CHECK_EQ("fp8 fp32 result", get_f32(plan.result + 2044), 0x3F980000);
    CHECK_EQ("fp8 fp32 step 1 bytes", find_pkt(&plan, 1, 1, 0)->hdr.payload_bytes, 512);
    CHECK_EQ("fp8 fp32 flags", find_pkt(&plan, 1, 33, 0)->hdr.flags, 0);
    erm_plan_free(&plan);
}

/*
 * In place, the last allgather step writes exactly the lines that the step-0 send read from
 * the source, and that send is the rank's own input.
 */
static void test_hd_in_place(void)
{
    static const uint32_t rank_counts[] = {4, 5, 8};
    static const unsigned step_counts[] = {2, 2, 3};
    static struct erm_engine_model e;
    struct erm_comm_entry entry;
    struct erm_cmd cmd;
    struct erm_cpl cpl;
    struct erm_coll coll;
    unsigned n;

    for (n = 0; n < COUNT_OF(rank_counts); n++) {
        struct weighted w;
        uint32_t rank;
        unsigned steps = step_counts[n];

        weighted_open(&w, rank_counts[n], 1024, 2048, 0);
        for (rank = 0; rank < w.c.nranks; rank++) {
            struct erm_plan plan;
            const struct erm_pkt *early, *last;
            uint32_t chunk;

            if (rank == 1 && w.c.nranks == 5)
                continue;
            erm_plan_rank(&w.c, rank, (const uint8_t *const *)w.in, &plan);
            for (chunk = 0; chunk < 2; chunk++) {
                early = find_pkt(&plan, 1, 1, chunk);
                last = find_pkt(&plan, 0, ERM_STEP_ALLGATHER + steps - 1u, chunk);
                CHECK_EQ("in place packets", early && last, 1);
                if (!early || !last)
                    continue;
                CHECK_EQ("in place offset", last->offset, early->offset);
                CHECK_EQ("in place bytes", last->hdr.payload_bytes, 512);
                CHECK_EQ("in place early bytes", early->hdr.payload_bytes, 512);
                if (!(w.c.nranks == 5 && rank == 0))
                    CHECK_EQ("in place early from source",
                             memcmp(early->payload, w.in[rank] + early->offset, 512), 0);
            }
            erm_plan_free(&plan);
        }
        weighted_close(&w);
    }

    /* the engine takes in-place commands of every equal-size type */
    memset(&entry, 0, sizeof(entry));
    entry.nranks = 8;
    entry.rank = 5;
    entry.chunk_code = 0;
    entry.window = 2;
    entry.quota = 16;
    erm_engine_reset(&e, 0);
    erm_engine_shadow(&e, 3, &entry);
    memset(&cmd, 0, sizeof(cmd));
    cmd.opcode = ERM_OPC_COMMIT;
    cmd.comm = 3;
    cmd.new_gen = 1;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    cmd.opcode = ERM_OPC_ALLREDUCE;
    cmd.dtype_op = ERM_DT_UINT32 | (ERM_OP_SUM << 4);
    cmd.length = 2048;
    cmd.src_addr = cmd.dst_addr = 0x40000;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("in place ok", cpl.status, ERM_ST_OK);
    CHECK_EQ("in place halving with W < p'", erm_coll_hd_chunks(&coll), 2);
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
    CHECK_EQ("first incarnation", e.comm[5].creations, 1);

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
    CHECK_EQ("commit keeps the incarnation", e.comm[5].creations, 1);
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

    /* created again with the generation it had, then remapped to another rank */
    entry.nranks = 12;
    entry.rank = 0;
    erm_engine_shadow(&e, 5, &entry);
    cmd.new_gen = 130;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("create same gen", cpl.status, ERM_ST_OK);
    CHECK_EQ("create same gen gen", cpl.gen, 130);
    cmd.opcode = ERM_OPC_BARRIER;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("create same gen seq", cpl.seq, 0);
    CHECK_EQ("second incarnation", e.comm[5].creations, 2);
    entry.rank = 6;
    erm_engine_shadow(&e, 5, &entry);
    cmd.opcode = ERM_OPC_COMMIT;
    cmd.new_gen = 131;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    CHECK_EQ("remap", cpl.status, ERM_ST_OK);
    CHECK_EQ("remap keeps the incarnation", e.comm[5].creations, 2);
}

static void test_unexpected(void)
{
    static struct erm_engine_model e;
    struct erm_comm_entry entry;
    struct erm_cmd cmd;
    struct erm_cpl cpl;
    struct erm_coll coll;
    struct erm_hdr data;
    struct erm_hdr retry;

    CHECK_EQ("blocks of a header", erm_pool_blocks(0), 1);
    CHECK_EQ("blocks of 1 byte", erm_pool_blocks(1), 1);
    CHECK_EQ("blocks of 1 KiB", erm_pool_blocks(1024), 1);
    CHECK_EQ("blocks of 1 KiB + 4", erm_pool_blocks(1028), 2);
    CHECK_EQ("blocks of 16 KiB", erm_pool_blocks(16384), 16);

    erm_engine_reset(&e, 0);
    memset(&data, 0, sizeof(data));
    data.type = ERM_PKT_DATA;
    data.flags = 0x3;
    data.comm = 0x400u | 180u;
    data.gen = 9;
    data.step = 2;
    data.seq = 0x1234;
    data.chunk = 7;
    data.dtype_op = ERM_DT_FP32 | (ERM_OP_MAX << 4);
    data.reason = 5;
    data.src_rank = 3;
    data.payload_bytes = 1024;
    erm_engine_retry(&e, &data, &retry);
    CHECK_EQ("retry type", retry.type, ERM_PKT_RETRY);
    CHECK_EQ("retry flags", retry.flags, 0);
    CHECK_EQ("retry comm", retry.comm, 180);
    CHECK_EQ("retry gen", retry.gen, 9);
    CHECK_EQ("retry step", retry.step, 2);
    CHECK_EQ("retry seq", retry.seq, 0x1234);
    CHECK_EQ("retry chunk", retry.chunk, 7);
    CHECK_EQ("retry dtype_op", retry.dtype_op, data.dtype_op);
    CHECK_EQ("retry reason", retry.reason, 0);
    CHECK_EQ("retry payload", retry.payload_bytes, 0);
    CHECK_EQ("retry rank of an invalid comm", retry.src_rank, 0);

    memset(&entry, 0, sizeof(entry));
    entry.nranks = 12;
    entry.rank = 0;
    entry.window = 2;
    erm_engine_shadow(&e, 180, &entry);
    memset(&cmd, 0, sizeof(cmd));
    cmd.opcode = ERM_OPC_COMMIT;
    cmd.comm = 180;
    cmd.new_gen = 8;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    entry.rank = 6;
    erm_engine_shadow(&e, 180, &entry);
    erm_engine_retry(&e, &data, &retry);
    CHECK_EQ("retry rank before the remap", retry.src_rank, 0);
    cmd.new_gen = 9;
    erm_engine_command(&e, &cmd, &cpl, &coll);
    erm_engine_retry(&e, &data, &retry);
    CHECK_EQ("retry rank after the remap", retry.src_rank, 6);
    erm_engine_destroy(&e, 180);
    erm_engine_retry(&e, &data, &retry);
    CHECK_EQ("retry rank after a destroy", retry.src_rank, 0);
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
            uint8_t *expected, *sums;
            uint32_t r, i, total_out = 0, matched = 0, wrong = 0, postfold_wrong = 0;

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
            sums = (uint8_t *)malloc(fp32.length);
            erm_allreduce(&fp32, (const uint8_t *const *)wide, expected);
            memcpy(sums, expected, fp32.length);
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
                    if (out->hdr.step == ERM_STEP_POSTFOLD &&
                        memcmp(out->payload, sums + out->offset, out->hdr.payload_bytes) != 0)
                        postfold_wrong++;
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
            CHECK_EQ("fp8 post-fold carries the fp32 sums", postfold_wrong, 0);
            for (r = 0; r < p; r++) {
                erm_plan_free(&plans[r]);
                free(src[r]);
                free(wide[r]);
            }
            free(expected);
            free(sums);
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
    test_hd_plans();
    test_hd_one_line_blocks();
    test_hd_too_many_ranks();
    test_hd_reservation();
    test_hd_threshold();
    test_hd_fp8();
    test_hd_in_place();
    test_engine();
    test_unexpected();
    test_host_errors();
    test_fp8_convert();
    test_fp8_round_trip();
    test_fp8_collective();
    test_fp8_engine();
    printf("%d passed, %d failed\n", checks - failures, failures);
    return failures != 0;
}
