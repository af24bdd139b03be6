// Drain quiet timers of the communicator table
//
// Every communicator waiting for its quiet time has exactly one entry here, so
// the queue holds at most one entry per communicator and never overflows. All
// timers run for the same DRAIN_QUIET, so they expire in push order and only
// the head needs a comparator.
module erm_comm_drain
  import erm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] drain_quiet,

    input logic     push_valid,
    input comm_id_t push_comm,

    output logic     expire_valid,
    input  logic     expire_ready,
    output comm_id_t expire_comm
);

  localparam int unsigned STAMP_W = 32;
  localparam int unsigned COUNT_W = COMM_W + 1;

  typedef struct packed {
    comm_id_t           comm;
    logic [STAMP_W-1:0] stamp;
  } timer_t;

  localparam int unsigned TIMER_W = $bits(timer_t);

  logic     [STAMP_W-1:0] now_q;
  comm_id_t               wr_ptr_q;
  comm_id_t               rd_ptr_q;
  logic     [COUNT_W-1:0] stored_q;
  logic                   fetch_q;
  logic                   head_valid_q;
  timer_t                 head_q;
  logic                   expired_q;
  logic                   elapsed_ok_q;
  logic     [TIMER_W-1:0] ram_rdata;
  timer_t                 push_timer;
  logic                   pop;
  logic                   fetch;

  // cycle stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // queue storage
  assign push_timer = '{comm: push_comm, stamp: now_q};
  assign pop = expire_valid && expire_ready;
  assign fetch = (stored_q != '0) && !fetch_q && (!head_valid_q || pop);

  erm_ram_1r1w #(
      .WIDTH(TIMER_W),
      .DEPTH(N_COMM)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(push_timer),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_valid != fetch) begin
        stored_q <= push_valid ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      fetch_q <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      head_q <= timer_t'(ram_rdata);
    end
  end

  // Head expiry, one cycle behind the head. The quiet time is compared as the
  // elapsed time is registered, so the setting's compare stays off the expiry
  // and the state pipeline's pick behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_ok_q <= 1'b0;
      expired_q    <= 1'b0;
    end else begin
      elapsed_ok_q <= head_valid_q && !pop && !fetch_q;
      expired_q    <= (now_q - head_q.stamp) >= drain_quiet;
    end
  end

  assign expire_valid = head_valid_q && elapsed_ok_q && expired_q;
  assign expire_comm  = head_q.comm;

endmodule
