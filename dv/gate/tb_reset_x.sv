// Reset from unknown state: every control output of erm_top is known from the first cycle out of reset
/* verilator lint_off UNUSEDSIGNAL */
module tb_reset_x;
  import erm_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned INIT_CYCLES = 400;
  localparam int unsigned TAIL_CYCLES = 100;
  localparam int unsigned HANG_CYCLES = 200;
  localparam logic [AXIL_ADDR_W-1:0] STATUS_ADDR = AXIL_ADDR_W'(16'h0008);

  logic clk;
  logic rst_n;
  logic out_of_reset;
  int unsigned errors;
  int unsigned checks;

  // engine outputs
  logic [AXI_ID_W-1:0] m_axi_awid;
  addr_t m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  line_t m_axi_wdata;
  keep_t m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  addr_t m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic [N_CQ-1:0] irq;
  line_t m_axis_tx_tdata;
  keep_t m_axis_tx_tkeep;
  logic m_axis_tx_tlast;
  handle_t m_axis_tx_tuser;
  logic m_axis_tx_tvalid;
  logic s_axis_rx_tready;

  // register read driven by the test
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_rready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  erm_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (1'b1),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (1'b1),
      .m_axi_bid       ('0),
      .m_axi_bresp     ('0),
      .m_axi_bvalid    (1'b0),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (1'b1),
      .m_axi_rid       ('0),
      .m_axi_rdata     ('0),
      .m_axi_rresp     ('0),
      .m_axi_rlast     (1'b0),
      .m_axi_rvalid    (1'b0),
      .m_axi_rready    (m_axi_rready),
      .s_axil_awaddr   ('0),
      .s_axil_awvalid  (1'b0),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    ('0),
      .s_axil_wstrb    ('0),
      .s_axil_wvalid   (1'b0),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (1'b1),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tuser (m_axis_tx_tuser),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(1'b1),
      .s_axis_rx_tdata ('0),
      .s_axis_rx_tkeep ('0),
      .s_axis_rx_tlast (1'b0),
      .s_axis_rx_tuser ('0),
      .s_axis_rx_tvalid(1'b0),
      .s_axis_rx_tready(s_axis_rx_tready)
  );

  task automatic expect_known(string name, logic [1023:0] value, int unsigned width);
    checks++;
    for (int unsigned b = 0; b < width; b++) begin
      if ($isunknown(value[b])) begin
        errors++;
        if (errors <= 20) $display("X on %s[%0d] at %0t", name, b, $time);
        return;
      end
    end
  endtask

  // Control outputs are checked in every cycle, the fields a valid qualifies
  // only while it is high.
  always @(negedge clk) begin
    if (out_of_reset) begin
      expect_known("m_axi_awvalid", 1024'(m_axi_awvalid), 1);
      expect_known("m_axi_wvalid", 1024'(m_axi_wvalid), 1);
      expect_known("m_axi_bready", 1024'(m_axi_bready), 1);
      expect_known("m_axi_arvalid", 1024'(m_axi_arvalid), 1);
      expect_known("m_axi_rready", 1024'(m_axi_rready), 1);
      expect_known("s_axil_awready", 1024'(s_axil_awready), 1);
      expect_known("s_axil_wready", 1024'(s_axil_wready), 1);
      expect_known("s_axil_bvalid", 1024'(s_axil_bvalid), 1);
      expect_known("s_axil_arready", 1024'(s_axil_arready), 1);
      expect_known("s_axil_rvalid", 1024'(s_axil_rvalid), 1);
      expect_known("irq", 1024'(irq), N_CQ);
      expect_known("m_axis_tx_tvalid", 1024'(m_axis_tx_tvalid), 1);
      expect_known("s_axis_rx_tready", 1024'(s_axis_rx_tready), 1);

      if (m_axi_awvalid === 1'b1) begin
        expect_known("m_axi_awid", 1024'(m_axi_awid), AXI_ID_W);
        expect_known("m_axi_awaddr", 1024'(m_axi_awaddr), $bits(addr_t));
        expect_known("m_axi_awlen", 1024'(m_axi_awlen), AXI_LEN_W);
        expect_known("m_axi_awsize", 1024'(m_axi_awsize), 3);
        expect_known("m_axi_awburst", 1024'(m_axi_awburst), 2);
      end
      if (m_axi_wvalid === 1'b1) begin
        expect_known("m_axi_wstrb", 1024'(m_axi_wstrb), $bits(keep_t));
        expect_known("m_axi_wlast", 1024'(m_axi_wlast), 1);
      end
      if (m_axi_arvalid === 1'b1) begin
        expect_known("m_axi_arid", 1024'(m_axi_arid), AXI_ID_W);
        expect_known("m_axi_araddr", 1024'(m_axi_araddr), $bits(addr_t));
        expect_known("m_axi_arlen", 1024'(m_axi_arlen), AXI_LEN_W);
        expect_known("m_axi_arsize", 1024'(m_axi_arsize), 3);
        expect_known("m_axi_arburst", 1024'(m_axi_arburst), 2);
      end
      if (s_axil_bvalid === 1'b1) begin
        expect_known("s_axil_bresp", 1024'(s_axil_bresp), 2);
      end
      if (s_axil_rvalid === 1'b1) begin
        expect_known("s_axil_rdata", 1024'(s_axil_rdata), AXIL_DATA_W);
        expect_known("s_axil_rresp", 1024'(s_axil_rresp), 2);
      end
      if (m_axis_tx_tvalid === 1'b1) begin
        expect_known("m_axis_tx_tkeep", 1024'(m_axis_tx_tkeep), $bits(keep_t));
        expect_known("m_axis_tx_tlast", 1024'(m_axis_tx_tlast), 1);
        expect_known("m_axis_tx_tuser", 1024'(m_axis_tx_tuser), $bits(handle_t));
      end
    end
  end

  initial begin
    repeat (RESET_CYCLES + SYNC_CYCLES + INIT_CYCLES + TAIL_CYCLES + HANG_CYCLES) @(posedge clk);
    $display("TEST reset_x FAIL hang");
    $error("register read not answered");
    $finish;
  end

  initial begin
    logic [AXIL_DATA_W-1:0] status;

    rst_n = 1'b0;
    out_of_reset = 1'b0;
    errors = 0;
    checks = 0;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // the engine leaves reset on the second edge after rst_n rises
    repeat (SYNC_CYCLES) @(posedge clk);
    out_of_reset <= 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);

    // STATUS must show the lists initialised
    s_axil_araddr  <= STATUS_ADDR;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(negedge clk); while (s_axil_arready !== 1'b1);
    @(posedge clk);
    s_axil_arvalid <= 1'b0;
    while (s_axil_rvalid !== 1'b1) @(negedge clk);
    status = s_axil_rdata;
    @(posedge clk);
    s_axil_rready <= 1'b0;
    if (status[0] !== 1'b1) begin
      errors++;
      $display("STATUS reads %h, INIT_DONE not set", status);
    end
    repeat (TAIL_CYCLES) @(posedge clk);

    $display("%0d checks of outputs, %0d with X", checks, errors);
    if (errors == 0) begin
      $display("TEST reset_x PASS");
    end else begin
      $display("TEST reset_x FAIL");
      $error("outputs unknown after reset");
    end
    $finish;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */
