// Scratch data banks: eight line-interleaved one-port banks with two writes and two reads a cycle.
// The combine write runs two stages behind its acceptance and always owns its bank in the third,
// so a read to that bank waits a cycle, and port A wins a bank over port B. A read that hits the
// line written one cycle earlier takes the data from the write stage instead of the bank. Read
// data leaves two cycles after the read was accepted. The load write comes last and goes to its
// bank straight from the load queue head when no other port wants that bank.
module erm_scratch_banks
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // combine write
    input logic          wr_valid,
    input erm_scr_addr_t wr_addr,
    input line_t         wr_data,
    input page_t         wr_ppage_s1,

    // reads: 0 combine and 1 DMA on port A, 2 packet builder on port B
    input  logic          [2:0] rd_valid,
    input  erm_scr_addr_t [2:0] rd_addr,
    input  logic          [2:0] rd_hit,
    input  page_t         [2:0] rd_ppage,
    output logic          [2:0] rd_fire,
    output logic          [2:0] rd_data_valid,
    output line_t               port_a_data,
    output line_t               port_b_data,

    // load write from the queue head
    input  logic                   ld_valid,
    input  logic  [PAGE_OFF_W-1:0] ld_offset,
    input  line_t                  ld_data,
    input  logic                   ld_hit,
    input  page_t                  ld_ppage,
    output logic                   ld_fire
);

  localparam int unsigned BANK_W = $clog2(SCRATCH_BANKS);
  localparam int unsigned ROW_W = LINE_W - BANK_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  // write stages
  logic          wr_valid_q1;
  erm_scr_addr_t wr_addr_q1;
  line_t         wr_data_q1;
  logic          wr_valid_q2;
  bank_t         wr_bank_q2;
  row_t          wr_row_q2;
  line_t         wr_data_q2;
  vline_t        wr_pline_s1;

  assign wr_pline_s1 = {wr_ppage_s1, wr_addr_q1.vline[PAGE_OFF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q1 <= 1'b0;
      wr_valid_q2 <= 1'b0;
    end else begin
      wr_valid_q1 <= wr_valid;
      wr_valid_q2 <= wr_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_addr_q1 <= wr_addr;
      wr_data_q1 <= wr_data;
    end
    if (wr_valid_q1) begin
      wr_bank_q2 <= wr_pline_s1[BANK_W-1:0];
      wr_row_q2  <= wr_pline_s1[LINE_W-1:BANK_W];
      wr_data_q2 <= wr_data_q1;
    end
  end

  // read arbitration
  vline_t       rd_pline     [3];
  bank_t        rd_bank      [3];
  logic   [2:0] rd_forward;
  logic   [2:0] rd_bank_free;
  logic         a_takes_bank;
  bank_t        a_bank;
  row_t         a_row;

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      rd_pline[i] = {rd_ppage[i], rd_addr[i].vline[PAGE_OFF_W-1:0]};
      rd_bank[i] = rd_pline[i][BANK_W-1:0];
      rd_forward[i] = wr_valid_q1 && (rd_addr[i] == wr_addr_q1);
      rd_bank_free[i] = rd_hit[i] && !(wr_valid_q2 && (wr_bank_q2 == rd_bank[i]));
    end

    rd_fire[0] = enable && rd_valid[0] && (rd_forward[0] || rd_bank_free[0]);
    rd_fire[1] = enable && !rd_fire[0] && rd_valid[1] && (rd_forward[1] || rd_bank_free[1]);
    a_takes_bank = (rd_fire[0] && !rd_forward[0]) || (rd_fire[1] && !rd_forward[1]);
    a_bank = rd_fire[0] ? rd_bank[0] : rd_bank[1];
    a_row = rd_fire[0] ? rd_pline[0][LINE_W-1:BANK_W] : rd_pline[1][LINE_W-1:BANK_W];
    rd_fire[2] = enable && rd_valid[2] && (rd_forward[2] ||
        (rd_bank_free[2] && !(a_takes_bank && (a_bank == rd_bank[2]))));
  end

  // Load write. A read request that names the bank keeps the load out whether or not it is
  // granted, so the decision needs no read grant and adds nothing to the read paths.
  vline_t ld_pline;
  bank_t  ld_bank;
  row_t   ld_row;
  logic   ld_blocked;

  assign ld_pline = {ld_ppage, ld_offset};
  assign ld_bank  = ld_pline[BANK_W-1:0];
  assign ld_row   = ld_pline[LINE_W-1:BANK_W];

  always_comb begin
    ld_blocked = wr_valid_q2 && (wr_bank_q2 == ld_bank);
    for (int unsigned i = 0; i < 3; i++) begin
      ld_blocked |= rd_valid[i] && (rd_bank[i] == ld_bank);
    end
  end

  assign ld_fire = enable && ld_valid && ld_hit && !ld_blocked;

  // banks
  line_t bank_rdata[SCRATCH_BANKS];

  for (genvar b = 0; b < SCRATCH_BANKS; b++) begin : g_bank
    logic write_sel;
    logic a_sel;
    logic b_sel;
    logic ld_sel;
    row_t row;

    assign write_sel = wr_valid_q2 && (wr_bank_q2 == bank_t'(b));
    assign a_sel = a_takes_bank && (a_bank == bank_t'(b));
    assign b_sel = rd_fire[2] && !rd_forward[2] && (rd_bank[2] == bank_t'(b));
    assign ld_sel = ld_fire && (ld_bank == bank_t'(b));

    // the load row sits below port A's select, off the read grant path
    assign row = write_sel ? wr_row_q2 : (a_sel ? a_row :
        (ld_sel ? ld_row : rd_pline[2][LINE_W-1:BANK_W]));

    erm_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(SCRATCH_LINES / SCRATCH_BANKS)
    ) u_ram (
        .clk      (clk),
        .req_en   (write_sel || a_sel || b_sel || ld_sel),
        .req_we   (write_sel || ld_sel),
        .req_addr (row),
        .req_wdata(write_sel ? wr_data_q2 : ld_data),
        .rsp_rdata(bank_rdata[b])
    );
  end

  // read stage 1: bank or write-stage data
  logic  a_valid_q1;
  logic  a_dma_q1;
  logic  a_forward_q1;
  bank_t a_bank_q1;
  logic  b_valid_q1;
  logic  b_forward_q1;
  bank_t b_bank_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q1 <= 1'b0;
      b_valid_q1 <= 1'b0;
    end else begin
      a_valid_q1 <= rd_fire[0] || rd_fire[1];
      b_valid_q1 <= rd_fire[2];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire[0] || rd_fire[1]) begin
      a_dma_q1     <= !rd_fire[0];
      a_forward_q1 <= rd_fire[0] ? rd_forward[0] : rd_forward[1];
      a_bank_q1    <= a_bank;
    end
    if (rd_fire[2]) begin
      b_forward_q1 <= rd_forward[2];
      b_bank_q1    <= rd_bank[2];
    end
  end

  // read stage 2: output registers
  logic  [2:0] data_valid_q2;
  line_t       a_data_q2;
  line_t       b_data_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q2 <= '0;
    end else begin
      data_valid_q2 <= {b_valid_q1, a_valid_q1 && a_dma_q1, a_valid_q1 && !a_dma_q1};
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q1) begin
      a_data_q2 <= a_forward_q1 ? wr_data_q2 : bank_rdata[a_bank_q1];
    end
    if (b_valid_q1) begin
      b_data_q2 <= b_forward_q1 ? wr_data_q2 : bank_rdata[b_bank_q1];
    end
  end

  assign rd_data_valid = data_valid_q2;
  assign port_a_data   = a_data_q2;
  assign port_b_data   = b_data_q2;

endmodule
