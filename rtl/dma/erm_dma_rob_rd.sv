// Reorder-buffer reader of one client. A walker turns the client's requests into line reads
// in request order, taking each line only once the R path has written it (or, for host
// packets, once the whole request is in). Up to WINDOW lines are read ahead into flops, at
// most one per bank and cycle and out of order across the banks, so a bank busy with R data
// does not stall the other. Lines leave in order, and the last line of a block frees it.
// With PRIME set, a request's first line waits until the window is full or holds the whole
// request, which gives a started packet its margin against R writes. A line is flagged when
// its block, or for host packets its request, holds data of a failed or synthetic burst.
module erm_dma_rob_rd
  import erm_pkg::*;
  import erm_dma_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 128,
    parameter  int unsigned REQ_DEPTH     = 32,
    parameter  int unsigned WINDOW        = 4,
    parameter  bit          WHOLE_REQUEST = 1'b0,
    parameter  bit          PRIME         = 1'b0,
    localparam int unsigned QUEUE_W       = $clog2(QUEUE_DEPTH),
    localparam int unsigned REQ_W         = $clog2(REQ_DEPTH),
    localparam int unsigned SLOT_IDX_W    = $clog2(WINDOW),
    localparam int unsigned HALF          = WINDOW / 2,
    localparam int unsigned HALF_W        = (HALF > 1) ? $clog2(HALF) : 1,
    localparam int unsigned DESC_DEPTH    = 2 * WINDOW,
    localparam int unsigned DESC_W        = $clog2(DESC_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // requests in reservation order
    input  logic     req_push,
    input  rd_walk_t req_walk,
    output logic     req_space,
    output tx_slot_t req_slot,

    // blocks in allocation order
    input  logic       block_push,
    input  rob_block_t block_pushed,
    output qpos_t      block_tail,

    // arrivals from the R path
    // a short block queue uses only the low bits of the position, and only the host-packet
    // reader counts arrivals per request
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                    fill_valid,
    input qpos_t                   fill_qpos,
    input logic     [ROB_SLOT_W:0] fill_level,
    input logic                    fill_err,
    input logic                    arrive_valid,
    input tx_slot_t                arrive_slot,
    input logic                    arrive_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // bank reads
    output logic      [ROB_BANKS-1:0] bank_req,
    output rob_addr_t [ROB_BANKS-1:0] bank_addr,
    input  logic      [ROB_BANKS-1:0] bank_gnt,
    input  line_t     [ROB_BANKS-1:0] bank_rdata,

    // raw lines in request order
    output logic  out_valid,
    input  logic  out_ready,
    output line_t out_data,
    output logic  out_last,
    output logic  out_err,

    output logic       release_valid,
    output rob_block_t release_block
);

  typedef struct packed {
    logic       bank;
    rob_addr_t  addr;
    logic       last;
    logic       frees;
    logic       err;
    rob_block_t block;
  } desc_t;

  // request queue
  rd_walk_t                                     req_q          [  REQ_DEPTH];
  logic       [        REQ_W:0]                 req_head_q;
  logic       [        REQ_W:0]                 req_tail_q;
  req_lines_t                                   line_index_q;

  // block queue
  rob_block_t                                   block_q        [QUEUE_DEPTH];
  logic       [   ROB_SLOT_W:0]                 fill_q         [QUEUE_DEPTH];
  logic       [QUEUE_DEPTH-1:0]                 block_err_q;
  logic                                         req_err;
  logic       [      QUEUE_W:0]                 queue_head_q;
  logic       [      QUEUE_W:0]                 queue_tail_q;

  // read window
  desc_t                                        desc_q         [ DESC_DEPTH];
  logic       [ DESC_DEPTH-1:0]                 issued_q;
  logic       [       DESC_W:0]                 desc_head_q;
  logic       [       DESC_W:0]                 desc_tail_q;
  logic       [       DESC_W:0]                 desc_count;
  // window data in two flop arrays of half the window each
  line_t                                        data_low_q     [       HALF];
  line_t                                        data_high_q    [       HALF];
  logic                                         streaming_q;
  logic                                         primed;
  logic       [     WINDOW-1:0]                 data_valid_q;
  logic       [  ROB_BANKS-1:0]                 pend_q;
  logic       [  ROB_BANKS-1:0][SLOT_IDX_W-1:0] pend_slot_q;
  logic       [  ROB_BANKS-1:0][    DESC_W-1:0] pick_pos;

  rd_walk_t                                     head_walk;
  logic                                         req_avail;
  rob_slot_t                                    walk_slot;
  logic                                         queue_avail;
  logic       [   ROB_SLOT_W:0]                 walk_fill;
  logic                                         line_arrived;
  logic                                         gate_open;
  logic                                         walk_last;
  logic                                         walk_block_end;
  logic                                         walk_fire;
  desc_t                                        walk_desc;
  logic       [     DESC_W-1:0]                 head_pos;
  logic       [ SLOT_IDX_W-1:0]                 head_slot;
  logic                                         out_fire;

  function automatic logic [HALF_W-1:0] half_index(logic [SLOT_IDX_W-1:0] slot);
    return HALF_W'(slot & SLOT_IDX_W'(HALF - 1));
  endfunction

  assign req_space = (req_tail_q - req_head_q) != (REQ_W + 1)'(REQ_DEPTH);
  assign req_slot = tx_slot_t'(req_tail_q[REQ_W-1:0]);
  assign block_tail = qpos_t'(queue_tail_q[QUEUE_W-1:0]);

  // walker
  assign head_walk = req_q[req_head_q[REQ_W-1:0]];
  assign req_avail = (req_head_q != req_tail_q);
  assign walk_slot = head_walk.first_slot + line_index_q[ROB_SLOT_W-1:0];
  assign queue_avail = (queue_head_q != queue_tail_q);
  assign walk_fill = fill_q[queue_head_q[QUEUE_W-1:0]];
  assign line_arrived = (walk_fill > {1'b0, walk_slot});
  assign walk_last = (line_index_q == head_walk.lines - 1'b1);
  assign walk_block_end = walk_last || (walk_slot == '1);
  assign desc_count = desc_tail_q - desc_head_q;
  assign walk_fire = req_avail && queue_avail && line_arrived && gate_open &&
      (desc_count != (DESC_W + 1)'(DESC_DEPTH));

  assign walk_desc.bank = walk_slot[0];
  assign walk_desc.addr = {block_q[queue_head_q[QUEUE_W-1:0]], walk_slot[ROB_SLOT_W-1:1]};
  assign walk_desc.last = walk_last;
  assign walk_desc.frees = walk_block_end;
  assign walk_desc.err = block_err_q[queue_head_q[QUEUE_W-1:0]] || req_err;
  assign walk_desc.block = block_q[queue_head_q[QUEUE_W-1:0]];

  if (WHOLE_REQUEST) begin : g_whole
    req_lines_t                 arrived_q     [REQ_DEPTH];
    logic       [REQ_DEPTH-1:0] arrived_err_q;

    // lines in per request
    always_ff @(posedge clk) begin
      if (arrive_valid) begin
        arrived_q[arrive_slot[REQ_W-1:0]] <= arrived_q[arrive_slot[REQ_W-1:0]] + 1'b1;
        if (arrive_err) begin
          arrived_err_q[arrive_slot[REQ_W-1:0]] <= 1'b1;
        end
      end
      if (req_push) begin
        arrived_q[req_tail_q[REQ_W-1:0]] <= '0;
        arrived_err_q[req_tail_q[REQ_W-1:0]] <= 1'b0;
      end
    end

    assign gate_open = (arrived_q[req_head_q[REQ_W-1:0]] == head_walk.lines);
    assign req_err   = arrived_err_q[req_head_q[REQ_W-1:0]];
  end else begin : g_stream
    assign gate_open = 1'b1;
    assign req_err   = 1'b0;
  end

  // oldest unread line of each bank within the window
  always_comb begin
    bank_req = '0;
    pick_pos = '0;
    for (int unsigned b = 0; b < ROB_BANKS; b++) begin
      for (int unsigned j = 0; j < WINDOW; j++) begin
        logic [DESC_W-1:0] pos;
        pos = desc_head_q[DESC_W-1:0] + DESC_W'(WINDOW - 1 - j);
        if ((DESC_W + 1)'(WINDOW - 1 - j) < desc_count && !issued_q[pos] &&
            (desc_q[pos].bank == 1'(b))) begin
          bank_req[b] = 1'b1;
          pick_pos[b] = pos;
        end
      end
    end
  end

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank_addr
    assign bank_addr[b] = desc_q[pick_pos[b]].addr;
  end

  // window head
  assign head_pos = desc_head_q[DESC_W-1:0];
  assign head_slot = desc_head_q[SLOT_IDX_W-1:0];
  assign out_valid = (desc_count != '0) && data_valid_q[head_slot] && (streaming_q || primed);
  assign out_data = (head_slot < SLOT_IDX_W'(HALF)) ? data_low_q[half_index(
      head_slot
  )] : data_high_q[half_index(
      head_slot
  )];

  // a request starts once every line of a full window, or all of the request, has its data
  if (PRIME) begin : g_prime
    always_comb begin
      logic ended;
      ended  = 1'b0;
      primed = 1'b1;
      for (int unsigned i = 0; i < WINDOW; i++) begin
        logic [DESC_W-1:0] pos;
        pos = desc_head_q[DESC_W-1:0] + DESC_W'(i);
        if (!ended) begin
          if ((DESC_W + 1)'(i) >= desc_count || !data_valid_q[pos[SLOT_IDX_W-1:0]]) begin
            primed = 1'b0;
          end
          ended = desc_q[pos].last;
        end
      end
    end
  end else begin : g_direct
    assign primed = 1'b1;
  end
  assign out_last = desc_q[head_pos].last;
  assign out_err = desc_q[head_pos].err;
  assign out_fire = out_valid && out_ready;
  assign release_valid = out_fire && desc_q[head_pos].frees;
  assign release_block = desc_q[head_pos].block;

  // queue storage
  always_ff @(posedge clk) begin
    if (req_push) begin
      req_q[req_tail_q[REQ_W-1:0]] <= req_walk;
    end
    if (fill_valid) begin
      fill_q[fill_qpos[QUEUE_W-1:0]] <= fill_level;
      if (fill_err) begin
        block_err_q[fill_qpos[QUEUE_W-1:0]] <= 1'b1;
      end
    end
    if (block_push) begin
      block_q[queue_tail_q[QUEUE_W-1:0]]     <= block_pushed;
      fill_q[queue_tail_q[QUEUE_W-1:0]]      <= '0;
      block_err_q[queue_tail_q[QUEUE_W-1:0]] <= 1'b0;
    end
    if (walk_fire) begin
      desc_q[desc_tail_q[DESC_W-1:0]] <= walk_desc;
    end
  end

  // window data
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < ROB_BANKS; b++) begin
      if (pend_q[b]) begin
        if (pend_slot_q[b] < SLOT_IDX_W'(HALF)) begin
          data_low_q[half_index(pend_slot_q[b])] <= bank_rdata[b];
        end else begin
          data_high_q[half_index(pend_slot_q[b])] <= bank_rdata[b];
        end
      end
    end
  end

  // pointers and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_head_q   <= '0;
      req_tail_q   <= '0;
      line_index_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      desc_head_q  <= '0;
      desc_tail_q  <= '0;
      issued_q     <= '0;
      data_valid_q <= '0;
      streaming_q  <= 1'b0;
      pend_q       <= '0;
      pend_slot_q  <= '0;
    end else begin
      if (req_push) begin
        req_tail_q <= req_tail_q + 1'b1;
      end
      if (block_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (walk_fire) begin
        line_index_q <= walk_last ? '0 : line_index_q + 1'b1;
        desc_tail_q <= desc_tail_q + 1'b1;
        issued_q[desc_tail_q[DESC_W-1:0]] <= 1'b0;
        if (walk_last) begin
          req_head_q <= req_head_q + 1'b1;
        end
        if (walk_block_end) begin
          queue_head_q <= queue_head_q + 1'b1;
        end
      end
      for (int unsigned b = 0; b < ROB_BANKS; b++) begin
        pend_q[b] <= bank_req[b] && bank_gnt[b];
        pend_slot_q[b] <= pick_pos[b][SLOT_IDX_W-1:0];
        if (bank_req[b] && bank_gnt[b]) begin
          issued_q[pick_pos[b]] <= 1'b1;
        end
      end
      if (out_fire) begin
        desc_head_q <= desc_head_q + 1'b1;
        data_valid_q[head_slot] <= 1'b0;
        streaming_q <= !out_last;
      end
      for (int unsigned b = 0; b < ROB_BANKS; b++) begin
        if (pend_q[b]) begin
          data_valid_q[pend_slot_q[b]] <= 1'b1;
        end
      end
    end
  end

endmodule
