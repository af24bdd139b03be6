// Testbench classes of the engine's top-level environment

// The classes read only what each test needs, and other classes set their members.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
// Constructor arguments take their members' names on purpose.
/* verilator lint_off VARHIDDEN */
// Enum fields and narrow header fields widen into int arguments of the model and the tests.
/* verilator lint_off WIDTHEXPAND */
// Each include file is named after its main class and holds its helper classes too.
/* verilator lint_off DECLFILENAME */
package tb_pkg;
  import erm_pkg::*;

  // reference model
  import "DPI-C" function chandle erm_dpi_engine_new(input int ai_build);
  import "DPI-C" function void erm_dpi_engine_reset(input chandle engine);
  import "DPI-C" function int erm_dpi_shadow(
    input chandle engine,
    input int comm,
    input int nranks,
    input int rank,
    input int chunk_code,
    input int window,
    input int hd_threshold,
    input int quota,
    input bit [207:0] handles
  );
  import "DPI-C" function void erm_dpi_destroy(
    input chandle engine,
    input int comm
  );
  import "DPI-C" function int erm_dpi_command(
    input chandle engine,
    input bit [511:0] cmd,
    output bit [127:0] cpl
  );
  import "DPI-C" function int erm_dpi_comm_gen(
    input chandle engine,
    input int comm
  );
  import "DPI-C" function int erm_dpi_comm_creations(
    input chandle engine,
    input int comm
  );
  import "DPI-C" function int erm_dpi_pool_blocks(input int payload_bytes);
  import "DPI-C" function void erm_dpi_retry(
    input chandle engine,
    input bit [143:0] refused,
    output bit [143:0] retry
  );
  import "DPI-C" function chandle erm_dpi_command_coll(input chandle engine);
  import "DPI-C" function chandle erm_dpi_coll_new(
    input int nranks,
    input int chunk_bytes,
    input int window,
    input int hd_threshold,
    input int length,
    input int dtype,
    input int op,
    input int ftz,
    input int barrier,
    input int comm,
    input int gen,
    input int seq
  );
  import "DPI-C" function void erm_dpi_coll_set_key(
    input chandle coll,
    input int comm,
    input int gen,
    input int seq
  );
  import "DPI-C" function void erm_dpi_coll_free(input chandle coll);
  import "DPI-C" function int erm_dpi_coll_info(
    input chandle coll,
    input int field
  );
  import "DPI-C" function int erm_dpi_coll_pages(
    input chandle coll,
    input int rank
  );
  import "DPI-C" function void erm_dpi_coll_fill(
    input chandle coll,
    input int rank,
    input int seed,
    input int mode
  );
  import "DPI-C" function void erm_dpi_coll_put(
    input chandle coll,
    input int rank,
    input int offset,
    input bit [1023:0] line,
    input int bytes
  );
  import "DPI-C" function void erm_dpi_coll_input(
    input chandle coll,
    input int rank,
    input int offset,
    output bit [1023:0] line
  );
  import "DPI-C" function void erm_dpi_coll_run(input chandle coll);
  import "DPI-C" function void erm_dpi_coll_result(
    input chandle coll,
    input int offset,
    output bit [1023:0] line
  );
  import "DPI-C" function int erm_dpi_coll_plan(
    input chandle coll,
    input int rank
  );
  import "DPI-C" function void erm_dpi_plan_pkt(
    input chandle coll,
    input int index,
    output bit [143:0] hdr,
    output int outgoing,
    output int peer,
    output int slot,
    output int pair
  );
  import "DPI-C" function void erm_dpi_plan_payload(
    input chandle coll,
    input int index,
    input int offset,
    output bit [1023:0] line
  );
  import "DPI-C" function void erm_dpi_combine(
    input int dtype,
    input int op,
    input int ftz,
    input bit [1023:0] left,
    input bit [1023:0] right,
    output bit [1023:0] result
  );

  // FP8 sources
  import "DPI-C" function void erm_dpi_engine_set_build(
    input chandle engine,
    input int ai_build
  );
  import "DPI-C" function void erm_dpi_coll_set_narrow(
    input chandle coll,
    input int narrow
  );
  import "DPI-C" function int erm_dpi_coll_narrow_cases(input chandle coll);

  // host memory errors
  import "DPI-C" function int erm_dpi_host_err_clients(
    input int area,
    input int write
  );
  import "DPI-C" function void erm_dpi_host_error(
    input chandle engine,
    input int clients,
    input int index,
    input int write,
    input int decerr,
    input longint addr
  );
  import "DPI-C" function void erm_dpi_host_err_clear(input chandle engine);
  import "DPI-C" function void erm_dpi_ring_restart(
    input chandle engine,
    input int ring
  );
  import "DPI-C" function void erm_dpi_cq_disable(
    input chandle engine,
    input int cq
  );
  import "DPI-C" function int erm_dpi_cpl_dropped(
    input chandle engine,
    input int cq
  );
  import "DPI-C" function int erm_dpi_host_err_reg(
    input chandle engine,
    input int field
  );
  import "DPI-C" function int erm_dpi_host_err_match(
    input chandle engine,
    input int status
  );
  import "DPI-C" function int erm_dpi_abort_status(
    input int first,
    input int next
  );

  // coll info fields
  localparam int INFO_NRANKS = 0;
  localparam int INFO_LENGTH = 1;
  localparam int INFO_SEQ = 2;
  localparam int INFO_GEN = 3;
  localparam int INFO_CHUNKS = 4;
  localparam int INFO_PAGES = 5;
  localparam int INFO_HD = 6;
  localparam int INFO_CHUNK_BYTES = 7;
  localparam int INFO_DST_BYTES = 10;
  localparam int INFO_NARROW = 11;
  localparam int INFO_HD_CHUNKS = 12;

  // model command flags
  localparam int CMD_COLLECTIVE = 1;
  localparam int CMD_GEN_KNOWN = 2;

  localparam int MAX_ENGINES = 8;
  localparam int PEER_BASE = 16;

  // register addresses from the register header
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_STATUS = 16'h0008;
  localparam bit [15:0] REG_CONTROL = 16'h000C;
  localparam bit [15:0] REG_WATCHDOG_LIMIT = 16'h0010;
  localparam bit [15:0] REG_DRAIN_QUIET = 16'h0014;
  localparam bit [15:0] REG_RETRY_HOLDOFF = 16'h0018;
  localparam bit [15:0] REG_COMM_ID = 16'h0020;
  localparam bit [15:0] REG_COMM_CMD = 16'h0024;
  localparam bit [15:0] REG_COMM_STATUS = 16'h0028;
  localparam bit [15:0] REG_STAGE_NRANKS = 16'h0030;
  localparam bit [15:0] REG_STAGE_RANK = 16'h0034;
  localparam bit [15:0] REG_STAGE_CHUNK = 16'h0038;
  localparam bit [15:0] REG_STAGE_WINDOW = 16'h003C;
  localparam bit [15:0] REG_STAGE_HD_THRESH = 16'h0040;
  localparam bit [15:0] REG_STAGE_QUOTA = 16'h0044;
  localparam bit [15:0] REG_STAGE_HANDLE = 16'h0048;
  localparam bit [15:0] REG_CNT_SEL = 16'h0080;
  localparam bit [15:0] REG_CNT_DATA = 16'h0084;
  localparam bit [15:0] REG_SQ_BASE = 16'h1000;
  localparam bit [15:0] REG_CQ_BASE = 16'h2000;
  localparam bit [15:0] RING_STRIDE = 16'h0020;
  localparam bit [15:0] SQ_BASE_LO = 16'h00;
  localparam bit [15:0] SQ_BASE_HI = 16'h04;
  localparam bit [15:0] SQ_SIZE = 16'h08;
  localparam bit [15:0] SQ_WEIGHT = 16'h0C;
  localparam bit [15:0] SQ_CTRL = 16'h10;
  localparam bit [15:0] SQ_TAIL = 16'h14;
  localparam bit [15:0] SQ_HEAD = 16'h18;
  localparam bit [15:0] CQ_BASE_LO = 16'h00;
  localparam bit [15:0] CQ_BASE_HI = 16'h04;
  localparam bit [15:0] CQ_SIZE = 16'h08;
  localparam bit [15:0] CQ_MOD = 16'h0C;
  localparam bit [15:0] CQ_CTRL = 16'h10;
  localparam bit [15:0] CQ_HEAD = 16'h14;
  localparam bit [15:0] CQ_TAIL = 16'h18;

  localparam bit [31:0] STATUS_INIT_DONE = 32'h1;
  localparam bit [31:0] STATUS_IDLE = 32'h2;
  localparam bit [31:0] STATUS_QUIESCED = 32'h4;
  localparam bit [31:0] STATUS_COMM_BUSY = 32'h8;
  localparam bit [31:0] COMM_STATUS_BUSY = 32'h1;
  localparam bit [31:0] COMM_STATUS_ERROR = 32'h2;
  localparam bit [31:0] ID_VALUE = 32'h45524D01;

  // cycles since time 0, advanced by tb_top
  longint unsigned tb_cycle;

  `include "tb_report.svh"
  `include "tb_cfg.svh"
  `include "tb_packet.svh"
  `include "tb_cov.svh"
  `include "tb_host_mem.svh"
  `include "tb_axil_drv.svh"
  `include "tb_transport.svh"
  `include "tb_scoreboard.svh"
  `include "tb_sw.svh"
  `include "tb_peer.svh"
  `include "tb_env.svh"
  `include "tb_port_monitor.svh"
  `include "tb_tx_account.svh"
  `include "tb_tests_fp8.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_errors.svh"
  `include "tb_tests_destroy.svh"
  `include "tb_tests_dead_work.svh"
  `include "tb_tests_destroy_waits.svh"
  `include "tb_tests_early.svh"
  `include "tb_tests_hd.svh"
  `include "tb_tests_cq_burst.svh"
  `include "tb_tests_ports.svh"
  `include "tb_tests_match_life.svh"
  `include "tb_tests_rx_pressure.svh"
  `include "tb_tests_recreate_drain.svh"
  `include "tb_tests_rx_count.svh"
  `include "tb_tests_recreate_edges.svh"
  `include "tb_random.svh"
  `include "tb_tests.svh"

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
