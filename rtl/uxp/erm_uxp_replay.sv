// Pool replay: a post that found its arrival in the pool gets an announce, then the stored lines.
// A job that finds the replay idle announces in the cycle of its claim and reads its first line
// in the next one. Queued jobs of a context being killed leave the queue at once, one a cycle,
// and hand their entry back to the pool, while a job already streaming is cut.
module erm_uxp_replay
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned SPACE_W   = 2
) (
    input logic clk,
    input logic rst_n,

    // jobs from the match pipeline
    input  logic                      job_push,
    input  logic      [POOL_ID_W-1:0] job_id,
    input  erm_recv_t                 job_recv,
    output logic                      job_room,

    input logic [N_CTX-1:0] ctx_killing,

    // pool reads
    output logic                      read_valid,
    output logic  [    POOL_ID_W-1:0] read_id,
    output logic  [CHUNK_LINES_W-1:0] read_line,
    input  logic                      read_ready,
    input  line_t                     read_data,
    input  logic                      read_broken,
    output logic                      done_valid,
    output logic  [    POOL_ID_W-1:0] done_id,
    output logic                      skip_valid,
    output logic  [    POOL_ID_W-1:0] skip_id,

    // combine path, held from the announce to the last beat
    output logic                        cmb_request,
    input  logic                        cmb_grant,
    input  logic          [SPACE_W-1:0] cmb_space,
    output logic                        cmb_push,
    output erm_cmb_beat_t               cmb_beat,
    output logic                        cmb_release,

    output logic    truncated_valid,
    output ctx_id_t truncated_ctx,

    // operand line of the open or next job, for an early translation
    output logic          operand_hint_valid_q,
    output erm_scr_addr_t operand_hint_addr_q
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned BEATS_W = CHUNK_LINES_W + 1;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);

  typedef struct packed {
    logic [POOL_ID_W-1:0] id;
    erm_recv_t            recv;
  } replay_job_t;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_ANNOUNCE,
    STATE_READ
  } replay_state_e;

  replay_state_e state_q;
  replay_job_t job_q;
  replay_job_t job_head;
  logic job_valid;
  logic job_pop;
  logic [JOB_CNT_W-1:0] job_fill;
  replay_job_t jobs_q[JOB_DEPTH];
  logic [JOB_DEPTH-1:0] job_dead;
  logic job_skip;
  logic [JOB_PTR_W-1:0] skip_index;
  logic job_remove;
  logic [JOB_PTR_W-1:0] remove_index;
  logic job_push_queued;
  logic [JOB_CNT_W-1:0] push_index;
  logic [BEATS_W-1:0] beats;
  logic [CHUNK_LINES_W-1:0] line_q;
  logic read_fire;
  logic data_valid_q;
  logic [CHUNK_LINES_W-1:0] data_line_q;
  logic killed;
  logic finish;
  keep_t tail_keep;
  logic start_now;
  erm_recv_t announce_recv;

  assign start_now = job_push && (state_q == STATE_IDLE) && !job_valid &&
      !ctx_killing[job_recv.ctx];
  assign announce_recv = start_now ? job_recv : job_q.recv;

  // job queue, kept packed from entry 0
  assign job_valid = (job_fill != '0);
  assign job_head = jobs_q[0];
  assign job_push_queued = job_push && !start_now;

  always_comb begin
    job_skip   = 1'b0;
    skip_index = '0;
    for (int i = JOB_DEPTH - 1; i >= 0; i--) begin
      job_dead[i] = (JOB_CNT_W'(i) < job_fill) && ctx_killing[jobs_q[i].recv.ctx];
      if (job_dead[i]) begin
        job_skip   = 1'b1;
        skip_index = JOB_PTR_W'(i);
      end
    end
  end

  // The head going to the replay takes the cycle's one removal, and a skip waits for the next.
  assign job_remove = job_pop || job_skip;
  assign remove_index = job_pop ? '0 : skip_index;
  assign skip_valid = job_skip && !job_pop;
  assign skip_id = jobs_q[skip_index].id;
  assign push_index = job_fill - JOB_CNT_W'(job_remove);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_fill <= '0;
    end else begin
      job_fill <= job_fill + JOB_CNT_W'(job_push_queued) - JOB_CNT_W'(job_remove);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < JOB_DEPTH; i++) begin
      if (job_push_queued && (push_index == JOB_CNT_W'(i))) begin
        jobs_q[i] <= '{job_id, job_recv};
      end else if (job_remove && (JOB_PTR_W'(i) >= remove_index) && (i < JOB_DEPTH - 1)) begin
        jobs_q[i] <= jobs_q[i+1];
      end
    end
  end

  // Room is kept for a job pushed by the post now in stage 1.
  assign job_room = (32'(job_fill) + 2 <= JOB_DEPTH);

  assign job_pop = (state_q == STATE_IDLE) && job_valid;
  assign beats = BEATS_W'((job_q.recv.bytes + pkt_bytes_t'(LINE_BYTES - 1)) >> BYTE_OFF_W);
  assign tail_keep = (job_q.recv.bytes[BYTE_OFF_W-1:0] == '0) ? '1 :
      ~('1 << job_q.recv.bytes[BYTE_OFF_W-1:0]);
  assign killed = ctx_killing[job_q.recv.ctx];

  // A read is issued only when its line has room behind the one still coming back.
  assign read_valid = (state_q == STATE_READ) && !killed && !read_broken &&
      (BEATS_W'(line_q) < beats) && (cmb_space > SPACE_W'(data_valid_q));
  assign read_id = job_q.id;
  assign read_line = line_q;
  assign read_fire = read_valid && read_ready;

  assign cmb_request = (state_q != STATE_IDLE) || start_now;

  always_comb begin
    cmb_push = 1'b0;
    cmb_beat = '0;
    cmb_beat.recv = announce_recv;
    if (start_now) begin
      cmb_push = cmb_grant && (cmb_space != '0);
      cmb_beat.announce = 1'b1;
    end else if (state_q == STATE_ANNOUNCE) begin
      cmb_push = cmb_grant && (cmb_space != '0) && !killed;
      cmb_beat.announce = 1'b1;
    end else if (data_valid_q) begin
      cmb_push = !killed;
      cmb_beat.beat = data_line_q;
      cmb_beat.last = (BEATS_W'(data_line_q) == beats - 1'b1);
      cmb_beat.keep = cmb_beat.last ? tail_keep : '1;
      cmb_beat.data = read_data;
    end
  end

  // the job ends after its last line, on a kill, or on a packet that was cut short
  assign finish = (state_q != STATE_IDLE) && (killed || (state_q == STATE_READ && read_broken) ||
      (data_valid_q && BEATS_W'(data_line_q) == beats - 1'b1));
  assign cmb_release = finish;
  assign done_valid = finish;
  assign done_id = job_q.id;
  assign truncated_valid = (state_q == STATE_READ) && read_broken && !killed;
  assign truncated_ctx = job_q.recv.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      line_q <= '0;
      data_valid_q <= 1'b0;
      data_line_q <= '0;
    end else begin
      data_valid_q <= read_fire;
      if (read_fire) begin
        data_line_q <= line_q;
        line_q <= line_q + 1'b1;
      end
      case (state_q)
        STATE_IDLE: begin
          line_q <= '0;
          if (start_now) begin
            state_q <= cmb_push ? STATE_READ : STATE_ANNOUNCE;
          end else if (job_valid) begin
            state_q <= STATE_ANNOUNCE;
          end
        end
        STATE_ANNOUNCE: begin
          if (finish) begin
            state_q <= STATE_IDLE;
          end else if (cmb_push) begin
            state_q <= STATE_READ;
          end
        end
        default: begin
          if (finish) begin
            state_q <= STATE_IDLE;
            data_valid_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // operand page ahead of the path
  logic          hint_open;
  logic          hint_valid;
  erm_scr_addr_t hint_addr;

  assign hint_open = (state_q != STATE_IDLE);
  assign hint_valid = hint_open ?
      (job_q.recv.kind == RCV_COMBINE) && (job_q.recv.bytes != '0) :
      job_valid && (job_head.recv.kind == RCV_COMBINE) && (job_head.recv.bytes != '0);
  assign hint_addr = hint_open ?
      '{ctx: job_q.recv.ctx, vline: job_q.recv.operand_vline} :
      '{ctx: job_head.recv.ctx, vline: job_head.recv.operand_vline};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_hint_valid_q <= 1'b0;
    end else begin
      operand_hint_valid_q <= hint_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hint_valid) begin
      operand_hint_addr_q <= hint_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      job_q <= job_head;
    end else if (start_now) begin
      job_q <= '{job_id, job_recv};
    end
  end

endmodule
