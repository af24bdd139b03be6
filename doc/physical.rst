Physical design
===============

The engine is built for ASAP7 at 400 MHz, with one clock ``clk`` for the core
and both interfaces. Synthesis maps every RAM over 4,096 bits to the
platform's fakeram macros, so the netlist that layout sees holds standard
cells and macros only. Neither step runs in CI. The tools behind each make
target, and their versions, are listed in ``tools/README.rst``.

Running
-------

``make synth`` synthesizes both builds against the slow-corner libraries, the
whole block first and then each unit alone as a top. The block keeps every
unit as its own module, so a unit that is still a stub, or whose outputs no
neighbour reads yet, shows no cells there. The results land in
``build/syn/<build>/<top>/`` and the tables in ``build/syn/summary.rst``.

``make pnr`` takes the units named in ``PNR_UNITS`` (every unit unless
given) from the build in ``PNR_BUILD`` (``hpc`` unless given). Each unit is
synthesized, placed and routed by OpenROAD-flow-scripts from
``syn/config.mk`` and ``syn/erm.sdc``, timed at both corners, and its routed
netlist is proved equal to its RTL. For example::

    make pnr PNR_UNITS="erm_pkt_rx erm_scratch"

The whole block is about 900,000 cells, far past the 40,000 at which a
single layout stays practical, so layout runs unit by unit from the one
configuration and constraint file. The tables land in
``build/pnr/<build>/summary.rst``. A unit passes when every signal net is
routed, the router reports no DRC violation, setup and hold slack are not
negative at either corner, and the equivalence check passes. ``make pnr``
fails otherwise, and also when a finished layout has no report of its slack
at each corner.

``make gate`` runs a build's whole-block netlist from ``make synth`` in the
simulator, on the kit's cell models without their timing and on the
fakeram simulation models (see Netlist tests below). ``GATE_BUILD`` picks
the build (``hpc`` unless given), and ``GATE_TEST`` the top-level test
(``p2_one_chunk`` unless given, none when empty)::

    make gate GATE_BUILD=ai GATE_TEST=

Memory mapping
--------------

``erm_ram_1p`` and ``erm_ram_1r1w`` pick the macro under ``ERM_MACROS``,
which only synthesis and layout define. Simulation and lint keep the
behavioural array. The wrapper takes the macro kind that covers the array
with the least area and tiles it in width and depth. Columns share the
address, and the upper address bits pick the row. The macros give read data
about 0.2 ns after the clock edge, so the row mux follows them
combinationally on a registered select and the read latency stays one cycle.
Unused columns of the last macro are written as zero and never read.

The one-port kinds are ``fakeram7_256x256``, ``fakeram_256x64`` and
``fakeram_512x8``, weighed by Liberty area plus 50 um2 per instance for halo
and pin escape. The two-port kinds are ``fakeregfile_64x64`` and
``fakeregfile_32x46``, with the write mask tied high. They are weighed by the
footprint of their abstract with the 2 um halo (396 um2 and 210 um2), because
the halo nearly doubles the small kind. A deep array then takes half as many
``fakeregfile_64x64`` macros, and only the 1,024-bit arrays of 8 and 16
words stay on ``fakeregfile_32x46``. ``fakeregfile_128x64`` is never used,
because the router cannot reach its pins cleanly (see Register-file pins).

The simulation models are ``rtl/common/erm_fakeram_*.sv``. A model gives X
as read data in every cycle after one without a read, so a caller that
counts on the last read data holding fails in simulation. The wrapper test
``dv/unit/ram`` runs both wrappers on the models against plain arrays at
every size below, and checks by instance name the kind that each picks.

.. list-table::
   :header-rows: 1
   :widths: 30 10 16 20 12 12

   * - Memory
     - Port
     - Words x bits
     - Macro
     - Tiles (columns x rows)
     - Macros
   * - scratch data (8 banks)
     - 1P
     - 256 x 1,024
     - fakeram7_256x256
     - 4 x 1
     - 32
   * - scratch page map
     - 1P
     - 16,384 x 8
     - fakeram_512x8
     - 1 x 32
     - 32
   * - read reorder buffer (2 banks)
     - 1P
     - 512 x 1,024
     - fakeram7_256x256
     - 4 x 2
     - 16
   * - unexpected pool (2 banks)
     - 1P
     - 256 x 1,024
     - fakeram7_256x256
     - 4 x 1
     - 8
   * - communicator entries (2 banks)
     - 1P
     - 1,024 x 281
     - fakeram_256x64
     - 5 x 4
     - 40
   * - per-communicator counters
     - 1P
     - 1,024 x 256
     - fakeram7_256x256
     - 1 x 4
     - 4
   * - posted receives
     - 1R1W
     - 2,048 x 182
     - fakeregfile_64x64
     - 3 x 32
     - 96
   * - released sends
     - 1R1W
     - 2,048 x 215
     - fakeregfile_64x64
     - 4 x 32
     - 128
   * - pair slots
     - 1R1W
     - 2,048 x 44
     - fakeregfile_64x64
     - 1 x 32
     - 32
   * - communicator state
     - 1R1W
     - 1,024 x 100
     - fakeregfile_64x64
     - 2 x 16
     - 32
   * - receive classification copy
     - 1R1W
     - 1,024 x 53
     - fakeregfile_64x64
     - 1 x 16
     - 16
   * - drain timers
     - 1R1W
     - 1,024 x 42
     - fakeregfile_64x64
     - 1 x 16
     - 16
   * - post queue
     - 1R1W
     - 256 x 102
     - fakeregfile_64x64
     - 2 x 4
     - 8
   * - write-back queue
     - 1R1W
     - 256 x 27
     - fakeregfile_64x64
     - 1 x 4
     - 4
   * - context snapshots
     - 1R1W
     - 64 x 485
     - fakeregfile_64x64
     - 8 x 1
     - 8
   * - command staging (2 banks)
     - 1R1W
     - 64 x 512
     - fakeregfile_64x64
     - 8 x 1
     - 16
   * - host write buffer
     - 1R1W
     - 64 x 1,152
     - fakeregfile_64x64
     - 18 x 1
     - 18
   * - combine store
     - 1R1W
     - 8 x 1,024
     - fakeregfile_32x46
     - 23 x 1
     - 23
   * - read response hold queue
     - 1R1W
     - 8 x 1,024
     - fakeregfile_32x46
     - 23 x 1
     - 23
   * - write-back line buffer
     - 1R1W
     - 16 x 1,024
     - fakeregfile_32x46
     - 23 x 1
     - 23

That is 575 macros when every unit is synthesized alone. In the whole block
six of the command staging macros go, because no unit reads the command bits
they hold. Every other array is 4,096 bits or less and stays in flops.

Constraints
-----------

``syn/erm.sdc`` serves the whole block and every unit, in picoseconds. Port
delays are budgets for the logic on the other side, whether that is another
unit or the NIC. They refer to ``clk_io``, a virtual copy of ``clk`` that
stands for the neighbours' flops. Those flops hang on the same clock tree, so
layout gives ``clk_io`` the tree's latency at every step after the
floorplan. Against an ideal edge, hold repair would pad every input path by
the depth of the tree.

=============================== =====================================
Constraint                      Value
=============================== =====================================
clock ``clk``                   2,500 ps (400 MHz)
clock uncertainty               50 ps setup, 10 ps hold
input delay, data inputs        600 ps max, 60 ps min, on ``clk_io``
output delay, all outputs       600 ps max, 0 ps min, on ``clk_io``
``erm_dma`` R-path macros       20 ps hold uncertainty at clock pins
input drive                     ``BUFx2_ASAP7_75t_R``
output load                     2 fF
=============================== =====================================

The block's ``rst_n`` is asynchronous and only clears the reset synchronizer,
whose two flops release the core reset on ``clk``. The one timing exception
is a false path from ``rst_n`` at the block's top. A unit's ``rst_n`` comes
from that synchronizer, so in unit runs it carries the delays of a data
input, and its release is timed at every flop.

Synthesis leaves the asynchronous reset pins untimed, because the core reset
is one unbuffered net until placement. Layout buffers it and times recovery
and removal at both corners.

Paths from input to output
~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit's path from an input port straight to an output port gets the
1,300 ps between the two port delays. Every unit synthesized alone reports
these paths in ``io_paths.txt`` beside its netlist. They are ready signals
that answer a valid or an address in the same cycle, operands on their way to
the ALU, selects from settled configuration, the reset of the register port,
and the pool's user events. Registering any of them would move a handshake or
a result by a cycle at the unit's ports, so they keep their budget, and the
constraint file says so.

One budget is moved. ``erm_comm_table`` writes the pool's user events
(``uxp_comm_user_*``) straight into a FIFO, which takes 375 ps in synthesis,
so those outputs of ``erm_uxp`` get an output delay of 450 ps instead of
600 ps. In ``erm_uxp`` they come from the pool's free pick and from a kill in
the same cycle.

The kill from the sequencer reached ``uxp_rx_beat_ready`` through a lookup
of the contexts already being killed, a decoder and a second 64-way lookup.
The steering logic now compares an incoming kill with the context of the
receive it carries, and the vector of contexts being killed takes an incoming
kill without first asking whether it repeats one, which adds nothing to that
vector. Both give the same value in every cycle. In synthesis of
``erm_uxp`` on the same tree before and after the changes, the worst path to
``uxp_rx_beat_ready`` now starts at ``regs_all_ctl`` with 518.4 ps of slack,
and the worst path from the kill to any output went from 103.7 ps to
373.2 ps (150 ps of that from the later due time of the user events). The
layout of ``erm_uxp`` with these changes is given under Layout.

The table gives the synthesis slack of the worst path of each pair, from
``make synth`` on the HPC build with wires estimated by fan-out. The rows of
``erm_coll_seq``, ``erm_comm_table`` and ``erm_uxp`` come from the tree
before the RAM retiling, and the others from the tree of the synthesis
tables under Results. Units that are
not listed (``erm_alu``, ``erm_counters``, ``erm_dma``, ``erm_sq_fetch``,
``erm_watchdog``) have no such path.

============== ============================ ================================= ==========
Unit           From                         To                                Slack
============== ============================ ================================= ==========
erm_coll_seq   ``cq_seq_ready``             ``seq_cq_cpl``, ``_valid``        131.9 ps
erm_coll_seq   ``scr_seq_free_pages``,      ``seq_comm_admit_valid``,         590.1 ps
               ``comm_all_destroy_comm``    ``seq_wd_start_valid``
erm_coll_seq   ``scr_seq_free_pages``       ``seq_sq_free_pages``             1,188.1 ps
erm_combine    ``uxp_cmb_beat``             ``cmb_alu_left``, ``_right``,     71.5 ps
                                            ``_tag``
erm_combine    ``scr_cmb_rd_data_valid``    ``cmb_scr_rd_valid``,             211.6 ps
                                            ``cmb_scr_rd_addr``
erm_comm_table ``seq_comm_admit_valid``     ``comm_regs_cmd_ready``,          678.3 ps
                                            ``comm_seq_*_ready``
erm_cq_writer  ``regs_cq_cfg``              ``cq_seq_ready``                  937.8 ps
erm_pkt_rx     ``cnt_rx_hold``              ``s_axis_rx_tready``              1,180.1 ps
erm_pkt_tx     ``uxp_tx_ctl_valid``,        ``tx_*_ctl_ready``,               794.8 ps
               ``dma_tx_beat_valid``,       ``tx_dma_beat_ready``,
               ``uxp_tx_send``              ``tx_uxp_send_ready``,
                                            ``tx_scr_rd_valid``
erm_regs       ``rst_n``                    ``s_axil_awready``, ``wready``,   1,035.9 ps
                                            ``arready``
erm_scratch    ``cmb_scr_rd_addr``          ``scr_*_rd_ready``                28.2 ps
erm_scratch    ``cmb_scr_wr_valid``,        ``scr_dma_wr_ready``,             1,094.7 ps
               ``seq_scr_free_valid``       ``scr_seq_alloc_ready``
erm_uxp        ``seq_uxp_kill_ctx``         ``uxp_comm_user_*``,              427.0 ps
                                            ``uxp_tx_send_valid``
erm_uxp        ``regs_all_ctl``             ``uxp_rx_beat_ready``,            561.3 ps
                                            ``uxp_seq_post_ready``
============== ============================ ================================= ==========

The table names the start of the worst path to each output. Other inputs
reach the same outputs, for example every ``*_ctl_valid`` of ``erm_pkt_tx``
and the read valids of ``erm_scratch``.

Three chains cross two units in one cycle, so the unit budgets do not bound
them, and only the whole-block synthesis times them end to end:

* ``uxp_cmb_beat`` or ``scr_cmb_rd_data_valid`` through ``erm_combine`` to
  ``cmb_scr_rd_valid`` and ``cmb_scr_rd_addr``, then through ``erm_scratch``
  to its read readies,
* ``regs_cq_cfg`` through ``erm_cq_writer`` to ``cq_seq_ready``, then through
  ``erm_coll_seq`` to ``seq_cq_cpl``,
* ``scr_seq_free_pages`` or ``comm_all_destroy_comm`` through
  ``erm_coll_seq`` to ``seq_comm_admit_valid``, then through
  ``erm_comm_table`` to
  ``comm_regs_cmd_ready`` and ``comm_seq_*_ready``.

Layout settings
~~~~~~~~~~~~~~~

Every unit is laid out with a 2 um halo around each macro, a core
utilization of 45% and hold repair aiming at zero slack.

In ``make pnr PNR_UNITS=erm_dma`` hold repair runs close to its buffer limit,
and most of that work is at the ports. ``clk_io`` takes one latency for both
corners, from the earliest clock pin at the fast corner to the latest at the
slow one (248 ps to 533 ps after the clock tree of ``erm_dma``). At the slow
corner an input's hold check therefore launches at 248 ps while the capturing
flop's clock comes at about 520 ps, and at the fast corner an output's check
captures at 533 ps. For example, after repair at the clock tree
``m_axi_rdata[288]`` to ``u_rd_resp.r_data_q1[288]`` still missed hold by
176.6 ps at the slow corner, and ``u_wr.u_w_reg.main_data_q[536]`` to
``m_axi_wdata[536]`` by 83.6 ps at the fast corner. The ports of ``erm_dma``
carry about 3,900 input and 4,600 output bits, most of them line data
(``m_axi_rdata``, ``scr_dma_rd_data``, ``cmb_dma_hostwr``, ``m_axi_wdata``,
``dma_scr_wr``, ``dma_tx_beat``) that meets a flop or a macro within a gate or
two, and each of these bits gets buffers for the false miss. The port minimum
delays are not the cause, and raising them would hide real misses at the fast
corner, so they stay. Giving ``clk_io`` its own latency at each corner would
remove the false miss at every unit's ports.

The reorder buffer's write data missed hold after routing by 5.7 ps at the
fast corner, from ``u_rd_resp`` ``w_data_q2[820]``. A hold margin of 20 ps for
the whole unit (``HOLD_SLACK_MARGIN``) was tried twice. Repair after the clock
tree reached its limit of 58,733 hold buffers with -177.5 ps left, at the same
ports, and repair after global routing ran out of the machine's memory. Next,
20 ps more hold uncertainty at the clock pins of every ``erm_dma`` macro
(10,464 endpoints missing hold before repair, -212.6 ps worst at the write
data of the write-back buffer, which ``scr_dma_rd_data`` writes directly)
stopped repair after the clock tree at its limit of 65,790 buffers, with
-176.6 ps left at ``m_axi_rdata``, and that run was stopped. The constraint
file now adds 10 ps of hold uncertainty only at the macros that the R path
writes, the reorder buffer and the hold queue. With that, repair after the
clock tree again stopped at its limit (65,218 buffers, -135.2 ps left at
``m_axi_rdata``), but repair after global routing cleared every hold miss with
7,319 more buffers, and the routed layout meets hold at both corners (see
Layout below).

Register-file pins
~~~~~~~~~~~~~~~~~~

The router's faults in ``erm_comm_table``, ``erm_coll_seq`` and ``erm_uxp``
come from the abstract of ``fakeregfile_128x64``. Its signal pins are 24 nm
squares on M4 at the macro's edge, and its power shapes on M4 start 48 nm
inside that edge, level with about a third of the pins. A wire or via that
reaches such a pin ends 24 nm or less from a power shape. The other kinds
keep their power shapes 96 nm inside the edge, and the ten units that use
only those kinds route with no fault.

We tried a wider halo first (8 um on the pin side, 4 um above and below, 35%
utilization) on ``erm_uxp``. After the second pass of detailed routing the
router still counted 11,722 faults. Of these, 8,719 were spacing faults on M4
within 0.1 um of a ``fakeregfile_128x64`` pin edge, spread over every
orientation of the macro and not only where two pin edges faced each other,
and 11,019 lay within 5 um of a macro. That run then ran out of memory on the
shared machine during the third pass, so it has no final count. The halo went
back to 2 um.

The two-port memories are therefore tiled from ``fakeregfile_64x64`` and
``fakeregfile_32x46`` alone (see Memory mapping). The wrapper keeps its ports
and its one-cycle read, so every cycle at every unit's ports stays the same.
The two-port macros of ``erm_uxp`` grow from 112 to 224, those of
``erm_comm_table`` from 32 to 64 and those of ``erm_coll_seq`` from 30 to 52,
with about 20,500 um2 more macro area in ``erm_uxp`` by the Liberty. The
floorplan settings did not change. ``erm_coll_seq``, ``erm_comm_table`` and
``erm_uxp`` then route with no DRC violation (see Layout).

Results
-------

Synthesis figures come from ``make synth`` against the slow corner (SS,
0.63 V, 100 C), on the tree with the DMA engine's hold queue behind the
two-port RAM wrapper and the two-port memories tiled from the smaller
register files. The estimated slack times the netlist as layout will see it,
with buffered nets and a clock tree. The ideal slack in
``build/syn/summary.rst`` takes wires by fan-out before any repair and is far
more pessimistic on nets of high fan-out, so it is only a pointer to paths.
The whole block needs about 7 GB of memory in synthesis, and ``make synth``
took 32 minutes for both builds on four threads. It fails when the block or
a unit alone misses the clock by the estimate.

=================================== ============ ============ ===============
Figure                              HPC build    AI build     Measured by
=================================== ============ ============ ===============
cells in the block                  1,006,590    999,852      ``make synth``
registers in the block              198,200      195,749      ``make synth``
macros in the block                 569          569          ``make synth``
area in the block (um2)             432,658      431,024      ``make synth``
estimated setup slack of the block  38.4 ps      42.8 ps      ``make synth``
layout of the whole block           not run      not run
top-level test on the netlist       pass         pass         ``make gate``
netlist reset from X                pass         pass         ``make gate``
=================================== ============ ============ ===============

The HPC block first missed the clock by 2.1 ps on four paths from the
sequencer's kill arbiter (``u_coll_seq/u_abort.u_kill_arb.mask_q[39]``) to
``u_uxp/u_pairs.done``. The path spent about 900 ps in the arbiter's pick
inside ``erm_coll_seq`` and the rest in the pair table of ``erm_uxp``, in the
same cycle, so neither unit alone showed it. The kill now leaves the
sequencer from a flop, and the HPC figures of the block and of
``erm_coll_seq`` in these tables come from ``make synth SYNTH_BUILDS=hpc
SYNTH_TOPS="erm_top erm_coll_seq"`` on that tree, where the block meets the
clock with 38.4 ps to spare. The AI figures and the other units' HPC figures
come from the full ``make synth`` run on the tree before that change. In the
AI build the worst path of the block ends at the same ``u_pairs.done`` flops,
from the sequencer's issue counters, with 42.8 ps to spare.

Each unit synthesized alone as a top gives the next table. Only the ALU,
the sequencer and the register block differ between the builds.

============== ========== ========== =========== ====== ============= =============
Unit           Cells HPC  Cells AI   Area (um2)  Macros Slack HPC     Slack AI
============== ========== ========== =========== ====== ============= =============
erm_alu        159,144    145,951    21,995      0      12.9 ps       3.8 ps
erm_coll_seq   149,889    146,489    33,241      52     10.7 ps       3.3 ps
erm_combine    32,898     32,898     6,536       23     34.8 ps       34.8 ps
erm_comm_table 24,727     24,727     45,981      104    32.4 ps       32.4 ps
erm_counters   11,093     11,093     12,495      4      208.1 ps      208.1 ps
erm_cq_writer  15,024     15,024     2,167       0      20.0 ps       20.0 ps
erm_dma        267,392    267,392    90,873      80     18.3 ps       18.3 ps
erm_pkt_rx     31,417     31,417     4,619       0      136.8 ps      136.8 ps
erm_pkt_tx     36,880     36,880     5,490       0      132.7 ps      132.7 ps
erm_regs       17,801     17,789     2,820       0      392.1 ps      537.6 ps
erm_scratch    32,095     32,095     98,127      64     43.4 ps       43.4 ps
erm_sq_fetch   16,378     16,378     5,871       16     19.3 ps       19.3 ps
erm_uxp        217,734    217,734    103,697     232    40.4 ps       40.4 ps
erm_watchdog   7,136      7,136      1,225       0      137.4 ps      137.4 ps
============== ========== ========== =========== ====== ============= =============

Every unit alone meets the clock by the estimate in both builds. Area and
macros are those of the HPC build, and the AI build's differ only in
``erm_alu`` (20,037 um2), ``erm_coll_seq`` (33,061 um2) and ``erm_regs``
(2,824 um2). The units alone hold 575 macros, six more than the block,
because the block drops the command staging macros whose bits no unit reads.

Netlist tests
~~~~~~~~~~~~~

``make gate`` runs a build's whole-block netlist in the simulator with the
kit's cell models, without their timing, and with the fakeram simulation
models in place of the macros. Every flop and memory word starts unknown.

The reset test (``dv/gate/tb_reset_x.sv``) holds ``rst_n`` low for four
cycles and lets it go with every input idle. From the cycle the engine
leaves reset, it checks every valid, ready and ``irq`` output for X in every
cycle, and the address, length, strobe, last, user and response fields
whenever their valid is high. After 400 cycles it reads ``STATUS`` over the
register port, expects ``INIT_DONE`` and checks 100 more cycles. The same
test runs on the RTL. A copy of it that never asserts ``rst_n`` fails on both,
with X on the first cycle it checks.

The top-level test ``p2_one_chunk`` then runs on the netlist with the
top-level testbench, two engine copies (``N_ENGINES`` set to 2) and the C
reference model. The netlist keeps no unit internals, so the netlist build
defines ``ERM_NETLIST``, which leaves out the testbench's reads of signals
inside the units. Those feed only the TX cycle accounting of the bandwidth
tests, which therefore cannot run on a netlist, and the log of a netlist run
says so. No check of ``p2_one_chunk`` depends on them.

The netlists are those of ``make synth`` in the table above. The HPC rows
were run again on the HPC netlist with the registered kill and gave the same
results. The AI rows come from the netlist before that change.

=========================== ======= ========== ================================= ==========
Test                        Build   Design     Result                            Wall time
=========================== ======= ========== ================================= ==========
reset from X                HPC     RTL        pass, 6,541 output checks         1 s
reset from X                HPC     netlist    pass, 6,541 output checks         25 s
``p2_one_chunk``            HPC     netlist    pass, 2,040 cycles, 2 packets,    1.5 min
                                               4 completions
reset from X                AI      RTL        pass, 6,541 output checks         1 s
reset from X                AI      netlist    pass, 6,541 output checks         18 s
``p2_one_chunk``            AI      netlist    pass, 2,040 cycles, 2 packets,    1.5 min
                                               4 completions
=========================== ======= ========== ================================= ==========

Layout
~~~~~~

Layout figures come from ``make pnr`` on the HPC build. Cells count the
standard cells after repair, without fillers. Setup and hold slack are the
worst at either corner, and the table after this one gives each corner.

=============== ======== ====== =========== ============ =========== ====== ============
Unit            Cells    Macros Die (um2)   Setup slack  Hold slack  DRC    Equivalence
=============== ======== ====== =========== ============ =========== ====== ============
erm_alu         189,626  0      50,662      184.2 ps     17.4 ps     0      proved
erm_combine     56,648   23     16,545      180.3 ps     8.0 ps      0      proved
erm_counters    14,912   4      29,490      777.0 ps     24.7 ps     0      proved
erm_cq_writer   19,765   0      5,387       564.9 ps     15.2 ps     0      proved
erm_dma         398,762  80     209,251     178.3 ps     2.5 ps      0      proved
erm_pkt_rx      44,496   0      11,091      845.8 ps     10.3 ps     0      proved
erm_pkt_tx      50,495   0      13,101      770.1 ps     13.1 ps     0      proved
erm_regs        30,595   0      6,915       762.2 ps     11.3 ps     0      proved
erm_scratch     104,975  64     225,016     122.5 ps     2.7 ps      0      proved
erm_sq_fetch    26,561   16     14,152      223.9 ps     19.0 ps     0      proved
erm_watchdog    8,461    0      3,155       1,053.3 ps   15.0 ps     0      proved
erm_comm_table  46,566   104    106,722     158.9 ps     11.9 ps     0      proved
erm_coll_seq    200,939  52     76,617      220.6 ps     14.0 ps     0      proved
erm_uxp         334,524  232    237,416     84.0 ps      12.3 ps     0      proved
=============== ======== ====== =========== ============ =========== ====== ============

Thirteen units pass, with every signal net routed. The ten units other than
``erm_dma``, ``erm_comm_table``, ``erm_coll_seq`` and ``erm_uxp`` pass. Their layouts come from
commit 627afdf, before the DMA engine's hold queue moved behind the RAM
wrapper and the two-port memories were retiled, so the packet builder and
scratch are those of that commit. Their worst slack at each corner is the
following, where WC is the slow corner (SS, 0.63 V, 100 C) and BC the fast
one (FF, 0.77 V, 0 C).

=============== ============ ============ =========== ===========
Unit            Setup WC     Setup BC     Hold WC     Hold BC
=============== ============ ============ =========== ===========
erm_alu         184.2 ps     917.8 ps     31.8 ps     17.4 ps
erm_combine     180.3 ps     676.8 ps     12.1 ps     8.0 ps
erm_counters    777.0 ps     1,482.8 ps   48.9 ps     24.7 ps
erm_cq_writer   564.9 ps     1,045.6 ps   37.3 ps     15.2 ps
erm_pkt_rx      845.8 ps     1,066.0 ps   18.4 ps     10.3 ps
erm_pkt_tx      770.1 ps     978.5 ps     19.3 ps     13.1 ps
erm_regs        762.2 ps     1,059.5 ps   34.0 ps     11.3 ps
erm_scratch     122.5 ps     574.4 ps     55.7 ps     2.7 ps
erm_sq_fetch    223.9 ps     960.8 ps     22.5 ps     19.0 ps
erm_watchdog    1,053.3 ps   1,387.3 ps   42.6 ps     15.0 ps 
=============== ============ ============ =========== ===========

The ten layouts took 42 minutes of synthesis, layout and equivalence on four
threads. Their corner figures were written by rerunning the flow's final
report step on the finished layouts with the corner report added, which left
the routed netlists unchanged.

The rows of ``erm_comm_table``, ``erm_coll_seq`` and ``erm_uxp`` come from
the tree with the two-port memories tiled from the smaller register files,
and the router left no DRC violation in any of them. The row of
``erm_coll_seq`` comes from ``make pnr PNR_UNITS=erm_coll_seq`` on the tree
with the sequencer's registered kill to the match pipeline (setup 220.6 ps at
the slow corner and 676.1 ps at the fast one, hold 45.4 ps and 14.0 ps).
Every signal net of every finished layout is routed, and every unit passes.

The row of ``erm_dma`` comes from ``make pnr PNR_UNITS=erm_dma`` on the tree
with its hold queue in a register file and the constraints under Layout
settings. It meets setup at the slow corner with 178.3 ps and hold at the
fast corner with 2.5 ps, from ``u_tx_path.u_out.main_data_q[139]`` to
``dma_tx_beat[139]``, and its routed netlist is proved equal to its RTL.

In ``erm_uxp`` the worst setup path now runs from ``u_pool.key_match_m1[63]``
to ``u_pairs.done[10]`` with 84.0 ps of slack at the slow corner. The path
from ``seq_uxp_kill_ctx`` to ``uxp_rx_beat_ready``, which missed by 50.6 ps
after global routing before the kill changes, now has 188.4 ps at the slow
corner and 613.1 ps at the fast one. Those two figures and the next come
from a timing report of that path on the routed layout of ``make pnr`` with
its extracted wires, which the target itself does not print. The kill also reaches ``u_pairs.done`` in the same cycle,
with 92.6 ps. After the clock tree that path missed by 1.9 ps and repair
after global routing recovered it, so it is the first place to look if
``erm_uxp`` grows.

On a first run, on a heavily shared machine, the equivalence checker used its
whole budget of 3,600 s on the routed netlist of ``erm_uxp`` and left 15,628
compare points undecided, most of them in the cones of
``uxp_comm_user_comm`` (about 41,000 gates over 5,981 inputs and registers
each). A second ``make pnr PNR_UNITS=erm_uxp`` on the tree with the
sequencer's registered kill, on three threads of a less loaded machine, gave
the same layout figures (84.0 ps and 595.9 ps of setup slack, 41.6 ps and
12.3 ps of hold slack at the slow and fast corners, no router fault) and the
proof ended equal after about 30 minutes of its budget.


On 8 threads ``erm_coll_seq``, ``erm_uxp`` and ``erm_dma`` took 21 minutes
of synthesis, layout and equivalence together, and the other eleven units
25 minutes. On four threads of a shared machine, with the smaller register
files, ``erm_coll_seq`` took 24 minutes, ``erm_comm_table`` 5 minutes and
``erm_uxp`` 38 minutes to the end of layout and then the whole hour of the
equivalence budget.
``make synth`` takes about 25 minutes for both builds. On three threads of
a shared machine, ``erm_uxp`` reached detailed routing after about 50 minutes,
and three layouts of 3 to 5 GB were stopped when the machine ran out of
memory.

``make pnr`` proves the routed netlist of every finished layout equal to its
RTL. In the table that is every unit but ``erm_uxp``, whose proof is not
decided.

AI build
^^^^^^^^

Only the ALU, the sequencer and the register block differ between the
builds, so only those are laid out from the AI build, with
``make pnr PNR_BUILD=ai``, on the tree of the synthesis tables under
Results (commit 566f6b5).

=============== ======== ====== =========== ============ ============ =========== =========== ====== ============
Unit            Cells    Macros Die (um2)   Setup WC     Setup BC     Hold WC     Hold BC     DRC    Equivalence
=============== ======== ====== =========== ============ ============ =========== =========== ====== ============
erm_alu         180,605  0      46,230      169.1 ps     898.7 ps     31.6 ps     21.9 ps     0      proved
erm_regs        30,772   0      6,925       778.4 ps     974.6 ps     39.8 ps     13.2 ps     0      proved
erm_coll_seq    205,570  52     76,209      157.8 ps     638.9 ps     46.3 ps     15.6 ps     0      proved
=============== ======== ====== =========== ============ ============ =========== =========== ====== ============

All three pass, with every signal net routed. The ALU and the register
block took 10 minutes together on four threads, and the sequencer 16
minutes. The sequencer is the first layout of a unit with two-port memories
since they were tiled from ``fakeregfile_64x64`` and ``fakeregfile_32x46``
alone, and its router reports no fault near them. It predates the
sequencer's registered kill.

Units changed after the layouts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The load write port, the early step-0 sends with per-pair release and the
dead-work rule for destroys changed ``erm_coll_seq``, ``erm_uxp``,
``erm_dma``, ``erm_scratch`` and ``erm_pkt_tx``, and touched ``erm_combine``
(a tag that passes through). Each of the five was synthesized alone on the
HPC build (``make synth SYNTH_BUILDS=hpc SYNTH_TOPS=unit``), and each meets the
clock by the estimate.

============ ======== ========== ====== ==================== ================
Unit         Cells    Area (um2) Macros Estimated slack      Ideal slack
============ ======== ========== ====== ==================== ================
erm_coll_seq 161,041  51,621     124    90.1 ps              −860.6 ps
erm_uxp      234,317  105,743    232    58.9 ps              −260.8 ps
erm_dma      278,717  92,296     80     26.4 ps              −508.5 ps
erm_scratch  47,398   100,182    64     142.8 ps             −817.3 ps
erm_pkt_tx   39,886   12,903     32     27.1 ps              −35.9 ps
============ ======== ========== ====== ==================== ================

The figures come from the tree before the last change to the packet
builder, which keeps an offered scratch read offered until it is taken (one
flop and an OR on the read valid). The worst path of ``erm_pkt_tx`` runs
inside its send queue and does not pass that valid.

The packet builder now holds a whole payload of 128 lines in a two-port RAM
(32 macros), and the sequencer's slot RAM carries a 3-bit count of finished
pairs per block. The worst estimated path of the sequencer runs from its event
register through the slot decode to the unit-start pending bits, and that of
the match pipeline from the kill input to the pair-done register. Neither the
whole block nor the AI build was synthesized again, and none of the changed
units was laid out again, so the layout table above describes the tree before
these changes. The whole-block synthesis was started and stopped to leave the
machine's memory to the test run.
