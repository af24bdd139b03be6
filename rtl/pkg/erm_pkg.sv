// Shared types, header layouts and build selection of the Erromango engine
package erm_pkg;

  // build selection
  typedef enum logic {
    ERM_BUILD_HPC = 1'b0,
    ERM_BUILD_AI  = 1'b1
  } erm_build_e;

`ifdef ERM_BUILD_AI
  localparam erm_build_e ERM_BUILD = ERM_BUILD_AI;
`else
  localparam erm_build_e ERM_BUILD = ERM_BUILD_HPC;
`endif

  // datapath
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned LINE_BYTES = DATA_W / 8;
  localparam int unsigned KEEP_W = LINE_BYTES;
  localparam int unsigned BYTE_OFF_W = $clog2(LINE_BYTES);
  localparam int unsigned HANDLE_W = 16;

  // host interface
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 32;
  localparam int unsigned AXI_MAX_READS = 32;
  localparam int unsigned AXI_MAX_WRITES = 16;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // rings and queues
  localparam int unsigned N_RINGS = 16;
  localparam int unsigned RING_W = $clog2(N_RINGS);
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_W = 5;
  localparam int unsigned CMD_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned SQ_BATCH_BYTES = 512;
  localparam int unsigned SQ_BATCH_CMDS = SQ_BATCH_BYTES / CMD_BYTES;
  localparam int unsigned N_CQ = 16;
  localparam int unsigned CQ_W = $clog2(N_CQ);
  localparam int unsigned WEIGHT_W = 8;

  // communicators and contexts
  localparam int unsigned N_COMM = 1024;
  localparam int unsigned COMM_W = $clog2(N_COMM);
  localparam int unsigned MAX_RANKS = 4096;
  localparam int unsigned RANK_W = $clog2(MAX_RANKS);
  localparam int unsigned NRANKS_W = RANK_W + 1;
  localparam int unsigned N_PARTNERS = 13;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned N_CTX = 64;
  localparam int unsigned CTX_W = $clog2(N_CTX);
  localparam int unsigned INC_W = 8;
  localparam int unsigned N_PAIRS = 32;
  localparam int unsigned PAIR_W = $clog2(N_PAIRS);
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned QUOTA_W = 7;
  localparam int unsigned LEN_W = 32;
  localparam int unsigned CHUNK_BYTES_W = 15;
  localparam int unsigned CHUNK_LINES_W = 8;

  // scratch
  localparam int unsigned SCRATCH_LINES = 2048;
  localparam int unsigned LINE_W = $clog2(SCRATCH_LINES);
  localparam int unsigned PAGE_LINES = 8;
  localparam int unsigned PAGE_OFF_W = $clog2(PAGE_LINES);
  localparam int unsigned N_PAGES = SCRATCH_LINES / PAGE_LINES;
  localparam int unsigned PAGE_W = $clog2(N_PAGES);
  localparam int unsigned NPAGES_W = PAGE_W + 1;
  localparam int unsigned SCRATCH_BANKS = 8;
  localparam int unsigned SCRATCH_RD_LAT = 2;

  // unexpected pool and read reorder buffer
  localparam int unsigned POOL_LINES = 512;
  localparam int unsigned POOL_BLOCKS = 64;
  localparam int unsigned ROB_LINES = 1024;

  // ALU
  localparam int unsigned ALU_STAGES = 6;

  // header step numbers
  localparam logic [STEP_W-1:0] STEP_FOLD = 6'd0;
  localparam logic [STEP_W-1:0] STEP_DOUBLING_BASE = 6'd1;
  localparam logic [STEP_W-1:0] STEP_ALLGATHER_BASE = 6'd33;
  localparam logic [STEP_W-1:0] STEP_POSTFOLD = 6'd63;

  // connection handle slots of a communicator entry
  localparam int unsigned HANDLE_FOLD = 0;
  localparam int unsigned HANDLE_DOUBLING_BASE = 1;

  // counters
  localparam int unsigned CNT_W = 32;
  localparam int unsigned N_COMM_CNT = 8;
  localparam int unsigned CNT_IDX_W = 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] line_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [COMM_W-1:0] comm_id_t;
  typedef logic [CTX_W-1:0] ctx_id_t;
  typedef logic [INC_W-1:0] inc_t;
  typedef logic [PAIR_W-1:0] pair_id_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [NRANKS_W-1:0] nranks_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [LINE_W-1:0] vline_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [NPAGES_W-1:0] npages_t;
  typedef logic [CHUNK_BYTES_W:0] pkt_bytes_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [RING_W-1:0] ring_id_t;
  typedef logic [CQ_W-1:0] cq_id_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [1:0] quarter_t;

  // command opcodes
  typedef enum logic [7:0] {
    OPC_NOP       = 8'h00,
    OPC_ALLREDUCE = 8'h01,
    OPC_BARRIER   = 8'h02,
    OPC_COMMIT    = 8'h03
  } opcode_e;

  // datatypes
  typedef enum logic [3:0] {
    DT_FP64     = 4'h0,
    DT_FP32     = 4'h1,
    DT_FP16     = 4'h2,
    DT_BF16     = 4'h3,
    DT_INT32    = 4'h4,
    DT_UINT32   = 4'h5,
    DT_INT64    = 4'h6,
    DT_UINT64   = 4'h7,
    DT_FP8_E4M3 = 4'h8,
    DT_FP8_E5M2 = 4'h9
  } dtype_e;

  // reduction operations
  typedef enum logic [3:0] {
    OP_SUM    = 4'h0,
    OP_MIN    = 4'h1,
    OP_MAX    = 4'h2,
    OP_BAND   = 4'h3,
    OP_BOR    = 4'h4,
    OP_BXOR   = 4'h5,
    OP_LAND   = 4'h6,
    OP_LOR    = 4'h7,
    OP_LXOR   = 4'h8,
    OP_MINLOC = 4'h9,
    OP_MAXLOC = 4'hA
  } redop_e;

  // completion status
  typedef enum logic [7:0] {
    ST_OK             = 8'h00,
    ST_UNSUPPORTED    = 8'h01,
    ST_BAD_COMMAND    = 8'h02,
    ST_INVALID_COMM   = 8'h03,
    ST_GEN_BUSY       = 8'h04,
    ST_ABORT_DESTROY  = 8'h05,
    ST_ABORT_WATCHDOG = 8'h06,
    ST_PEER_ABORT     = 8'h07,
    ST_MISMATCH       = 8'h08,
    ST_HOST_ERROR     = 8'h09
  } status_e;

  // packet types
  typedef enum logic [7:0] {
    PKT_NONE  = 8'h00,
    PKT_DATA  = 8'h01,
    PKT_RETRY = 8'h02,
    PKT_ABORT = 8'h03
  } pkt_type_e;

  // chunk size codes: 1 KiB << code
  typedef enum logic [2:0] {
    CHUNK_1K  = 3'd0,
    CHUNK_2K  = 3'd1,
    CHUNK_4K  = 3'd2,
    CHUNK_8K  = 3'd3,
    CHUNK_16K = 3'd4
  } chunk_code_e;

  // register commands to the communicator table
  typedef enum logic [1:0] {
    COMM_CMD_NONE    = 2'd0,
    COMM_CMD_SHADOW  = 2'd1,
    COMM_CMD_DESTROY = 2'd2
  } comm_cmd_op_e;

  // per-communicator counters
  typedef enum logic [CNT_IDX_W-1:0] {
    CNT_STALE_DROP       = 4'd0,
    CNT_DUPLICATE        = 4'd1,
    CNT_RETRY_SENT       = 4'd2,
    CNT_RETRY_RCVD       = 4'd3,
    CNT_POOL_ADMIT       = 4'd4,
    CNT_COMPLETION       = 4'd5,
    CNT_ABORT            = 4'd6,
    CNT_SEQ_DROP         = 4'd7,
    // global counters, communicator field ignored
    CNT_INVALID_COMM     = 4'd8,
    CNT_MALFORMED        = 4'd9,
    CNT_POOL_FULL        = 4'd10,
    CNT_EARLY_ABORT_DROP = 4'd11
  } cnt_idx_e;

  // 64-byte command, byte 0 in bits [7:0]
  typedef struct packed {
    logic [191:0] reserved;
    logic [63:0]  user_tag;
    addr_t        dst_addr;
    addr_t        src_addr;
    logic [31:0]  reserved_len;
    len_t         length;
    logic [7:0]   reserved_gen;
    gen_t         new_gen;
    logic [5:0]   reserved_comm;
    comm_id_t     comm;
    logic [3:0]   reserved_cq;
    cq_id_t       cq;
    logic [6:0]   reserved_flags;
    logic         ftz;
    redop_e       op;
    dtype_e       dtype;
    opcode_e      opcode;
  } erm_cmd_t;

  // 16-byte completion entry, byte 0 in bits [7:0]
  typedef struct packed {
    logic        phase;
    logic [6:0]  reserved_phase;
    logic [3:0]  reserved_ring;
    ring_id_t    ring;
    ring_idx_t   sq_head;
    gen_t        gen;
    status_e     status;
    seq_t        seq;
    logic [63:0] user_tag;
  } erm_cpl_t;

  // packet header, the low bytes of the 128-byte header beat
  typedef struct packed {
    logic [31:0] payload_bytes;
    logic [3:0]  reserved_rank;
    rank_t       src_rank;
    logic [7:0]  reason;
    redop_e      op;
    dtype_e      dtype;
    chunk_t      chunk;
    seq_t        seq;
    logic [1:0]  reserved_step;
    step_t       step;
    gen_t        gen;
    logic [5:0]  reserved_comm;
    comm_id_t    comm;
    logic [7:0]  flags;
    pkt_type_e   pkt_type;
  } erm_hdr_t;

  localparam int unsigned HDR_W = $bits(erm_hdr_t);

  // command flags, bits of the flags byte
  localparam int unsigned CMD_FLAG_NARROW = 1;

  // header flags
  localparam int unsigned HDR_FLAG_RESEND = 0;
  localparam int unsigned HDR_FLAG_FTZ = 1;
  localparam int unsigned HDR_FLAG_NARROW = 2;

  // communicator entry
  typedef struct packed {
    handle_t [N_PARTNERS-1:0] handles;
    logic [QUOTA_W-1:0]       quota_blocks;
    logic [31:0]              hd_threshold;
    logic [WINDOW_W-1:0]      window;
    chunk_code_e              chunk_code;
    rank_t                    rank;
    nranks_t                  nranks;
  } erm_comm_entry_t;

  // submission ring settings
  typedef struct packed {
    logic                   enable;
    logic [WEIGHT_W-1:0]    weight;
    logic [RING_LOG2_W-1:0] log2_size;
    addr_t                  base;
  } erm_sq_cfg_t;

  // completion queue settings
  typedef struct packed {
    logic                   enable;
    logic                   irq_enable;
    logic [15:0]            mod_timer;
    logic [7:0]             mod_count;
    logic [RING_LOG2_W-1:0] log2_size;
    addr_t                  base;
  } erm_cq_cfg_t;

  // ring doorbell write
  typedef struct packed {
    logic       valid;
    logic [4:0] index;
    ring_idx_t  value;
  } erm_db_t;

  // global settings from the register file
  typedef struct packed {
    logic        quiesce;
    logic [31:0] watchdog_limit;
    logic [31:0] drain_quiet;
    logic [15:0] retry_holdoff;
  } erm_ctl_t;

  // register command to the communicator table
  typedef struct packed {
    comm_cmd_op_e    op;
    comm_id_t        comm;
    erm_comm_entry_t entry;
  } erm_comm_cmd_t;

  // admission lookup answer
  typedef struct packed {
    logic            valid;
    gen_t            gen;
    seq_t            next_seq;
    erm_comm_entry_t entry;
  } erm_comm_rsp_t;

  // commit request and answer
  typedef enum logic [1:0] {
    COMMIT_OK = 2'd0,
    COMMIT_BUSY = 2'd1,
    COMMIT_WAIT = 2'd2,
    COMMIT_INVALID = 2'd3
  } commit_res_e;

  typedef struct packed {
    comm_id_t comm;
    gen_t     new_gen;
  } erm_commit_req_t;

  // receive classification copy of communicator state
  typedef struct packed {
    logic               valid;
    gen_t               gen;
    seq_t               next_seq;
    logic               drain_pending;
    gen_t               drain_oldest;
    logic [QUOTA_W-1:0] quota_blocks;
    rank_t              rank;
  } erm_comm_rx_t;

  // live context key for receive steering
  typedef struct packed {
    logic     valid;
    logic     aborting;
    inc_t     inc;
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
  } erm_ctx_key_t;

  // send sources
  typedef enum logic [1:0] {
    SRC_NONE    = 2'd0,
    SRC_SCRATCH = 2'd1,
    SRC_HOST    = 2'd2
  } send_src_e;

  // receive targets
  typedef enum logic [1:0] {
    RCV_NONE    = 2'd0,
    RCV_COMBINE = 2'd1,
    RCV_HOST    = 2'd2,
    RCV_STORE   = 2'd3
  } recv_kind_e;

  // data packet to send, handed from the sequencer with its post
  typedef struct packed {
    logic        valid;
    ctx_id_t     ctx;
    pair_id_t    pair;
    handle_t     handle;
    comm_id_t    comm;
    gen_t        gen;
    seq_t        seq;
    step_t       step;
    chunk_t      chunk;
    dtype_e      dtype;
    redop_e      op;
    logic        ftz;
    rank_t       src_rank;
    pkt_bytes_t  bytes;
    send_src_e   src;
    vline_t      src_vline;
    addr_t       src_addr;
    logic [15:0] stamp;
    logic        resend;
    logic        early;
    inc_t        inc;
    logic        narrow;
    dtype_e      host_dtype;
  } erm_send_t;

  // host sends released ahead of a local send and not yet started, up to both host queues
  localparam int unsigned SEND_AHEAD_W = 6;
  typedef logic [SEND_AHEAD_W-1:0] send_ahead_t;

  // receive posted with a pair
  typedef struct packed {
    logic       valid;
    ctx_id_t    ctx;
    pair_id_t   pair;
    step_t      step;
    chunk_t     chunk;
    pkt_bytes_t bytes;
    recv_kind_e kind;
    logic       local_left;
    dtype_e     dtype;
    redop_e     op;
    logic       ftz;
    vline_t     operand_vline;
    vline_t     result_vline;
    addr_t      dst_addr;
    inc_t       inc;
    logic       narrow;
  } erm_recv_t;

  // Context copy for host refetches of early step-0 sends, sequencer to match
  // pipeline at admission. Chunks below hd_chunks run halving-doubling.
  typedef struct packed {
    ctx_id_t     ctx;
    logic        early_sends;
    logic        give_upper;
    logic [CHUNK_W:0] hd_chunks;
    chunk_code_e chunk_code;
    addr_t       src_addr;
    dtype_e      dtype;
    redop_e      op;
    logic        ftz;
    logic        narrow;
    rank_t       src_rank;
  } erm_early_snap_t;

  // early step-0 posts that can be between the sequencer's pick and the match pipeline
  localparam int unsigned EARLY_POSTS_IN_FLIGHT = 8;

  // post of one pair, sequencer to match pipeline
  typedef struct packed {
    erm_recv_t recv;
    erm_send_t send;
  } erm_post_t;

  // decoded received header, receive parser to match pipeline
  typedef enum logic [2:0] {
    RXC_CTX_DATA   = 3'd0,
    RXC_UNEXPECTED = 3'd1,
    RXC_RETRY      = 3'd2,
    RXC_ABORT      = 3'd3,
    RXC_NACK_ONLY  = 3'd4
  } rx_class_e;

  // comm_valid and gen_active are the parser's view of the communicator, for a packet whose
  // context ends before it is matched
  typedef struct packed {
    rx_class_e          rx_class;
    logic [QUOTA_W-1:0] quota_blocks;
    rank_t              own_rank;
    logic               comm_valid;
    logic               gen_active;
    logic               ctx_hit;
    ctx_id_t            ctx;
    handle_t            handle;
    erm_hdr_t           hdr;
  } erm_rx_hdr_t;

  // receive stream beat, first beat of a packet carries the header
  typedef struct packed {
    logic        first;
    logic        last;
    erm_rx_hdr_t hdr;
    keep_t       keep;
    line_t       data;
  } erm_rx_beat_t;

  // combine beat steered by the match pipeline
  // announce: no data, the receive begins and operand reads may start
  // drain: no data, marks the end of an aborted context's combines
  typedef struct packed {
    erm_recv_t                recv;
    logic                     announce;
    logic                     drain;
    logic [CHUNK_LINES_W-1:0] beat;
    logic                     last;
    keep_t                    keep;
    line_t                    data;
  } erm_cmb_beat_t;

  // combine tag carried through the ALU
  typedef struct packed {
    ctx_id_t    ctx;
    pair_id_t   pair;
    recv_kind_e kind;
    vline_t     result_vline;
    addr_t      dst_addr;
    keep_t      keep;
    logic       last;
    logic       drain;
  } erm_alu_tag_t;

  // ALU control
  typedef struct packed {
    dtype_e dtype;
    redop_e op;
    logic   ftz;
  } erm_alu_ctl_t;

  // scratch access: context-relative line
  typedef struct packed {
    ctx_id_t ctx;
    vline_t  vline;
  } erm_scr_addr_t;

  typedef struct packed {
    erm_scr_addr_t addr;
    line_t         data;
  } erm_scr_wr_t;

  // page reservation and release
  typedef struct packed {
    ctx_id_t ctx;
    npages_t pages;
  } erm_page_req_t;

  // DMA: command fetch read
  typedef struct packed {
    addr_t      addr;
    logic [9:0] bytes;
    ring_id_t   ring;
  } erm_fetch_req_t;

  typedef struct packed {
    ring_id_t ring;
    logic     err;
    logic     last;
    line_t    data;
  } erm_fetch_beat_t;

  // DMA: host to scratch load
  typedef struct packed {
    ctx_id_t    ctx;
    pair_id_t   pair;
    addr_t      src_addr;
    pkt_bytes_t bytes;
    vline_t     dst_vline;
    inc_t       inc;
    dtype_e     src_dtype;
  } erm_load_req_t;

  // DMA: scratch to host write-back
  typedef struct packed {
    ctx_id_t    ctx;
    pair_id_t   pair;
    vline_t     src_vline;
    addr_t      dst_addr;
    pkt_bytes_t bytes;
    inc_t       inc;
    dtype_e     dst_dtype;
  } erm_wb_req_t;

  // DMA: done event for loads, write-backs and host writes
  typedef struct packed {
    ctx_id_t  ctx;
    pair_id_t pair;
  } erm_dma_done_t;

  // DMA: host-sourced packet payload
  typedef struct packed {
    ctx_id_t    ctx;
    addr_t      src_addr;
    pkt_bytes_t bytes;
    inc_t       inc;
    dtype_e     src_dtype;
  } erm_txrd_req_t;

  // err: the payload holds bytes of a failed read, or its context aborted
  typedef struct packed {
    logic  err;
    logic  last;
    line_t data;
  } erm_txrd_beat_t;

  // DMA: received payload straight to host, line-aligned in the vector. A beat for an FP8
  // destination names the destination line that its FP32 line narrows into, and its quarter.
  typedef struct packed {
    ctx_id_t  ctx;
    pair_id_t pair;
    inc_t     inc;
    addr_t    dst_addr;
    logic     last;
    keep_t    keep;
    line_t    data;
    dtype_e   dst_dtype;
    quarter_t quarter;
  } erm_hostwr_beat_t;

  // DMA: completion burst, entries of one queue in consecutive slots, addr of the first entry
  typedef struct packed {
    cq_id_t               cq;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } erm_cplwr_req_t;

  // DMA: one W beat of a completion burst, in burst order
  typedef struct packed {
    logic  last;
    keep_t strb;
    line_t data;
  } erm_cplwr_beat_t;

  // host memory error clients, as HOST_ERR_STATUS shows them
  typedef enum logic [2:0] {
    ERR_CLIENT_FETCH  = 3'd0,
    ERR_CLIENT_LOAD   = 3'd1,
    ERR_CLIENT_SEND   = 3'd2,
    ERR_CLIENT_WB     = 3'd3,
    ERR_CLIENT_HOSTWR = 3'd4,
    ERR_CLIENT_CPL    = 3'd5
  } err_client_e;

  // DMA: bursts answered with an error in one cycle, the fields describe one of them
  typedef struct packed {
    logic [1:0]  count;
    logic        write;
    logic        decerr;
    err_client_e client;
    logic [3:0]  index;
    addr_t       addr;
  } erm_host_err_t;

  // completion from the sequencer
  typedef struct packed {
    cq_id_t   cq;
    erm_cpl_t entry;
  } erm_cpl_req_t;

  // control packet request
  typedef struct packed {
    handle_t  handle;
    erm_hdr_t hdr;
  } erm_ctl_pkt_t;

  // counter increment event
  typedef struct packed {
    logic     valid;
    comm_id_t comm;
    cnt_idx_e idx;
  } erm_cnt_evt_t;

  // abort request into the sequencer
  typedef struct packed {
    logic    valid;
    ctx_id_t ctx;
    status_e reason;
  } erm_abort_t;

  // abort packet seen by the receive parser
  typedef struct packed {
    logic     valid;
    logic     ctx_hit;
    logic     comm_valid;
    ctx_id_t  ctx;
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
  } erm_peer_abort_t;

  // serial-number generation compare: b is 1 to 127 ahead of a
  function automatic logic gen_ahead(gen_t a, gen_t b);
    gen_t diff;
    diff = b - a;
    return (diff != '0) && !diff[GEN_W-1];
  endfunction

  // build support of a datatype and operation
  // work of an aborting context, or of an earlier life of its slot
  // Only the abort flag and the tag of the key are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ctx_work_dead(erm_ctx_key_t key, inc_t inc);
    return key.aborting || (key.inc != inc);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_fp8(dtype_e dtype);
    return (dtype == DT_FP8_E4M3) || (dtype == DT_FP8_E5M2);
  endfunction

  // narrowed destination flag of a received header, which only FP8 collectives set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hdr_narrow(erm_hdr_t hdr);
    return hdr.flags[HDR_FLAG_NARROW] && is_fp8(hdr.dtype);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic build_supports(dtype_e dtype, redop_e op);
    logic dtype_ok;
    logic op_ok;
    logic is_int;
    is_int = (dtype == DT_INT32) || (dtype == DT_UINT32) || (dtype == DT_INT64) ||
        (dtype == DT_UINT64);
    if (ERM_BUILD == ERM_BUILD_AI) begin
      dtype_ok = (dtype == DT_FP32) || (dtype == DT_FP16) || (dtype == DT_BF16) || is_fp8(dtype);
    end else begin
      dtype_ok = (dtype == DT_FP64) || (dtype == DT_FP32) || is_int;
    end
    case (op)
      OP_SUM, OP_MIN, OP_MAX: op_ok = 1'b1;
      OP_BAND, OP_BOR, OP_BXOR, OP_LAND, OP_LOR, OP_LXOR: op_ok = is_int;
      OP_MINLOC, OP_MAXLOC: op_ok = (dtype == DT_INT32) || (dtype == DT_INT64);
      default: op_ok = 1'b0;
    endcase
    return dtype_ok && op_ok;
  endfunction

endpackage
