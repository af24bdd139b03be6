// Testbench self-test without an engine: host memory and transport against stand-ins, DPI model
// Stand-ins and checks read only what they need, and take their members' names as arguments.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off DECLFILENAME */
module tb_selftest;
  import erm_pkg::*;
  import tb_pkg::*;

  localparam int N_ENDPOINTS = 4;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  int senders_done = 0;

  tb_ctl_if ctl (.clk(clk));
  tb_axi_if u_axi (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  virtual tb_axis_if tx_vifs[N_ENDPOINTS];
  virtual tb_axis_if rx_vifs[N_ENDPOINTS];

  for (genvar e = 0; e < N_ENDPOINTS; e++) begin : g_endpoint
    tb_axis_if u_tx (
        .clk  (clk),
        .rst_n(ctl.rst_n)
    );
    tb_axis_if u_rx (
        .clk  (clk),
        .rst_n(ctl.rst_n)
    );
    initial begin
      tx_vifs[e] = u_tx;
      rx_vifs[e] = u_rx;
    end
  end

  // AXI master stand-in: random bursts, every read checked against its own copy of memory
  class tb_fake_master;
    virtual tb_axi_if vif;
    tb_host_mem mem;
    line_t shadow[longint unsigned];
    longint unsigned base;
    int unsigned reads_done;
    int unsigned writes_done;
    int unsigned out_of_order;
    int unsigned interleaved;
    int unsigned checked_beats;

    function new(virtual tb_axi_if vif, tb_host_mem mem, longint unsigned base);
      this.vif  = vif;
      this.mem  = mem;
      this.base = base;
    endfunction

    function line_t expected(longint unsigned index);
      if (shadow.exists(index)) return shadow[index];
      return mem.read_line(index);
    endfunction

    task write_burst(int id, longint unsigned index, int beats);
      vif.awid <= AXI_ID_W'(id);
      vif.awaddr <= index << 7;
      vif.awlen <= AXI_LEN_W'(beats - 1);
      vif.awsize <= 3'd7;
      vif.awburst <= 2'd1;
      vif.awvalid <= 1'b1;
      do @(posedge clk); while (!(vif.awvalid && vif.awready));
      vif.awvalid <= 1'b0;
      for (int beat = 0; beat < beats; beat++) begin
        line_t data;
        keep_t strobe;
        for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom;
        strobe = {$urandom, $urandom, $urandom, $urandom};
        if (beat == 0) strobe = '1;
        vif.wdata  <= data;
        vif.wstrb  <= strobe;
        vif.wlast  <= beat == beats - 1;
        vif.wvalid <= 1'b1;
        do @(posedge clk); while (!(vif.wvalid && vif.wready));
        shadow[index+beat] = (expected(index + beat) & ~tb_packet::keep_to_mask(strobe)) |
            (data & tb_packet::keep_to_mask(strobe));
      end
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b1;
      do @(posedge clk); while (!(vif.bvalid && vif.bready));
      if (int'(vif.bid) != id)
        tb_report::fail($sformatf("write response ID %0d for %0d", vif.bid, id));
      vif.bready <= 1'b0;
      writes_done++;
    endtask

    // many reads outstanding, each with its own ID, answered in any order
    task read_bursts(int count);
      longint unsigned addr_of[64];
      int beats_of[64];
      int beat_of[64];
      longint unsigned issue_cycle[64];
      int issued = 0;
      int finished = 0;
      int last_id = -1;
      int order[$];
      vif.rready <= 1'b1;
      fork
        begin
          for (int id = 0; id < count; id++) begin
            beats_of[id] = $urandom_range(1, 32);
            addr_of[id]  = (base >> 7) + longint'($urandom_range(0, 60)) * 32;
            beat_of[id]  = 0;
            vif.arid <= AXI_ID_W'(id);
            vif.araddr <= addr_of[id] << 7;
            vif.arlen <= AXI_LEN_W'(beats_of[id] - 1);
            vif.arsize <= 3'd7;
            vif.arburst <= 2'd1;
            vif.arvalid <= 1'b1;
            do @(posedge clk); while (!(vif.arvalid && vif.arready));
            issue_cycle[id] = tb_cycle;
            issued++;
            vif.arvalid <= 1'b0;
          end
        end
        begin
          while (finished < count) begin
            @(posedge clk);
            if (vif.rvalid && vif.rready) begin
              int id = int'(vif.rid);
              if (vif.rdata != expected(addr_of[id] + beat_of[id]))
                tb_report::fail($sformatf("read ID %0d beat %0d data differs", id, beat_of[id]));
              if (beat_of[id] == 0 && tb_cycle - issue_cycle[id] < 400)
                tb_report::fail(
                    $sformatf(
                    "read ID %0d answered after %0d cycles", id, tb_cycle - issue_cycle[id]));
              if (last_id >= 0 && last_id != id && beat_of[last_id] != 0 &&
                  beat_of[last_id] < beats_of[last_id])
                interleaved++;
              checked_beats++;
              if (vif.rlast != (beat_of[id] == beats_of[id] - 1))
                tb_report::fail($sformatf("RLAST wrong on ID %0d beat %0d", id, beat_of[id]));
              beat_of[id]++;
              last_id = id;
              if (beat_of[id] == beats_of[id]) begin
                order.push_back(id);
                finished++;
              end
            end
            vif.rready <= $urandom_range(3) != 0;
          end
        end
      join
      foreach (order[i]) if (i > 0 && order[i] < order[i-1]) out_of_order++;
      reads_done += count;
      vif.rready <= 1'b0;
    endtask
  endclass

  // Endpoint stand-in: sends numbered packets to the others and checks what it receives
  class tb_fake_endpoint;
    int self;
    int peers;
    virtual tb_axis_if tx;
    virtual tb_axis_if rx;
    int next_send[N_ENDPOINTS];
    int next_receive[N_ENDPOINTS];
    int unsigned received;

    function new(int self, int peers, virtual tb_axis_if tx, virtual tb_axis_if rx);
      this.self = self;
      this.peers = peers;
      this.tx = tx;
      this.rx = rx;
    endfunction

    static function line_t pattern(int src, int seq, int beat);
      return {32{8'(src), 8'(seq), 16'(beat)}};
    endfunction

    task send(int count);
      tx.tvalid <= 1'b0;
      repeat (count) begin
        int dst;
        int bytes = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 2000);
        erm_hdr_t hdr = '0;
        tb_packet pkt = new();
        do dst = $urandom_range(peers - 1); while (dst == self);
        hdr.pkt_type = PKT_DATA;
        hdr.seq = seq_t'(next_send[dst]);
        hdr.src_rank = rank_t'(self);
        hdr.payload_bytes = 32'(bytes);
        pkt.set_header(hdr);
        for (int offset = 0; offset < bytes; offset += LINE_BYTES)
        pkt.add_payload(pattern(self, next_send[dst], offset / LINE_BYTES),
                        (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
        next_send[dst]++;
        foreach (pkt.data[beat]) begin
          tx.tdata  <= pkt.data[beat];
          tx.tkeep  <= pkt.keep[beat];
          tx.tlast  <= beat == pkt.data.size() - 1;
          tx.tuser  <= make_handle(self, dst);
          tx.tvalid <= 1'b1;
          do @(posedge clk); while (!(tx.tvalid && tx.tready));
          tx.tvalid <= 1'b0;
          if ($urandom_range(4) == 0) @(posedge clk);
        end
      end
    endtask

    task receive();
      erm_hdr_t hdr;
      int beat = 0;
      int src = -1;
      forever begin
        @(posedge clk);
        if (rx.tvalid && rx.tready) begin
          if (beat == 0) begin
            hdr = rx.tdata[HDR_W-1:0];
            src = handle_other(rx.tuser, self);
            if (src < 0 || int'(hdr.src_rank) != src)
              tb_report::fail($sformatf(
                              "endpoint %0d: handle %04h from %0d", self, rx.tuser, hdr.src_rank));
            else if (int'(hdr.seq) != next_receive[src])
              tb_report::fail($sformatf(
                              "endpoint %0d: packet %0d from %0d, expected %0d",
                              self,
                              hdr.seq,
                              src,
                              next_receive[src]
                              ));
            else next_receive[src]++;
          end else if ((rx.tdata & tb_packet::keep_to_mask(
                  rx.tkeep
              )) != (pattern(
                  int'(hdr.src_rank), int'(hdr.seq), beat - 1
              ) & tb_packet::keep_to_mask(
                  rx.tkeep
              ))) begin
            tb_report::fail($sformatf(
                            "endpoint %0d: payload beat %0d of packet %0d from %0d",
                            self,
                            beat - 1,
                            hdr.seq,
                            hdr.src_rank
                            ));
          end
          beat++;
          if (rx.tlast) begin
            beat = 0;
            received++;
          end
        end
        rx.tready <= $urandom_range(3) != 0;
      end
    endtask
  endclass

  task automatic check_model();
    bit [1023:0] left, right, result, line;
    chandle coll;
    int count, outgoing, peer, slot, pair;
    bit [143:0] hdr_bits;
    erm_hdr_t hdr;

    left = '0;
    right = '0;
    left[31:0] = 32'h3F80_0000;
    right[31:0] = 32'h4000_0000;
    left[63:32] = 32'h7F80_0000;
    right[63:32] = 32'hFF80_0000;
    left[95:64] = 32'h0000_0001;
    right[95:64] = 32'h0000_0001;
    erm_dpi_combine(int'(DT_FP32), int'(OP_SUM), 0, left, right, result);
    if (result[31:0] != 32'h4040_0000 || result[63:32] != 32'h7FC0_0000 || result[95:64] != 32'h2)
      tb_report::fail($sformatf("model FP32 sum lanes %h", result[95:0]));
    erm_dpi_combine(int'(DT_FP32), int'(OP_SUM), 1, left, right, result);
    if (result[95:64] != 32'h0) tb_report::fail("model flush to zero");

    // p = 3: (1 + 2^24) + (-2^24) = 0 because the fold rounds first
    coll =
        erm_dpi_coll_new(3, 1024, 4, 32'h7FFF_FFFF, 4, int'(DT_FP32), int'(OP_SUM), 0, 0, 5, 6, 7);
    line = '0;
    line[31:0] = 32'h3F80_0000;
    erm_dpi_coll_put(coll, 0, 0, line, 4);
    line[31:0] = 32'h4B80_0000;
    erm_dpi_coll_put(coll, 1, 0, line, 4);
    line[31:0] = 32'hCB80_0000;
    erm_dpi_coll_put(coll, 2, 0, line, 4);
    erm_dpi_coll_run(coll);
    erm_dpi_coll_result(coll, 0, result);
    if (result[31:0] != 32'h0) tb_report::fail($sformatf("model p = 3 result %h", result[31:0]));
    count = erm_dpi_coll_plan(coll, 1);
    if (count != 2) tb_report::fail($sformatf("model plan of rank 1 has %0d packets", count));
    erm_dpi_plan_pkt(coll, 0, hdr_bits, outgoing, peer, slot, pair);
    hdr = hdr_bits;
    if (outgoing == 0 || peer != 0 || slot != 0 || hdr.step != STEP_FOLD || hdr.comm != 5 ||
        hdr.gen != 6 || hdr.seq != 7 || hdr.payload_bytes != 4 || hdr.src_rank != 1)
      tb_report::fail($sformatf("model fold packet %s", hdr_string(hdr)));
    erm_dpi_plan_payload(coll, 0, 0, line);
    if (line[31:0] != 32'h4B80_0000) tb_report::fail("model fold payload");
    erm_dpi_coll_free(coll);
  endtask

  initial begin
    tb_cfg cfg;
    tb_host_mem mem;
    tb_transport transport;
    tb_fake_master master;
    tb_fake_endpoint endpoints[N_ENDPOINTS];
    tb_region region;
    string name;

    cfg = new();
    cfg.load();
    cfg.n_engines = N_ENDPOINTS;
    cfg.stall = 20;
    ctl.rst_n = 1'b0;
    #1;
    mem = new(0, cfg);
    mem.vif = u_axi;
    transport = new(cfg);
    for (int e = 0; e < N_ENDPOINTS; e++) begin
      transport.tx_vif[e] = tx_vifs[e];
      transport.rx_vif[e] = rx_vifs[e];
      endpoints[e] = new(e, N_ENDPOINTS, tx_vifs[e], rx_vifs[e]);
    end
    master = new(u_axi, mem, 64'h0000_0123_4560_0000);
    u_axi.awvalid = 1'b0;
    u_axi.wvalid = 1'b0;
    u_axi.arvalid = 1'b0;
    u_axi.bready = 1'b0;
    u_axi.rready = 1'b0;
    region = mem.add_region(master.base, 64 * 4096, 1, 1'b0);
    fork
      mem.run();
      transport.run();
    join_none
    for (int e = 0; e < N_ENDPOINTS; e++) begin
      automatic int endpoint = e;
      fork
        endpoints[endpoint].receive();
      join_none
    end
    repeat (5) @(posedge clk);
    ctl.rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_model();

    // host memory
    repeat (40)
    master.write_burst($urandom_range(63), (master.base >> 7) + $urandom_range(0, 60) * 32,
                       $urandom_range(1, 32));
    master.read_bursts(32);
    master.read_bursts(32);
    if (master.out_of_order == 0) tb_report::fail("host memory never reordered reads");
    if (master.interleaved == 0) tb_report::fail("host memory never interleaved reads");
    if (region.acked_count == 0) tb_report::fail("no write response marked a byte");

    // the checkers must catch a burst across 4 KiB, so one error is expected here
    begin
      automatic int unsigned errors_before = tb_report::errors;
      master.write_burst(1, (master.base >> 7) + 30, 4);
      if (tb_report::errors != errors_before + 1) tb_report::fail("4 KiB crossing not reported");
      else begin
        tb_report::errors = errors_before;
        if (errors_before == 0) tb_report::first_reason = "";
      end
    end

    // transport
    for (int e = 0; e < N_ENDPOINTS; e++) begin
      automatic int endpoint = e;
      fork
        begin
          endpoints[endpoint].send(60);
          senders_done++;
        end
      join_none
    end
    while (senders_done < N_ENDPOINTS) @(posedge clk);
    repeat (2000) @(posedge clk);
    begin
      automatic int unsigned total = 0;
      foreach (endpoints[e]) total += endpoints[e].received;
      if (total != 60 * N_ENDPOINTS)
        tb_report::fail($sformatf("%0d of %0d packets delivered", total, 60 * N_ENDPOINTS));
    end

    name = "selftest";
    $display(
        "reads %0d, writes %0d, beats checked %0d, reordered %0d, interleaved %0d, packets %0d",
        master.reads_done, master.writes_done, master.checked_beats, master.out_of_order,
        master.interleaved, transport.packets_delivered);
    if (tb_report::errors == 0) $display("TEST %s PASS", name);
    else begin
      $display("TEST %s FAIL %s", name, tb_report::first_reason);
      $error("self-test failed with %0d errors", tb_report::errors);
    end
    $finish;
  end
endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
