// Command staging store of the fetch unit, eight slots per ring in two RAM banks.
//
// Slot i of a ring holds ring index i mod 8. A fetch beat carries two
// consecutive commands, whose slots always differ in parity, so the even and
// the odd bank each take at most one write per beat. The outstanding fetch
// requests wait in order in a FIFO that tells where each beat lands.
module erm_sq_stage
  import erm_pkg::*;
#(
    parameter  int unsigned REQ_DEPTH = 16,
    localparam int unsigned SLOT_W    = $clog2(SQ_BATCH_CMDS),
    localparam int unsigned COUNT_W   = $clog2(SQ_BATCH_CMDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // fetch requests, in the order they go to the DMA engine
    input  logic                   req_valid,
    output logic                   req_ready,
    input  ring_id_t               req_ring,
    input  logic     [COUNT_W-1:0] req_count,
    input  logic     [ SLOT_W-1:0] req_slot,

    // fetch beats, and the owner's word on whether their ring still wants them
    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  erm_fetch_beat_t       beat,
    output logic                  land_valid,
    output ring_id_t              land_ring,
    output logic            [1:0] land_count,
    output logic                  land_last,
    input  logic                  land_discard,

    // command read, data one cycle later and held until the next read
    input  logic                  rd_valid,
    input  ring_id_t              rd_ring,
    input  logic     [SLOT_W-1:0] rd_slot,
    output erm_cmd_t              rd_cmd
);

  localparam int unsigned CMD_W = $bits(erm_cmd_t);
  localparam int unsigned BANK_DEPTH = N_RINGS * SQ_BATCH_CMDS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BEAT_W = SLOT_W - 1;

  typedef struct packed {
    ring_id_t           ring;
    logic [COUNT_W-1:0] count;
    logic [SLOT_W-1:0]  slot;
  } request_t;

  request_t push_request;
  request_t head;
  logic head_valid;
  logic [$clog2(REQ_DEPTH+1)-1:0] unused_fill;
  logic ready_q;
  logic [BEAT_W-1:0] beat_index_q;
  logic beat_fire;
  logic [COUNT_W-1:0] done_before;
  logic [COUNT_W-1:0] left;
  logic both_halves;
  logic [SLOT_W-1:0] low_slot;
  logic [SLOT_W-1:1] high_pair;
  logic low_write;
  logic high_write;

  logic even_wr_en;
  logic [BANK_ADDR_W-1:0] even_wr_addr;
  logic [CMD_W-1:0] even_wr_data;
  logic odd_wr_en;
  logic [BANK_ADDR_W-1:0] odd_wr_addr;
  logic [CMD_W-1:0] odd_wr_data;
  logic [CMD_W-1:0] even_rd_data;
  logic [CMD_W-1:0] odd_rd_data;
  logic rd_odd_q;
  logic rd_done_q;
  erm_cmd_t bank_cmd;
  erm_cmd_t held_cmd_q;

  assign push_request.ring  = req_ring;
  assign push_request.count = req_count;
  assign push_request.slot  = req_slot;

  erm_fifo #(
      .data_t(request_t),
      .DEPTH (REQ_DEPTH)
  ) u_request_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid),
      .push_ready(req_ready),
      .push_data (push_request),
      .pop_valid (head_valid),
      .pop_ready (beat_fire && land_last),
      .pop_data  (head),
      .fill_count(unused_fill)
  );

  // the checker compares the beat's ring and last flag with the request
  logic [$bits(ring_id_t)+1:0] unused_beat_tag;
  assign unused_beat_tag = {beat.ring, beat.err, beat.last};

  // beats are always taken once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign beat_ready = ready_q;
  assign beat_fire = beat_valid && ready_q;

  // position of this beat within its request
  assign done_before = COUNT_W'({beat_index_q, 1'b0});
  assign left = head.count - done_before;
  assign both_halves = (left >= COUNT_W'(2));
  assign low_slot = head.slot + done_before[SLOT_W-1:0];
  assign high_pair = low_slot[SLOT_W-1:1] + low_slot[0];

  assign land_valid = beat_fire && head_valid;
  assign land_ring = head.ring;
  assign land_count = both_halves ? 2'd2 : 2'd1;
  assign land_last = (left <= COUNT_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (beat_fire) begin
      beat_index_q <= land_last ? '0 : beat_index_q + 1'b1;
    end
  end

  // low half of the line is the earlier command
  assign low_write  = land_valid && !land_discard;
  assign high_write = land_valid && !land_discard && both_halves;

  always_comb begin
    even_wr_en   = 1'b0;
    odd_wr_en    = 1'b0;
    even_wr_addr = {head.ring, low_slot[SLOT_W-1:1]};
    odd_wr_addr  = {head.ring, low_slot[SLOT_W-1:1]};
    even_wr_data = beat.data[CMD_W-1:0];
    odd_wr_data  = beat.data[CMD_W-1:0];
    if (!low_slot[0]) begin
      even_wr_en  = low_write;
      odd_wr_en   = high_write;
      odd_wr_addr = {head.ring, high_pair};
      odd_wr_data = beat.data[2*CMD_W-1:CMD_W];
    end else begin
      odd_wr_en    = low_write;
      even_wr_en   = high_write;
      even_wr_addr = {head.ring, high_pair};
      even_wr_data = beat.data[2*CMD_W-1:CMD_W];
    end
  end

  erm_ram_1r1w #(
      .WIDTH(CMD_W),
      .DEPTH(BANK_DEPTH)
  ) u_even_bank (
      .clk    (clk),
      .wr_en  (even_wr_en),
      .wr_addr(even_wr_addr),
      .wr_data(even_wr_data),
      .rd_en  (rd_valid && !rd_slot[0]),
      .rd_addr({rd_ring, rd_slot[SLOT_W-1:1]}),
      .rd_data(even_rd_data)
  );

  erm_ram_1r1w #(
      .WIDTH(CMD_W),
      .DEPTH(BANK_DEPTH)
  ) u_odd_bank (
      .clk    (clk),
      .wr_en  (odd_wr_en),
      .wr_addr(odd_wr_addr),
      .wr_data(odd_wr_data),
      .rd_en  (rd_valid && rd_slot[0]),
      .rd_addr({rd_ring, rd_slot[SLOT_W-1:1]}),
      .rd_data(odd_rd_data)
  );

  // A bank gives read data only in the cycle after its read, but an offer can
  // wait much longer, so we copy the data in that cycle and hand out the copy
  // until the next read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_odd_q <= rd_slot[0];
    end
  end

  assign bank_cmd = rd_odd_q ? erm_cmd_t'(odd_rd_data) : erm_cmd_t'(even_rd_data);

  always_ff @(posedge clk) begin
    if (rd_done_q) begin
      held_cmd_q <= bank_cmd;
    end
  end

  assign rd_cmd = rd_done_q ? bank_cmd : held_cmd_q;

endmodule
