// Combine path between the match pipeline, scratch and the ALU. A combining beat is accepted
// only when its own operand is at hand, and it enters the ALU in that cycle. Stored beats, drain
// tokens and the done token of an empty receive travel beside the ALU in a side pipeline of the
// same length, so every result leaves in arrival order. Beats for host memory skip the ALU and
// wait in a short queue for the DMA engine.
module erm_combine
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // steered receive beats
    input  logic          uxp_cmb_beat_valid,
    output logic          cmb_uxp_beat_ready,
    input  erm_cmb_beat_t uxp_cmb_beat,

    // own operand, scratch read port A
    output logic          cmb_scr_rd_valid,
    input  logic          scr_cmb_rd_ready,
    output erm_scr_addr_t cmb_scr_rd_addr,
    input  logic          scr_cmb_rd_data_valid,
    input  line_t         scr_cmb_rd_data,

    // ALU
    output logic         cmb_alu_valid,
    output erm_alu_ctl_t cmb_alu_ctl,
    output line_t        cmb_alu_left,
    output line_t        cmb_alu_right,
    output erm_alu_tag_t cmb_alu_tag,
    input  logic         alu_cmb_valid,
    input  line_t        alu_cmb_result,
    // The returned tag names the context, pair, line and last flag. Its other fields are
    // known from the kind of beat.
    /* verilator lint_off UNUSEDSIGNAL */
    input  erm_alu_tag_t alu_cmb_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // result write, never refused
    output logic        cmb_scr_wr_valid,
    output erm_scr_wr_t cmb_scr_wr,

    // received payload to host
    output logic             cmb_dma_hostwr_valid,
    input  logic             dma_cmb_hostwr_ready,
    output erm_hostwr_beat_t cmb_dma_hostwr,

    // events
    output logic          cmb_uxp_done_valid,
    output erm_dma_done_t cmb_uxp_done,
    output logic          cmb_uxp_drained_valid,
    output ctx_id_t       cmb_uxp_drained_ctx
);

  localparam int unsigned STORE_SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(STORE_SLOTS);
  localparam int unsigned HOST_BEATS = 2;
  localparam int unsigned HOST_COUNT_W = $clog2(HOST_BEATS + 1);

  typedef enum logic [1:0] {
    SIDE_STORE = 2'd0,
    SIDE_DONE  = 2'd1,
    SIDE_DRAIN = 2'd2
  } side_kind_e;

  typedef struct packed {
    side_kind_e        kind;
    ctx_id_t           ctx;
    pair_id_t          pair;
    vline_t            vline;
    logic              last;
    logic [SLOT_W-1:0] slot;
  } side_t;

  // out of reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // beat decode
  erm_cmb_beat_t beat;
  logic          payload;
  logic          beat_ready;
  logic          beat_fire;
  logic          operand_valid;
  line_t         operand;
  logic          host_push_ready;
  logic          host_pending;
  vline_t        result_vline;
  addr_t         host_addr;

  assign beat = uxp_cmb_beat;
  assign payload = !beat.announce && !beat.drain;
  assign result_vline = beat.recv.result_vline + vline_t'(beat.beat);

  // host address of the beat
  localparam int unsigned OFFSET_W = CHUNK_LINES_W + BYTE_OFF_W;
  localparam int unsigned UPPER_W = ADDR_W - OFFSET_W;

  logic [OFFSET_W-1:0] host_offset;
  logic [  OFFSET_W:0] host_low;
  logic [ UPPER_W-1:0] host_upper;
  logic [ UPPER_W-1:0] host_upper_next;

  // four FP32 lines narrow into one destination line
  assign host_offset = beat.recv.narrow ?
      OFFSET_W'({beat.beat[CHUNK_LINES_W-1:2], BYTE_OFF_W'(0)}) : {beat.beat, BYTE_OFF_W'(0)};

  // The offset reaches only the low bits. The upper bits take its carry from an
  // incrementer built beside the add, each bit from an AND of the bits below.
  assign host_low = {1'b0, beat.recv.dst_addr[OFFSET_W-1:0]} + {1'b0, host_offset};
  assign host_upper = beat.recv.dst_addr[ADDR_W-1:OFFSET_W];

  always_comb begin
    for (int unsigned i = 0; i < UPPER_W; i++) begin
      host_upper_next[i] = host_upper[i] ^ (&(host_upper | ~((UPPER_W'(1) << i) - 1'b1)));
    end
  end

  assign host_addr = {host_low[OFFSET_W] ? host_upper_next : host_upper, host_low[OFFSET_W-1:0]};

  // A drain waits until earlier host beats have left, and a combining beat until its operand is here.
  always_comb begin
    if (!live_q) begin
      beat_ready = 1'b0;
    end else if (beat.announce) begin
      beat_ready = 1'b1;
    end else if (beat.drain) begin
      beat_ready = !host_pending;
    end else begin
      case (beat.recv.kind)
        RCV_COMBINE: beat_ready = operand_valid;
        RCV_HOST:    beat_ready = host_push_ready;
        default:     beat_ready = 1'b1;
      endcase
    end
  end

  assign cmb_uxp_beat_ready = beat_ready;
  assign beat_fire = uxp_cmb_beat_valid && beat_ready;

  // an announce or drain accepted, independent of the operand
  logic receive_edge;

  assign receive_edge = uxp_cmb_beat_valid && live_q &&
      (beat.announce || (beat.drain && !host_pending));

  // own operand
  localparam int unsigned PENDING = ALU_STAGES - 1;

  logic                        take;
  logic                        store_push;
  erm_scr_addr_t               alu_write_addr;
  logic                        side_write_valid;
  erm_scr_addr_t               side_write_addr;
  logic          [PENDING-1:0] pending_valid_q;
  erm_scr_addr_t               pending_addr_q   [PENDING];

  // The ALU valid is spelled out from the operand valid rather than through the
  // beat ready, so it stays two gates from the operand flops.
  assign take = uxp_cmb_beat_valid && live_q && payload && (beat.recv.kind == RCV_COMBINE) &&
      operand_valid;
  assign store_push = beat_fire && payload && (beat.recv.kind == RCV_STORE);

  // lines on their way to the write port, youngest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q <= {pending_valid_q[PENDING-2:0], take || store_push};
    end
  end

  always_ff @(posedge clk) begin
    pending_addr_q[0] <= '{ctx: beat.recv.ctx, vline: result_vline};
    for (int unsigned i = 1; i < PENDING; i++) begin
      pending_addr_q[i] <= pending_addr_q[i-1];
    end
  end

  erm_combine_operand u_operand (
      .clk                  (clk),
      .rst_n                (rst_n),
      .open                 (receive_edge),
      .open_reads           (beat.announce && (beat.recv.kind == RCV_COMBINE)),
      .open_ctx             (beat.recv.ctx),
      .open_vline           (beat.recv.operand_vline),
      .open_bytes           (beat.recv.bytes),
      .operand_valid        (operand_valid),
      .operand              (operand),
      .take                 (take),
      .pending_valid        (pending_valid_q),
      .pending_addr         (pending_addr_q),
      .alu_write_valid      (alu_cmb_valid),
      .alu_write_addr       (alu_write_addr),
      .side_write_valid     (side_write_valid),
      .side_write_addr      (side_write_addr),
      .write_data           (cmb_scr_wr.data),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data)
  );

  // ALU issue
  assign cmb_alu_valid = take;
  assign cmb_alu_ctl = '{
          dtype: is_fp8(beat.recv.dtype) ? DT_FP32 : beat.recv.dtype,
          op: beat.recv.op,
          ftz: beat.recv.ftz
      };
  assign cmb_alu_left = beat.recv.local_left ? operand : beat.data;
  assign cmb_alu_right = beat.recv.local_left ? beat.data : operand;
  // Only combining beats enter the ALU, and their results go to scratch, so the
  // tag carries no host address.
  assign cmb_alu_tag = '{
          ctx: beat.recv.ctx,
          pair: beat.recv.pair,
          kind: beat.recv.kind,
          result_vline: result_vline,
          dst_addr: '0,
          keep: beat.keep,
          last: beat.last,
          drain: 1'b0
      };

  // side pipeline
  logic                   side_push;
  side_t                  side_in;
  logic  [ALU_STAGES-1:0] side_valid_q;
  side_t                  side_q       [ALU_STAGES];
  logic  [    SLOT_W-1:0] store_slot_q;
  line_t                  store_data;

  assign side_push = store_push || (beat_fire && beat.drain) ||
      (beat_fire && beat.announce && (beat.recv.bytes == '0) && (beat.recv.kind != RCV_NONE));

  always_comb begin
    side_in.kind  = beat.drain ? SIDE_DRAIN : (payload ? SIDE_STORE : SIDE_DONE);
    side_in.ctx   = beat.recv.ctx;
    side_in.pair  = beat.recv.pair;
    side_in.vline = result_vline;
    side_in.last  = beat.last;
    side_in.slot  = store_slot_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
      store_slot_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[ALU_STAGES-2:0], side_push};
      if (store_push) begin
        store_slot_q <= store_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_push) begin
      side_q[0] <= side_in;
    end
    for (int unsigned i = 1; i < ALU_STAGES; i++) begin
      if (side_valid_q[i-1]) begin
        side_q[i] <= side_q[i-1];
      end
    end
  end

  // Stored lines wait in a small RAM and are read one stage before they leave, so the side
  // pipeline carries only a slot number.
  erm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(STORE_SLOTS)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_push),
      .wr_addr(store_slot_q),
      .wr_data(beat.data),
      .rd_en  (side_valid_q[ALU_STAGES-2] && (side_q[ALU_STAGES-2].kind == SIDE_STORE)),
      .rd_addr(side_q[ALU_STAGES-2].slot),
      .rd_data(store_data)
  );

  // results and events
  /* verilator lint_off UNUSEDSIGNAL */
  side_t side_out;  // its slot was used a stage earlier
  /* verilator lint_on UNUSEDSIGNAL */
  logic  side_out_valid;

  assign side_out = side_q[ALU_STAGES-1];
  assign side_out_valid = side_valid_q[ALU_STAGES-1];

  assign alu_write_addr = '{ctx: alu_cmb_tag.ctx, vline: alu_cmb_tag.result_vline};
  assign side_write_valid = side_out_valid && (side_out.kind == SIDE_STORE);
  assign side_write_addr = '{ctx: side_out.ctx, vline: side_out.vline};

  assign cmb_scr_wr_valid = alu_cmb_valid || side_write_valid;
  assign cmb_scr_wr.addr = alu_cmb_valid ? alu_write_addr : side_write_addr;
  assign cmb_scr_wr.data = alu_cmb_valid ? alu_cmb_result : store_data;

  assign cmb_uxp_done_valid = (alu_cmb_valid && alu_cmb_tag.last) || (side_out_valid &&
      (((side_out.kind == SIDE_STORE) && side_out.last) || (side_out.kind == SIDE_DONE)));
  assign cmb_uxp_done = alu_cmb_valid ?
      '{ctx: alu_cmb_tag.ctx, pair: alu_cmb_tag.pair} :
      '{ctx: side_out.ctx, pair: side_out.pair};
  assign cmb_uxp_drained_valid = side_out_valid && (side_out.kind == SIDE_DRAIN);
  assign cmb_uxp_drained_ctx = side_out.ctx;

  // host writes
  logic [HOST_COUNT_W-1:0] host_count;

  assign host_pending = host_count != '0;

  erm_shift_fifo #(
      .data_t(erm_hostwr_beat_t),
      .DEPTH (HOST_BEATS)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beat_fire && payload && (beat.recv.kind == RCV_HOST)),
      .push_ready(host_push_ready),
      .push_data(
      '{
          ctx: beat.recv.ctx,
          pair: beat.recv.pair,
          inc: beat.recv.inc,
          dst_addr: host_addr,
          last: beat.last,
          keep: beat.keep,
          data: beat.data,
          dst_dtype: beat.recv.narrow ? beat.recv.dtype : DT_FP32,
          quarter: beat.beat[1:0]
      }
      ),
      .pop_valid(cmb_dma_hostwr_valid),
      .pop_ready(dma_cmb_hostwr_ready),
      .pop_data(cmb_dma_hostwr),
      .fill_count(host_count)
  );

endmodule
