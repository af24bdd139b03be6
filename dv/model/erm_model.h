/* Erromango reference model: lane arithmetic, allreduce schedule, command results */
#ifndef ERM_MODEL_H
#define ERM_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "erm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ERM_MODEL_N_COMM      1024u
#define ERM_MODEL_N_PARTNERS  13u
#define ERM_MODEL_MAX_RANKS   4096u
#define ERM_MODEL_MAX_CHUNKS  65536u
#define ERM_MODEL_PAGE_BYTES  1024u
#define ERM_MODEL_SCRATCH     (256u * 1024u)

/* host memory errors, as the register header gives them once it has them */
#ifndef ERM_ST_HOST_ERROR
#define ERM_ST_HOST_ERROR       0x09u
#endif
#ifndef ERM_ERR_CLIENT_FETCH
#define ERM_ERR_CLIENT_FETCH    0u
#define ERM_ERR_CLIENT_LOAD     1u
#define ERM_ERR_CLIENT_SEND     2u
#define ERM_ERR_CLIENT_WB       3u
#define ERM_ERR_CLIENT_HOSTWR   4u
#define ERM_ERR_CLIENT_CPL      5u
#endif
#ifndef ERM_HOST_ERR_VALID
#define ERM_HOST_ERR_VALID      (1u << 0)
#define ERM_HOST_ERR_WRITE      (1u << 1)
#define ERM_HOST_ERR_DECERR     (1u << 2)
#define ERM_HOST_ERR_MORE       (1u << 3)
#define ERM_HOST_ERR_CLIENT_SHIFT 4u
#define ERM_HOST_ERR_CLIENT_MASK  0x7u
#define ERM_HOST_ERR_INDEX_SHIFT  8u
#define ERM_HOST_ERR_INDEX_MASK   0xFu
#endif

/* FP8 datatypes, as the register header gives them once it has them */
#ifndef ERM_DT_FP8_E4M3
#define ERM_DT_FP8_E4M3         0x8u
#define ERM_DT_FP8_E5M2         0x9u
#endif
#define ERM_CMD_FLAG_FTZ        (1u << 0)
#define ERM_CMD_FLAG_NARROW     (1u << 1)
#define ERM_HDR_FLAG_FTZ        (1u << 1)
#define ERM_HDR_FLAG_NARROW     (1u << 2)

/* ai_build values: 0 HPC, 1 AI, ERM_MODEL_AI_FP8 an AI build that takes FP8 commands */
#define ERM_MODEL_AI_FP8        2

/* what a failed burst touched, as the testbench sees it from the address */
#define ERM_ERR_AREA_RING       0u
#define ERM_ERR_AREA_BUFFER     1u
#define ERM_ERR_AREA_QUEUE      2u

#define ERM_STEP_FOLD         0u
#define ERM_STEP_DOUBLING     1u
#define ERM_STEP_ALLGATHER    33u
#define ERM_STEP_POSTFOLD     63u

/* lane arithmetic */
unsigned erm_elem_bytes(unsigned dtype, unsigned op);
int erm_supported(int ai_build, unsigned dtype, unsigned op);
uint64_t erm_fp_add(unsigned dtype, uint64_t a, uint64_t b, int ftz);
uint64_t erm_fp_minmax(unsigned dtype, uint64_t a, uint64_t b, int ftz, int is_max);
void erm_combine(unsigned dtype, unsigned op, int ftz, const uint8_t *left,
                 const uint8_t *right, uint8_t *out, uint32_t bytes);

/* FP8 conversions, FP8 bits in 7:0 */
int erm_dtype_is_fp8(unsigned dtype);
uint32_t erm_fp8_widen(unsigned dtype, uint32_t bits);
uint32_t erm_fp8_narrow(unsigned dtype, uint32_t bits);

/* one collective as every rank sees it */
struct erm_coll {
    uint32_t nranks;
    uint32_t chunk_bytes;
    uint32_t window;
    uint32_t hd_threshold;
    uint32_t length;      /* source bytes, 0 for a barrier */
    unsigned dtype;
    unsigned op;
    int      ftz;
    int      barrier;
    uint16_t comm;
    uint8_t  gen;
    uint16_t seq;
    int      narrow;      /* FP8 only: the destination has the source's type */
};

/* FP8 sources travel as FP32, four wire bytes for each source byte */
uint32_t erm_coll_wire_bytes(const struct erm_coll *c);
uint32_t erm_coll_dst_bytes(const struct erm_coll *c);

uint32_t erm_coll_chunks(const struct erm_coll *c);
uint32_t erm_coll_hd_chunks(const struct erm_coll *c);
int erm_coll_chunk_hd(const struct erm_coll *c, uint32_t chunk);
int erm_coll_uses_hd(const struct erm_coll *c);
uint32_t erm_coll_pages(const struct erm_coll *c, uint32_t rank);
uint32_t erm_pow2_floor(uint32_t p);
uint32_t erm_survivor_rank(uint32_t nranks, uint32_t survivor);

/* result of every rank: inputs[rank] holds length bytes each, out erm_coll_dst_bytes */
void erm_allreduce(const struct erm_coll *c, const uint8_t *const *inputs, uint8_t *out);

/* packets in and out of one rank, in schedule order */
struct erm_pkt {
    struct erm_hdr hdr;
    int            outgoing; /* 1: sent by the rank, 0: received */
    uint32_t       peer;     /* rank at the other end */
    unsigned       slot;     /* handle slot of the rank's communicator entry */
    unsigned       pair;     /* index among the rank's pairs of this step */
    uint32_t       offset;   /* wire byte of the vector where the payload starts */
    uint8_t       *payload;  /* hdr.payload_bytes bytes */
};

struct erm_plan {
    uint32_t        count;
    uint32_t        capacity;
    struct erm_pkt *pkts;
    uint8_t        *result;
    uint32_t        length;   /* destination bytes */
};

int erm_plan_rank(const struct erm_coll *c, uint32_t rank, const uint8_t *const *inputs,
                  struct erm_plan *plan);
void erm_plan_free(struct erm_plan *plan);

/* command results of one engine */
struct erm_comm_entry {
    uint32_t nranks;
    uint32_t rank;
    uint32_t chunk_code;
    uint32_t window;
    uint32_t hd_threshold;
    uint32_t quota;
    uint16_t handles[ERM_MODEL_N_PARTNERS];
};

struct erm_comm_state {
    int                   valid;
    int                   shadow_written;
    uint8_t               gen;
    uint16_t              next_seq;
    uint32_t              creations; /* creating commits since reset, one per incarnation */
    struct erm_comm_entry active;
    struct erm_comm_entry shadow;
};

/* host memory error registers and the rings and queues they stopped */
struct erm_host_err {
    int      valid;
    int      more;
    int      write;
    int      decerr;
    unsigned clients; /* clients the first error may name, one bit each */
    unsigned index;
    uint64_t addr;
    uint32_t count;
    uint32_t cpl_drops;
    uint16_t ring_error;
    uint16_t cq_error;
};

struct erm_engine_model {
    int                   ai_build;
    struct erm_comm_state comm[ERM_MODEL_N_COMM];
    struct erm_host_err   host_err;
};

/* erm_engine_command flags */
#define ERM_CMD_COLLECTIVE 1 /* took a sequence number, coll is filled */
#define ERM_CMD_GEN_KNOWN  2 /* completion gen is defined (always, by the interface) */

void erm_engine_reset(struct erm_engine_model *e, int ai_build);
int erm_engine_shadow(struct erm_engine_model *e, unsigned comm, const struct erm_comm_entry *entry);
void erm_engine_destroy(struct erm_engine_model *e, unsigned comm);
int erm_engine_command(struct erm_engine_model *e, const struct erm_cmd *cmd,
                       struct erm_cpl *cpl, struct erm_coll *coll);
int erm_gen_ahead(uint8_t from, uint8_t to);

/* unexpected data and the retry that refuses it */
uint32_t erm_pool_blocks(uint32_t payload_bytes);
void erm_engine_retry(const struct erm_engine_model *e, const struct erm_hdr *refused,
                      struct erm_hdr *retry);

/* host memory errors */
unsigned erm_host_err_clients(unsigned area, int write);
void erm_engine_host_error(struct erm_engine_model *e, unsigned clients, unsigned index, int write,
                           int decerr, uint64_t addr);
void erm_engine_host_err_clear(struct erm_engine_model *e);
void erm_engine_ring_restart(struct erm_engine_model *e, unsigned ring);
void erm_engine_cq_disable(struct erm_engine_model *e, unsigned cq);
int erm_engine_cpl_dropped(struct erm_engine_model *e, unsigned cq);
uint32_t erm_engine_host_err_status(const struct erm_engine_model *e);
int erm_engine_host_err_match(const struct erm_engine_model *e, uint32_t status);
unsigned erm_abort_status(unsigned first, unsigned next);

#ifdef __cplusplus
}
#endif

#endif
