// Receive framing checks: header fields, and payload beats against the header's length
module erm_pkt_rx_parse
  import erm_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             beat_valid,
    input  logic             beat_last,
    input  keep_t            beat_keep,
    input  pkt_type_e        beat_type,
    input  logic      [31:0] beat_bytes,
    output logic             beat_first,
    output logic             hdr_malformed,
    output logic             payload_pass,
    output logic             payload_malformed
);

  localparam int unsigned MAX_PAYLOAD_BYTES = 16 * 1024;
  localparam int unsigned BEATS_W = $clog2(MAX_PAYLOAD_BYTES / LINE_BYTES + 1);

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_PAYLOAD,
    PARSE_SKIP
  } parse_state_e;

  parse_state_e state_q;
  logic [BEATS_W-1:0] remaining_q;
  logic [BYTE_OFF_W-1:0] tail_bytes_q;
  logic type_ok;
  logic length_ok;
  logic last_ok;
  logic [BEATS_W-1:0] hdr_beats;
  logic expect_last;
  keep_t expect_keep;
  logic beat_ok;

  assign beat_first = (state_q == PARSE_HEADER);

  // header checks
  always_comb begin
    type_ok = 1'b0;
    case (beat_type)
      PKT_DATA, PKT_RETRY, PKT_ABORT: type_ok = 1'b1;
      default: type_ok = 1'b0;
    endcase
  end

  assign length_ok = (beat_bytes <= 32'(MAX_PAYLOAD_BYTES)) &&
      ((beat_type == PKT_DATA) || (beat_bytes == '0));
  assign last_ok = (beat_last == (beat_bytes == '0));
  assign hdr_malformed = beat_valid && beat_first &&
      !(type_ok && length_ok && last_ok && (beat_keep == '1));
  assign hdr_beats = BEATS_W'((beat_bytes + 32'(LINE_BYTES - 1)) >> BYTE_OFF_W);

  // payload checks
  assign expect_last = (remaining_q == BEATS_W'(1));
  assign expect_keep = (!expect_last || (tail_bytes_q == '0)) ? '1 : ~('1 << tail_bytes_q);
  assign beat_ok = (beat_last == expect_last) && (beat_keep == expect_keep);
  assign payload_pass = beat_valid && (state_q == PARSE_PAYLOAD) && beat_ok;
  assign payload_malformed = beat_valid && (state_q == PARSE_PAYLOAD) && !beat_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PARSE_HEADER;
      remaining_q <= '0;
      tail_bytes_q <= '0;
    end else if (beat_valid) begin
      case (state_q)
        PARSE_HEADER: begin
          if (!beat_last) begin
            state_q <= hdr_malformed ? PARSE_SKIP : PARSE_PAYLOAD;
          end
          remaining_q  <= hdr_beats;
          tail_bytes_q <= beat_bytes[BYTE_OFF_W-1:0];
        end
        PARSE_PAYLOAD: begin
          remaining_q <= remaining_q - 1'b1;
          if (beat_last) begin
            state_q <= PARSE_HEADER;
          end else if (!beat_ok) begin
            state_q <= PARSE_SKIP;
          end
        end
        default: begin
          if (beat_last) begin
            state_q <= PARSE_HEADER;
          end
        end
      endcase
    end
  end

endmodule
