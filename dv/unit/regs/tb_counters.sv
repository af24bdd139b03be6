// Counter unit test: three event sources at full rate against a reference count
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off SYNCASYNCNET
// verilator lint_off MULTIDRIVENPROC
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// The models keep their books in blocking int variables inside clocked
// blocks, several of them count into one error total, and rst_n drives both
// the design and the models, so these rules do not fit a testbench.
module tb_counters;
  import erm_pkg::*;

  localparam int unsigned PHASE_CYCLES = 6000;
  localparam int unsigned HISTORY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  erm_cnt_evt_t [2:0] evt;
  logic clear_valid;
  comm_id_t clear_comm;
  logic rd_valid;
  logic rd_ready;
  comm_id_t rd_comm;
  cnt_idx_e rd_idx;
  logic rsp_valid;
  logic [CNT_W-1:0] rsp_data;
  logic init_done;
  logic rx_hold;

  int unsigned errors = 0;
  int unsigned events = 0;
  int unsigned reads = 0;
  int unsigned clears = 0;
  int unsigned ram_accesses = 0;
  int unsigned cycles = 0;

  always #2 clk = ~clk;

  initial begin
    #1 rst_n = 1'b0;
    #2000000;
    $error("tb_counters: time limit");
    $finish;
  end

  erm_counters u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rx_cnt_evt           (evt[0]),
      .uxp_cnt_evt          (evt[1]),
      .seq_cnt_evt          (evt[2]),
      .comm_cnt_clear_valid (clear_valid),
      .comm_cnt_clear_comm  (clear_comm),
      .regs_cnt_rd_valid    (rd_valid),
      .cnt_regs_rd_ready    (rd_ready),
      .regs_cnt_rd_comm     (rd_comm),
      .regs_cnt_rd_idx      (rd_idx),
      .cnt_regs_rd_rsp_valid(rsp_valid),
      .cnt_regs_rd_rsp_data (rsp_data),
      .cnt_all_init_done    (init_done),
      .cnt_rx_hold          (rx_hold)
  );

  // reference counts, and the events of the last few cycles for read bounds
  int unsigned count[N_COMM][16];
  int unsigned history_comm[HISTORY][3];
  int unsigned history_idx[HISTORY][3];
  logic history_valid[HISTORY][3];

  typedef enum int {
    P_IDLE,
    P_ONE,
    P_HOT,
    P_SLIDING,
    P_BURSTS,
    P_GLOBAL
  } phase_e;

  phase_e phase = P_IDLE;
  int unsigned hot[4];
  int unsigned window_base = 0;
  int unsigned burst_left = 0;

  function automatic cnt_idx_e pick_idx(logic with_global);
    if (with_global && $urandom_range(0, 3) == 0) return cnt_idx_e'($urandom_range(8, 11));
    return cnt_idx_e'($urandom_range(0, 7));
  endfunction

  function automatic erm_cnt_evt_t pick_event();
    erm_cnt_evt_t e;
    e.valid = 1'b1;
    e.idx   = pick_idx(1'b1);
    case (phase)
      P_ONE: begin
        e.comm = comm_id_t'(hot[0]);
        e.idx  = cnt_idx_e'($urandom_range(0, 1));
      end
      P_HOT: e.comm = comm_id_t'(hot[$urandom_range(0, 3)]);
      // a new communicator joins the working set every four cycles
      P_SLIDING: e.comm = comm_id_t'(window_base + $urandom_range(0, 2));
      // short runs of distinct communicators between hot traffic
      P_BURSTS: begin
        if (burst_left > 0) e.comm = comm_id_t'($urandom_range(0, N_COMM - 1));
        else e.comm = comm_id_t'(hot[$urandom_range(0, 1)]);
      end
      P_GLOBAL: begin
        e.comm = comm_id_t'($urandom);
        e.idx  = cnt_idx_e'($urandom_range(8, 11));
      end
      default: e.valid = 1'b0;
    endcase
    return e;
  endfunction

  // drive events and clears, keep the reference
  logic clear_request = 1'b0;
  comm_id_t clear_request_comm;

  always @(posedge clk) begin
    if (rst_n) begin
      erm_cnt_evt_t next[3];
      cycles++;
      if (cycles % 4 == 0) window_base = (window_base + 1) % (N_COMM - 3);
      if (burst_left > 0) burst_left--;
      else if ($urandom_range(0, 99) == 0) burst_left = $urandom_range(1, 3);
      for (int s = 0; s < 3; s++) next[s] = pick_event();
      // the clear of this cycle lands ahead of this cycle's events
      if (clear_request) begin
        for (int i = 0; i < 8; i++) count[clear_request_comm][i] = 0;
        clears++;
      end
      clear_valid <= clear_request;
      clear_comm  <= clear_request_comm;
      clear_request = 1'b0;
      for (int h = HISTORY - 1; h > 0; h--) begin
        history_comm[h]  = history_comm[h-1];
        history_idx[h]   = history_idx[h-1];
        history_valid[h] = history_valid[h-1];
      end
      for (int s = 0; s < 3; s++) begin
        evt[s] <= next[s];
        history_valid[0][s] = next[s].valid;
        history_comm[0][s]  = next[s].comm;
        history_idx[0][s]   = next[s].idx;
        if (next[s].valid) begin
          events++;
          if (next[s].idx >= 8) count[0][next[s].idx]++;
          else count[next[s].comm][next[s].idx]++;
        end
      end
      if (u_dut.ram_en) ram_accesses++;
    end
  end

  // a value of one counter, counting global ones under communicator 0
  function automatic int unsigned reference(comm_id_t comm, cnt_idx_e idx);
    if (idx >= 12) return 0;
    if (idx >= 8) return count[0][idx];
    return count[comm][idx];
  endfunction

  function automatic int unsigned recent(comm_id_t comm, cnt_idx_e idx);
    int unsigned n;
    n = 0;
    for (int h = 0; h < HISTORY; h++) begin
      for (int s = 0; s < 3; s++) begin
        if (history_valid[h][s] && history_idx[h][s] == idx &&
            (idx >= 8 || history_comm[h][s] == comm))
          n++;
      end
    end
    return n;
  endfunction

  // The read must return a value the counter had between the request and the
  // response. Events take a cycle to reach the cache, so the lower bound
  // leaves out the events of the last few cycles.
  task automatic read_counter(comm_id_t comm, cnt_idx_e idx, logic exact);
    int unsigned low;
    int unsigned high;
    rd_comm  <= comm;
    rd_idx   <= idx;
    rd_valid <= 1'b1;
    do @(posedge clk); while (!rd_ready);
    low = (reference(comm, idx) > recent(comm, idx)) ? reference(comm, idx) - recent(comm, idx) : 0;
    rd_valid <= 1'b0;
    do @(posedge clk); while (!rsp_valid);
    high = reference(comm, idx);
    reads++;
    if (exact ? (rsp_data != high) : (rsp_data < low || rsp_data > high)) begin
      $error("counter %0d of %0d: %0d, expected %0d to %0d", idx, comm, rsp_data,
             exact ? high : low, high);
      errors++;
    end
  endtask

  task automatic clear(comm_id_t comm);
    clear_request_comm = comm;
    clear_request = 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic run_phase(phase_e p, int unsigned length);
    phase = p;
    repeat (length / 25) begin
      repeat ($urandom_range(5, 40)) @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        read_counter(comm_id_t'($urandom), cnt_idx_e'($urandom_range(8, 15)), 1'b0);
      end else if (p == P_SLIDING) begin
        read_counter(comm_id_t'(window_base + $urandom_range(0, 2)), pick_idx(1'b0), 1'b0);
      end else begin
        read_counter(comm_id_t'(hot[$urandom_range(0, 3)]), pick_idx(1'b0), 1'b0);
      end
      // a busy communicator is cleared now and then
      if (p == P_HOT && $urandom_range(0, 9) == 0) clear(comm_id_t'(hot[$urandom_range(0, 3)]));
    end
    phase = P_IDLE;
    repeat (40) @(posedge clk);
  endtask

  initial begin
    for (int c = 0; c < N_COMM; c++) begin
      for (int i = 0; i < 16; i++) count[c][i] = 0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      for (int s = 0; s < 3; s++) history_valid[h][s] = 1'b0;
    end
    for (int i = 0; i < 4; i++) hot[i] = $urandom_range(0, N_COMM - 1);
    evt = '0;
    clear_valid = 1'b0;
    rd_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!init_done) begin
      $error("init done is late");
      errors++;
    end

    // communicators are created before they count
    for (int c = 0; c < N_COMM; c++) clear(comm_id_t'(c));
    clears = 0;

    run_phase(P_ONE, PHASE_CYCLES);
    run_phase(P_HOT, PHASE_CYCLES);
    run_phase(P_SLIDING, PHASE_CYCLES);
    run_phase(P_BURSTS, PHASE_CYCLES);
    run_phase(P_GLOBAL, PHASE_CYCLES / 4);

    // everything settles to the exact reference
    repeat (100) @(posedge clk);
    for (int c = 0; c < N_COMM; c++) begin
      for (int i = 0; i < 8; i++) begin
        if (count[c][i] != 0 || $urandom_range(0, 63) == 0)
          read_counter(comm_id_t'(c), cnt_idx_e'(i), 1'b1);
      end
    end
    for (int i = 8; i < 16; i++) read_counter('0, cnt_idx_e'(i), 1'b1);

    $display(
        "TEST tb_counters %s: %0d events, %0d reads, %0d clears, RAM busy %0d of %0d cycles, %0d errors",
        errors == 0 ? "PASS" : "FAIL", events, reads, clears, ram_accesses, cycles, errors);
    $finish;
  end

endmodule
