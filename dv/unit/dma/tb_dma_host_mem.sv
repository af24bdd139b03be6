// Host memory for the DMA testbenches: an AXI4 slave with latency, reordering, backpressure,
// protocol checks and error responses on chosen lines
module tb_dma_host_mem
  import erm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  [ AXI_ID_W-1:0] m_axi_awid,
    input  addr_t                 m_axi_awaddr,
    input  logic  [AXI_LEN_W-1:0] m_axi_awlen,
    input  logic  [          2:0] m_axi_awsize,
    input  logic  [          1:0] m_axi_awburst,
    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  line_t                 m_axi_wdata,
    input  keep_t                 m_axi_wstrb,
    input  logic                  m_axi_wlast,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    output logic  [ AXI_ID_W-1:0] m_axi_bid,
    output logic  [          1:0] m_axi_bresp,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    input  logic  [ AXI_ID_W-1:0] m_axi_arid,
    input  addr_t                 m_axi_araddr,
    input  logic  [AXI_LEN_W-1:0] m_axi_arlen,
    input  logic  [          2:0] m_axi_arsize,
    input  logic  [          1:0] m_axi_arburst,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    output logic  [ AXI_ID_W-1:0] m_axi_rid,
    output line_t                 m_axi_rdata,
    output logic  [          1:0] m_axi_rresp,
    output logic                  m_axi_rlast,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready
);

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
  } burst_t;

  typedef struct {
    keep_t strb;
    line_t data;
    logic  last;
  } wbeat_t;

  // settings, changed by the test
  int unsigned           read_latency = 400;
  int unsigned           read_jitter = 0;
  int unsigned           write_latency = 100;
  int unsigned           write_jitter = 0;
  int unsigned           ar_ready_pct = 100;
  int unsigned           aw_ready_pct = 100;
  int unsigned           w_ready_pct = 100;
  int unsigned           r_valid_pct = 100;
  int unsigned           b_valid_pct = 100;
  bit                    r_interleave = 1'b0;
  bit                    check_strobes = 1'b1;

  // response code of a read beat of the line, or of a write burst that covers the line
  logic            [1:0] read_resp_of         [longint unsigned];
  logic            [1:0] write_resp_of        [longint unsigned];

  // measurements
  longint unsigned       cycle = 0;
  longint unsigned       r_beats = 0;
  longint unsigned       w_beats = 0;
  longint unsigned       first_ar_cycle = 0;
  longint unsigned       first_aw_cycle = 0;
  longint unsigned       last_w_cycle = 0;
  longint unsigned       first_r_cycle = 0;
  longint unsigned       last_r_cycle = 0;
  int unsigned           reads_out = 0;
  int unsigned           writes_out = 0;
  int unsigned           max_reads_out = 0;
  int unsigned           max_writes_out = 0;
  int unsigned           errors = 0;

  // contents: unwritten bytes follow a pattern of their address
  line_t                 wmem                 [longint unsigned];
  keep_t                 wmask                [longint unsigned];
  keep_t                 allowed              [longint unsigned];
  longint unsigned       rtime                [longint unsigned];

  burst_t                reads                [$];
  burst_t                aws                  [$];
  burst_t                bq                   [$];
  wbeat_t                wq                   [$];
  bit                    read_id_busy         [int unsigned];
  bit                    write_id_busy        [int unsigned];
  int                    cur_read = -1;

  function automatic logic [7:0] pattern(longint unsigned a);
    logic [31:0] h;
    h = 32'(a) ^ 32'(a >> 32) ^ 32'h5bd1e995;
    h = h * 32'h9e3779b1;
    return h[31:24] ^ h[11:4];
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned a);
    longint unsigned line;
    int unsigned     b;
    line = a >> 7;
    b = int'(a & 127);
    if (wmask.exists(line) && wmask[line][b]) begin
      return wmem[line][b*8+:8];
    end
    return pattern(a);
  endfunction

  function automatic line_t line_data(longint unsigned line);
    line_t d;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      d[i*8+:8] = read_byte(line * LINE_BYTES + i);
    end
    return d;
  endfunction

  // the test names the bytes a write may touch
  function automatic void allow(longint unsigned addr, longint unsigned bytes);
    for (longint unsigned a = addr; a < addr + bytes; a++) begin
      if (!allowed.exists(a >> 7)) begin
        allowed[a>>7] = '0;
      end
      allowed[a>>7][a&127] = 1'b1;
    end
  endfunction

  // any accepted write burst without its response that touches [lo, hi)
  function automatic bit write_pending(longint unsigned lo, longint unsigned hi);
    foreach (aws[i]) begin
      if (aws[i].addr < hi && aws[i].addr + (aws[i].len + 1) * LINE_BYTES > lo) return 1'b1;
    end
    foreach (bq[i]) begin
      if (bq[i].addr < hi && bq[i].addr + (bq[i].len + 1) * LINE_BYTES > lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("host memory: %s", what);
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int unsigned len,
                                      logic [2:0] size, logic [1:0] burst);
    if (size != 3'd7) fail($sformatf("%s size %0d", kind, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", kind, burst));
    if (len + 1 > AXI_MAX_BEATS) fail($sformatf("%s of %0d beats", kind, len + 1));
    if ((addr & 127) != 0) fail($sformatf("%s address %h not line aligned", kind, addr));
    if ((addr & 4095) + (len + 1) * LINE_BYTES > 4096) begin
      fail($sformatf("%s at %h of %0d beats crosses 4 KiB", kind, addr, len + 1));
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_rresp   <= 2'b00;
      m_axi_bresp   <= 2'b00;
    end else begin
      // read address
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        check_burst("AR", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst);
        if (read_id_busy.exists(m_axi_arid)) fail($sformatf("AR reuses busy ID %0d", m_axi_arid));
        read_id_busy[m_axi_arid] = 1'b1;
        if (first_ar_cycle == 0) first_ar_cycle = cycle;
        b.id   = m_axi_arid;
        b.addr = m_axi_araddr;
        b.len  = m_axi_arlen;
        b.beat = 0;
        b.due  = cycle + read_latency + ((read_jitter != 0) ? $urandom_range(0, read_jitter) : 0);
        reads.push_back(b);
        reads_out++;
        if (reads_out > AXI_MAX_READS) fail($sformatf("%0d reads outstanding", reads_out));
        if (reads_out > max_reads_out) max_reads_out = reads_out;
      end

      // read data
      if (m_axi_rvalid && m_axi_rready) begin
        r_beats++;
        if (first_r_cycle == 0) first_r_cycle = cycle;
        last_r_cycle = cycle;
        rtime[(reads[cur_read].addr>>7)+reads[cur_read].beat] = cycle;
        reads[cur_read].beat++;
        if (reads[cur_read].beat > reads[cur_read].len) begin
          read_id_busy.delete(reads[cur_read].id);
          reads.delete(cur_read);
          reads_out--;
          cur_read = -1;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (cur_read < 0 || r_interleave) begin
          automatic int due[$];
          foreach (reads[i]) begin
            if (reads[i].due <= cycle) due.push_back(i);
          end
          cur_read = (due.size() != 0) ? due[$urandom_range(0, due.size()-1)] : -1;
        end
        if (cur_read >= 0 && ($urandom_range(1, 100) <= r_valid_pct)) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= AXI_ID_W'(reads[cur_read].id);
          m_axi_rdata <= line_data((reads[cur_read].addr >> 7) + reads[cur_read].beat);
          m_axi_rresp <= read_resp_of.exists(
              (reads[cur_read].addr >> 7) + reads[cur_read].beat
          ) ? read_resp_of[(reads[cur_read].addr>>7)+reads[cur_read].beat] : 2'b00;
          m_axi_rlast <= (reads[cur_read].beat == reads[cur_read].len);
        end else begin
          m_axi_rvalid <= 1'b0;
          if (r_interleave) cur_read = -1;
        end
      end

      // write address and data, W may come ahead of its AW
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        check_burst("AW", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst);
        if (first_aw_cycle == 0) first_aw_cycle = cycle;
        // completion entries share the last ID, every other burst has its own
        if (write_id_busy.exists(m_axi_awid) && m_axi_awid != AXI_ID_W'(AXI_MAX_WRITES - 1))
          fail($sformatf("AW reuses busy ID %0d", m_axi_awid));
        write_id_busy[m_axi_awid] = 1'b1;
        b.id = m_axi_awid;
        b.addr = m_axi_awaddr;
        b.len = m_axi_awlen;
        b.beat = 0;
        b.due = 0;
        b.resp = 2'b00;
        for (longint unsigned l = b.addr >> 7; l <= (b.addr >> 7) + b.len; l++) begin
          if (write_resp_of.exists(l) && b.resp == 2'b00) b.resp = write_resp_of[l];
        end
        aws.push_back(b);
        writes_out++;
        if (writes_out > AXI_MAX_WRITES) fail($sformatf("%0d writes outstanding", writes_out));
        if (writes_out > max_writes_out) max_writes_out = writes_out;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        wbeat_t w;
        w.strb = m_axi_wstrb;
        w.data = m_axi_wdata;
        w.last = m_axi_wlast;
        wq.push_back(w);
        w_beats++;
        last_w_cycle = cycle;
      end
      while (aws.size() != 0 && wq.size() != 0) begin
        longint unsigned line;
        wbeat_t w;
        w = wq.pop_front();
        line = (aws[0].addr >> 7) + aws[0].beat;
        if (w.last != (aws[0].beat == aws[0].len)) begin
          fail($sformatf("WLAST %0d on beat %0d of %0d", w.last, aws[0].beat, aws[0].len + 1));
        end
        if (check_strobes) begin
          keep_t ok;
          ok = allowed.exists(line) ? allowed[line] : '0;
          if ((w.strb & ~ok) != '0) begin
            fail($sformatf("strobes %h outside the requested bytes %h at line %h", w.strb, ok, line
                 ));
          end
        end
        if (!wmask.exists(line)) begin
          wmask[line] = '0;
          wmem[line]  = '0;
        end
        for (int unsigned i = 0; i < LINE_BYTES; i++) begin
          if (w.strb[i]) wmem[line][i*8+:8] = w.data[i*8+:8];
        end
        wmask[line] = wmask[line] | w.strb;
        aws[0].beat++;
        if (aws[0].beat > aws[0].len) begin
          burst_t b;
          b = aws.pop_front();
          b.due = cycle + write_latency +
              ((write_jitter != 0) ? $urandom_range(0, write_jitter) : 0);
          bq.push_back(b);
        end
      end

      // write responses in any order between IDs, in order within one
      if (m_axi_bvalid && m_axi_bready) begin
        bit others;
        others = 1'b0;
        foreach (bq[i]) begin
          if (bq[i].id == m_axi_bid) begin
            bq.delete(i);
            break;
          end
        end
        foreach (bq[i]) if (bq[i].id == m_axi_bid) others = 1'b1;
        foreach (aws[i]) if (aws[i].id == m_axi_bid) others = 1'b1;
        if (!others) write_id_busy.delete(m_axi_bid);
        writes_out--;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        automatic int due [$];
        automatic bit seen[int unsigned];
        foreach (bq[i]) begin
          if (bq[i].due <= cycle && !seen.exists(bq[i].id)) due.push_back(i);
          seen[bq[i].id] = 1'b1;
        end
        if (due.size() != 0 && ($urandom_range(1, 100) <= b_valid_pct)) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(bq[pick].id);
          m_axi_bresp  <= bq[pick].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      m_axi_arready <= ($urandom_range(1, 100) <= ar_ready_pct);
      m_axi_awready <= ($urandom_range(1, 100) <= aw_ready_pct);
      m_axi_wready  <= ($urandom_range(1, 100) <= w_ready_pct);
    end
  end

endmodule
