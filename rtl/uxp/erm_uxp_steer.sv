// Payload steering: the beats behind a decided header go to the combine path, into the pool or
// nowhere. A combining receive sends its announce in the cycle of the decision when the combine
// path is free.
module erm_uxp_steer
  import erm_pkg::*;
#(
    localparam int unsigned STEER_MODE_W = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                  start,
    input  logic      [      1:0] start_mode,
    input  erm_recv_t             start_recv,
    input  logic      [N_CTX-1:0] ctx_killing,
    input  logic                  kill_valid,
    input  ctx_id_t               kill_ctx,
    output logic                  idle,

    // payload beats
    input  logic  rx_valid,
    input  logic  rx_first,
    input  logic  rx_last,
    input  keep_t rx_keep,
    input  line_t rx_data,
    output logic  rx_pop,

    // combine path, held from the announce to the last beat
    output logic          cmb_request,
    input  logic          cmb_grant,
    input  logic          cmb_room,
    output logic          cmb_push,
    output erm_cmb_beat_t cmb_beat,
    output logic          cmb_release,

    // pool writes
    output logic  pool_write,
    output logic  pool_write_last,
    output logic  pool_write_broken,
    output line_t pool_write_data,

    output logic    truncated_valid,
    output ctx_id_t truncated_ctx
);

  localparam logic [STEER_MODE_W-1:0] STEER_COMBINE = 2'd1;
  localparam logic [STEER_MODE_W-1:0] STEER_DISCARD = 2'd2;
  localparam logic [STEER_MODE_W-1:0] STEER_POOL = 2'd3;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_ANNOUNCE,
    STATE_COMBINE,
    STATE_DISCARD,
    STATE_POOL
  } steer_state_e;

  steer_state_e state_q;
  erm_recv_t recv_q;
  logic [CHUNK_LINES_W-1:0] beat_q;
  logic killed;
  logic payload_valid;
  logic marker;
  logic start_combine;

  assign idle = (state_q == STATE_IDLE);
  assign start_combine = start && (start_mode == STEER_COMBINE);
  // A kill arriving now is compared with the receive's context, not decoded and
  // looked up, because this path runs from the kill input to the RX ready output.
  assign killed = ctx_killing[recv_q.ctx] || (kill_valid && kill_ctx == recv_q.ctx);
  assign payload_valid = rx_valid && !rx_first;

  // an empty last beat closes a packet that turned out malformed
  assign marker = rx_last && (rx_keep == '0);

  always_comb begin
    rx_pop = 1'b0;
    cmb_request = 1'b0;
    cmb_push = 1'b0;
    cmb_release = 1'b0;
    cmb_beat = '0;
    cmb_beat.recv = recv_q;
    pool_write = 1'b0;
    truncated_valid = 1'b0;
    case (state_q)
      STATE_IDLE: begin
        cmb_beat.recv = start_recv;
        cmb_request = start_combine;
        cmb_push = start_combine && cmb_grant && cmb_room;
        cmb_beat.announce = 1'b1;
      end
      STATE_ANNOUNCE: begin
        cmb_request = !killed;
        cmb_push = cmb_grant && cmb_room && !killed;
        cmb_beat.announce = 1'b1;
      end
      STATE_COMBINE: begin
        cmb_request = 1'b1;
        rx_pop = payload_valid && (cmb_room || killed);
        cmb_push = rx_pop && !killed && !marker;
        cmb_beat.beat = beat_q;
        cmb_beat.last = rx_last;
        cmb_beat.keep = rx_keep;
        cmb_beat.data = rx_data;
        cmb_release = rx_pop && (rx_last || killed || marker);
        truncated_valid = rx_pop && !killed && marker;
      end
      STATE_DISCARD: begin
        rx_pop = payload_valid;
      end
      STATE_POOL: begin
        rx_pop = payload_valid;
        pool_write = rx_pop;
      end
      default: ;
    endcase
  end

  assign pool_write_last = rx_last;
  assign pool_write_broken = marker;
  assign pool_write_data = rx_data;
  assign truncated_ctx = recv_q.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      beat_q  <= '0;
    end else begin
      case (state_q)
        STATE_IDLE: begin
          beat_q <= '0;
          if (start) begin
            case (start_mode)
              STEER_COMBINE: state_q <= cmb_push ? STATE_COMBINE : STATE_ANNOUNCE;
              STEER_POOL: state_q <= STATE_POOL;
              STEER_DISCARD: state_q <= STATE_DISCARD;
              default: state_q <= STATE_DISCARD;
            endcase
          end
        end
        STATE_ANNOUNCE: begin
          if (killed) begin
            state_q <= STATE_DISCARD;
          end else if (cmb_push) begin
            state_q <= STATE_COMBINE;
          end
        end
        STATE_COMBINE: begin
          if (rx_pop) begin
            beat_q <= beat_q + 1'b1;
            if (rx_last) begin
              state_q <= STATE_IDLE;
            end else if (killed || marker) begin
              state_q <= STATE_DISCARD;
            end
          end
        end
        default: begin
          if (rx_pop && rx_last) begin
            state_q <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      recv_q <= start_recv;
    end
  end

endmodule
