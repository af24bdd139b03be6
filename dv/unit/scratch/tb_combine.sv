// Combine path unit test: random receives against a six-stage INT32 sum ALU and a scratch model
// The model updates its state in order inside clocked processes, the directed tasks and the
// random process share the port drivers, and model variables are plain ints, so these lint
// checks are off for this file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module tb_combine;
  import erm_pkg::*;

  localparam int RECEIVES = 1500;
  localparam int DIRECTED = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // reset is asserted ahead of the first clock edge
  initial begin
    #1 rst_n = 1'b0;
    #1 forever #1 clk = ~clk;
  end

  // DUT ports
  logic             uxp_cmb_beat_valid;
  logic             cmb_uxp_beat_ready;
  erm_cmb_beat_t    uxp_cmb_beat;
  logic             cmb_scr_rd_valid;
  logic             scr_cmb_rd_ready;
  erm_scr_addr_t    cmb_scr_rd_addr;
  logic             scr_cmb_rd_data_valid;
  line_t            scr_cmb_rd_data;
  logic             cmb_alu_valid;
  erm_alu_ctl_t     cmb_alu_ctl;
  line_t            cmb_alu_left;
  line_t            cmb_alu_right;
  erm_alu_tag_t     cmb_alu_tag;
  logic             alu_cmb_valid;
  line_t            alu_cmb_result;
  erm_alu_tag_t     alu_cmb_tag;
  logic             cmb_scr_wr_valid;
  erm_scr_wr_t      cmb_scr_wr;
  logic             cmb_dma_hostwr_valid;
  logic             dma_cmb_hostwr_ready;
  erm_hostwr_beat_t cmb_dma_hostwr;
  logic             cmb_uxp_done_valid;
  erm_dma_done_t    cmb_uxp_done;
  logic             cmb_uxp_drained_valid;
  ctx_id_t          cmb_uxp_drained_ctx;

  erm_combine u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .uxp_cmb_beat_valid   (uxp_cmb_beat_valid),
      .cmb_uxp_beat_ready   (cmb_uxp_beat_ready),
      .uxp_cmb_beat         (uxp_cmb_beat),
      .cmb_scr_rd_valid     (cmb_scr_rd_valid),
      .scr_cmb_rd_ready     (scr_cmb_rd_ready),
      .cmb_scr_rd_addr      (cmb_scr_rd_addr),
      .scr_cmb_rd_data_valid(scr_cmb_rd_data_valid),
      .scr_cmb_rd_data      (scr_cmb_rd_data),
      .cmb_alu_valid        (cmb_alu_valid),
      .cmb_alu_ctl          (cmb_alu_ctl),
      .cmb_alu_left         (cmb_alu_left),
      .cmb_alu_right        (cmb_alu_right),
      .cmb_alu_tag          (cmb_alu_tag),
      .alu_cmb_valid        (alu_cmb_valid),
      .alu_cmb_result       (alu_cmb_result),
      .alu_cmb_tag          (alu_cmb_tag),
      .cmb_scr_wr_valid     (cmb_scr_wr_valid),
      .cmb_scr_wr           (cmb_scr_wr),
      .cmb_dma_hostwr_valid (cmb_dma_hostwr_valid),
      .dma_cmb_hostwr_ready (dma_cmb_hostwr_ready),
      .cmb_dma_hostwr       (cmb_dma_hostwr),
      .cmb_uxp_done_valid   (cmb_uxp_done_valid),
      .cmb_uxp_done         (cmb_uxp_done),
      .cmb_uxp_drained_valid(cmb_uxp_drained_valid),
      .cmb_uxp_drained_ctx  (cmb_uxp_drained_ctx)
  );

  function automatic line_t operand_line(int ctx, int vline);
    line_t value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[i*32+:32] = (ctx * 32'h9e3779b1) ^ (vline * 32'h85ebca6b) ^ (i * 32'hc2b2ae35);
    end
    return value;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  tb_alu_sum u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmb_alu_valid (cmb_alu_valid),
      .cmb_alu_left  (cmb_alu_left),
      .cmb_alu_right (cmb_alu_right),
      .cmb_alu_tag   (cmb_alu_tag),
      .alu_cmb_valid (alu_cmb_valid),
      .alu_cmb_result(alu_cmb_result),
      .alu_cmb_tag   (alu_cmb_tag)
  );

  // Scratch holds what was written, in write order (written), while the expected operands follow
  // the order in which results were formed (formed). Lines never written read as operand_line.
  line_t written[int];
  line_t formed [int];

  function automatic int line_key(ctx_id_t ctx, vline_t vline);
    return (int'(ctx) << LINE_W) | int'(vline);
  endfunction

  function automatic line_t written_line(ctx_id_t ctx, vline_t vline);
    return written.exists(line_key(ctx, vline)) ? written[line_key(ctx, vline)] :
        operand_line(int'(ctx), int'(vline));
  endfunction

  function automatic line_t formed_line(ctx_id_t ctx, vline_t vline);
    return formed.exists(line_key(ctx, vline)) ? formed[line_key(ctx, vline)] :
        operand_line(int'(ctx), int'(vline));
  endfunction

  // scratch read port model: data two cycles after the read is taken, old data for a read taken
  // in the cycle of a write to its line
  int    read_ready_pct;
  logic  read_pipe_valid_q;
  line_t read_pipe_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_valid_q     <= 1'b0;
      scr_cmb_rd_data_valid <= 1'b0;
      scr_cmb_rd_ready      <= 1'b0;
    end else begin
      read_pipe_valid_q <= cmb_scr_rd_valid && scr_cmb_rd_ready;
      read_pipe_data_q  <= written_line(cmb_scr_rd_addr.ctx, cmb_scr_rd_addr.vline);
      if (cmb_scr_wr_valid)
        written[line_key(cmb_scr_wr.addr.ctx, cmb_scr_wr.addr.vline)] = cmb_scr_wr.data;
      scr_cmb_rd_data_valid <= read_pipe_valid_q;
      scr_cmb_rd_data <= read_pipe_data_q;
      scr_cmb_rd_ready <= $urandom_range(0, 99) < read_ready_pct;
    end
  end

  // stimulus
  erm_cmb_beat_t beats          [$];
  int            beat_gap_pct;
  int            host_ready_pct;

  function automatic keep_t tail_keep(int bytes);
    int tail;
    tail = bytes % LINE_BYTES;
    return (tail == 0) ? '1 : keep_t'((keep_t'(1) << tail) - 1);
  endfunction

  // one receive: announce, payload beats, and a drain when it is cut short
  task automatic add_receive(recv_kind_e kind, int bytes, int cut);
    erm_recv_t recv;
    erm_cmb_beat_t beat;
    int count;
    recv = '0;
    recv.valid = 1'b1;
    recv.ctx = ctx_id_t'($urandom);
    recv.pair = pair_id_t'($urandom);
    recv.bytes = pkt_bytes_t'(bytes);
    recv.kind = kind;
    recv.local_left = 1'($urandom);
    recv.dtype = DT_INT32;
    recv.op = OP_SUM;
    recv.operand_vline = vline_t'($urandom);
    recv.result_vline = vline_t'($urandom);
    recv.dst_addr = {$urandom, $urandom};
    count = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    // the own operand and the result are the same lines or apart
    if (vline_t'(recv.result_vline - recv.operand_vline) < vline_t'(count) ||
        vline_t'(recv.operand_vline - recv.result_vline) < vline_t'(count))
      recv.result_vline = recv.operand_vline;
    if (cut >= 0 && cut < count) count = cut;
    beat = '0;
    beat.recv = recv;
    beat.announce = 1'b1;
    beats.push_back(beat);
    for (int i = 0; i < count; i++) begin
      beat = '0;
      beat.recv = recv;
      beat.beat = CHUNK_LINES_W'(i);
      beat.last = (i + 1) * LINE_BYTES >= bytes;
      beat.keep = beat.last ? tail_keep(bytes) : '1;
      beat.data = random_line();
      beats.push_back(beat);
    end
    if (cut >= 0) begin
      beat = '0;
      beat.recv = recv;
      beat.drain = 1'b1;
      beats.push_back(beat);
    end
  endtask

  // the next receive combines onto the result lines of the last one
  task automatic add_chained(int bytes);
    erm_recv_t previous;
    int first;
    previous = beats[$].recv;
    first = beats.size();
    add_receive(RCV_COMBINE, bytes, -1);
    for (int i = first; i < beats.size(); i++) begin
      beats[i].recv.ctx = previous.ctx;
      beats[i].recv.operand_vline = previous.result_vline;
      beats[i].recv.result_vline = previous.result_vline + vline_t'(64);
    end
  endtask

  // expected results in leaving order
  typedef enum {
    WRITE,
    DONE,
    DRAIN
  } result_e;

  typedef struct {
    result_e  kind;
    ctx_id_t  ctx;
    pair_id_t pair;
    vline_t   vline;
    line_t    data;
    int       cycle;
    int       host_before;
  } result_t;

  result_t          results            [$];
  erm_hostwr_beat_t host_beats         [$];

  // per-receive timing
  int               cycle;
  int               receive;
  int               announce_cycle     [int];
  int               first_cycle        [int];
  int               last_cycle         [int];
  int               done_cycle         [int];
  int               writes;
  int               dones;
  int               drains;
  int               host_count;
  int               host_queued;
  int               resets;
  int               stall_cycles;
  int               min_result_latency;
  int               max_result_latency;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // beat accepted: the ALU sees its operand on the right side
      if (uxp_cmb_beat_valid && cmb_uxp_beat_ready) begin
        erm_cmb_beat_t beat;
        result_t result;
        beat = uxp_cmb_beat;
        result.ctx = beat.recv.ctx;
        result.pair = beat.recv.pair;
        result.vline = beat.recv.result_vline + vline_t'(beat.beat);
        result.cycle = cycle;
        result.host_before = host_queued;
        if (beat.announce) begin
          receive++;
          announce_cycle[receive] = cycle;
          if (beat.recv.bytes == '0 && beat.recv.kind != RCV_NONE) begin
            result.kind = DONE;
            results.push_back(result);
          end
        end else if (beat.drain) begin
          result.kind = DRAIN;
          results.push_back(result);
        end else begin
          if (beat.beat == 0) first_cycle[receive] = cycle;
          if (beat.last) last_cycle[receive] = cycle;
          case (beat.recv.kind)
            RCV_COMBINE: begin
              vline_t own_vline;
              line_t  own;
              line_t  left;
              line_t  right;
              own_vline = beat.recv.operand_vline + vline_t'(beat.beat);
              own = formed_line(beat.recv.ctx, own_vline);
              left = beat.recv.local_left ? own : beat.data;
              right = beat.recv.local_left ? beat.data : own;
              if (!cmb_alu_valid || cmb_alu_left != left || cmb_alu_right != right)
                $error("combine: ALU operands wrong on beat %0d", beat.beat);
              if (cmb_alu_ctl.dtype != beat.recv.dtype || cmb_alu_ctl.op != beat.recv.op)
                $error("combine: ALU control wrong");
              result.kind = WRITE;
              result.data = u_alu.lane_sum(left, right);
              results.push_back(result);
              formed[line_key(result.ctx, result.vline)] = result.data;
            end
            RCV_STORE: begin
              result.kind = WRITE;
              result.data = beat.data;
              results.push_back(result);
              formed[line_key(result.ctx, result.vline)] = result.data;
            end
            RCV_HOST: begin
              host_queued++;
              host_beats.push_back('{ctx: beat.recv.ctx, pair: beat.recv.pair,
                                   dst_addr: beat.recv.dst_addr + addr_t'(beat.beat) * LINE_BYTES,
                                   last: beat.last, keep: beat.keep, data: beat.data});
            end
            default: ;
          endcase
          if (beat.last && beat.recv.kind inside {RCV_COMBINE, RCV_STORE}) begin
            result.kind = DONE;
            results.push_back(result);
          end
        end
        if (beats.size() != 0) void'(beats.pop_front());
      end else if (uxp_cmb_beat_valid) begin
        stall_cycles++;
      end
      if (!uxp_cmb_beat.announce && !uxp_cmb_beat.drain && uxp_cmb_beat_valid &&
          uxp_cmb_beat.recv.kind != RCV_COMBINE && cmb_alu_valid)
        $error("combine: ALU used for a beat that does not combine");

      // results leave in order, exactly one ALU latency after their beat
      if (cmb_scr_wr_valid) check_result(WRITE);
      if (cmb_uxp_done_valid) check_result(DONE);
      if (cmb_uxp_drained_valid) check_result(DRAIN);

      // host writes
      if (cmb_dma_hostwr_valid && dma_cmb_hostwr_ready) begin
        if (host_beats.size() == 0) $error("combine: unexpected host beat");
        else if (cmb_dma_hostwr != host_beats.pop_front()) $error("combine: host beat wrong");
        host_count++;
      end
      dma_cmb_hostwr_ready <= $urandom_range(0, 99) < host_ready_pct;

      // offer the next beat, with random gaps
      if (!uxp_cmb_beat_valid || cmb_uxp_beat_ready) begin
        if (beats.size() != 0 && $urandom_range(0, 99) >= beat_gap_pct) begin
          uxp_cmb_beat_valid <= 1'b1;
          uxp_cmb_beat <= beats[0];
        end else begin
          uxp_cmb_beat_valid <= 1'b0;
        end
      end
    end else if (cmb_uxp_beat_ready || cmb_scr_rd_valid || cmb_alu_valid || cmb_dma_hostwr_valid ||
                 cmb_scr_wr_valid || cmb_uxp_done_valid || cmb_uxp_drained_valid) begin
      $error("combine: port active in reset");
    end
  end

  task automatic check_result(result_e kind);
    result_t head;
    int latency;
    if (results.size() == 0 || results[0].kind != kind) begin
      $error("combine: %s out of order", kind.name());
      return;
    end
    head = results.pop_front();
    latency = cycle - head.cycle;
    if (latency < min_result_latency) min_result_latency = latency;
    if (latency > max_result_latency) max_result_latency = latency;
    case (kind)
      WRITE: begin
        writes++;
        if (cmb_scr_wr.addr.ctx != head.ctx || cmb_scr_wr.addr.vline != head.vline ||
            cmb_scr_wr.data != head.data)
          $error("combine: write to %0d/%0d wrong", cmb_scr_wr.addr.ctx, cmb_scr_wr.addr.vline);
      end
      DONE: begin
        dones++;
        done_cycle[receive] = cycle;
        if (cmb_uxp_done.ctx != head.ctx || cmb_uxp_done.pair != head.pair)
          $error("combine: done for %0d/%0d wrong", cmb_uxp_done.ctx, cmb_uxp_done.pair);
      end
      default: begin
        drains++;
        if (cmb_uxp_drained_ctx != head.ctx) $error("combine: drain for %0d", cmb_uxp_drained_ctx);
        if (host_count < head.host_before)
          $error(
              "combine: drained with %0d host beats still queued", head.host_before - host_count
          );
      end
    endcase
  endtask

  int forwards;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_operand.forward_fire) forwards++;
  end

  // a hang fails the test instead of running out the clock
  int idle_cycles;

  always @(posedge clk) begin
    idle_cycles = (uxp_cmb_beat_valid && cmb_uxp_beat_ready || cmb_scr_wr_valid ||
                   cmb_dma_hostwr_valid && dma_cmb_hostwr_ready) ? 0 : idle_cycles + 1;
    if (rst_n && idle_cycles > 2000) begin
      $error("combine: no progress for %0d cycles, %0d beats left", idle_cycles, beats.size());
      $finish;
    end
  end

  task automatic run_until_idle();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet = (beats.size() == 0 && results.size() == 0 && host_beats.size() == 0 &&
               !uxp_cmb_beat_valid) ? quiet + 1 : 0;
    end
  endtask

  // Reset in mid-traffic drops everything in flight. A beat is offered in the first cycle after
  // the reset ends and must be taken, once, when the path is up.
  task automatic mid_reset();
    @(negedge clk);
    rst_n = 1'b0;
    uxp_cmb_beat_valid = 1'b0;
    beats.delete();
    results.delete();
    formed = written;
    host_beats.delete();
    host_queued = host_count;
    resets++;
    repeat (3) @(negedge clk);
    add_receive(RCV_COMBINE, 256, -1);
    uxp_cmb_beat_valid = 1'b1;
    uxp_cmb_beat = beats[0];
    rst_n = 1'b1;
  endtask

  initial begin
    int kind_pick;
    int bytes;
    int cut;
    recv_kind_e kind;

    uxp_cmb_beat_valid = 1'b0;
    uxp_cmb_beat = '0;
    dma_cmb_hostwr_ready = 1'b0;
    min_result_latency = 1000;
    read_ready_pct = 100;
    host_ready_pct = 100;
    beat_gap_pct = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // one-beat combine, payload right behind the announce
    add_receive(RCV_COMBINE, 128, -1);
    run_until_idle();
    $display(
        "tb_combine: one-beat combine: beat taken %0d cycles after announce, done %0d after it",
        first_cycle[1] - announce_cycle[1], done_cycle[1] - first_cycle[1]);
    if (first_cycle[1] - announce_cycle[1] != SCRATCH_RD_LAT)
      $error("combine: first beat waited %0d cycles", first_cycle[1] - announce_cycle[1]);
    if (done_cycle[1] - first_cycle[1] != ALU_STAGES)
      $error("combine: done %0d cycles after the beat", done_cycle[1] - first_cycle[1]);

    // a whole 16 KiB chunk at line rate
    add_receive(RCV_COMBINE, 16384, -1);
    run_until_idle();
    $display("tb_combine: 128-beat combine: payload took %0d cycles, done %0d after last beat",
             last_cycle[2] - first_cycle[2] + 1, done_cycle[2] - last_cycle[2]);
    if (last_cycle[2] - first_cycle[2] + 1 != 128)
      $error("combine: 128 beats took %0d cycles", last_cycle[2] - first_cycle[2] + 1);

    // host write at line rate
    add_receive(RCV_HOST, 4096, -1);
    run_until_idle();
    if (last_cycle[3] - first_cycle[3] + 1 != 32)
      $error("combine: 32 host beats took %0d cycles", last_cycle[3] - first_cycle[3] + 1);

    // Results feed the next receive's operand. Its reads wait while the lines are in the ALU and
    // take each line from the write port in the cycle it is written.
    add_receive(RCV_COMBINE, 128, -1);
    add_chained(128);
    add_chained(512);
    add_chained(512);
    add_chained(128);
    run_until_idle();
    $display("tb_combine: chained receives: %0d operand lines forwarded from the write port",
             forwards);
    if (forwards < 4) $error("combine: only %0d operand lines forwarded", forwards);

    // random receives with backpressure everywhere
    read_ready_pct = 70;
    host_ready_pct = 40;
    beat_gap_pct   = 20;
    for (int r = DIRECTED; r < RECEIVES; r++) begin
      if (r == RECEIVES / 2) mid_reset();
      kind_pick = $urandom_range(0, 99);
      kind = (kind_pick < 60) ? RCV_COMBINE : (kind_pick < 78) ? RCV_HOST : RCV_STORE;
      case ($urandom_range(
          0, 9
      ))
        0: bytes = 0;
        1, 2, 3: bytes = $urandom_range(1, 128);
        4: bytes = 128 * $urandom_range(1, 128);
        default: bytes = $urandom_range(1, 2048);
      endcase
      cut = ($urandom_range(0, 9) == 0) ? $urandom_range(0, (bytes + 127) / 128) : -1;
      add_receive(kind, bytes, cut);
      if ($urandom_range(0, 19) == 0) add_receive(RCV_NONE, 0, 0);
      while (beats.size() > 64) @(posedge clk);
    end
    run_until_idle();

    if (dones < RECEIVES / 2) $error("combine: only %0d done events", dones);
    if (min_result_latency != ALU_STAGES || max_result_latency != ALU_STAGES)
      $error("combine: result latency %0d to %0d", min_result_latency, max_result_latency);
    $display(
        "tb_combine: %0d receives, %0d writes, %0d done, %0d drained, %0d host beats, %0d stall cycles, result latency %0d, %0d resets",
        receive, writes, dones, drains, host_count, stall_cycles, max_result_latency, resets);
    $finish;
  end

endmodule
