// Write-back narrowing wrapper test against the reference model over DPI
module tb_dma_fp8_wb;
  import erm_pkg::*;

  import "DPI-C" function int unsigned erm_fp8_widen(
    input int unsigned dtype,
    input int unsigned bits
  );
  import "DPI-C" function int unsigned erm_fp8_narrow(
    input int unsigned dtype,
    input int unsigned bits
  );

  localparam int unsigned QUARTERS = 4;
  localparam int unsigned STALL_CYCLES = 5000;
  localparam int unsigned LANES = DATA_W / 32;
  localparam int unsigned QUARTER_BYTES = LINE_BYTES / QUARTERS;
  localparam int unsigned RANDOM_REQUESTS = 1200;
  localparam int unsigned STEADY_REQUESTS = 40;
  localparam int unsigned LARGEST_REQUEST = 128;

  typedef struct {
    dtype_e      dtype;
    int unsigned lines;
    int unsigned phase;
  } request_t;

  // quarters is 0 for a line that passes unchanged
  typedef struct {
    line_t       data;
    int unsigned quarters;
    logic        last;
    int unsigned request;
  } expected_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   buf_fp8_valid;
  logic   fp8_buf_ready;
  line_t  buf_fp8_data;
  logic   buf_fp8_last;
  dtype_e buf_fp8_dtype;
  logic   plan_pop;
  logic   pop_late;
  logic   pop_at_once;
  logic   fp8_realign_valid;
  logic   realign_fp8_ready;
  line_t  fp8_realign_data;
  logic   fp8_realign_last;

  always #1 clk = ~clk;

  // The realigner pops a plan as it takes the plan's last line, or some cycles later.
  assign plan_pop = pop_late ||
      (pop_at_once && fp8_realign_valid && realign_fp8_ready && fp8_realign_last);

  erm_dma_fp8_wb u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .buf_fp8_valid    (buf_fp8_valid),
      .fp8_buf_ready    (fp8_buf_ready),
      .buf_fp8_data     (buf_fp8_data),
      .buf_fp8_last     (buf_fp8_last),
      .buf_fp8_dtype    (buf_fp8_dtype),
      .plan_pop         (plan_pop),
      .fp8_realign_valid(fp8_realign_valid),
      .realign_fp8_ready(realign_fp8_ready),
      .fp8_realign_data (fp8_realign_data),
      .fp8_realign_last (fp8_realign_last)
  );

  request_t    requests           [$];
  expected_t   waiting            [$];
  int unsigned plan_head = 0;
  int unsigned drive_request = 0;
  int unsigned drive_line = 0;
  int unsigned offer_request = 0;
  logic        offer_last;
  logic        junk_last;
  int unsigned in_request = 0;
  int unsigned in_line = 0;
  int unsigned pop_delay = 0;
  logic        plan_closed = 1'b0;
  logic        pop_planned = 1'b0;
  line_t       open_line;
  int unsigned errors = 0;
  int unsigned lines_in = 0;
  int unsigned lines_out = 0;
  int unsigned fp8_requests = 0;
  int unsigned partial_lines = 0;
  int unsigned codes_seen         [2] [256];
  int unsigned steady_lines = 0;
  longint      steady_cycles = 0;
  longint      request_first = 0;
  longint      cycle = 0;
  longint      last_progress = 0;
  logic        held_valid = 1'b0;
  line_t       held_data;
  logic        held_last;
  logic        popped = 1'b0;
  int unsigned withdrawn = 0;

  `include "tb_fp8_phases.svh"

  // FP32 values around the FP8 ranges: any bits, moderate values, and FP8 values and the
  // midpoints above them with small offsets
  function automatic logic [31:0] random_value(dtype_e dtype);
    int unsigned code = $urandom_range(0, 255);
    logic [31:0] low = erm_fp8_widen(dtype, code);
    logic [31:0] high = erm_fp8_widen(dtype, code + 1);
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom;
      1: return {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
      2: return low + 32'($urandom_range(0, 2)) - 32'd1;
      default: return ((low + high) >> 1) + 32'($urandom_range(0, 2)) - 32'd1;
    endcase
  endfunction

  task automatic build_requests();
    request_t item;
    for (int index = 0; index < STEADY_REQUESTS; index++) begin
      item.dtype = random_dtype(75);
      item.lines = $urandom_range(1, 48);
      item.phase = 0;
      requests.push_back(item);
    end
    for (int index = 0; index < RANDOM_REQUESTS; index++) begin
      item.dtype = random_dtype(70);
      item.lines = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 40);
      if ($urandom_range(0, 49) == 0) item.lines = LARGEST_REQUEST;
      item.phase = $urandom_range(1, 3);
      requests.push_back(item);
    end
  endtask

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("tb_dma_fp8_wb: %s", text);
  endtask

  always @(posedge clk) begin
    int unsigned phase;

    cycle <= cycle + 1;
    if (!rst_n) begin
      buf_fp8_valid     <= 1'b0;
      realign_fp8_ready <= 1'b0;
      pop_late          <= 1'b0;
      pop_at_once       <= 1'b0;
    end else begin

      // FP32 lines in
      if (buf_fp8_valid && fp8_buf_ready) begin
        automatic request_t item = requests[in_request];
        automatic logic last = in_line == item.lines - 1;
        automatic int unsigned quarter = in_line % QUARTERS;
        lines_in++;
        if (in_request != plan_head) begin
          fail($sformatf(
               "line of request %0d taken before the plan of request %0d was popped",
               in_request,
               plan_head
               ));
        end
        if (is_fp8(item.dtype)) begin
          if (quarter == 0) open_line = '0;
          for (int lane = 0; lane < LANES; lane++) begin
            automatic int unsigned code = erm_fp8_narrow(item.dtype, buf_fp8_data[lane*32+:32]);
            open_line[(quarter*LANES+lane)*8+:8] = 8'(code);
            codes_seen[item.dtype==DT_FP8_E5M2][code&'hFF]++;
          end
          if (last || quarter == QUARTERS - 1) begin
            expected_t entry;
            entry.data = open_line;
            entry.quarters = quarter + 1;
            entry.last = last;
            entry.request = in_request;
            waiting.push_back(entry);
            if (quarter != QUARTERS - 1) partial_lines++;
          end
        end else begin
          expected_t entry;
          entry.data = buf_fp8_data;
          entry.quarters = 0;
          entry.last = last;
          entry.request = in_request;
          waiting.push_back(entry);
        end
        if (item.phase == 0) begin
          if (in_line == 0) request_first = cycle;
          if (last) begin
            steady_lines += item.lines;
            steady_cycles += cycle - request_first + 1;
          end
        end
        in_line++;
        if (last) begin
          in_request++;
          in_line = 0;
        end
      end

      // Handshake rule on the realigner side. A held pass-through line may be taken into the
      // narrowing unit once the plan ahead of it is popped, because its format then shows.
      if (held_valid && !popped &&
          (!fp8_realign_valid || {fp8_realign_data, fp8_realign_last} !== {held_data, held_last}))
      begin
        fail("realigner line withdrawn or changed before it was taken");
      end
      if (held_valid && popped && !fp8_realign_valid) withdrawn++;
      held_valid = fp8_realign_valid && !realign_fp8_ready;
      held_data  = fp8_realign_data;
      held_last  = fp8_realign_last;
      popped     = plan_pop;

      // lines out
      if (fp8_realign_valid && realign_fp8_ready) begin
        lines_out++;
        if (waiting.size() == 0) begin
          fail("realigner line with none expected");
        end else begin
          automatic expected_t entry = waiting.pop_front();
          automatic int unsigned bytes = entry.quarters * QUARTER_BYTES;
          automatic logic same = fp8_realign_last === entry.last;
          if (entry.quarters == 0) same &= fp8_realign_data === entry.data;
          for (int index = 0; index < int'(bytes); index++) begin
            if (fp8_realign_data[index*8+:8] !== entry.data[index*8+:8]) begin
              if (same) begin
                fail($sformatf(
                     "request %0d (%s) byte %0d: %h, expected %h",
                     entry.request,
                     requests[entry.request].dtype.name(),
                     index,
                     fp8_realign_data[index*8+:8],
                     entry.data[index*8+:8]
                     ));
              end
              same = 1'b0;
            end
          end
          if (!same) begin
            fail($sformatf(
                 "request %0d (%s): last %0b, expected %0b",
                 entry.request,
                 requests[entry.request].dtype.name(),
                 fp8_realign_last,
                 entry.last
                 ));
          end
          if (entry.last) plan_closed = 1'b1;
        end
      end

      // stall watchdog
      if (buf_fp8_valid && fp8_buf_ready || fp8_realign_valid && realign_fp8_ready)
        last_progress = cycle;
      if (cycle - last_progress > STALL_CYCLES) begin
        fail($sformatf("no line moved for %0d cycles", STALL_CYCLES));
        $display("TEST tb_dma_fp8_wb FAIL (stalled)");
        $finish;
      end

      // plans
      if (plan_pop) begin
        if (!plan_closed) fail($sformatf("plan %0d popped before its last line", plan_head));
        plan_head++;
        plan_closed = 1'b0;
        pop_planned = 1'b0;
      end
      if (plan_closed && !pop_planned) begin
        pop_delay   = $urandom_range(0, 3);
        pop_planned = 1'b1;
      end else if (pop_planned && pop_delay != 0) begin
        pop_delay--;
      end
      pop_late <= pop_planned && pop_delay == 0;
      phase = requests[(plan_head<requests.size())?plan_head : requests.size()-1].phase;
      pop_at_once <= phase == 0 || $urandom_range(0, 1);

      // Return buffer. The format comes from the plan at the head, so a line of a later
      // request shows that plan's format and an arbitrary last flag until the plan pops.
      if (!buf_fp8_valid || fp8_buf_ready) begin
        phase = requests[(drive_request<requests.size())?drive_request : requests.size()-1].phase;
        if (drive_request < requests.size() && (drive_line != 0 || $urandom_range(
                0, 99
            ) >= gap_percent(
                phase
            ))) begin
          for (int lane = 0; lane < LANES; lane++) begin
            buf_fp8_data[lane*32+:32] <= random_value(requests[drive_request].dtype);
          end
          buf_fp8_valid <= 1'b1;
          offer_request = drive_request;
          offer_last = drive_line == requests[drive_request].lines - 1;
          junk_last = 1'($urandom);
          drive_line++;
          if (offer_last) begin
            drive_request++;
            drive_line = 0;
          end
        end else begin
          buf_fp8_valid <= 1'b0;
        end
      end
      buf_fp8_dtype <= requests[(plan_head<requests.size())?plan_head : requests.size()-1].dtype;
      buf_fp8_last  <= (offer_request == plan_head) ? offer_last : junk_last;

      // realigner
      phase = requests[(plan_head<requests.size())?plan_head : requests.size()-1].phase;
      realign_fp8_ready <= !plan_closed && $urandom_range(0, 99) >= stall_percent(phase);
    end
  end

  initial begin
    build_requests();
    foreach (requests[index]) begin
      if (is_fp8(requests[index].dtype)) fp8_requests++;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (plan_head == requests.size());
    repeat (8) @(posedge clk);

    // every code that narrowing can give: all but E5M2's other NaN payloads
    for (int kind = 0; kind < 2; kind++) begin
      for (int code = 0; code < 256; code++) begin
        automatic bit other_nan = kind == 1 && (code & 'h7F) > 'h7C && (code & 'h7F) != 'h7E;
        if (!other_nan && codes_seen[kind][code] == 0) begin
          fail($sformatf("FP8 code %h of type %0d never produced", code, kind));
        end
      end
    end
    if (partial_lines < 100) fail($sformatf("only %0d short destination lines", partial_lines));
    if (waiting.size() != 0) fail($sformatf("%0d lines never came out", waiting.size()));

    // streaming: one FP32 line taken every cycle inside each request
    if (steady_lines == 0 || steady_cycles != steady_lines) begin
      fail($sformatf("%0d streaming FP32 lines took %0d cycles", steady_lines, steady_cycles));
    end
    $display(
        "tb_dma_fp8_wb: %0d requests (%0d FP8), %0d lines in, %0d beats checked (%0d short destination lines), %0d streaming lines in %0d cycles",
        requests.size(), fp8_requests, lines_in, lines_out, partial_lines, steady_lines,
        steady_cycles);
    $display("tb_dma_fp8_wb: %0d lines offered to the realigner withdrawn at a plan pop",
             withdrawn);
    if (lines_out == 0) fail("no beat checked");
    if (errors == 0) $display("TEST tb_dma_fp8_wb PASS");
    else $display("TEST tb_dma_fp8_wb FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #8000000;
    $display("TEST tb_dma_fp8_wb FAIL (timeout)");
    $finish;
  end

endmodule
