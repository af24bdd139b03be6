// FP8 narrowing of received payload on its way to host memory. Beats for an FP8 destination
// go through the narrowing unit, four FP32 beats to a destination line, and a line closes
// early at the pair's last beat. The combine path gives each such beat the address of its
// destination line and its quarter, and we gather the byte enables of the line's quarters
// here, one destination byte per FP32 element. A payload cut short by a kill leaves its line
// open, so the next beat that does not continue it first closes the line with no new bytes.
// Other beats pass straight through once the unit is empty.
module erm_dma_fp8_hostwr
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             cmb_fp8_valid,
    output logic             fp8_cmb_ready,
    input  erm_hostwr_beat_t cmb_fp8_beat,

    output logic             fp8_hostwr_valid,
    input  logic             hostwr_fp8_ready,
    output erm_hostwr_beat_t fp8_hostwr_beat
);

  localparam int unsigned FLIGHT_W = 3;
  localparam int unsigned QUARTER_BYTES = LINE_BYTES / 4;
  localparam int unsigned ELEMENT_BYTES = 4;

  typedef struct packed {
    ctx_id_t  ctx;
    pair_id_t pair;
    inc_t     inc;
    addr_t    dst_addr;
    logic     last;
    keep_t    keep;
  } line_tag_t;

  logic                          narrow_in;
  logic                          narrow_in_valid;
  logic                          narrow_in_ready;
  logic                          narrow_in_close;
  logic                          narrow_out_valid;
  logic                          narrow_out_ready;
  line_t                         narrow_out_line;
  line_tag_t                     narrow_in_tag;
  line_tag_t                     narrow_out_tag;
  logic      [QUARTER_BYTES-1:0] quarter_keep;
  keep_t                         keep_q;
  logic      [     FLIGHT_W-1:0] flight_q;
  logic                          unit_empty;
  logic                          flight_in;
  logic                          flight_out;
  logic                          line_take;
  logic                          line_open_q;
  line_tag_t                     line_tag_q;
  dtype_e                        line_dtype_q;
  line_tag_t                     close_tag;
  logic                          beat_continues;
  logic                          cut_short;

  assign narrow_in = is_fp8(cmb_fp8_beat.dst_dtype);
  assign narrow_in_valid = (cmb_fp8_valid && narrow_in) || cut_short;
  assign narrow_in_close = cmb_fp8_beat.last || (cmb_fp8_beat.quarter == 2'd3);
  assign unit_empty = (flight_q == '0);

  // one destination byte for each FP32 element the beat holds
  always_comb begin
    for (int i = 0; i < QUARTER_BYTES; i++) begin
      quarter_keep[i] = cmb_fp8_beat.keep[ELEMENT_BYTES*i];
    end
  end

  assign narrow_in_tag.ctx = cmb_fp8_beat.ctx;
  assign narrow_in_tag.pair = cmb_fp8_beat.pair;
  assign narrow_in_tag.inc = cmb_fp8_beat.inc;
  assign narrow_in_tag.dst_addr = cmb_fp8_beat.dst_addr;
  assign narrow_in_tag.last = cmb_fp8_beat.last;
  assign narrow_in_tag.keep = keep_q | (keep_t'(quarter_keep) <<
                                        (QUARTER_BYTES * 32'(cmb_fp8_beat.quarter)));

  // enables of the open destination line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else if (cut_short && narrow_in_ready) begin
      keep_q <= '0;
    end else if (narrow_in_valid && narrow_in_ready) begin
      keep_q <= narrow_in_close ? '0 : narrow_in_tag.keep;
    end
  end

  // open line and the tag it closes with
  assign line_take = cmb_fp8_valid && fp8_cmb_ready && narrow_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
    end else if (line_take) begin
      line_open_q <= !narrow_in_close;
    end else if (cut_short && narrow_in_ready) begin
      line_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_take) begin
      line_tag_q   <= narrow_in_tag;
      line_dtype_q <= cmb_fp8_beat.dst_dtype;
    end
  end

  // A new pair starts at quarter 0, so a beat at quarter 0 or one to pass through finds the
  // open line cut short. Its context is dead by then and the host-write unit drops the line.
  assign beat_continues = narrow_in && (cmb_fp8_beat.quarter != 2'd0);
  assign cut_short = line_open_q && cmb_fp8_valid && !beat_continues;

  always_comb begin
    close_tag = line_tag_q;
    close_tag.last = 1'b0;
    close_tag.keep = keep_q;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  erm_fp8_narrow #(
      .tag_t(line_tag_t)
  ) u_narrow (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_narrow_valid(narrow_in_valid),
      .wr_narrow_ready(narrow_in_ready),
      .wr_narrow_line (cmb_fp8_beat.data),
      .wr_narrow_dtype(cut_short ? line_dtype_q : cmb_fp8_beat.dst_dtype),
      .wr_narrow_last (narrow_in_close || cut_short),
      .wr_narrow_tag  (cut_short ? close_tag : narrow_in_tag),
      .narrow_wr_valid(narrow_out_valid),
      .narrow_wr_ready(narrow_out_ready),
      .narrow_wr_line (narrow_out_line),
      .narrow_wr_keep (),
      .narrow_wr_tag  (narrow_out_tag)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // destination lines inside the unit, open or closed
  assign flight_in  = line_take && (cmb_fp8_beat.quarter == 2'd0);
  assign flight_out = narrow_out_valid && narrow_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (flight_in != flight_out) begin
      flight_q <= flight_in ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  assign narrow_out_ready = hostwr_fp8_ready;
  assign fp8_hostwr_valid = narrow_out_valid || (cmb_fp8_valid && !narrow_in && unit_empty);
  assign fp8_cmb_ready = !cut_short && (narrow_in ? narrow_in_ready : (unit_empty && hostwr_fp8_ready));

  always_comb begin
    if (narrow_out_valid) begin
      fp8_hostwr_beat.ctx = narrow_out_tag.ctx;
      fp8_hostwr_beat.pair = narrow_out_tag.pair;
      fp8_hostwr_beat.inc = narrow_out_tag.inc;
      fp8_hostwr_beat.dst_addr = narrow_out_tag.dst_addr;
      fp8_hostwr_beat.last = narrow_out_tag.last;
      fp8_hostwr_beat.keep = narrow_out_tag.keep;
      fp8_hostwr_beat.data = narrow_out_line;
      fp8_hostwr_beat.dst_dtype = DT_FP32;
      fp8_hostwr_beat.quarter = '0;
    end else begin
      fp8_hostwr_beat = cmb_fp8_beat;
    end
  end

endmodule
