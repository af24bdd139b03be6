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

``make pnr`` lays out every unit of the HPC build and then the four units
whose RTL the AI build changes (the ALU, the sequencer, the register block
and the DMA engine). The other ten units are built from the same RTL in both
builds, because only those four read the build setting of the package. Each unit is
synthesized, placed and routed by OpenROAD-flow-scripts from
``syn/config.mk`` and ``syn/erm.sdc``, timed at both corners, and its routed
netlist is proved equal to its RTL. ``PNR_BUILD`` restricts the run to one
build and ``PNR_UNITS`` to some of its units, for example::

    make pnr PNR_BUILD=hpc PNR_UNITS="erm_pkt_rx erm_scratch"

The whole block is over a million cells, far past the 40,000 at which a
single layout stays practical, so layout runs unit by unit from the one
configuration and constraint file. The tables land in
``build/pnr/<build>/summary.rst``. A unit passes when every signal net is
routed, the router reports no DRC violation, setup and hold slack are not
negative at either corner, and the equivalence check passes. ``make pnr``
fails when any unit of either build misses one of these, and also when a
finished layout has no report of its slack at each corner. A build that
fails does not stop the next one.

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
     - 2,048 x 191
     - fakeregfile_64x64
     - 3 x 32
     - 96
   * - released sends
     - 1R1W
     - 2,048 x 229
     - fakeregfile_64x64
     - 4 x 32
     - 128
   * - pair slots
     - 1R1W
     - 2,048 x 32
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
     - 256 x 124
     - fakeregfile_64x64
     - 2 x 4
     - 8
   * - early step-0 send queue
     - 1R1W
     - 256 x 124
     - fakeregfile_64x64
     - 2 x 4
     - 8
   * - write-back queue
     - 1R1W
     - 256 x 43
     - fakeregfile_64x64
     - 1 x 4
     - 4
   * - context snapshots
     - 1R1W
     - 64 x 486
     - fakeregfile_64x64
     - 8 x 1
     - 8
   * - match context copies
     - 1R1W
     - 64 x 114
     - fakeregfile_64x64
     - 2 x 1
     - 2
   * - command staging (2 banks)
     - 1R1W
     - 64 x 512
     - fakeregfile_64x64
     - 8 x 1
     - 16 (10 in the block)
   * - completion staging (8 lanes)
     - 1R1W
     - 64 x 128
     - fakeregfile_64x64
     - 2 x 1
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

That is 626 macros, which is also what synthesis of the units alone counts
(``make synth`` with each unit as its top). Whole-block synthesis keeps 620
in either build (``make synth SYNTH_TOPS=erm_top``). The sequencer reads
only the low 320 bits of the offered command, so synthesis drops the top
three columns of each command staging bank across the unit boundary. Every
other array is 4,096 bits or less and stays in flops.

Constraints
-----------

``syn/erm.sdc`` serves the whole block and every unit, in picoseconds. A port
between two units is timed twice, once in the run of the unit that drives it
and once in the run of the unit that reads it, so its budget is split at one
time in the cycle. The driving unit must settle the port by that time, and
the reading unit may use the rest of the cycle. The output delay on one side
and the input delay on the other therefore add up to the period, and a path
that crosses the boundary meets the clock in the whole block when both unit
runs meet it. Both sides find the same numbers because a net keeps its name
at both ports (``seq_uxp_kill_ctx`` leaves ``erm_coll_seq`` and enters
``erm_uxp`` under that name).

Port delays refer to ``clk_io``, a virtual copy of ``clk`` that stands for
the neighbours' flops. Those flops hang on the same clock tree, so layout
gives ``clk_io`` the tree's latency at each corner at every step after the
floorplan (see Layout settings). Against an ideal edge, hold repair would pad
every input path by the depth of the tree.

======================================================================================= ==================================================================
Constraint                                                                              Value
======================================================================================= ==================================================================
clock ``clk``                                                                           2,500 ps (400 MHz)
clock uncertainty                                                                       50 ps setup, 10 ps hold
ports between units                                                                     split at 600 ps: 600 ps input delay, 1,900 ps output delay
pool's user events (``uxp_comm_user_*``)                                                split at 2,050 ps
``uxp_rx_beat_ready``, ``uxp_tx_*_send_valid``                                          split at 1,300 ps
``scr_tx_rd_ready``, ``scr_cmb_rd_ready``                                               split at 1,000 ps
``seq_cq_cpl``, ``comm_rx_rsp``                                                         split at 800 ps
``cmb_alu_left``, ``cmb_alu_right``                                                     split at 750 ps
ports timed by whole-block synthesis (below)                                            600 ps input delay, 600 ps output delay in unit runs
block interfaces (``m_axi_*``, ``s_axil_*``, ``irq``, ``m_axis_tx_*``, ``s_axis_rx_*``) 600 ps input delay, 600 ps output delay
earliest change at every port                                                           20 ps (input minimum 20 ps, output minimum −20 ps)
a unit's ``rst_n``                                                                      as a port between units
the block's ``rst_n``                                                                   false path
path from an input straight to an output                                                timed on ``clk_through`` alone, with 600 ps input and output delay
``erm_dma`` R-path macros                                                               20 ps hold uncertainty at clock pins
input drive                                                                             ``BUFx2_ASAP7_75t_R``
output load                                                                             2 fF
======================================================================================= ==================================================================

The split sits at 600 ps because the deepest paths at the ports start there.
In ``erm_uxp`` the kill from the sequencer (``seq_uxp_kill_ctx``) runs to the
pair table's done bits, and the receiving side keeps the 1,850 ps that it had
before (the period less the split and the setup uncertainty). The driving
side gets 550 ps. Most outputs come straight from a flop, and a ready or valid
made from a unit's own state fits too. The earlier constraints gave 600 ps
at both sides, so a register-to-output path and the next unit's
input-to-register path could take 3,700 ps together and both pass.

A few ports are split later, where the driving unit makes the port through
logic after its registers and the reading unit takes it into few gates. The
pool's user events keep the split they had. ``erm_comm_table`` writes them
straight into a FIFO, under 400 ps in synthesis, so ``erm_uxp`` may make them
from the pool's free pick and a kill in the same cycle and send them at
2,050 ps. The others were found by synthesizing every unit alone with all
splits at 600 ps. There ``erm_uxp`` missed by up to 555 ps on its receive
ready and its send valids, ``erm_coll_seq`` by 109 ps on its completion
entry and ``erm_scratch`` by 42 ps on its read readies, while the units that
read these ports kept 310 ps (the completion writer) to over 1,100 ps (the
receive parser, the packet builder and the combine path) on them, with wires
taken by fan-out. The split of each moved into that room, so both sides still
add up to the period. The communicator table's answer to the receive parser
(``comm_rx_rsp``) comes from a register file's read data through the row mux
and missed 550 ps by 92.0 ps in the table's layout, while the parser kept
579 ps on it, so it is split at 800 ps. The combine path's operands to the
ALU are split at 750 ps, because ``erm_combine`` missed 550 ps by 48 ps in synthesis (and a
700 ps split by 4.7 ps in layout), while the ALU's layout kept 218 ps on them
at 600 ps.

Some boundaries close under no split, and whole-block synthesis times them.
The driving unit makes these ports through logic after its registers and
missed 550 ps alone, while the reading unit takes them deep into its own
logic or was not measured. In unit runs they keep the earlier 600 ps input
and output delays, which do not add up to the period, so a unit run that
passes says nothing about them. Whole-block synthesis has no unit ports and
times every path through them end to end, and a miss there is mended in the
RTL. They are:

=================================================== ================ ================================
Ports                                               Driving unit     Reading unit
=================================================== ================ ================================
``tx_scr_rd_valid``, ``tx_scr_rd_addr``             ``erm_pkt_tx``   ``erm_scratch``
``dma_scr_rd_valid``, ``dma_scr_rd_addr``           ``erm_dma``      ``erm_scratch``
``cmb_scr_rd_valid``, ``cmb_scr_rd_addr``           ``erm_combine``  ``erm_scratch``
``scr_dma_rd_ready``                                ``erm_scratch``  ``erm_dma``
``uxp_cmb_beat``                                    ``erm_uxp``      ``erm_combine``
``uxp_tx_host_send``                                ``erm_uxp``      ``erm_pkt_tx``
``uxp_seq_post_ready``                              ``erm_uxp``      ``erm_coll_seq``
``tx_uxp_host_start``                               ``erm_pkt_tx``   ``erm_uxp``
``tx_dma_beat_ready``                               ``erm_pkt_tx``   ``erm_dma``
``seq_comm_commit_valid``                           ``erm_coll_seq`` ``erm_comm_table``
=================================================== ================ ================================

The scratch takes every read request into its page translation, with no time
to give. The senders missed 550 ps by 14 ps (``scr_dma_rd_ready`` in the
scratch's layout) to 376 ps (``tx_uxp_host_start`` in the packet builder's
layout), on commit de2c682. Registering these ports, or taking fewer gates after the
registers that drive them, would let them compose.

The NIC and the host bus are not units of the block. Their ports keep the
600 ps of input and output delay that the whole block has always assumed of
them, so the receive parser's ``s_axis_rx_tready``, which follows the
counters' hold request (``cnt_rx_hold``) in the same cycle, is due 600 ps
before the edge.

For hold, every unit may take an input to change 20 ps after the edge at the
earliest, and every output must hold that long. A flop's clock-to-output is
about 30 ps at the fast corner, so an output driven by a flop needs no
buffers, and the unit that reads a port pads the short paths into its own
macros, whose inputs have a 50 ps hold time. The scratch's read data, for
example, enters the packet builder's payload macros within a few gates, and
the packet builder's layout pads it. The earlier constraints assumed 60 ps
at every input but held outputs to 0 ps, so that path was padded in neither
run.

The block's ``rst_n`` is asynchronous and only clears the reset
synchronizer, whose two flops release the core reset on ``clk``, so the path
from ``rst_n`` is false. The release is timed as recovery at every flop that
the core reset clears: in whole-block synthesis from the synchronizer's flop,
and in each unit run from the unit's ``rst_n``, which arrives at the split
like any port between units. Layout buffers the reset and times recovery and
removal at both corners. Synthesis counts the reset net without buffers and
times no removal, so its figure only shows that the release is far from the
clock (see Results).

Paths from input to output
~~~~~~~~~~~~~~~~~~~~~~~~~~

Some paths run from an input port straight to an output port of the same
unit. They are ready signals that answer a valid or an address in the same
cycle, operands on their way to the ALU, selects from settled configuration,
the reset of the register port, the pool's user events, and the dead-work
flags, busy bits and scratch valids that the DMA engine and the packet
builder derive from the sequencer's context keys. Registering any of them
would move a handshake or a result by a cycle at the unit's ports.

Split budgets leave such a path no time, because its input delay and output
delay already fill the cycle. The paths from an input to an output are
therefore false on ``clk_io`` and timed on a second virtual clock,
``clk_through``, which carries the 600 ps input and output delays of the
earlier constraints (450 ps at the pool's user events) and so leaves each
such path the 1,300 ps it had before. ``clk_through`` has no path to or from
a register. That exception keeps a unit's layout from spending more on these
paths than before, but it does not make them compose. The whole-block
synthesis, which has no unit ports, times every chain that they form end to
end. Every unit synthesized alone lists these paths in ``io_paths.txt``
beside its netlist.

We first gave these paths a maximum delay of both port delays plus 1,300 ps.
Synthesis gives each output one due time, though, and held the paths from
inputs to that of the output's register paths, so in ``erm_combine`` it
found the clock out of reach and slowed every path. A clock of their own
gives them a due time of their own.

Three chains cross two units in one cycle:

* ``uxp_cmb_beat`` through ``erm_combine`` to ``cmb_scr_rd_valid`` and
  ``cmb_scr_rd_addr``, then through ``erm_scratch`` to its read readies,
* ``regs_cq_cfg`` through ``erm_cq_writer`` to ``cq_seq_ready``, then through
  ``erm_coll_seq`` to ``seq_cq_cpl``,
* ``comm_all_destroy_comm`` through ``erm_coll_seq`` to
  ``seq_comm_admit_valid``, then through ``erm_comm_table`` to
  ``comm_seq_rd_ready``, ``comm_seq_commit_ready`` and ``comm_regs_cmd_ready``.

The communicator table pushes the admission into a FIFO, but the readies of
its lookup, commit and register command ports follow the admission in the
same cycle, so the third chain does not end at the FIFO.

The next table gives the worst path from each input that reaches an output
straight, with its slack on ``clk_through``, from the synthesis step of each
unit's ``make pnr`` run on commit 087d2e4 (HPC build). Like the ideal slack,
these figures take wires by fan-out before any repair, so they point to
paths and do not grade them. The DMA engine's ``dma_seq_load_ready``, for
example, shows −138.9 ps here, and its layout meets every path on
``clk_through``. ``erm_alu``, ``erm_counters``, ``erm_sq_fetch`` and
``erm_watchdog`` have no such path. The list of ``erm_combine`` stops at
2,000 paths, which all start at
``uxp_cmb_beat`` (most of them end at the ALU operands).

============== ========================= =========================== ==========
Unit           From                      To (worst)                  Slack
============== ========================= =========================== ==========
erm_combine    ``uxp_cmb_beat``          ``cmb_scr_rd_valid``        229.8 ps
erm_cq_writer  ``regs_cq_cfg``           ``cq_seq_ready``            770.7 ps
erm_pkt_rx     ``cnt_rx_hold``           ``s_axis_rx_tready``        1,213.2 ps
erm_pkt_tx     ``seq_tx_ctx_keys``       ``tx_uxp_host_start``       562.9 ps
erm_pkt_tx     ``uxp_tx_ctl_valid``      ``tx_uxp_ctl_ready``        952.2 ps
erm_regs       ``rst_n``                 ``s_axil_awready``          1,035.9 ps
erm_scratch    ``cmb_scr_rd_addr``       ``scr_tx_rd_ready``         172.8 ps
erm_coll_seq   ``cq_seq_ready``          ``seq_cq_cpl``              404.7 ps
erm_coll_seq   ``comm_all_destroy_comm`` ``seq_uxp_snap_valid``      787.9 ps
erm_coll_seq   ``scr_seq_free_pages``    ``seq_sq_free_pages``       1,181.7 ps
erm_comm_table ``seq_comm_admit_valid``  ``comm_seq_rd_ready``       996.8 ps
erm_dma        ``seq_dma_load``          ``dma_seq_load_ready``      −138.9 ps
erm_dma        ``seq_dma_wb``            ``dma_seq_wb_ready``        254.5 ps
erm_dma        ``seq_dma_ctx_keys``      ``dma_scr_rd_valid``        658.6 ps
erm_uxp        ``cmb_uxp_done_valid``    ``uxp_tx_local_send_valid`` 312.8 ps
erm_uxp        ``seq_uxp_kill_ctx``      ``uxp_comm_user_gen``       644.1 ps
erm_uxp        ``rx_uxp_beat_valid``     ``uxp_seq_post_ready``      1,049.2 ps
erm_uxp        ``seq_uxp_post_valid``    ``uxp_rx_beat_ready``       1,063.7 ps
============== ========================= =========================== ==========

Layout settings
~~~~~~~~~~~~~~~

Every unit is laid out with a 2 um halo around each macro, a core
utilization of 45% and hold repair aiming at zero slack. The scratch places
its macros from a script of its own (see Scratch floorplan), and the DMA
engine differs as described below.

Layout times each corner in a timing mode of its own. The flow loads the
slow-corner libraries and the constraints of each step into one mode. At
every step that times or repairs (floorplan, global placement, resizing,
repair after placement, the clock tree, global and detailed routing and the
final report), ``syn/corner_modes.tcl`` then reads the fast-corner libraries
and copies those constraints into the modes ``WC`` and ``BC``, each with the
scene of its corner. ``clk_io`` then follows the clock tree in each mode. In
``erm_watchdog`` after the clock tree it came 140.5 to 142.6 ps after the
edge at the slow corner and 74.3 to 78.2 ps at the fast one.

A virtual clock takes one latency in a mode. With both corners in one mode,
``clk_io`` spanned the earliest clock pin at the fast corner to the latest at
the slow one (248 ps to 533 ps in ``erm_dma``), so an input's hold check at
the slow corner launched long before the capturing flop's clock, and hold
repair padded nearly every port bit of ``erm_dma`` for a miss that no real
neighbour causes. On commit 9c765e7 the modes took the hold buffers of the
nine units laid out both ways from 53,289 + 8,994 to 41 + 1,909.

The HPC build's DMA engine keeps a 4 um halo round its macros. With 2 um,
the macro placer packed the 16 macros of the write-back line buffer into the
lower left corner of the die, in five columns with their pins facing the
edge, and global routing stopped with 3,053 nets to leave that corner across
2,293 tracks. The AI engine routes with 2 um on its own placement, and with
4 um its FP8 payload wrapper's ready ended 25.0 ps late, so it keeps 2 um.
The layout run is told its build for this.

The HPC build's DMA engine's hold repair also aims 5 ps above zero, and the
macros that its R path writes (the reorder buffer and the hold queue) carry
10 ps more hold uncertainty at their clock pins in both builds. Routing moves
the short paths from the AXI read data after the last hold repair. Without
the margin, the HPC engine missed hold at the fast corner by 0.8 ps from
``m_axi_rdata[103]`` to its first register (``u_rd_resp.r_data_q1[103]``),
and an earlier layout missed by 1.0 ps into the hold queue's macros in spite
of the extra uncertainty. With the margin, repair added 15,704 + 9,589 hold
buffers against 15,784 + 8,380 without it. On the earlier trees with one
mode for both corners, a margin for the whole unit had taken hold repair to
its buffer limit.

The AI build's DMA engine aims its hold repair 10 ps above zero and is laid
out at 40% core utilization. With the 5 ps margin at 45% its repair after
global routing ended 5.4 ps above zero, and after detailed routing the path
from the R path's second data register (``u_rd_resp.w_data_q2[639]``) into
a hold-queue macro missed hold by 2.6 ps at the fast corner, and an input of
the host-write port (``cmb_dma_hostwr[1209]``) by 0.5 ps at the slow one.
With 8 ps at 45%, and in an earlier run with 10 ps at 45%, global routing
stopped on congestion. At 40% the 10 ps margin routes and the unit passes
(see Layout), on a die of 269,245 um2 against 239,552 um2 at 45%.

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

Scratch floorplan
~~~~~~~~~~~~~~~~~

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

Results
-------

Every figure below names the make target and the commit it comes from.
Synthesis, layout and the netlist tests ran from clean clones of commit
087d2e4, whose RTL, constraints, layout settings and scripts are those of
this tree in all but comments; the commits after it change documents and add
a lint directive around one signal of the ALU adder, which changes no logic.
Plain ``make synth`` and plain ``make pnr`` ran side by side on one machine
of eight cores, each tool with eight threads, and ``make formal`` and ``make
gate`` ran beside them for part of the time, so the wall times vary with the
load.

Synthesis
~~~~~~~~~

The estimated slack times the netlist as layout will see it, with buffered
nets and a clock tree. The ideal slack in ``build/syn/summary.rst`` takes
wires by fan-out before any repair and is far more pessimistic on nets of
high fan-out, so it is only a pointer to paths. The reset release is the
worst recovery check from the synchronizer's flop (or a unit's ``rst_n``) to
the flops that the core reset clears, timed with the reset net unbuffered.
``make synth`` fails when the block or a unit alone misses the clock by the
estimate or misses recovery. The estimate of a top is the worst path of its
report, which times the top and, separately, each module that synthesis kept
whole inside it.

=================================== ============== ============== ==============================================
Figure                              HPC build      AI build       Measured by
=================================== ============== ============== ==============================================
cells in the block                  1,147,020      1,190,229      ``make synth``
registers in the block              221,716        234,072        ``make synth``
macros in the block                 620            620            ``make synth``
area in the block (um2)             467,209        473,606        ``make synth``
estimated setup slack of the block  32.4 ps        2.2 ps         ``make synth``
reset release slack of the block    2,098.2 ps     2,098.2 ps     ``make synth``
=================================== ============== ============== ==============================================

Both columns, and the units below, come from one run of plain ``make synth``
on commit 087d2e4 from a clean clone (see Results), which took 23.7 minutes
for both builds beside the layouts of ``make pnr``. A run on commit b034586,
with the same RTL and settings, gave the same figures in 19.7 minutes with
nothing else running. The whole block needs about 7 GB in synthesis, and on this machine the kernel's out-of-memory killer has
stopped whole-block runs while simulations held most of the memory.

In the HPC build the worst paths of the block lie inside the ALU's FP64
adders, from ``u_alu/g_hpc.g_fp64[9].u_fadd.small_operand_q2[0]`` to
``u_alu/g_hpc.g_fp64[9].u_fadd.sum_q3[55]`` with 32.4 ps. The worst path
between units is the chain from the match pipeline's combine queue through
the combine path into the ALU (``u_uxp/u_cmb_fifo.rd_ptr_q[0]`` to
``u_alu/g_hpc.g_int[7].u_int.result_q[127]``) with 37.8 ps. In the AI build
the worst path of the block lies inside the completion writer, from
``u_cq_writer/u_burst_fifo.rd_ptr_q[0]`` to ``u_cq_writer/ready_q[8]``, with
2.2 ps, and the same chain into the ALU has 10.3 ps. The estimate of the
block is that of its worst path, so every path through the ports that only
whole-block synthesis times (see Constraints), and every chain through two
units, meets the clock in both builds. The core reset leaves the
synchronizer's flop through inverters that drive about 63,000 pins each, and
its recovery meets the clock by 2,098.2 ps with those nets unbuffered.

The FP64 adders set the HPC ALU's worst path. Their sum stage used to
complement the aligned operand and add the carry in as a third term, and
synthesis built that stage as a chain of full adders that missed the clock
by 3.6 ps in the ALU alone. The complement is now registered with the aligned
operand a stage earlier, and the carry in rides in an extra low bit of both
addends, so the stage is a sum of two operands. The latency is unchanged.

Each unit synthesized alone as a top gives the next table. The estimate of a
unit alone counts its split budgets at every port, and the earlier 600 ps
budgets at the ports that only whole-block synthesis times. A unit that
misses here has a register-to-output path or an input-to-register path
longer than its share of the cycle. The ten units whose RTL is the same in
both builds gave the same figures in both, and only their HPC rows are
shown.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Macros
     - Estimated slack
     - Reset release
     - Worst path by the estimate
   * - erm_watchdog
     - HPC
     - 6,380
     - 1,210
     - 0
     - 101.2 ps
     - 1,706.1 ps
     - ``visit_count_q1[0]`` to ``fired_q[60]``
   * - erm_counters
     - HPC
     - 11,076
     - 12,493
     - 4
     - 121.5 ps
     - 1,745.4 ps
     - ``rd_ram_q`` to ``cnt_regs_rd_ready``
   * - erm_regs
     - HPC
     - 17,700
     - 2,802
     - 0
     - 239.5 ps
     - 1,687.3 ps
     - ``stage_chunk_q[0]`` to ``regs_comm_cmd[25]``
   * - erm_sq_fetch
     - HPC
     - 18,599
     - 6,252
     - 16
     - 5.7 ps
     - 1,694.7 ps
     - ``regs_sq_cfg[614]`` to ``fetch_want_q[7]``
   * - erm_combine
     - HPC
     - 29,943
     - 6,613
     - 23
     - 154.3 ps
     - 1,400.0 ps
     - ``uxp_cmb_beat[1270]`` to ``u_operand.forward_line_q[919]``
   * - erm_pkt_rx
     - HPC
     - 32,300
     - 4,670
     - 0
     - 4.2 ps
     - 1,531.0 ps
     - ``u_side_fifo.rd_ptr_q[0]`` to ``rx_uxp_beat[963]``
   * - erm_comm_table
     - HPC
     - 32,836
     - 47,061
     - 104
     - 1.1 ps
     - 1,672.4 ps
     - ``uxp_comm_user_valid`` to ``u_user_fifo.count_q[3]``
   * - erm_cq_writer
     - HPC
     - 33,649
     - 8,298
     - 16
     - 9.4 ps
     - 1,690.6 ps
     - ``u_beat_fifo.rd_ptr_q[0]`` to ``cq_dma_beat[1120]``
   * - erm_pkt_tx
     - HPC
     - 41,393
     - 13,260
     - 32
     - 8.2 ps
     - 1,689.9 ps
     - ``u_sendq.host_fetch_q[0]`` to ``tx_dma_rd[12]``
   * - erm_scratch
     - HPC
     - 49,822
     - 100,528
     - 64
     - 42.2 ps
     - 1,755.4 ps
     - ``u_xlate.entry_vpage_q[2][4]`` to ``scr_tx_rd_ready``
   * - erm_coll_seq
     - HPC
     - 158,886
     - 36,795
     - 60
     - 45.3 ps
     - 1,557.8 ps
     - ``u_issue.cpl_out_cq_hot[5]`` to ``seq_cq_cpl_valid``
   * - erm_alu
     - HPC
     - 162,862
     - 22,539
     - 0
     - 3.3 ps
     - 1,744.1 ps
     - ``small_operand_q2[56]`` to ``sum_q3[56]``
   * - erm_uxp
     - HPC
     - 288,122
     - 113,504
     - 234
     - 12.2 ps
     - 1,616.3 ps
     - ``u_match.rx_hdr_m1[67]`` to ``u_match.u_holdoff_local.entry_q[1][134]``
   * - erm_dma
     - HPC
     - 289,065
     - 95,609
     - 73
     - 4.1 ps
     - 1,685.1 ps
     - ``u_rd_req.u_load_fifo.rd_ptr_q`` to ``u_busy.queued_q[26][7]``
   * - erm_regs
     - AI
     - 17,839
     - 2,820
     - 0
     - 236.4 ps
     - 1,687.3 ps
     - ``stage_chunk_q[0]`` to ``regs_comm_cmd[25]``
   * - erm_alu
     - AI
     - 145,256
     - 20,021
     - 0
     - 7.2 ps
     - 1,745.1 ps
     - ``cmb_alu_right[152]`` to ``g_fp32[4].u_fadd.align_shift_q1[0]``
   * - erm_coll_seq
     - AI
     - 158,452
     - 36,764
     - 60
     - 38.7 ps
     - 1,557.8 ps
     - ``u_admit.pages_q[5]`` to ``seq_wd_start_valid``
   * - erm_dma
     - AI
     - 353,015
     - 104,779
     - 73
     - 4.3 ps
     - 1,678.0 ps
     - ``u_rd_req.u_load_fifo.rd_ptr_q`` to ``u_busy.queued_q[41][7]``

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

The netlists are those of ``make synth`` on commit 087d2e4 (see
Synthesis), and both builds ran ``make gate`` on them (``make gate`` and
``make gate GATE_BUILD=ai``), beside the layouts of ``make pnr``.

=========================== ======= ========== =========================================
Test                        Build   Design     Result
=========================== ======= ========== =========================================
reset from X                HPC     RTL        pass, 6,541 output checks
reset from X                HPC     netlist    pass, 6,541 output checks
``p2_one_chunk``            HPC     netlist    pass, 2,072 cycles, 2 packets, 4 completions
reset from X                AI      RTL        pass, 6,541 output checks
reset from X                AI      netlist    pass, 6,541 output checks
``p2_one_chunk``            AI      netlist    pass, 2,072 cycles, 2 packets, 4 completions
=========================== ======= ========== =========================================

``make gate`` took 1.7 min for its three runs on the HPC build and 1.3 min
on the AI build.

Layout
~~~~~~

Layout figures come from one run of plain ``make pnr`` on commit 087d2e4,
which laid out the fourteen units of the HPC build and then the four units
of the AI build in 124.3 minutes, and passed. Cells count the standard
cells after repair, without fillers. WC is the slow corner (SS, 0.63 V,
100 C) and BC the fast one (FF, 0.77 V, 0 C). Hold buffers are those that
repair added after the clock tree and after global routing. A unit passes
when every signal net is routed, the router reports no DRC violation, setup
and hold slack are not negative at either corner, and its routed netlist is
proved equal to its RTL. Each wall time is that of the unit's part of
``make pnr``, with synthesis, layout and equivalence, in the order the run
took them.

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
     - Wall time
   * - erm_regs
     - HPC
     - 255.5 ps
     - 408.6 ps
     - 40.6 ps
     - 23.5 ps
     - 0
     - 24,179 of 24,179
     - 45 + 229
     - proved
     - 2.5 min
   * - erm_counters
     - HPC
     - 306.0 ps
     - 431.1 ps
     - 41.4 ps
     - 21.8 ps
     - 0
     - 13,577 of 13,577
     - 9 + 201
     - proved
     - 1.8 min
   * - erm_watchdog
     - HPC
     - 378.5 ps
     - 471.0 ps
     - 40.0 ps
     - 20.8 ps
     - 0
     - 7,193 of 7,193
     - 0 + 30
     - proved
     - 1.3 min
   * - erm_sq_fetch
     - HPC
     - 90.2 ps
     - 220.2 ps
     - 3.2 ps
     - 4.9 ps
     - 0
     - 29,714 of 29,714
     - 1,397 + 537
     - proved
     - 2.1 min
   * - erm_cq_writer
     - HPC
     - 56.0 ps
     - 306.8 ps
     - 64.3 ps
     - 10.9 ps
     - 0
     - 43,525 of 43,525
     - 63 + 585
     - proved
     - 2.9 min
   * - erm_comm_table
     - HPC
     - 10.5 ps
     - 165.2 ps
     - 19.3 ps
     - 9.1 ps
     - 0
     - 52,516 of 52,516
     - 228 + 3,034
     - proved
     - 4.8 min
   * - erm_coll_seq
     - HPC
     - 46.2 ps
     - 302.4 ps
     - 33.7 ps
     - 12.7 ps
     - 0
     - 201,759 of 201,759
     - 5,861 + 3,671
     - proved
     - 9.6 min
   * - erm_uxp
     - HPC
     - 145.1 ps
     - 355.5 ps
     - 20.4 ps
     - 13.7 ps
     - 0
     - 390,580 of 390,580
     - 5,558 + 8,210
     - proved
     - 23.7 min
   * - erm_combine
     - HPC
     - 112.6 ps
     - 226.2 ps
     - 4.7 ps
     - 2.7 ps
     - 0
     - 54,007 of 54,007
     - 7,967 + 728
     - proved
     - 3.1 min
   * - erm_alu
     - HPC
     - 212.3 ps
     - 427.9 ps
     - 24.7 ps
     - 11.5 ps
     - 0
     - 185,470 of 185,470
     - 254 + 3,313
     - proved
     - 6.8 min
   * - erm_scratch
     - HPC
     - 79.6 ps
     - 342.6 ps
     - 32.5 ps
     - 10.7 ps
     - 0
     - 92,770 of 92,770
     - 114 + 13,718
     - proved
     - 6.0 min
   * - erm_dma
     - HPC
     - 79.9 ps
     - 314.3 ps
     - 13.3 ps
     - 5.6 ps
     - 0
     - 374,487 of 374,487
     - 15,704 + 9,589
     - proved
     - 17.3 min
   * - erm_pkt_tx
     - HPC
     - 12.6 ps
     - 273.0 ps
     - 12.9 ps
     - 5.4 ps
     - 0
     - 62,553 of 62,553
     - 3,338 + 1,182
     - proved
     - 3.8 min
   * - erm_pkt_rx
     - HPC
     - 38.3 ps
     - 289.1 ps
     - 4.5 ps
     - 5.5 ps
     - 0
     - 42,624 of 42,624
     - 0 + 0
     - proved
     - 2.1 min
   * - erm_regs
     - AI
     - 256.3 ps
     - 409.7 ps
     - 50.5 ps
     - 25.9 ps
     - 0
     - 24,376 of 24,376
     - 44 + 229
     - proved
     - 1.9 min
   * - erm_alu
     - AI
     - 170.8 ps
     - 438.6 ps
     - 38.9 ps
     - 15.3 ps
     - 0
     - 163,817 of 163,817
     - 29 + 1,628
     - proved
     - 5.0 min
   * - erm_coll_seq
     - AI
     - 23.2 ps
     - 296.9 ps
     - 53.3 ps
     - 10.9 ps
     - 0
     - 200,759 of 200,759
     - 6,591 + 3,014
     - proved
     - 9.3 min
   * - erm_dma
     - AI
     - 45.4 ps
     - 271.3 ps
     - 29.8 ps
     - 11.1 ps
     - 0
     - 459,586 of 459,586
     - 11,394 + 26,896
     - proved
     - 20.2 min

============== ===== ======= ====== =========
Unit           Build Cells   Macros Die (um2)
============== ===== ======= ====== =========
erm_watchdog   HPC   7,712   0      3,121
erm_counters   HPC   14,927  4      29,487
erm_regs       HPC   24,445  0      6,874
erm_sq_fetch   HPC   29,221  16     15,027
erm_pkt_rx     HPC   40,670  0      11,210
erm_cq_writer  HPC   42,884  16     19,569
erm_combine    HPC   53,228  23     16,723
erm_comm_table HPC   55,808  104    109,154
erm_pkt_tx     HPC   62,364  32     31,202
erm_scratch    HPC   104,155 64     230,397
erm_alu        HPC   185,017 0      51,893
erm_coll_seq   HPC   205,397 60     84,714
erm_dma        HPC   391,710 73     219,002
erm_uxp        HPC   403,936 234    259,410
erm_regs       AI    24,646  0      6,917
erm_alu        AI    163,195 0      46,195
erm_coll_seq   AI    201,121 60     84,645
erm_dma        AI    474,510 73     269,245
============== ===== ======= ====== =========

Every signal net of every layout above is routed, the router left no DRC
violation in any of them, every routed netlist is proved equal to its RTL,
and setup and hold are met at both corners in every unit of both builds.
The thinnest setup slack is that of the communicator table (10.5 ps at the
slow corner) and the thinnest hold slack that of the combine path (2.7 ps at
the fast corner).

The ten units that the AI build does not change read no build setting of
the package, so their RTL is the same in both builds and ``make synth``
gives them the same figures in both (see Synthesis). ``make pnr`` lays them
out once, from the HPC build, and those layouts stand for both builds.

The whole block is about 1.1 million cells and is not laid out, because it
is far past the size at which a single layout stays practical.

AI build
~~~~~~~~

Four units differ between the builds: the ALU, the sequencer, the register
block and the DMA engine. Their rows are in the layout tables above with
``AI`` in the build column, and all four pass. The DMA engine, with the FP8
conversion units at its client boundaries, is the largest unit of either
build (474,510 cells on a die of 269,245 um2 at 40% utilization),
and its hold repair adds the most buffers (11,394 + 26,896) to reach its 10 ps
margin (see Layout settings). It meets setup by 45.4 ps at the slow
corner and hold by 11.1 ps at the fast one.

Run times
~~~~~~~~~

The layout table above gives the wall time of each unit in ``make pnr``.
The other runs of commit 087d2e4 took:

=========================== ============= =================================================================
Run                         Wall time     Load
=========================== ============= =================================================================
``make synth``              23.7 min      beside ``make pnr``, and ``make formal`` for 12 minutes
``make pnr``                124.3 min     beside ``make synth``, ``make formal`` and ``make gate`` for part of it
``make gate``               1.7 min       beside ``make pnr``
``make gate GATE_BUILD=ai`` 1.3 min       beside ``make pnr``
=========================== ============= =================================================================

The largest layout, that of ``erm_uxp``, needed about 14 GB of memory in
earlier runs; this run did not measure it.
