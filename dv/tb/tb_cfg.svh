// Test settings, taken from plusargs
class tb_cfg;
  string test_name = "p2_one_beat";
  int unsigned seed = 1;
  int unsigned n_engines = 2;
  bit ai_build = 1'b0;
  int unsigned timeout_cycles = 400000;

  // host memory
  int unsigned read_latency = 400;
  int unsigned read_jitter = 32;
  int unsigned write_latency = 16;
  bit reorder = 1'b1;
  // reads answered in AR order, each after the latency and its own jitter
  bit in_order = 1'b0;
  bit interleave = 1'b1;
  // at most one AW accepted per this many cycles, 0 for no limit
  int unsigned aw_interval = 0;

  // transport
  int unsigned transport_latency = 100;

  // stall percentage on every ready and valid the testbench drives
  int unsigned stall = 0;

  // completion polling interval
  int unsigned poll_interval = 16;

  // A failing verdict raises $error unless this is cleared. The test runners clear it, so
  // that the exit code comes from the assertions and the simulator alone.
  bit verdict_error = 1'b1;

  // fault injection: the scoreboard sees the first result byte it checks inverted
  bit corrupt_result = 1'b0;

  function void load();
    int value;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", value)) seed = value;
    if ($value$plusargs("engines=%d", value)) n_engines = value;
    if ($value$plusargs("timeout=%d", value)) timeout_cycles = value;
    if ($value$plusargs("read_latency=%d", value)) read_latency = value;
    if ($value$plusargs("read_jitter=%d", value)) read_jitter = value;
    if ($value$plusargs("write_latency=%d", value)) write_latency = value;
    if ($value$plusargs("reorder=%d", value)) reorder = value[0];
    if ($value$plusargs("in_order=%d", value)) in_order = value[0];
    if ($value$plusargs("interleave=%d", value)) interleave = value[0];
    if ($value$plusargs("aw_interval=%d", value)) aw_interval = value;
    if ($value$plusargs("latency=%d", value)) transport_latency = value;
    if ($value$plusargs("stall=%d", value)) stall = value;
    if ($value$plusargs("poll=%d", value)) poll_interval = value;
    if ($value$plusargs("verdict_error=%d", value)) verdict_error = value[0];
    if ($value$plusargs("corrupt_result=%d", value)) corrupt_result = value[0];
    if (n_engines < 1) n_engines = 1;
    if (n_engines > MAX_ENGINES) n_engines = MAX_ENGINES;
  endfunction

  function bit stalled();
    return stall != 0 && $urandom_range(99) < stall;
  endfunction
endclass
