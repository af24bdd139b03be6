/* DPI functions of the reference model for the testbench */
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "erm_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LINE_BYTES 128u

struct dpi_engine {
    struct erm_engine_model model;
    struct erm_coll         last_coll;
    int                     last_flags;
};

struct dpi_coll {
    struct erm_coll c;
    uint8_t       **inputs;
    uint8_t        *result;
    struct erm_plan plan;
    int             done;
};

static void line_out(svBitVecVal *line, const uint8_t *src, uint32_t bytes)
{
    uint8_t buffer[LINE_BYTES];

    memset(buffer, 0, sizeof(buffer));
    if (bytes > LINE_BYTES)
        bytes = LINE_BYTES;
    if (src && bytes)
        memcpy(buffer, src, bytes);
    memcpy(line, buffer, LINE_BYTES);
}

static uint32_t span(uint32_t length, int offset)
{
    if (offset < 0 || (uint32_t)offset >= length)
        return 0;
    return length - (uint32_t)offset;
}

/* engine command results */
void *erm_dpi_engine_new(int ai_build)
{
    struct dpi_engine *e = (struct dpi_engine *)calloc(1, sizeof(struct dpi_engine));

    if (e)
        erm_engine_reset(&e->model, ai_build);
    return e;
}

void erm_dpi_engine_reset(void *handle)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;

    erm_engine_reset(&e->model, e->model.ai_build);
}

/* 0 HPC, 1 AI, ERM_MODEL_AI_FP8 an AI build that takes FP8 commands; kept across resets */
void erm_dpi_engine_set_build(void *handle, int ai_build)
{
    ((struct dpi_engine *)handle)->model.ai_build = ai_build;
}

int erm_dpi_shadow(void *handle, int comm, int nranks, int rank, int chunk_code, int window,
                   int hd_threshold, int quota, const svBitVecVal *handles)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;
    struct erm_comm_entry entry;
    unsigned i;

    memset(&entry, 0, sizeof(entry));
    entry.nranks = (uint32_t)nranks;
    entry.rank = (uint32_t)rank;
    entry.chunk_code = (uint32_t)chunk_code;
    entry.window = (uint32_t)window;
    entry.hd_threshold = (uint32_t)hd_threshold;
    entry.quota = (uint32_t)quota;
    for (i = 0; i < ERM_MODEL_N_PARTNERS; i++)
        entry.handles[i] = (uint16_t)(handles[i / 2u] >> (16u * (i & 1u)));
    return erm_engine_shadow(&e->model, (unsigned)comm, &entry);
}

void erm_dpi_destroy(void *handle, int comm)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;

    erm_engine_destroy(&e->model, (unsigned)comm);
}

int erm_dpi_command(void *handle, const svBitVecVal *cmd_bits, svBitVecVal *cpl_bits)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;
    struct erm_cmd cmd;
    struct erm_cpl cpl;

    memcpy(&cmd, cmd_bits, sizeof(cmd));
    memset(&e->last_coll, 0, sizeof(e->last_coll));
    e->last_flags = erm_engine_command(&e->model, &cmd, &cpl, &e->last_coll);
    memcpy(cpl_bits, &cpl, sizeof(cpl));
    return e->last_flags;
}

int erm_dpi_comm_gen(void *handle, int comm)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;
    const struct erm_comm_state *s = &e->model.comm[comm & 0x3FF];

    return s->valid ? s->gen : -1;
}

/* incarnation of a communicator: its creating commits since reset */
int erm_dpi_comm_creations(void *handle, int comm)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;

    return (int)e->model.comm[comm & 0x3FF].creations;
}

/* unexpected data and retries */
int erm_dpi_pool_blocks(int payload_bytes)
{
    return (int)erm_pool_blocks((uint32_t)payload_bytes);
}

void erm_dpi_retry(void *handle, const svBitVecVal *refused_bits, svBitVecVal *retry_bits)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;
    struct erm_hdr refused;
    struct erm_hdr retry;
    uint8_t buffer[20];

    memcpy(&refused, refused_bits, sizeof(refused));
    erm_engine_retry(&e->model, &refused, &retry);
    memset(buffer, 0, sizeof(buffer));
    memcpy(buffer, &retry, sizeof(retry));
    memcpy(retry_bits, buffer, sizeof(buffer));
}

/* collectives */
/* host memory errors */
int erm_dpi_host_err_clients(int area, int write)
{
    return (int)erm_host_err_clients((unsigned)area, write);
}

void erm_dpi_host_error(void *handle, int clients, int index, int write, int decerr,
                        long long addr)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;

    erm_engine_host_error(&e->model, (unsigned)clients, (unsigned)index, write, decerr,
                          (uint64_t)addr);
}

void erm_dpi_host_err_clear(void *handle)
{
    erm_engine_host_err_clear(&((struct dpi_engine *)handle)->model);
}

void erm_dpi_ring_restart(void *handle, int ring)
{
    erm_engine_ring_restart(&((struct dpi_engine *)handle)->model, (unsigned)ring);
}

void erm_dpi_cq_disable(void *handle, int cq)
{
    erm_engine_cq_disable(&((struct dpi_engine *)handle)->model, (unsigned)cq);
}

int erm_dpi_cpl_dropped(void *handle, int cq)
{
    return erm_engine_cpl_dropped(&((struct dpi_engine *)handle)->model, (unsigned)cq);
}

/* field 0 HOST_ERR_STATUS, 1 and 2 the address halves, 3 HOST_ERR_COUNT, 4 CPL_DROP_COUNT,
 * 5 rings in error, 6 queues in error */
int erm_dpi_host_err_reg(void *handle, int field)
{
    const struct erm_host_err *h = &((struct dpi_engine *)handle)->model.host_err;

    switch (field) {
    case 0: return (int)erm_engine_host_err_status(&((struct dpi_engine *)handle)->model);
    case 1: return (int)(uint32_t)h->addr;
    case 2: return (int)(uint32_t)(h->addr >> 32);
    case 3: return (int)h->count;
    case 4: return (int)h->cpl_drops;
    case 5: return (int)h->ring_error;
    case 6: return (int)h->cq_error;
    default: return 0;
    }
}

int erm_dpi_host_err_match(void *handle, int status)
{
    return erm_engine_host_err_match(&((struct dpi_engine *)handle)->model, (uint32_t)status);
}

int erm_dpi_abort_status(int first, int next)
{
    return (int)erm_abort_status((unsigned)first, (unsigned)next);
}

/* An FP8 collective into FP32 has four destination bytes for each source byte. */
static uint8_t *result_alloc(const struct erm_coll *c)
{
    return (uint8_t *)calloc(erm_coll_dst_bytes(c) + LINE_BYTES, 1);
}

static struct dpi_coll *coll_alloc(const struct erm_coll *c)
{
    struct dpi_coll *coll = (struct dpi_coll *)calloc(1, sizeof(struct dpi_coll));
    uint32_t bytes = c->length + LINE_BYTES;
    uint32_t r;

    if (!coll)
        return NULL;
    coll->c = *c;
    coll->inputs = (uint8_t **)calloc(c->nranks, sizeof(uint8_t *));
    coll->result = result_alloc(c);
    for (r = 0; r < c->nranks; r++)
        coll->inputs[r] = (uint8_t *)calloc(bytes, 1);
    return coll;
}

void *erm_dpi_coll_new(int nranks, int chunk_bytes, int window, int hd_threshold, int length,
                       int dtype, int op, int ftz, int barrier, int comm, int gen, int seq)
{
    struct erm_coll c;

    memset(&c, 0, sizeof(c));
    c.nranks = (uint32_t)nranks;
    c.chunk_bytes = (uint32_t)chunk_bytes;
    c.window = (uint32_t)window;
    c.hd_threshold = (uint32_t)hd_threshold;
    c.length = barrier ? 0 : (uint32_t)length;
    c.dtype = (unsigned)dtype;
    c.op = (unsigned)op;
    c.ftz = ftz;
    c.barrier = barrier;
    c.comm = (uint16_t)comm;
    c.gen = (uint8_t)gen;
    c.seq = (uint16_t)seq;
    return coll_alloc(&c);
}

/* the collective of the last command, or null when it started none */
void *erm_dpi_command_coll(void *handle)
{
    struct dpi_engine *e = (struct dpi_engine *)handle;

    if (!(e->last_flags & ERM_CMD_COLLECTIVE))
        return NULL;
    return coll_alloc(&e->last_coll);
}

void erm_dpi_coll_set_key(void *handle, int comm, int gen, int seq)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    coll->c.comm = (uint16_t)comm;
    coll->c.gen = (uint8_t)gen;
    coll->c.seq = (uint16_t)seq;
}

/* destination format of an FP8 collective: 1 the source's format, 0 FP32 */
void erm_dpi_coll_set_narrow(void *handle, int narrow)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    coll->c.narrow = erm_dtype_is_fp8(coll->c.dtype) && narrow;
    free(coll->result);
    coll->result = result_alloc(&coll->c);
    coll->done = 0;
    erm_plan_free(&coll->plan);
}

void erm_dpi_coll_free(void *handle)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    uint32_t r;

    if (!coll)
        return;
    erm_plan_free(&coll->plan);
    for (r = 0; r < coll->c.nranks; r++)
        free(coll->inputs[r]);
    free(coll->inputs);
    free(coll->result);
    free(coll);
}

/* field 5 is the reservation of rank p - 1, which never takes a fold */
int erm_dpi_coll_info(void *handle, int field)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    switch (field) {
    case 0: return (int)coll->c.nranks;
    case 1: return (int)coll->c.length;
    case 2: return (int)coll->c.seq;
    case 3: return (int)coll->c.gen;
    case 4: return (int)erm_coll_chunks(&coll->c);
    case 5: return (int)erm_coll_pages(&coll->c, coll->c.nranks - 1u);
    case 6: return erm_coll_uses_hd(&coll->c);
    case 7: return (int)coll->c.chunk_bytes;
    case 8: return (int)coll->c.comm;
    case 9: return coll->c.barrier;
    case 10: return (int)erm_coll_dst_bytes(&coll->c);
    case 11: return coll->c.narrow;
    case 12: return (int)erm_coll_hd_chunks(&coll->c);
    default: return -1;
    }
}

/* The reservation depends on the rank, because a fold survivor holds whole chunks. */
int erm_dpi_coll_pages(void *handle, int rank)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    return (int)erm_coll_pages(&coll->c, (uint32_t)rank);
}

static uint32_t next_random(uint64_t *state)
{
    *state = *state * 6364136223846793005ull + 1442695040888963407ull;
    return (uint32_t)(*state >> 33);
}

/* a float value of moderate size, sign random */
static uint64_t moderate_float(unsigned dtype, uint64_t *state)
{
    uint32_t r = next_random(state);
    uint32_t m = next_random(state);

    switch (dtype) {
    case ERM_DT_FP64:
        return ((uint64_t)(r & 1u) << 63) | ((uint64_t)(1013u + (r >> 1) % 20u) << 52) |
               ((uint64_t)m << 20) | (next_random(state) & 0xFFFFFu);
    case ERM_DT_FP32: return ((r & 1u) << 31) | ((117u + (r >> 1) % 20u) << 23) | (m & 0x7FFFFFu);
    case ERM_DT_FP16: return ((r & 1u) << 15) | ((5u + (r >> 1) % 20u) << 10) | (m & 0x3FFu);
    default: return ((r & 1u) << 15) | ((117u + (r >> 1) % 20u) << 7) | (m & 0x7Fu);
    }
}

static uint64_t special_float(unsigned dtype, uint64_t *state)
{
    static const uint64_t fp32_special[] = {0x00000000, 0x80000000, 0x00000001, 0x807FFFFF,
                                            0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
                                            0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC12345};
    static const uint64_t fp16_special[] = {0x0000, 0x8000, 0x0001, 0x83FF, 0x0400, 0x7BFF,
                                            0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0xFE45};
    static const uint64_t bf16_special[] = {0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x7F7F,
                                            0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFC5};
    static const uint64_t fp64_special[] = {
        0x0ull, 0x8000000000000000ull, 0x1ull, 0x800FFFFFFFFFFFFFull,
        0x0010000000000000ull, 0x7FEFFFFFFFFFFFFFull, 0xFFEFFFFFFFFFFFFFull,
        0x7FF0000000000000ull, 0xFFF0000000000000ull, 0x7FF8000000000000ull,
        0x7FF0000000000001ull, 0xFFF8000000012345ull};
    uint32_t r = next_random(state);

    if (r & 0x10000u)
        return moderate_float(dtype, state);
    r %= 12u;
    switch (dtype) {
    case ERM_DT_FP64: return fp64_special[r];
    case ERM_DT_FP32: return fp32_special[r];
    case ERM_DT_FP16: return fp16_special[r];
    default: return bf16_special[r];
    }
}

/*
 * Fill a rank's input: mode 0 moderate values, 1 any bit pattern, 2 special values
 * mixed with moderate ones. Integer types take small values in mode 0.
 */
void erm_dpi_coll_fill(void *handle, int rank, int seed, int mode)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    unsigned elem = erm_elem_bytes(coll->c.dtype, coll->c.op);
    uint64_t state = ((uint64_t)(uint32_t)seed << 32) ^ (uint64_t)(uint32_t)rank ^ 0x9E3779B97F4A7C15ull;
    uint8_t *p = coll->inputs[rank];
    int is_float = coll->c.dtype <= ERM_DT_BF16;
    uint32_t offset, i;

    if (elem == 0)
        elem = 4;
    for (i = 0; i < 4; i++)
        next_random(&state);
    for (offset = 0; offset + elem <= coll->c.length; offset += elem) {
        uint64_t v;

        if (coll->c.op == ERM_OP_MINLOC || coll->c.op == ERM_OP_MAXLOC) {
            unsigned half = elem / 2u;
            uint64_t value = mode == 0 ? next_random(&state) % 16u : next_random(&state);
            uint64_t index = mode == 0 ? (uint64_t)rank : next_random(&state) % 8u;

            if (half == 8)
                value |= (uint64_t)next_random(&state) << 32 & (mode ? ~0ull : 0);
            for (i = 0; i < half; i++) {
                p[offset + i] = (uint8_t)(value >> (8 * i));
                p[offset + half + i] = (uint8_t)(index >> (8 * i));
            }
            continue;
        }
        if (mode == 1)
            v = ((uint64_t)next_random(&state) << 32) | next_random(&state);
        else if (is_float)
            v = mode == 2 ? special_float(coll->c.dtype, &state) : moderate_float(coll->c.dtype, &state);
        else if (mode == 2)
            v = (next_random(&state) & 3u) == 0 ? 0 : (uint64_t)(int64_t)(int32_t)next_random(&state);
        else
            v = (uint64_t)(int64_t)((int32_t)(next_random(&state) % 2001u) - 1000);
        for (i = 0; i < elem; i++)
            p[offset + i] = (uint8_t)(v >> (8 * i));
    }
}

void erm_dpi_coll_put(void *handle, int rank, int offset, const svBitVecVal *line, int bytes)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    uint32_t room = span(coll->c.length, offset);

    if ((uint32_t)bytes > room)
        bytes = (int)room;
    if (bytes > 0)
        memcpy(coll->inputs[rank] + offset, line, (uint32_t)bytes);
}

void erm_dpi_coll_input(void *handle, int rank, int offset, svBitVecVal *line)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    line_out(line, coll->inputs[rank] + (offset > 0 ? offset : 0), span(coll->c.length, offset));
}

void erm_dpi_coll_run(void *handle)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    erm_allreduce(&coll->c, (const uint8_t *const *)coll->inputs, coll->result);
    coll->done = 1;
}

void erm_dpi_coll_result(void *handle, int offset, svBitVecVal *line)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    if (!coll->done)
        erm_dpi_coll_run(handle);
    line_out(line, coll->result + (offset > 0 ? offset : 0),
             span(erm_coll_dst_bytes(&coll->c), offset));
}

/* an FP32 value that lies exactly halfway between two FP8 neighbours, up to the overflow bound */
static int narrow_tie(unsigned dtype, uint32_t x)
{
    int e4m3 = dtype == ERM_DT_FP8_E4M3;
    int fraction_bits = e4m3 ? 3 : 2;
    int bias = e4m3 ? 7 : 15;
    uint32_t exponent = (x >> 23) & 0xFFu;
    uint32_t bound = e4m3 ? 0x43E80000u : 0x47700000u;
    uint64_t significand = (x & 0x7FFFFFu) | 0x800000u;
    int scale = (int)exponent - 127;
    int kept_scale = scale < 1 - bias ? 1 - bias : scale;
    unsigned shift;

    if (exponent == 0 || exponent == 0xFFu || (x & 0x7FFFFFFFu) > bound)
        return 0;
    shift = 23u - (unsigned)fraction_bits + (unsigned)(kept_scale - scale);
    if (shift > 40u)
        return 0;
    return (significand & ((1ull << shift) - 1u)) == 1ull << (shift - 1u);
}

/*
 * Narrowing cases of an FP8 collective with a narrowed destination, one bit each: 1 a
 * subnormal result, 2 a finite E4M3 sum saturated to 448, 4 a finite E5M2 sum that became
 * infinity, 8 a NaN result, 16 an infinite FP32 sum, 32 a sum halfway between two FP8 values
 * (the bounds 464 and 61,440 included). The FP32 sums come from a second run with an FP32
 * destination.
 */
int erm_dpi_coll_narrow_cases(void *handle)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    struct erm_coll wide = coll->c;
    uint8_t *sums;
    uint32_t i;
    int cases = 0;

    if (!erm_dtype_is_fp8(coll->c.dtype) || !coll->c.narrow || coll->c.barrier)
        return 0;
    if (!coll->done)
        erm_dpi_coll_run(handle);
    wide.narrow = 0;
    sums = (uint8_t *)calloc(erm_coll_dst_bytes(&wide) + 4u, 1);
    if (!sums)
        return 0;
    erm_allreduce(&wide, (const uint8_t *const *)coll->inputs, sums);
    for (i = 0; i < coll->c.length; i++) {
        uint32_t x = (uint32_t)sums[4u * i] | (uint32_t)sums[4u * i + 1u] << 8 |
                     (uint32_t)sums[4u * i + 2u] << 16 | (uint32_t)sums[4u * i + 3u] << 24;
        uint32_t y = coll->result[i] & 0x7Fu;
        int x_finite = (x & 0x7F800000u) != 0x7F800000u;
        int x_nan = !x_finite && (x & 0x7FFFFFu) != 0;

        if (y != 0 && y < (coll->c.dtype == ERM_DT_FP8_E4M3 ? 0x08u : 0x04u))
            cases |= 1;
        if (coll->c.dtype == ERM_DT_FP8_E4M3 && x_finite && (x & 0x7FFFFFFFu) > 0x43E00000u)
            cases |= 2;
        if (coll->c.dtype == ERM_DT_FP8_E5M2 && x_finite && y == 0x7Cu)
            cases |= 4;
        if (x_nan || (coll->c.dtype == ERM_DT_FP8_E4M3 ? y == 0x7Fu : y > 0x7Cu))
            cases |= 8;
        if (!x_finite && !x_nan)
            cases |= 16;
        if (narrow_tie(coll->c.dtype, x))
            cases |= 32;
    }
    free(sums);
    return cases;
}

/* packets in and out of one rank */
int erm_dpi_coll_plan(void *handle, int rank)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;

    erm_plan_free(&coll->plan);
    if (erm_plan_rank(&coll->c, (uint32_t)rank, (const uint8_t *const *)coll->inputs,
                      &coll->plan) != 0)
        return -1;
    return (int)coll->plan.count;
}

void erm_dpi_plan_pkt(void *handle, int index, svBitVecVal *hdr, int *outgoing, int *peer,
                      int *slot, int *pair)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    const struct erm_pkt *pkt = &coll->plan.pkts[index];
    uint8_t buffer[20];

    memset(buffer, 0, sizeof(buffer));
    memcpy(buffer, &pkt->hdr, sizeof(pkt->hdr));
    memcpy(hdr, buffer, sizeof(buffer));
    *outgoing = pkt->outgoing;
    *peer = (int)pkt->peer;
    *slot = (int)pkt->slot;
    *pair = (int)pkt->pair;
}

void erm_dpi_plan_payload(void *handle, int index, int offset, svBitVecVal *line)
{
    struct dpi_coll *coll = (struct dpi_coll *)handle;
    const struct erm_pkt *pkt = &coll->plan.pkts[index];
    uint32_t room = span(pkt->hdr.payload_bytes, offset);

    line_out(line, room ? pkt->payload + offset : NULL, room);
}

/* one line of lanes */
void erm_dpi_combine(int dtype, int op, int ftz, const svBitVecVal *left, const svBitVecVal *right,
                     svBitVecVal *out)
{
    uint8_t a[LINE_BYTES], b[LINE_BYTES], r[LINE_BYTES];

    memcpy(a, left, LINE_BYTES);
    memcpy(b, right, LINE_BYTES);
    erm_combine((unsigned)dtype, (unsigned)op, ftz, a, b, r, LINE_BYTES);
    memcpy(out, r, LINE_BYTES);
}

#ifdef __cplusplus
}
#endif
