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
which synthesis, layout and every top-level test define. Lint and most unit
tests keep the behavioural array. The wrapper takes the macro kind that covers the array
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
``fakeregfile_64x64`` macros, and only the 1,024-bit arrays of 8 words stay
on ``fakeregfile_32x46``. ``fakeregfile_128x64`` is never used,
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
     - 2,048 x 139
     - fakeregfile_64x64
     - 3 x 32
     - 96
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
     - 512 x 114
     - fakeregfile_64x64
     - 2 x 8
     - 16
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
     - 64 x 1,024
     - fakeregfile_64x64
     - 16 x 1
     - 16
   * - packet builder payload
     - 1R1W
     - 128 x 1,024
     - fakeregfile_64x64
     - 16 x 2
     - 32

That is 672 macros when every unit is synthesized alone. In the whole block
six of the command staging macros go, because no unit reads the command bits
they hold, which leaves 666. ``make synth`` counts exactly these in both
builds (see Results). Every other array is 4,096 bits or less and stays in
flops.

Constraints
-----------

``syn/erm.sdc`` serves the whole block and every unit, in picoseconds. Port
delays are budgets for the logic on the other side, whether that is another
unit or the NIC. They refer to ``clk_io``, a virtual copy of ``clk`` that
stands for the neighbours' flops. Those flops hang on the same clock tree, so
layout gives ``clk_io`` the tree's latency at each corner at every step after
the floorplan (see Layout settings). Against an ideal edge, hold repair would
pad every input path by the depth of the tree.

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
the pool's user events, and the dead-work flags, busy bits and scratch
valids that the DMA engine and the packet builder derive from the
sequencer's context keys. Registering any of them would move a handshake or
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
before the RAM retiling, the rows of ``erm_dma`` from the synthesis step of
``make pnr PNR_UNITS=erm_dma`` on the earlier FP8 tree, and the others from
``make synth`` on that commit. Units that are not listed
(``erm_alu``, ``erm_counters``, ``erm_sq_fetch``, ``erm_watchdog``) have no
such path.

============== ============================ ================================= ==========
Unit           From                         To                                Slack
============== ============================ ================================= ==========
erm_coll_seq   ``cq_seq_ready``             ``seq_cq_cpl``, ``_valid``        156.9 ps
erm_coll_seq   ``comm_all_destroy_comm``    ``seq_wd_start_valid``,           727.6 ps
                                            ``seq_comm_admit_valid``
erm_coll_seq   ``scr_seq_free_pages``       ``seq_sq_free_pages``             1,192.1 ps
erm_combine    ``uxp_cmb_beat``             ``cmb_alu_tag``                   44.9 ps
erm_combine    ``uxp_cmb_beat``             ``cmb_scr_rd_valid``,             199.9 ps
                                            ``cmb_scr_rd_addr``
erm_combine    ``uxp_cmb_beat``             ``cmb_alu_left``, ``_right``      539.5 ps
erm_comm_table ``seq_comm_admit_valid``     ``comm_seq_*_ready``,             674.8 ps
                                            ``comm_regs_cmd_ready``
erm_cq_writer  ``regs_cq_cfg``              ``cq_seq_ready``                  937.8 ps
erm_dma        ``seq_dma_wb``,              ``dma_seq_wb_ready``,             319.5 ps
               ``seq_dma_load``             ``dma_seq_load_ready``
erm_dma        ``seq_dma_ctx_keys``         ``dma_scr_rd_valid``,             585.8 ps
                                            ``dma_scr_wr_valid``
erm_dma        ``seq_dma_ctx_keys``         ``dma_seq_ctx_dead``,             1,080.7 ps
                                            ``dma_seq_ctx_busy``
erm_pkt_rx     ``cnt_rx_hold``              ``s_axis_rx_tready``              1,180.1 ps
erm_pkt_tx     ``seq_tx_ctx_keys``          ``tx_dma_beat_ready``,            400.4 ps
                                            ``tx_scr_rd_valid``
erm_pkt_tx     ``uxp_tx_ctl_valid``,        ``tx_*_ctl_ready``,               852.3 ps
               ``uxp_tx_send``              ``tx_uxp_send_ready``
erm_pkt_tx     ``seq_tx_ctx_keys``          ``tx_seq_ctx_dead``               1,198.8 ps
erm_regs       ``rst_n``                    ``s_axil_awready``, ``wready``,   1,035.9 ps
                                            ``arready``
erm_scratch    ``cmb_scr_rd_addr``          ``scr_*_rd_ready``                69.6 ps
erm_scratch    ``seq_scr_free_valid``       ``scr_seq_alloc_ready``           1,166.9 ps
erm_uxp        ``seq_uxp_kill_valid``       ``uxp_seq_post_ready``,           162.9 ps
                                            ``uxp_rx_beat_ready``
erm_uxp        ``seq_uxp_kill_valid``       ``uxp_comm_user_*``,              364.4 ps
                                            ``uxp_tx_send_valid``
============== ============================ ================================= ==========

The table names the start of the worst path to each output. Other inputs
reach the same outputs, for example every ``*_ctl_valid`` of ``erm_pkt_tx``
and the read valids of ``erm_scratch``. In the AI build ``erm_dma`` has one
more, from ``cmb_dma_hostwr`` to ``dma_cmb_hostwr_ready`` through the FP8
host-write wrapper, with 754.5 ps.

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
utilization of 45% and hold repair aiming at zero slack. The scratch places
its macros from a script of its own (see Scratch floorplan).

Layout times each corner in a timing mode of its own. The flow loads the
slow-corner libraries and the constraints of each step into one mode. At
every step that times or repairs (floorplan, global placement, resizing,
repair after placement, the clock tree, global and detailed routing and the
final report), ``syn/corner_modes.tcl`` then reads the fast-corner libraries
and copies those constraints into the modes ``WC`` and ``BC``, each with the
scene of its corner. ``clk_io`` then follows the clock tree in each mode. In
``erm_watchdog`` after the clock tree it comes 140.5 to 142.6 ps after the
edge at the slow corner and 74.3 to 78.2 ps at the fast one.

A virtual clock takes one latency in a mode, so while both corners shared one
mode, ``clk_io`` spanned the earliest clock pin at the fast corner to the
latest at the slow one (74.3 to 142.6 ps in ``erm_watchdog``, 248 ps to
533 ps in ``erm_dma``). At the slow corner an input's hold check therefore
launched at 248 ps while the capturing flop's clock came at about 520 ps, and
at the fast corner an output's check captured at 533 ps. For example, after
repair at the clock tree ``m_axi_rdata[288]`` to ``u_rd_resp.r_data_q1[288]``
still missed hold by 176.6 ps at the slow corner, and
``u_wr.u_w_reg.main_data_q[536]`` to ``m_axi_wdata[536]`` by 83.6 ps at the
fast corner. Most of the 3,900 input and 4,600 output bits of ``erm_dma`` are
line data that meets a flop or a macro within a gate or two, and each of them
got buffers for that false miss. The port minimum delays were not the cause,
and raising them would hide real misses at the fast corner, so they stay.

The next table gives the hold buffers that repair adds after the clock tree
and after global routing, on the RTL of commit 9c765e7, with one mode for
both corners (the layout settings of commit 727aac2) and with a mode for each
corner (the commits under Layout). Each count comes from
``make pnr PNR_UNITS=<unit>``, with ``PNR_BUILD=ai`` for the AI rows. The
one-mode layouts of ``erm_dma`` and ``erm_coll_seq`` are given for
comparison: ``erm_dma`` of the HPC build on the earlier FP8 tree, the others
on commit 9c765e7. The scratch had no layout with one mode, because its
floorplan stopped at the power grid. Over the nine other rows laid out both
ways, the count fell from 53,289 + 8,994 to 41 + 1,909 buffers, and the one
mode's layouts passed too, with between 11.3 ps and 24.7 ps of hold slack at
the fast corner where the modes give 8.9 ps to 28.2 ps.

============== ===== =============== ====================
Unit           Build One mode        Mode for each corner
============== ===== =============== ====================
erm_alu        HPC   14,384 + 1,730  0 + 337
erm_alu        AI    18,416 + 1,619  0 + 17
erm_scratch    HPC   no layout       49 + 7,319
erm_comm_table HPC   2,362 + 1,781   41 + 1,065
erm_pkt_rx     HPC   6,555 + 207     0 + 6
erm_sq_fetch   HPC   1,723 + 493     0 + 483
erm_regs       HPC   4,867 + 1,384   0 + 0
erm_regs       AI    4,853 + 1,654   0 + 0
erm_counters   HPC   119 + 98        0 + 1
erm_watchdog   HPC   10 + 28         0 + 0
erm_dma        HPC   70,601 + 7,785  not laid out
erm_dma        AI    67,080 + 20,807 not laid out
erm_coll_seq   HPC   41,928 + 7,893  not laid out
============== ===== =============== ====================

With one mode, hold repair in ``erm_dma`` ran close to its buffer limit,
and the extra hold uncertainty at its R-path macros (see Constraints) was
chosen under that condition. It stays until the engine is laid out with a
mode for each corner.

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
Layout below). On the earlier FP8 tree the repair after the clock tree stopped at
70,601 buffers, two short of its limit, with one endpoint left that the
next pass repaired, and repair after global routing added 7,785 more. The AI
engine with its FP8 wrappers, on commit 9c765e7, misses hold at the fast
corner after routing, with its worst miss at an output port (see AI
build).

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
0.63 V, 100 C) on commit 9c765e7, with the allocation stop at an abort, the
dead-post drop in the match pipeline and the FP8 wrappers in the DMA engine.
The later close of a cut-short line in the FP8 host-write wrapper changed
only ``erm_dma_fp8_hostwr`` and was not synthesized or laid out. The
earlier FP8 tree named below is the tree with the FP8 wrappers and the first
destroy fix, before the allocation stop and the dead-post drop. The estimated slack times the netlist as layout will see it,
with buffered nets and a clock tree. The ideal slack in
``build/syn/summary.rst`` takes wires by fan-out before any repair and is far
more pessimistic on nets of high fan-out, so it is only a pointer to paths.
The whole block needs about 7 GB of memory in synthesis. ``make synth``
fails when the block or a unit alone misses the clock by the estimate, and on
this commit it passed in both builds (see Run times for its wall time).

=================================== ============ ============ ===============
Figure                              HPC build    AI build     Measured by
=================================== ============ ============ ===============
cells in the block                  1,078,064    1,111,191    ``make synth``
registers in the block              206,850      213,473      ``make synth``
macros in the block                 666          666          ``make synth``
area in the block (um2)             468,123      472,045      ``make synth``
estimated setup slack of the block  42.3 ps      30.2 ps      ``make synth``
layout of the whole block           not run      not run
top-level test on the netlist       not run      not run      ``make gate``
netlist reset from X                not run      not run      ``make gate``
=================================== ============ ============ ===============

The netlists of commit 9c765e7 were not run in the simulator. ``make gate``
passed both rows in both builds on the netlists of the earlier FP8 tree (see
Netlist tests).

The AI block is the larger of the two, because the FP8 wrappers add about
41,000 cells to its DMA engine. In both builds the worst paths of the block
end in the match pipeline's pair table (``u_uxp/u_pairs``). In the HPC build
the worst starts at the receive table's registered row select
(``u_uxp/u_match.u_recv_table`` ``g_macros.g_row_sel.rd_row_q[0]``), ends at
``u_uxp/u_pairs.done[0]`` and meets the clock by 42.3 ps, and the next ends at
``u_uxp/u_pairs.fast_slot_q[4]`` with 43.6 ps. In the AI build the worst
starts at the pool's key match (``u_uxp/u_pool.key_match_m1[63]``) with
30.2 ps, and the next at the read pointer of the pipeline's combine FIFO
(``u_uxp/u_cmb_fifo.rd_ptr_q[0]``) with 35.0 ps. These paths start and end
inside ``erm_uxp``, whose worst path alone runs from ``seq_uxp_kill_ctx`` to
``u_pairs.done[8]`` with 12.6 ps, so the unit-alone figures do not bound
them. Any growth of the pair-done logic must be checked in the whole block.

The kill leaves the sequencer from a flop because the HPC block once missed
the clock by 2.1 ps on paths from the sequencer's kill arbiter to
``u_uxp/u_pairs.done``, which spent about 900 ps in the arbiter's pick inside
``erm_coll_seq`` and the rest in the pair table of ``erm_uxp`` in the same
cycle, so neither unit alone showed them.

Each unit synthesized alone as a top gives the next table, from the same
run. The ALU, the sequencer, the register block and the DMA engine (with its
FP8 wrappers) differ between the builds.

============== ========== ========== =========== ====== ============= =============
Unit           Cells HPC  Cells AI   Area (um2)  Macros Slack HPC     Slack AI
============== ========== ========== =========== ====== ============= =============
erm_alu        159,144    146,032    21,995      0      12.9 ps       32.6 ps
erm_coll_seq   163,201    163,237    51,856      124    3.2 ps        72.1 ps
erm_combine    33,002     33,002     6,552       23     10.4 ps       10.4 ps
erm_comm_table 24,727     24,727     45,981      104    32.4 ps       32.4 ps
erm_counters   11,093     11,093     12,495      4      208.1 ps      208.1 ps
erm_cq_writer  15,024     15,024     2,167       0      20.0 ps       20.0 ps
erm_dma        289,249    330,171    95,764      73     2.3 ps        4.0 ps
erm_pkt_rx     31,340     31,340     4,625       0      219.7 ps      219.7 ps
erm_pkt_tx     40,149     40,149     13,115      32     13.6 ps       13.6 ps
erm_regs       17,801     17,789     2,820       0      392.1 ps      537.6 ps
erm_scratch    48,043     48,043     100,262     64     164.1 ps      164.1 ps
erm_sq_fetch   16,378     16,378     5,871       16     19.3 ps       19.3 ps
erm_uxp        234,751    234,751    105,901     232    12.6 ps       12.6 ps
erm_watchdog   7,136      7,136      1,225       0      137.4 ps      137.4 ps
============== ========== ========== =========== ====== ============= =============

Every unit alone meets the clock by the estimate in both builds. Area and
macros are those of the HPC build, and the AI build's area differs in
``erm_alu`` (20,040 um2), ``erm_coll_seq`` (51,863 um2), ``erm_regs``
(2,824 um2) and ``erm_dma`` (101,658 um2). The units alone hold 672 macros,
six more than the block, because the block drops the command staging macros
whose bits no unit reads (see Memory mapping).

The thinnest margins alone are those of ``erm_dma`` and the HPC sequencer.
In the HPC build ``erm_dma`` has 2.3 ps from the host-write unit's input
register (``u_hostwr.u_in.main_data_q[1159]``) to the per-context busy counts
(``u_busy.queued_q``), and in the AI build 4.0 ps from the read pointer of
the load FIFO (``u_rd_req.u_load_fifo.rd_ptr_q``) to the same counts. The
HPC ``erm_coll_seq`` has 3.2 ps from its event register
(``u_sched.e1_evt_q[31]``) to the unit-start pending bits
(``u_start.pending_q``), against 72.1 ps in the AI build. Next come
``erm_combine`` (10.4 ps, from ``uxp_cmb_beat`` to ``cmb_alu_tag``) and
``erm_uxp`` (12.6 ps). On the earlier FP8 tree, before the allocation stop and
the dead-post drop, the HPC sequencer had 82.5 ps, ``erm_uxp`` 50.7 ps and
``erm_scratch`` 9.2 ps, where it now has 164.1 ps.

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

The netlists were those of ``make synth`` on the earlier FP8 tree, and both
builds ran ``make gate`` on them (``make gate`` and
``make gate GATE_BUILD=ai``). The wall times are those of a heavily shared
machine. ``make gate`` was not run on the netlists of commit 9c765e7.

=========================== ======= ========== ================================= ==========
Test                        Build   Design     Result                            Wall time
=========================== ======= ========== ================================= ==========
reset from X                HPC     RTL        pass, 6,541 output checks         7 s
reset from X                HPC     netlist    pass, 6,541 output checks         1.4 min
``p2_one_chunk``            HPC     netlist    pass, 2,056 cycles, 2 packets,    6.7 min
                                               4 completions
reset from X                AI      RTL        pass, 6,541 output checks         13 s
reset from X                AI      netlist    pass, 6,541 output checks         3.2 min
``p2_one_chunk``            AI      netlist    pass, 2,056 cycles, 2 packets,    11.4 min
                                               4 completions
=========================== ======= ========== ================================= ==========

Layout
~~~~~~

Layout figures come from ``make pnr``. Cells count the standard cells after
repair, without fillers. WC is the slow corner (SS, 0.63 V, 100 C) and BC
the fast one (FF, 0.77 V, 0 C). Hold buffers are those that repair added
after the clock tree and after global routing.

The units whose RTL changed with halving-doubling inside each chunk, the
completion bursts, the scratch free list and the match pipeline's drain turn
were laid out again on commit 87e3459, with a timing mode for each corner.
The combine path, whose RTL is that of commit 9c765e7 and whose last layout
had one mode for both corners, was laid out with them. They ran one at a time on three threads while simulations of other jobs kept
the machine's other cores busy. Each wall time is that of the whole
``make pnr`` target for the unit, with synthesis, layout and equivalence.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Nets routed
     - Hold buffers
     - Equivalence
     - Commit
     - Target
     - Wall time
   * - erm_scratch
     - HPC
     - 305.3 ps
     - 785.3 ps
     - 25.7 ps
     - 16.8 ps
     - 0
     - 82,741 of 82,741
     - 0 + 6,742
     - proved
     - 87e3459
     - ``make pnr PNR_UNITS=erm_scratch``
     - 6.0 min
   * - erm_combine
     - HPC
     - 249.7 ps
     - 748.2 ps
     - 34.3 ps
     - 9.4 ps
     - 0
     - 48,842 of 48,842
     - 0 + 630
     - proved
     - 87e3459
     - ``make pnr PNR_UNITS=erm_combine``
     - 2.0 min
   * - erm_pkt_tx
     - HPC
     - 461.7 ps
     - 870.0 ps
     - 52.9 ps
     - 18.5 ps
     - 0
     - 57,531 of 57,531
     - 0 + 1,146
     - proved
     - 87e3459
     - ``make pnr PNR_UNITS=erm_pkt_tx``
     - 3.2 min
   * - erm_cq_writer
     - HPC
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - 87e3459
     - ``make pnr PNR_UNITS=erm_cq_writer``
     - stopped in synthesis
   * - erm_uxp
     - HPC
     - 35.0 ps
     - 647.1 ps
     - 54.3 ps
     - 18.5 ps
     - 0
     - 393,786 of 393,786
     - 926 + 6,091
     - not finished
     - 87e3459
     - ``make pnr PNR_UNITS=erm_uxp``
     - stopped after 59 min

=============== ===== ======== ====== =========== ========================
Unit            Build Cells    Macros Die (um2)   Synthesis estimate
=============== ===== ======== ====== =========== ========================
erm_scratch     HPC   94,119   64     229,836     83.8 ps
erm_combine     HPC   48,406   23     16,582      10.4 ps
erm_pkt_tx      HPC   57,347   32     30,962      6.1 ps
erm_uxp         HPC   404,670  234    261,022     62.1 ps
=============== ===== ======== ====== =========== ========================

The scratch, the combine path and the packet builder pass every check. The
worst setup paths at the slow corner run from an input to an output in all
three: ``dma_scr_rd_addr[8]`` to ``scr_tx_rd_ready`` in the scratch,
``uxp_cmb_beat[1163]`` to ``cmb_alu_tag[190]`` in the combine path and
``seq_tx_ctx_keys[1838]`` to ``tx_uxp_host_start`` in the packet builder.
The worst hold paths at the fast corner end at macro write data in the
scratch (``u_banks.wr_data_q2[528]`` into bank 0, column 2) and in the
combine path (``uxp_cmb_beat[542]`` into ``u_store``), and in the packet
builder between the two registers of its output stage
(``u_out_reg.skid_data_q[56]`` to ``main_data_q[56]``). No unit needed hold
buffers after the clock tree. In the scratch, repair after global routing
started from one endpoint short of hold and again raised the near misses at
the macros' write data, which took 6,742 buffers against 7,319 on the old
free list.

Synthesis of ``erm_cq_writer`` stops, so the unit has no layout. Its beat
FIFO (``u_beat_fifo``, an ``erm_fifo`` of 4 beats of
``erm_cplwr_beat_t``, 1,024 data, 128 strobe and one last bit) holds
4,612 bits, over the 4,096 bits above which the flow takes an array only as
a RAM macro (WOPT-003). The whole block holds the same FIFO, so
``make synth`` will stop there too. The fix belongs in the RTL, for example a FIFO of three beats, or the
beats held in an ``erm_ram_1r1w`` instance.

The layout of ``erm_uxp`` routed on its floorplan settings as they were.
Global routing needed 11 of its 30 extra passes and left 1,040 tracks of
overflow on 0.1% of the die, the tightest spot at about (136, 460) um and
no longer beside the receive table, and detailed routing cleared them with
no DRC violation. The die is 261,022 um2 at 45% utilization, against
242,356 um2 on commit 9c765e7, because synthesis now gives 290,864 cells
instead of 234,751, and the larger die holds more tracks. Its worst
estimated path in synthesis runs from the pool's key match
(``u_pool.key_match_m1[62]``) to ``u_pairs.done[2]``.

The kill no longer limits the unit. After the clock tree the worst setup
paths ran from the combine FIFO's read pointer (``u_cmb_fifo.rd_ptr_q[1]``)
to the pair table's done bits (``u_pairs.done[7]``), 229.3 ps short, and
from ``seq_uxp_ctx_keys`` to ``uxp_rx_beat_ready``, 51.7 ps short. Repair
after the clock tree left 61 endpoints short of setup, and repair after
global routing met every one (6.9 ps at worst). On the routed
layout the worst setup path runs from ``u_pairs.fast_slot_q[1]`` to
``u_pairs.summary_q[11]`` with 35.0 ps at the slow corner, and the worst
hold path from ``seq_uxp_snap[107]`` into a macro of the snapshot table
with 18.5 ps at the fast corner. The path from ``seq_uxp_kill_ctx`` to
``uxp_seq_post_ready``, 256.2 ps short after the clock tree on commit
9c765e7, therefore meets with at least 35.0 ps.

The layout of ``erm_uxp`` meets every check of the router and of timing, but
the unit does not pass yet, because its equivalence check had not ended
when the run was stopped, after 37 minutes and 2,211 s of its 3,600 s
budget. The last proof of this unit took about 30 minutes (see Earlier
runs).

``erm_coll_seq`` and ``erm_dma`` were not laid out on commit 87e3459, so
their latest layouts are those of commit 9c765e7 and the earlier FP8 tree
below.

The units of the next two tables were laid out earlier, with a timing mode
for each corner, one at a time on four threads, each with its own target.
Every one passes: every signal net is routed, the router left no DRC
violation, setup and hold slack are positive at both corners, and the routed
netlist is proved equal to its RTL. The row of ``erm_scratch`` there is that
of the free list before the change above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Nets routed
     - Hold buffers
     - Equivalence
     - Commit
     - Target
   * - erm_alu
     - HPC
     - 219.3 ps
     - 1,059.0 ps
     - 55.6 ps
     - 17.1 ps
     - 0
     - 174,547 of 174,547
     - 0 + 337
     - proved
     - 8add53d
     - ``make pnr PNR_UNITS=erm_alu``
   * - erm_alu
     - AI
     - 238.8 ps
     - 1,055.3 ps
     - 60.0 ps
     - 21.3 ps
     - 0
     - 162,113 of 162,113
     - 0 + 17
     - proved
     - 929e7f5
     - ``make pnr PNR_BUILD=ai PNR_UNITS=erm_alu``
   * - erm_scratch
     - HPC
     - 338.6 ps
     - 798.0 ps
     - 31.7 ps
     - 13.9 ps
     - 0
     - 83,741 of 83,741
     - 49 + 7,319
     - proved
     - 8add53d
     - ``make pnr PNR_UNITS=erm_scratch``
   * - erm_comm_table
     - HPC
     - 172.0 ps
     - 916.2 ps
     - 52.3 ps
     - 8.9 ps
     - 0
     - 42,720 of 42,720
     - 41 + 1,065
     - proved
     - 77c16ca
     - ``make pnr PNR_UNITS=erm_comm_table``
   * - erm_pkt_rx
     - HPC
     - 841.8 ps
     - 1,178.4 ps
     - 55.7 ps
     - 18.5 ps
     - 0
     - 41,395 of 41,395
     - 0 + 6
     - proved
     - 929e7f5
     - ``make pnr PNR_UNITS=erm_pkt_rx``
   * - erm_sq_fetch
     - HPC
     - 260.5 ps
     - 1,077.5 ps
     - 42.2 ps
     - 25.5 ps
     - 0
     - 26,054 of 26,054
     - 0 + 483
     - proved
     - 77c16ca
     - ``make pnr PNR_UNITS=erm_sq_fetch``
   * - erm_regs
     - HPC
     - 762.8 ps
     - 1,164.5 ps
     - 32.3 ps
     - 28.0 ps
     - 0
     - 24,073 of 24,073
     - 0 + 0
     - proved
     - 929e7f5
     - ``make pnr PNR_UNITS=erm_regs``
   * - erm_regs
     - AI
     - 822.3 ps
     - 1,067.1 ps
     - 34.0 ps
     - 28.2 ps
     - 0
     - 23,856 of 23,856
     - 0 + 0
     - proved
     - 929e7f5
     - ``make pnr PNR_BUILD=ai PNR_UNITS=erm_regs``
   * - erm_counters
     - HPC
     - 691.9 ps
     - 1,457.7 ps
     - 33.8 ps
     - 27.7 ps
     - 0
     - 13,461 of 13,461
     - 0 + 1
     - proved
     - 77c16ca
     - ``make pnr PNR_UNITS=erm_counters``
   * - erm_watchdog
     - HPC
     - 1,055.6 ps
     - 1,481.8 ps
     - 41.8 ps
     - 26.9 ps
     - 0
     - 7,900 of 7,900
     - 0 + 0
     - proved
     - 8add53d
     - ``make pnr PNR_UNITS=erm_watchdog``

=============== ===== ======== ====== ===========
Unit            Build Cells    Macros Die (um2)
=============== ===== ======== ====== ===========
erm_alu         HPC   174,155  0      50,662
erm_alu         AI    161,906  0      46,238
erm_scratch     HPC   95,118   64     229,799
erm_comm_table  HPC   47,113   104    106,722
erm_pkt_rx      HPC   39,434   0      11,104
erm_sq_fetch    HPC   24,928   16     14,152
erm_regs        HPC   24,343   0      6,915
erm_regs        AI    24,126   0      6,925
erm_counters    HPC   14,811   4      29,490
erm_watchdog    HPC   8,422    0      3,155
=============== ===== ======== ====== ===========

The commits differ in the floorplan only. Commit 7613d6b has the modes,
929e7f5 adds the scratch floorplan with the row rule for every unit, 77c16ca
keeps that rule to the scratch, and 8add53d changes only comments. The ALU,
the receive parser, the registers and the watchdog have no macros, so the
row rule did not touch them. The HPC ALU on commit 7613d6b, and the scratch
and the watchdog on commit 929e7f5, gave the same figures as on 8add53d. In ``erm_comm_table``, ``erm_sq_fetch`` and ``erm_counters`` the
first layouts on commit 929e7f5 had the row rule, and the register-file
units stopped in global routing (see Scratch floorplan). Their rows here come
from the second layouts, on commit 77c16ca.

Cells fall where hold repair no longer pads the ports. ``erm_alu`` has
174,155 cells against 189,626 with one mode, where 3,872 endpoints missed
hold after the clock tree, the worst by 84.2 ps at the output
``alu_cmb_tag[189]``, and repair added 14,384 buffers. With a mode for each
corner no endpoint missed hold there, and the worst setup slack at the slow
corner went from 184.2 ps to 219.3 ps.

After global routing of ``erm_scratch`` one write-data pin of a data macro
(bank 5, column 1, ``wd_in[246]``) missed hold by 3.5 ps, against the
macro's hold time of 50 ps. Repair closed it within four passes and went on
to raise the ends that met hold narrowly, the macros' write data and the
load queue head (``load_head_q``) among them, until the worst had 18.6 ps.
That took 7,319 buffers. ``erm_scratch`` has no earlier layout of its RTL
to compare with.

The units below were not laid out with a mode for each corner, so their
rows still come from one mode for both corners. Setup and hold
slack are the worst at either corner.

=============== ======== ====== =========== ============ =========== ====== ============
Unit            Cells    Macros Die (um2)   Setup slack  Hold slack  DRC    Equivalence
=============== ======== ====== =========== ============ =========== ====== ============
erm_cq_writer   19,765   0      5,387       564.9 ps     15.2 ps     0      proved
erm_dma         429,769  73     219,370     75.3 ps      8.6 ps      0      proved
erm_coll_seq    258,807  124    119,292     51.3 ps      −0.1 ps     0      proved
erm_uxp         stopped  232    242,356     not run      not run     --     not run
=============== ======== ====== =========== ============ =========== ====== ============

* ``erm_coll_seq`` and ``erm_uxp`` were laid out on commit 9c765e7, each
  with its own ``make pnr PNR_UNITS=<unit>``. Neither passes. The sequencer
  misses hold by 0.1 ps at the fast corner, and the layout of ``erm_uxp``
  stopped in global routing, so its row gives only its macros and die (see
  Layouts of commit 9c765e7 below).
* ``erm_dma`` was laid out on the earlier FP8 tree with
  ``make pnr PNR_UNITS=erm_dma`` and passes, with every signal net routed.
  Synthesis of it alone gives the same cells, area and slack on commit
  9c765e7. The one-mode layouts of ``erm_combine`` and ``erm_pkt_tx`` from
  the same tree (75.5 ps and 223.3 ps of setup, 2.1 ps and 5.1 ps of hold
  slack) are replaced by the rows of commit 87e3459 above.
* ``erm_cq_writer`` comes from commit 627afdf, whose RTL was still that of
  commit 9c765e7. The completion bursts changed it, and its synthesis on
  commit 87e3459 stops (see above).

=============== ============ ============ =========== ===========
Unit            Setup WC     Setup BC     Hold WC     Hold BC
=============== ============ ============ =========== ===========
erm_cq_writer   564.9 ps     1,045.6 ps   37.3 ps     15.2 ps
erm_dma         75.3 ps      567.4 ps     34.9 ps     8.6 ps
erm_coll_seq    51.3 ps      543.4 ps     33.8 ps     −0.1 ps
=============== ============ ============ =========== ===========

The corner figures of ``erm_cq_writer`` were written by rerunning the flow's
final report step on its finished layout with the corner report added,
which left the routed netlist unchanged.

Layouts of commit 9c765e7
^^^^^^^^^^^^^^^^^^^^^^^^^

The sequencer routes with every one of its 256,020 signal nets and no DRC
violation, and its routed netlist is proved equal to its RTL. One endpoint
misses hold at the fast corner, by 0.1 ps, from ``u_admit.rsp_q[207]`` into
a ``fakeregfile_64x64`` macro of the snapshot RAM
(``u_issue.u_snap_ram``, column 6), so the unit fails. After the clock tree
5,264 endpoints missed hold, the worst by 159.0 ps at the output
``seq_cnt_evt[4]``. Repair reached its buffer limit at 41,928 buffers, and
the step ended with hold met and setup 1.2 ps short from ``cq_seq_ready[3]``
to ``seq_cq_cpl[50]``.
Repair after global routing added 7,893 buffers and ended with 27 endpoints
short by up to 3.5 ps, the worst on the context keys to the receive parser
(``seq_rx_ctx_keys[1858]``). The worst setup path runs from
``cq_seq_ready[3]`` to ``seq_cq_cpl[53]`` with 51.3 ps at the slow corner.

The layout of ``erm_uxp`` stopped in global routing, because the wires asked
for more tracks than the die holds. The worst crowding lies at the bottom
edge of the die, at x = 302 to 312 um, beside the macros of the receive
table (``u_match.u_recv_table``), where about 3,500 nets must cross an edge
of about 2,000 tracks, and about 5% of the die was over capacity. The die is
242,356 um2 at 45% utilization, against 237,416 um2 for the last layout.
Timing was already short after the clock tree, with setup 256.2 ps short
from ``seq_uxp_kill_ctx[1]`` to ``uxp_seq_post_ready`` at the slow corner
and hold 130.2 ps short from ``u_cmb_fifo.mem_q[0][247]`` to
``uxp_cmb_beat[247]`` at the fast one. Repair after the clock tree left the
pair table's done bits (``u_pairs.done``) about 136 ps short of setup. Its
RTL and constraints were left as they are. A wider spacing of the
receive-table macros, or a larger die, is the next thing to try, and both
are layout settings. On commit 87e3459 the unit routed with neither
(see Layout).

Layouts of the earlier FP8 tree
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In ``erm_dma`` the worst setup path now runs from an input straight to an
output, from ``seq_dma_load[113]`` to ``dma_seq_load_ready``, with 75.3 ps
at the slow corner. The load intake drops the loads of dead work at its
port, so its ready answers the dead-work test of the incoming request in the
same cycle. The worst hold path runs from
``u_wr.u_w_reg.main_data_q[1135]`` to ``m_axi_wstrb[111]`` with 8.6 ps at
the fast corner. Hold repair after the clock tree again stopped at its
buffer limit (see Layout settings), and repair after global routing added
7,785 buffers. The layout has 101,464 repair buffers in all. It has 73
macros where the last layout had 80, because the write-back line buffer,
now 64 lines deep, takes 16 ``fakeregfile_64x64`` macros instead of 23
``fakeregfile_32x46``.

The packet builder now holds a whole payload in ``fakeregfile_64x64``
macros, which take its die from 13,101 um2 to 30,872 um2. Its worst setup
path runs from ``u_sendq.local_fetch_q[2]`` to ``tx_scr_rd_valid`` with
223.3 ps at the slow corner, and its worst hold path from
``u_payload_queue.wr_ptr_q[3]`` into a payload macro with 5.1 ps at the fast
corner.

In ``erm_combine`` the worst setup path runs from ``uxp_cmb_beat[1163]`` to
``cmb_alu_tag[193]``, the top bit of the destination address, with 75.5 ps
at the slow corner, where the last layout had 180.3 ps. The address now
takes its line offset through a mux on the beat's narrow flag before the
add. The worst hold path runs from ``u_operand.u_lines.mem_q[2][102]`` to
``cmb_alu_left[102]`` with 2.1 ps at the fast corner.

Scratch floorplan
^^^^^^^^^^^^^^^^^

The scratch holds 32 ``fakeram7_256x256`` data macros (33.25 x 84 um) and 32
``fakeram_512x8`` page-map macros (4.18 x 42 um), each with all its pins on
one side. ``syn/scratch_macros.tcl`` places them before the macro placer
runs, and the placer then only keeps its halos round them. Column j of
every bank holds line bits 256j to 256j+255, and the write mux and both read
muxes of those bits connect only to column j of the eight banks. Each column
therefore forms a slice of two stacks of four macros, banks 0 to 3 mirrored
on the left and banks 4 to 7 on the right, with their pins facing a 40 um
channel where the slice's muxes are placed. The four slices stand side by
side 4 um apart, from 1 um above the bottom edge of the core to
y = 351 um. The page map forms one row 1 um below the top edge, and the band
between holds the page translation.

A page-map macro is narrower than the 5.4 um pitch of the M5 straps. Each
one is centred on a pair of straps, on every second pair, because a macro
whose edge falls on its only pair gets no via to that net. With the page
map every 14.5 um instead, two of its macros had 55 missing VSS vias each.

When the rows are cut round the macros of the scratch, pieces narrower or
lower than two strap pitches (10.8 um) are dropped, so every piece that is
left holds a crossing of the M5 and M6 straps. The units with register-file
macros keep the platform's row cut, because they lose rows between their
macros to this rule and then fail global routing: ``erm_comm_table`` kept
2,842,035 of its 3,351,350 sites and ``erm_sq_fetch`` 507,857 of 537,578,
and both stopped in global routing with it.

On the earlier FP8 tree the macro placer left a strip of four rows, 4.4 um
wide, between the top edge of the core and one of the page map's macros
(``u_xlate.u_map`` row 8, at x = 78.6 um), closed in on both sides by the
halos of its neighbours. No strap reached the strip, so its eight end cells
stayed cut off from VSS, and the power grid step stopped with an error. With
the row rule alone the grid was built, but the placer's arrangement left
about 799 more wires to pass between macros than there was room for, and
global routing stopped on congestion (170,543 tracks over capacity after 24
of its 30 extra passes).
The results of the floorplan are under Layout.

Earlier runs
^^^^^^^^^^^^

Before the final RTL, ``erm_coll_seq`` and ``erm_uxp`` were laid out on the
tree with the sequencer's registered kill to the match pipeline, and both
passed. The sequencer had 200,939 cells and 52 macros on 76,617 um2, with
220.6 ps and 676.1 ps of setup slack and 45.4 ps and 14.0 ps of hold slack
at the slow and fast corners. ``erm_uxp`` had 334,524 cells and 232 macros
on 237,416 um2, with 84.0 ps and 595.9 ps of setup slack and 41.6 ps and
12.3 ps of hold slack. With ``erm_comm_table`` they were the first units
laid out with the two-port memories tiled from the smaller register files,
and the router left no DRC violation in any of them.

In that layout of ``erm_uxp`` the worst setup path ran from
``u_pool.key_match_m1[63]`` to ``u_pairs.done[10]`` with 84.0 ps of slack at
the slow corner. The path from ``seq_uxp_kill_ctx`` to
``uxp_rx_beat_ready``, which missed by 50.6 ps after global routing before
the kill changes, had 188.4 ps at the slow corner and 613.1 ps at the fast
one. Those two figures and the next come from a timing report of that path
on the routed layout of ``make pnr`` with its extracted wires, which the
target itself does not print. The kill also
reached ``u_pairs.done`` in the same cycle, with 92.6 ps. After the clock
tree that path missed by 1.9 ps and repair after global routing recovered
it. On commit 9c765e7 the kill and the done bits are again where setup
fails after the clock tree (see Layouts of commit 9c765e7).

On a first run, on a heavily shared machine, the equivalence checker used its
whole budget of 3,600 s on the routed netlist of ``erm_uxp`` and left 15,628
compare points undecided, most of them in the cones of
``uxp_comm_user_comm`` (about 41,000 gates over 5,981 inputs and registers
each). A second ``make pnr PNR_UNITS=erm_uxp`` on the tree with the
sequencer's registered kill, on three threads of a less loaded machine, gave
the same layout figures and the proof ended equal after about 30 minutes of
its budget.

Run times
^^^^^^^^^

The runs on commit 87e3459 used three threads and ran one at a time, in this
order, while simulations of other jobs kept the machine's other cores busy.

==================================== ========== ================================================
Run                                  Wall time  Parts
==================================== ========== ================================================
``make pnr PNR_UNITS=erm_scratch``   6.0 min    0.3 min synthesis, 5.2 min layout,
                                                0.6 min equivalence
``make pnr PNR_UNITS=erm_cq_writer`` 1 s        stopped in synthesis
``make pnr PNR_UNITS=erm_combine``   2.0 min    0.1 min synthesis, 1.8 min layout,
                                                0.1 min equivalence
``make pnr PNR_UNITS=erm_pkt_tx``    3.2 min    0.1 min synthesis, 2.6 min layout,
                                                0.5 min equivalence
``make pnr PNR_UNITS=erm_uxp``       59 min     0.9 min synthesis, 20.8 min layout,
                                                37 min equivalence, stopped
==================================== ========== ================================================

Of the 20.8 minutes of layout of ``erm_uxp``, the clock tree with its repair
took 3.7, global routing with its repair 3.5 and detailed routing 3.2, and
the layout peaked at 8.3 GB in detailed routing.

The layouts with a mode for each corner ran one at a time on four threads,
while simulations of other jobs used the machine's other cores. Each run
is its whole ``make pnr`` target for one unit, with synthesis, layout and
equivalence.

============================================ ========== ===============================================
Run                                          Wall time  Parts
============================================ ========== ===============================================
``make pnr PNR_UNITS=erm_alu``               7.0 min    0.4 min synthesis, 5.4 min layout,
                                                        1.2 min equivalence
``make pnr PNR_BUILD=ai PNR_UNITS=erm_alu``  5.3 min    0.4 min synthesis, 3.9 min layout,
                                                        1.0 min equivalence
``make pnr PNR_UNITS=erm_scratch``           5.6 min    4.6 min layout, 0.9 min equivalence
``make pnr PNR_UNITS=erm_comm_table``        2.8 min    2.2 min layout, 0.5 min equivalence
``make pnr PNR_UNITS=erm_sq_fetch``          2.0 min
``make pnr PNR_UNITS=erm_pkt_rx``            1.8 min
``make pnr PNR_BUILD=ai PNR_UNITS=erm_regs`` 1.6 min
``make pnr PNR_UNITS=erm_regs``              1.4 min
``make pnr PNR_UNITS=erm_counters``          1.4 min
``make pnr PNR_UNITS=erm_watchdog``          1.1 min
============================================ ========== ===============================================

The attempts that stopped took 6.9 min for the scratch with the macro
placer's arrangement, 2.9 min for ``erm_comm_table`` and 1.2 min for
``erm_sq_fetch`` with the row rule, all three stopped in global routing. The
scratch with its page map every 14.5 um took 5.1 min, and the same layouts
of the HPC ALU, the scratch and the watchdog on the earlier commits 6.0,
5.2 and 1.0 min.

The runs on commit 9c765e7 used four threads on four cores of their own,
while other jobs kept the machine's other four cores busy. They ran one at a
time, in this order.

=================================================== ========== ==========================================
Run                                                 Wall time  Parts
=================================================== ========== ==========================================
``make pnr PNR_BUILD=ai PNR_UNITS=erm_dma``         36 min     1 min synthesis, 32 min layout,
                                                               3 min equivalence
``make synth`` (both builds)                        16 min     about 5 min for each whole block
``make pnr PNR_UNITS=erm_coll_seq``                 14 min     12 min layout, 2 min equivalence
``make pnr PNR_UNITS=erm_uxp``                      19 min     stopped in global routing
=================================================== ========== ==========================================

Of the 32 minutes of layout of the AI ``erm_dma``, the clock tree with its
repair took 10, global routing with its repair 9 and detailed routing 7, and
the layout peaked at 7.2 GB.

On the earlier FP8 tree, on three threads of a machine shared with simulations and
the whole-block synthesis, the HPC ``erm_dma`` took 1 h 42 min (4 minutes of
synthesis, 85 minutes of layout and 13 minutes of equivalence),
``erm_pkt_tx`` 9 minutes, ``erm_combine`` 5 minutes, and ``erm_scratch``
stopped after 6 minutes. ``make synth`` on that commit took 1 hour 55 minutes
for both builds on three threads of a heavily shared machine, about half an
hour of it for each whole block. Of the earlier runs, the ten units of commit
627afdf took 42 minutes on four threads, and on 8 threads ``erm_coll_seq``,
``erm_uxp`` and ``erm_dma`` took 21 minutes of synthesis, layout and
equivalence together, and the other eleven units 25 minutes. On four threads
of a shared machine, with the smaller register files, ``erm_coll_seq`` took 24
minutes, ``erm_comm_table`` 5 minutes and ``erm_uxp`` 38 minutes to the end
of layout, and ``make synth`` once took 32 minutes for both builds. On three
threads of a shared machine, ``erm_uxp`` reached detailed routing after about
50 minutes, and three layouts of 3 to 5 GB were stopped when the machine ran
out of memory.

``make pnr`` proves the routed netlist of every finished layout equal to its
RTL, and every row of the tables with a layout is proved, including the two
that fail on hold (``erm_coll_seq`` above and the AI ``erm_dma``).

AI build
^^^^^^^^

Four units differ between the builds: the ALU, the sequencer, the register
block and, since the FP8 wrappers, the DMA engine. Only these need a layout
from the AI build (``make pnr PNR_BUILD=ai``). The ALU and the register
block were laid out with a mode for each corner, and their rows are under
Layout. The row of ``erm_dma`` comes from
``make pnr PNR_BUILD=ai PNR_UNITS=erm_dma`` on commit 9c765e7, with one mode
for both corners.

=============== ======== ====== =========== ============ ============ =========== =========== ====== ============
Unit            Cells    Macros Die (um2)   Setup WC     Setup BC     Hold WC     Hold BC     DRC    Equivalence
=============== ======== ====== =========== ============ ============ =========== =========== ====== ============
erm_dma         486,192  73     232,577     10.9 ps      497.9 ps     14.8 ps     −32.6 ps    0      proved
=============== ======== ====== =========== ============ ============ =========== =========== ====== ============

``erm_dma`` fails, because it misses hold at the fast corner. Every one of
its 474,226 signal nets is routed, the router left no DRC violation, and the
routed netlist is proved equal to its RTL. At the fast corner 2,366
endpoints miss hold, with a total negative slack of 21,644.7 ps. The worst
runs from ``u_load_path.u_out.main_data_q[660]`` to the output
``dma_scr_wr[654]`` with −32.6 ps, although ten hold buffers already sit on
it. Its flop is clocked at 261.8 ps at the fast corner, and the output's
check captures at 540.5 ps, the one latency that ``clk_io`` takes for both
corners, so this is the false miss at the ports described under Layout
settings. Not every miss is at a port, because the hold queue's write data
(``u_rd_resp.w_data_q2[1010]`` into a ``fakeregfile_32x46`` macro) misses
by 0.6 ps between registers. The worst setup path runs from
``seq_dma_wb[109]`` to ``dma_seq_wb_ready`` with 10.9 ps at the slow
corner. The final report also lists 54 pins over the 320 ps slew limit, the
worst at 452.7 ps on the output of a hold buffer.

After the clock tree 11,540 endpoints missed hold, the worst by 193.2 ps at
the write data of the write-back line buffer (``u_wb.u_buf``), which
``scr_dma_rd_data`` writes directly. The first pass of hold repair stopped
at 37,635 buffers with that miss still open, because the rows there were
full. The later passes cleared nearly all of them, and the step ended with
67,080 hold buffers, seven endpoints short of hold by at most 0.02 ps and
2.8 ps of setup slack. Repair after global routing added 20,807 hold
buffers, and the step ended with 3,902 endpoints short of hold (−42.5 ps worst, again at ``dma_scr_wr``) and setup
19.0 ps short from ``seq_dma_wb[109]``. With the extracted wires of the
routed layout, setup meets and hold still misses. The layout holds 110,877
repair buffers, against 101,464 in the HPC engine, and its die is
232,577 um2 against 219,370 um2. Its layout with a mode for each corner
waits for the DMA engine's RTL changes.

The ALU's own RTL has not changed since its last layout, but the build's
datatype check in the package accepts the FP8 codes. In the ALU those codes
select the integer lane array, which the AI build does not have, so its
result is still zero, but the netlist gains 81 cells.

The sequencer has no row, because its layout on the earlier FP8 tree
(``make pnr PNR_BUILD=ai PNR_UNITS=erm_coll_seq``) had not finished when
those figures were taken, and it was not laid out on commit 9c765e7. A first
run was terminated during global routing by a signal from outside the flow,
and a second one was then under way. Both show the
same trouble after the clock tree. Before hold repair 5,181 endpoints miss
hold, the worst by 170.9 ps at ``u_abort.peer_q[37]``, which captures the
input ``rx_seq_abort`` directly. Repair stops at its limit of 41,767 buffers,
and the cells it moves leave setup 27.7 ps short from ``cq_seq_ready[12]`` to
``seq_cq_cpl[16]``, a path from input to output with 229.3 ps in the AI
build's synthesis.
In the first run, repair after global routing still had 1,562 hold misses and
setup at about -88 ps on ``seq_cq_cpl`` when it was stopped. It looks like
the false hold miss at the ports that ``erm_dma`` shows (see Layout
settings), now in the sequencer as well. The
sequencer's last AI layout, from commit 566f6b5 and before the registered
kill, met every check (157.8 ps of setup and 15.6 ps of hold slack).

Units changed after the layouts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Halving-doubling inside each chunk changed the sequencer, the match pipeline
and the packet builder, and the completion bursts changed the completion
writer and the DMA engine's write path. The scratch's free list and the
match pipeline's drain turn changed as well. On commit 87e3459 the scratch,
the combine path, the packet builder and the match pipeline were laid out
again (see Layout), and the completion writer stops in synthesis. The
sequencer and the DMA engine have no layout of this RTL. The rest of this
section gives the state before these changes.

The load write port, the early step-0 sends with per-pair release, the
dead-work rule for destroys and the FP8 paths changed the RTL of
``erm_coll_seq``, ``erm_uxp``, ``erm_dma``, ``erm_scratch``, ``erm_pkt_tx``
and ``erm_combine`` after the trees of their last layouts. In
``erm_combine`` the change is the FP8 destination address and the tag fields
that pass through to the host writes. The RTL of ``erm_cq_writer`` is that
of commit 627afdf, and ``erm_pkt_rx`` differs only in the context tags that
it does not read, so neither was laid out again.

Each changed unit is laid out again with ``make pnr PNR_UNITS=<unit>``, one
at a time. The synthesis step of each run gives the first columns of the
next table, by the estimate that times the netlist as layout will see it.
The rows of ``erm_coll_seq`` and ``erm_uxp`` come from commit 9c765e7, and
the others from the earlier FP8 tree. The scratch was laid out with its own
floorplan on the RTL of commit 9c765e7 (see Layout).

============ ======== ========== ====== ========== =========== ===========================
Unit         Cells    Area (um2) Macros Estimated  Ideal       Layout
                                        slack      slack
============ ======== ========== ====== ========== =========== ===========================
erm_dma      289,249  95,764     73     2.3 ps     −352.8 ps   passes
erm_scratch  48,028   100,255    64     9.2 ps     −928.7 ps   stopped in the floorplan,
                                                               passes on commit 929e7f5
erm_pkt_tx   40,149   13,115     32     13.6 ps    17.3 ps     passes
erm_combine  33,002   6,552      23     10.4 ps    −56.1 ps    passes
erm_coll_seq 163,201  51,856     124    3.2 ps     −776.6 ps   misses hold by 0.1 ps
erm_uxp      234,751  105,901    232    12.6 ps    −252.9 ps   stopped in global routing
============ ======== ========== ====== ========== =========== ===========================

The worst estimated path of ``erm_dma`` runs from the host-write intake's
register (``u_hostwr.u_in.main_data_q[1159]``) to the per-context busy
counts (``u_busy.queued_q``), that of the sequencer from its event register
through the slot decode to the unit-start pending bits, and that of the
scratch from ``cmb_scr_rd_addr`` to the page translation's entry registers.
That of ``erm_uxp`` runs from ``seq_uxp_kill_ctx`` to the pair table's done
bits (``u_pairs.done``). The sequencer's slot RAM now carries a 3-bit count
of finished pairs per block, and the packet builder holds a whole payload of
128 lines in a two-port RAM (32 macros).

The allocation stop and the dead-post drop changed ``erm_scratch``,
``erm_coll_seq`` and ``erm_uxp`` again after the runs of the earlier FP8 tree.
On commit 9c765e7 the sequencer's layout misses hold by 0.1 ps and that of
``erm_uxp`` stopped in global routing, so neither has a passing layout of
that RTL, while ``erm_scratch`` passes with its own floorplan. The
whole block was not laid out. In the AI build the DMA engine was laid out on
commit 9c765e7 and misses hold at the fast corner, the ALU and the register
block pass, and the sequencer has no layout of either commit (see AI
build).
