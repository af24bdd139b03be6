// DMA engine constants and internal types
package erm_dma_pkg;
  import erm_pkg::*;

  // host addressing
  localparam int unsigned LINE_ADDR_W = ADDR_W - BYTE_OFF_W;
  localparam int unsigned HOST_PAGE_BYTES = 4096;
  localparam int unsigned HOST_PAGE_LINES = HOST_PAGE_BYTES / LINE_BYTES;
  localparam int unsigned HOST_PAGE_OFF_W = $clog2(HOST_PAGE_LINES);
  localparam logic [2:0] AXI_SIZE_LINE = 3'($clog2(LINE_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int unsigned BURST_LINES_W = $clog2(AXI_MAX_BEATS) + 1;

  // Reads go out in bursts of at most 16 lines, cut at 2 KiB boundaries, so the 32 read IDs need
  // only half the reorder buffer and the other half holds data that returns ahead of older reads.
  localparam int unsigned RD_BURST_LINES = HOST_PAGE_LINES / 2;
  localparam int unsigned RD_BURST_OFF_W = $clog2(RD_BURST_LINES);

  // reorder buffer in 1 KiB blocks of eight lines, line bit 0 picks the bank
  localparam int unsigned ROB_BLOCK_LINES = 8;
  localparam int unsigned ROB_SLOT_W = $clog2(ROB_BLOCK_LINES);
  localparam int unsigned ROB_BLOCKS = ROB_LINES / ROB_BLOCK_LINES;
  localparam int unsigned ROB_BLOCK_W = $clog2(ROB_BLOCKS);
  localparam int unsigned ROB_COUNT_W = ROB_BLOCK_W + 1;
  localparam int unsigned ROB_BANKS = 2;
  localparam int unsigned ROB_BANK_DEPTH = ROB_LINES / ROB_BANKS;
  localparam int unsigned ROB_BANK_ADDR_W = $clog2(ROB_BANK_DEPTH);
  localparam int unsigned BURST_MAX_BLOCKS = RD_BURST_LINES / ROB_BLOCK_LINES;
  localparam int unsigned BURST_BLOCK_W = (BURST_MAX_BLOCKS > 1) ? $clog2(BURST_MAX_BLOCKS) : 1;

  // Command fetch may hold 8 blocks, and loads and host packets share the other 120. While both
  // have a request waiting, neither may grow past half of the 120.
  localparam int unsigned ROB_FETCH_MAX_BLOCKS = 8;
  localparam int unsigned ROB_SHARED_BLOCKS = ROB_BLOCKS - ROB_FETCH_MAX_BLOCKS;
  localparam int unsigned ROB_HALF_BLOCKS = ROB_SHARED_BLOCKS / 2;

  // a request of up to 16 KiB at any alignment spans 129 lines in 17 blocks
  localparam int unsigned REQ_LINES_W = 8;
  localparam int unsigned REQ_BLOCKS_W = 5;

  // AXI IDs
  localparam int unsigned RD_ID_W = $clog2(AXI_MAX_READS);
  localparam int unsigned WR_ID_W = $clog2(AXI_MAX_WRITES);

  // read clients
  localparam int unsigned RD_CLIENTS = 3;
  typedef enum logic [1:0] {
    RDC_FETCH = 2'd0,
    RDC_LOAD  = 2'd1,
    RDC_TX    = 2'd2
  } rd_client_e;
  localparam int unsigned TX_SLOTS = 32;
  localparam int unsigned TX_SLOT_W = $clog2(TX_SLOTS);
  localparam int unsigned QPOS_W = 7;

  // write clients
  localparam int unsigned WR_CLIENTS = 3;
  typedef enum logic [1:0] {
    WRC_WB   = 2'd0,
    WRC_HOST = 2'd1,
    WRC_CQ   = 2'd2
  } wr_client_e;
  localparam int unsigned RETIRE_DEPTH = 16;
  localparam int unsigned RETIRE_IDX_W = $clog2(RETIRE_DEPTH);

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [ROB_BLOCK_W-1:0] rob_block_t;
  typedef logic [ROB_SLOT_W-1:0] rob_slot_t;
  typedef logic [ROB_BANK_ADDR_W-1:0] rob_addr_t;
  typedef logic [REQ_LINES_W-1:0] req_lines_t;
  typedef logic [REQ_BLOCKS_W-1:0] req_blocks_t;
  typedef logic [BURST_LINES_W-1:0] burst_lines_t;
  typedef logic [QPOS_W-1:0] qpos_t;
  typedef logic [TX_SLOT_W-1:0] tx_slot_t;
  typedef logic [RETIRE_IDX_W-1:0] retire_idx_t;

  // rotate amount of 1 to 128 bytes, where 128 selects the current input
  typedef logic [BYTE_OFF_W:0] shift_t;

  // reserved read request on its way to the AR issuer, owner is the ring of a fetch and the
  // context of a load or host packet
  typedef struct packed {
    rd_client_e client;
    ctx_id_t    owner;
    tx_slot_t   tx_slot;
    req_lines_t lines;
    line_addr_t line;
  } rd_item_t;

  // the lines a reader walks for one request
  typedef struct packed {
    rob_slot_t  first_slot;
    req_lines_t lines;
  } rd_walk_t;

  // realigner settings of one request
  typedef struct packed {
    shift_t shift;
    logic   skip_first;
    logic   flush;
  } realign_t;

  // what the R path needs for an outstanding read ID
  typedef struct packed {
    rd_client_e                        client;
    ctx_id_t                           owner;
    line_addr_t                        line;
    qpos_t                             qpos;
    rob_slot_t                         first_slot;
    tx_slot_t                          tx_slot;
    rob_block_t [BURST_MAX_BLOCKS-1:0] blocks;
  } rd_id_entry_t;

  // what the load return needs of a load
  // FP8 widening of a read: source format, and the last FP32 quarter of its last line
  typedef struct packed {
    dtype_e     dtype;
    logic [1:0] last_quarter;
  } widen_t;

  typedef struct packed {
    ctx_id_t  ctx;
    pair_id_t pair;
    inc_t     inc;
    vline_t   vline;
    widen_t   widen;
  } load_tag_t;

  // write burst and beat from a write client
  // A narrowed burst gets a W beat at most every fourth cycle, from the narrowing unit.
  typedef struct packed {
    line_addr_t           line;
    logic [AXI_LEN_W-1:0] len;
    logic                 narrow;
  } wr_burst_t;

  typedef struct packed {
    logic  last;
    keep_t strb;
    line_t data;
  } wr_beat_t;

  // retire tag, marked when the burst ends a request with a done event
  typedef struct packed {
    logic          mark;
    inc_t          inc;
    erm_dma_done_t done;
  } retire_tag_t;

  // burst of an aborted context that the AR issuer answers itself, without a read
  typedef struct packed {
    logic [RD_ID_W-1:0]   id;
    logic [AXI_LEN_W-1:0] len;
  } synth_burst_t;

  // write response as the write hub hands it to the owner of the burst
  typedef struct packed {
    logic       err;
    logic       decerr;
    line_addr_t line;
  } wr_resp_t;

  // The quarter field sits at the top of the byte offset. The guard keeps the select legal
  // in the proofs' shrunk package, whose lines are too short to have quarters.
  localparam int unsigned QUARTER_LSB = (BYTE_OFF_W >= 2) ? BYTE_OFF_W - 2 : 0;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic widen_t widen_of(dtype_e dtype, pkt_bytes_t bytes);
    pkt_bytes_t last_byte;
    last_byte = bytes - 1'b1;
    return '{dtype: dtype, last_quarter: last_byte[QUARTER_LSB+:2]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
