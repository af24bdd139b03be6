// Combine path assertions: handshakes, ALU timing, result order and beat numbering
module erm_combine_chk
  import erm_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              uxp_cmb_beat_valid,
    input logic                              cmb_uxp_beat_ready,
    input erm_cmb_beat_t                     uxp_cmb_beat,
    input logic                              cmb_scr_rd_valid,
    input logic                              scr_cmb_rd_ready,
    input erm_scr_addr_t                     cmb_scr_rd_addr,
    input logic                              cmb_alu_valid,
    input erm_alu_tag_t                      cmb_alu_tag,
    input logic                              alu_cmb_valid,
    input erm_alu_tag_t                      alu_cmb_tag,
    input logic                              cmb_dma_hostwr_valid,
    input logic                              dma_cmb_hostwr_ready,
    input erm_hostwr_beat_t                  cmb_dma_hostwr,
    input logic                              cmb_scr_wr_valid,
    input logic                              cmb_uxp_done_valid,
    input logic                              cmb_uxp_drained_valid,
    input logic             [ALU_STAGES-1:0] side_valid_q,
    input logic                              beat_fire,
    input logic                              payload
);

  default clocking cb @(posedge clk);
  endclocking

  // The assertions are disabled by the asynchronous reset that the design flops use.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // valid held with stable data until ready
  beat_stable :
  assert property (uxp_cmb_beat_valid && !cmb_uxp_beat_ready |=> uxp_cmb_beat_valid && $stable(
      uxp_cmb_beat
  ));
  read_stable :
  assert property (cmb_scr_rd_valid && !scr_cmb_rd_ready |=> cmb_scr_rd_valid && $stable(
      cmb_scr_rd_addr
  ));
  hostwr_stable :
  assert property (cmb_dma_hostwr_valid && !dma_cmb_hostwr_ready |=>
      cmb_dma_hostwr_valid && $stable(
      cmb_dma_hostwr
  ));

  // the ALU keeps its fixed latency, and results leave one at a time
  alu_latency :
  assert property (cmb_alu_valid |-> ##ALU_STAGES alu_cmb_valid);
  alu_no_extra :
  assert property (alu_cmb_valid |-> $past(cmb_alu_valid, ALU_STAGES));
  alu_tag_travels :
  assert property (alu_cmb_valid |-> alu_cmb_tag == $past(cmb_alu_tag, ALU_STAGES));
  one_result :
  assert property (!(alu_cmb_valid && side_valid_q[ALU_STAGES-1]));
  no_events_without_result :
  assert property (cmb_uxp_done_valid || cmb_uxp_drained_valid || cmb_scr_wr_valid |->
      alu_cmb_valid || side_valid_q[ALU_STAGES-1]);

  // Payload beats of a receive are numbered from 0 after its announce and stay within its
  // length, and the last one is flagged.
  localparam int unsigned BEATS_W = $bits(pkt_bytes_t) - BYTE_OFF_W + 1;

  logic               open_q;
  logic [BEATS_W-1:0] next_beat_q;
  logic [BEATS_W-1:0] beats_q;
  logic [BEATS_W-1:0] announce_beats;

  assign announce_beats = BEATS_W'(({1'b0, uxp_cmb_beat.recv.bytes} +
      (BEATS_W + BYTE_OFF_W)'(LINE_BYTES - 1)) >> BYTE_OFF_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      next_beat_q <= '0;
      beats_q     <= '0;
    end else if (beat_fire) begin
      if (uxp_cmb_beat.announce) begin
        open_q      <= 1'b1;
        next_beat_q <= '0;
        beats_q     <= announce_beats;
      end else if (uxp_cmb_beat.drain) begin
        open_q <= 1'b0;
      end else begin
        next_beat_q <= next_beat_q + 1'b1;
      end
    end
  end

  beat_after_announce :
  assert property (beat_fire && payload |-> open_q);
  beat_in_order :
  assert property (beat_fire && payload |-> BEATS_W'(uxp_cmb_beat.beat) == next_beat_q);
  beat_in_length :
  assert property (beat_fire && payload |-> next_beat_q < beats_q);
  last_flag :
  assert property (beat_fire && payload |-> uxp_cmb_beat.last == (next_beat_q + 1'b1 == beats_q));

endmodule
