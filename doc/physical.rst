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
``build/pnr/summary.rst``. A unit passes when every signal net is routed, the
router reports no DRC violation, setup and hold slack are not negative at
either corner, and the equivalence check passes. ``make pnr`` fails
otherwise.

``make gate`` runs the whole block's HPC netlist from ``make synth`` in the
simulator, on the kit's cell models without their timing and on the
fakeram simulation models (see Netlist tests below).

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
``fakeregfile_64x64`` macros, and only the 8- and 16-word line buffers stay on
``fakeregfile_32x46``. ``fakeregfile_128x64`` is never used, because the
router cannot reach its pins cleanly (see Register-file pins).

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
   * - write-back line buffer
     - 1R1W
     - 16 x 1,024
     - fakeregfile_32x46
     - 23 x 1
     - 23

That is 552 macros when every unit is synthesized alone. In the whole block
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
layout of ``erm_uxp`` with these changes has not been run to the end.

The table gives the synthesis slack of the worst path of each pair, from
``make synth`` on the HPC build with wires estimated by fan-out, on the
current tree for ``erm_coll_seq``, ``erm_cq_writer``, ``erm_pkt_tx``,
``erm_regs`` and ``erm_uxp`` and on the tree before the DMA engine's request drop for the
others. Units that are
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
erm_pkt_tx     ``seq_tx_ctl_valid``,        ``tx_*_ctl_ready``,               360.1 ps
               ``dma_tx_beat_valid``        ``tx_dma_beat_ready``,
                                            ``tx_scr_rd_valid``
erm_regs       ``rst_n``                    ``s_axil_awready``, ``wready``,   1,035.9 ps
                                            ``arready``
erm_scratch    ``cmb_scr_rd_addr``          ``scr_*_rd_ready``                47.5 ps
erm_scratch    ``cmb_scr_wr_valid``,        ``scr_dma_wr_ready``,             1,142.7 ps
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
utilization of 45% and hold repair aiming at zero slack. For the hold miss in
``erm_dma`` we tried a hold margin of 20 ps (``HOLD_SLACK_MARGIN``) twice.
Repair after the clock tree reached its limit of 58,733 hold buffers with
-177.5 ps left, mostly at the first flops behind ``m_axi_rdata`` and at the
write data of the host write buffer's macros. Repair after global routing
started from -211.3 ps at ``dma_scr_wr`` and had reached -80.7 ps when the
machine ran out of memory. The first attempt had also been stopped by the
machine's memory, in the clock tree step. Neither reached detailed routing,
so the margin was taken out again and the hold miss stands.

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

The way out is to tile the two-port memories from ``fakeregfile_64x64`` and
``fakeregfile_32x46`` alone. The wrapper keeps its ports and its one-cycle
read, but in the table under Memory mapping the three tables of ``erm_uxp``
grow from 128 macros to 288, those of ``erm_comm_table`` from 32 to 112 and
those of ``erm_coll_seq`` from 6 to 16, with about 21,000 um2 more macro area
in ``erm_uxp``. That change has not been made or laid out.

Results
-------

Synthesis figures come from ``make synth`` against the slow corner (SS,
0.63 V, 100 C). The estimated slack times the netlist as layout will see it,
with buffered nets and a clock tree. The ideal slack in
``build/syn/summary.rst`` takes wires by fan-out before any repair and is far
more pessimistic on nets of high fan-out, so it is only a pointer to paths.
The whole block needs about 7 GB of memory in synthesis.

=================================== ============ ============ ===============
Figure                              HPC build    AI build     Measured by
=================================== ============ ============ ===============
cells in the block                  947,084      not run      ``make synth``
registers in the block              187,811      not run      ``make synth``
macros in the block                 380          not run      ``make synth``
area in the block (um2)             391,879      not run      ``make synth``
estimated setup slack of the block  13.9 ps      not run      ``make synth``
layout of the whole block           not run      not run
top-level test on the netlist       see below    not run      ``make gate``
netlist reset from X                pass         not run      ``make gate``
=================================== ============ ============ ===============

The block figures come from the tree with both kill changes in ``erm_uxp``
but before the DMA engine's request drop and error reports. The worst path
by the estimate runs from the sequencer's context state through the kill to
``u_uxp/u_pairs.done``. Before the kill changes the block missed the clock by
2.0 ps (948,182 cells), on a path in the ALU's FP64 adder from
``small_aligned_q2`` to ``sum_q3``.

On the current tree synthesis of the block stops in both builds, and so does
synthesis of ``erm_dma`` alone. The DMA engine's hold queue in the read
response path (``u_rd_resp.u_hold``, an ``erm_fifo``) holds 8,448 bits, over
the 4,096 bits that an array may keep in flops, and it is not behind a RAM
wrapper. The AI build's block was last synthesized before today's changes.

Each unit synthesized alone as a top gives the next table. Only the ALU,
the sequencer and the register block differ between the builds. A star marks
a figure from the current tree. The others come from the tree before the
DMA engine's request drop, whose changes also reach the common package.

============== ========== ========== =========== ============= =============
Unit           Cells HPC  Cells AI   Area (um2)  Slack HPC     Slack AI
============== ========== ========== =========== ============= =============
erm_alu        159,144    145,951    21,995      12.9 ps       3.8 ps
erm_coll_seq   127,532 *  126,411    26,330 *    3.2 ps *      43.2 ps
erm_combine    32,898     32,898     6,536       34.8 ps       34.8 ps
erm_comm_table 23,980     23,980     39,999      12.0 ps       12.0 ps
erm_counters   11,093     11,093     12,495      208.1 ps      208.1 ps
erm_cq_writer  15,024 *   15,024 *   2,167 *     20.0 ps *     20.0 ps *
erm_dma        stops *    stops *
erm_pkt_rx     31,605     31,605     4,645       66.3 ps       66.3 ps
erm_pkt_tx     32,686 *   32,686 *   4,867 *     88.8 ps *     88.8 ps *
erm_regs       17,801 *   17,789 *   2,820 *     392.1 ps *    537.6 ps *
erm_scratch    32,082     32,082     98,128      32.0 ps       32.0 ps
erm_sq_fetch   15,787 *   15,787 *   5,812 *     1.1 ps *      1.1 ps *
erm_uxp        216,403 *  216,403 *  82,576 *    54.6 ps *     54.6 ps *
erm_watchdog   7,136      7,136      1,225       137.4 ps      137.4 ps
============== ========== ========== =========== ============= =============

Every unit that synthesizes meets the clock by the estimate. The AI figures
of ``erm_alu`` and ``erm_coll_seq`` come from the tree before the DMA
engine's request drop, and those of units that do not differ between the
builds are the HPC figures.

Netlist tests
~~~~~~~~~~~~~

``make gate`` runs the whole block's HPC netlist in the simulator with the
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
unchanged testbench, two engine copies (``N_ENGINES`` set to 2) and the C
reference model.

=========================== ========== ================================= ==========
Test                        Design     Result                            Wall time
=========================== ========== ================================= ==========
reset from X                RTL        pass, 6,541 output checks         1 s
reset from X                netlist    pass, 6,541 output checks         40 s
``p2_one_chunk``            netlist    pass, 2,040 cycles, 2 packets,    6.5 min
                                       4 completions
=========================== ========== ================================= ==========

The netlist was synthesized from the tree before the two kill changes in
``erm_uxp``, which keep every cycle at the unit's ports. On the netlist with
both kill changes the reset test passes again (6,541 checks), but
``p2_one_chunk`` no longer compiles. Since the bandwidth accounting, the
top-level testbench reads signals inside the units (``u_dut.u_pkt_tx``,
``u_dut.u_coll_seq`` and others) that a netlist does not keep, so
``make gate`` fails until those reads can be left out for a netlist. The AI
build's netlist has not been simulated.

Layout
~~~~~~

Layout figures come from ``make pnr`` on the HPC build. Cells count the
standard cells after repair, without fillers. Setup slack is the worst at
either corner and was found at the slow corner, hold slack likewise at the
fast corner unless noted.

=============== ======== ====== =========== ============ =========== ====== ============
Unit            Cells    Macros Die (um2)   Setup slack  Hold slack  DRC    Equivalence
=============== ======== ====== =========== ============ =========== ====== ============
erm_alu         189,626  0      50,662      184.2 ps     17.4 ps     0      proved
erm_combine     56,648   23     16,545      180.3 ps     8.0 ps      0      proved
erm_counters    14,912   4      29,490      777.0 ps     24.7 ps     0      proved
erm_cq_writer   19,780   0      5,336       690.8 ps     16.0 ps     0      proved
erm_dma         375,760  57     194,449     45.6 ps      -5.7 ps     0      proved
erm_pkt_rx      44,905   0      11,152      847.7 ps     10.9 ps     0      proved
erm_pkt_tx      45,028   0      11,559      767.8 ps     15.1 ps     0      proved
erm_regs        28,717   0      6,567       969.6 ps     13.3 ps     0      proved
erm_scratch     98,252   64     225,018     144.1 ps     8.6 ps      0      proved
erm_sq_fetch    24,006   16     13,791      197.2 ps     13.7 ps     0      proved
erm_watchdog    8,461    0      3,155       1,053.3 ps   15.0 ps     0      proved
erm_comm_table  not run  72     not run     188.0 ps *   14.7 ps *   3,543  not run
erm_coll_seq    not run  30     not run     38.1 ps *    10.3 ps *   1,277  not run
erm_uxp         not run  120    not run     -50.6 ps *   0.2 ps *    13,852 not run
=============== ======== ====== =========== ============ =========== ====== ============

Ten units pass. The table comes from the tree before the kill changes in
``erm_uxp`` and the input-to-output budgets above. A star marks a slack after
global routing, because those three layouts stopped before their final
timing. Their router left DRC violations, nearly all of them within 5 um of a
macro edge, at the pins of ``fakeregfile_128x64`` (see Register-file pins).
The router finished ``erm_coll_seq`` and ``erm_uxp`` with the violations, and
extraction then refused the shorts. ``erm_comm_table`` stopped in detailed
routing with nets left open. Every signal net of the other units is routed.
The failing paths are these.

============== ======================= ======================================= ======= ========
Unit           Start                   End                                     Corner  Slack
============== ======================= ======================================= ======= ========
erm_dma        ``u_rd_resp``           ``u_rob`` bank 0, row 0, column 3        fast    -5.7 ps
               ``w_data_q2[820]``      macro, write data (hold)
erm_uxp        ``seq_uxp_kill_ctx[5]`` ``uxp_rx_beat_ready`` (setup, after     slow    -50.6 ps
                                       global routing)
============== ======================= ======================================= ======= ========

The ``erm_uxp`` path runs straight from an input to an output, so it has
1,300 ps between the two port budgets. The ``erm_dma`` path is a hold miss
at the 50 ps hold time of the macro's write data pins.

A later run of ``erm_uxp`` with the first kill change (the steering compare)
and the wider halo no longer missed on ``uxp_rx_beat_ready``. Its worst path
after the clock tree was -19.3 ps and after global routing -15.2 ps, from
``u_pool.filling_q[62]`` to ``uxp_comm_user_comm[0]``, before the later due
time of the user events gave those outputs 150 ps more. The machine ran out
of memory in its third pass of detailed routing. ``erm_uxp`` with both kill
changes and ``erm_dma`` without a margin have not been laid out since, and
the AI build's ALU, sequencer and register block have not been laid out.

On 8 threads ``erm_coll_seq``, ``erm_uxp`` and ``erm_dma`` took 21 minutes
of synthesis, layout and equivalence together, and the other eleven units
25 minutes.
``make synth`` takes about 25 minutes for both builds. On three threads of
a shared machine, ``erm_uxp`` reached detailed routing after about 50 minutes,
and three layouts of 3 to 5 GB were stopped when the machine ran out of
memory.

``make pnr`` proves the routed netlist of every finished layout equal to its
RTL. In the table that is eleven units, the ten that pass and ``erm_dma``.
The three units with router faults and the later runs of ``erm_uxp`` and
``erm_dma`` did not reach that step.
