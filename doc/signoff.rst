Sign-off checks
===============

Three checks grade the testbench rather than the design. Planted faults show
whether a test notices a wrong line, coverage shows which lines and branches
the tests reach, and formal proofs close the properties that random traffic
reaches least reliably. Each has its own make target, and each fails on any
result it cannot vouch for, including a run that did not finish.

Planted faults
--------------

A planted fault (a mutant) is a deliberate one-line bug. It is applied only
to a copy of ``rtl/`` under ``build/mutants/<id>/`` and never to the
repository's RTL, and every row of ``dv/mutants/table.tsv`` is such a test bug,
not a design bug.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/draw.py UNIT`` draws a unit's share once, from the unit's RTL as
committed, and appends it to the table. It first lists every line on which at
least one operator of ``dv/mutants/operators.txt`` applies. Declarations,
reset conditions, loop headers and lint sinks are left out. Each line is then
sorted into control or datapath. A condition, a one-bit flag or a line that
names a valid, ready, state, counter, pointer or similar word counts as
control, and everything else counts as datapath. ``shuf`` picks the lines from
each pool and then the operator among those that apply. It reads its random
bytes from ``dv/mutants/random_source.bin``, at an offset fixed by the row id,
so a draw never depends on an earlier one.

The table is committed before any run. A row leaves it only when its line is
gone or the fault does not build, and ``draw.py --refill UNIT`` then draws a
replacement, so later draws only add rows. A unit is drawn in the landing
where its own unit tests first pass.

==================== ===== ======= ========
Unit                 Share Control Datapath
==================== ===== ======= ========
Collective sequencer     4       2        2
DMA engine               4       2        2
Matcher (uxp)            4       2        2
Reduction ALU            3       1        2
Communicator table       3       2        1
Command fetch            2       1        1
Completion writer        2       1        1
Scratch manager          2       1        1
Packet builder           2       1        1
Receive parser           2       1        1
Registers                2       1        1
Total                   30      15       15
==================== ===== ======= ========

Each row names the test that must catch it, a unit test for now and a
top-level test later. A test added for a survivor follows the first one after
a comma.

Running them
~~~~~~~~~~~~

``make mutants`` runs every row with ``dv/mutants/run.py``. The runner copies
``rtl/``, ``dv/`` and ``include/`` into the row's folder, plants the fault,
and runs the row's tests there with the same simulator command as
``make test``. Each test is run once on an unmodified copy first, and a test
that fails there makes its rows fail too. A row is judged as follows.

=========== ======================================================================
Result      Meaning
=========== ======================================================================
killed      a test failed, through a check, an assertion or its own cycle watchdog
survived    every test passed
equivalent  it survived and its job in ``dv/mutants/equivalent.txt`` proved it equal
waived      it survived and ``dv/mutants/waivers.txt`` gives the reason
build error the fault does not compile, so the row must leave the table
timeout     the two-minute wall-clock limit was reached, which is not a kill
line gone   the old text is no longer in the file
=========== ======================================================================

The target fails unless every row is killed, equivalent or waived, and at
most two rows may be waived. An equivalence job runs ``eqy`` in the row's
folder with ``gold/`` as the repository's RTL and ``rtl/`` as the mutated
copy.

Coverage
--------

``make coverage`` builds every unit test and every top-level test of the test
list in Verilator with ``--coverage-line`` and ``--coverage-user``. The line
option also gives Verilator's branch points. The tests run with their own
seeds and arguments, and ``verilator_coverage`` merges what the passing runs
recorded into ``build/coverage/merged.dat`` (with an lcov copy beside it).

``dv/coverage/run.py`` then sums each point over instances and tests and
reports line and branch coverage for every file of the two shipped file lists.
The target is 90% of lines and 90% of branches in each file. The target also
fails on a test that does not build or does not finish in Verilator, on a
file with procedural code but no points, and on a cover point of a testbench
or checker that was never hit. A test that runs to its end but fails in
Verilator is listed and left out of the count, because the simulator is the
judge of a test. ``dv/coverage/exclusions.txt`` takes a file or a line range
out of the count, and every exclusion carries its reason on the same line.

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``dv/formal/sby/`` and then the
simulations of the same properties. A proof harness (``*_prop.sv``)
instantiates the block at a small size, holds reset in the first cycle and
leaves every input free afterwards, resets included. Each property is a
clocked ``assert property`` of one expression. A harness that needs a shadow
model keeps it in plain registers, so the proof and the property read the
same way.

Order through the FIFO is proved with one tracked entry. A free input picks
any pushed entry, the harness counts the entries ahead of it, and the entry
must leave with its own data when that count reaches zero. That covers order,
loss and duplication for every entry at once. The arbiter's watched input is
picked the same way, by a free value latched in the first cycle.

A cover job per size shows that the interesting states are reachable, so no
proof passes on an empty set of traces. A job that ends without an answer
counts as failed.

============== ================================================== ============ ===============
Block          Property                                           Sizes        Proof
============== ================================================== ============ ===============
``erm_fifo``   no push while full, no pop while empty             depth 3, 4   unbounded (PDR)
``erm_fifo``   fill count equals pushes minus pops, within depth  depth 3, 4   unbounded (PDR)
``erm_fifo``   every entry leaves in order with its own data      depth 3, 4   unbounded (PDR)
``erm_rr_arb`` grant one-hot, only to a requester, index agrees   4, 5 inputs  unbounded (PDR)
``erm_rr_arb`` a waiting input sees at most N-1 other grants      4, 5 inputs  unbounded (PDR)
``erm_rr_arb`` with every grant taken, granted within N cycles    4, 5 inputs  unbounded (PDR)
``erm_alu``    valid out exactly ``ALU_STAGES`` cycles after in   HPC and AI   unbounded (PDR)
``erm_alu``    the tag leaves with its line                       HPC and AI   unbounded (PDR)
============== ================================================== ============ ===============

The same properties are written as concurrent assertions in bound checkers
(``*_sva.sv`` with their ``*_sva_bind.sv``). The testbenches
``tb_fifo_sva``, ``tb_rr_arb_sva`` and ``tb_alu_sva`` drive random traffic
with resets in mid-traffic through them, and ``dv/formal/sby/tests.txt`` lists
their runs. The ALU checker also asserts that only the lane array of the
line's format is enabled, and only for a valid line. The ports cannot show
that, because idle lanes keep stale values, so it has no proof.

Proofs of the engine's own units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units take their sizes from ``erm_pkg`` rather than from parameters, so
none of them can be made smaller by a parameter. Each job therefore starts by
writing a copy of the package with a few sizes changed
(``shrink_pkg.py``, called from the job's script), and the RTL itself is read
unchanged. The RAM wrappers become flop arrays of the smaller size.

Every harness plays the units around the block under proof. Its assumptions
are the rules of the unit interfaces, for example that the sequencer frees a
context's pages only after their allocation is done and with the same page
count, or that an ID comes back from the R path only after its burst went
out. A harness reads the block's internal signals only where the ports do
not show an event (the pool's frees and the block it takes), and to state the
invariants that make an induction close, which are proved with the rest. The
same properties are bound as concurrent assertions into the units (``*_chk.sv`` in the unit's ``chk.f``), so every unit test and
top-level test checks them too, and ``make formal`` runs ``tb_seq``,
``tb_uxp``, ``tb_uxp_pairs``, ``tb_dma`` and ``tb_scratch`` once more for that
reason.

Some proofs are bounded, because neither PDR nor induction closed within the
time that CI allows. A bounded proof shows that no trace from reset of the
given number of cycles breaks a property, and nothing beyond. The table gives
the depth of each.

.. list-table::
   :header-rows: 1
   :widths: 14 46 20 20

   * - Block
     - Property
     - Sizes
     - Proof
   * - free list and page map
     - a page is popped only from the list and given back only by its owner,
       an allocation done owns its pages and a free done owns none, the free
       count equals the list less the pages reserved, and every job gets its
       done
     - 2 contexts, 4 pages, one read client
     - bounded, 20 cycles with the page map port free of translations, with
       and without requests for 0 pages, and 16 cycles with free translations
   * - admission
     - no two admissions in adjacent cycles, and one allocation request for
       each admission, taken before the next (the context table's proofs
       assume these)
     - 4 contexts
     - unbounded (PDR)
   * - context table
     - an admission takes a free context, a completion ends a live one, and
       the live count agrees
     - 4 contexts
     - unbounded (3-induction)
   * - context table
     - pages are freed once, only after their allocation, and are back before
       the context ends
     - 4 contexts
     - bounded, 18 cycles
   * - unexpected pool
     - a block is taken only when free, the free map equals the blocks held by
       live entries, an entry takes no more blocks than it reserved, an entry
       is freed only once its fill has closed, and the free blocks equal the
       total less the reservations and cover what is still owed
     - 4 entries, 4 blocks of 8 lines, 2 contexts, 4 communicators
     - unbounded (2-induction)
   * - AR issuer
     - a read ID is taken only when free and is on the bus for one burst at a
       time, and a buffer block goes to one client and only when free
     - 4 IDs, 4 blocks
     - unbounded (PDR)
   * - match pipeline
     - an arrival and a post of one key never both miss: an arrival sees a
       post committed before it, a post claims an arrival already in the
       pool, and the two are never left waiting for each other
     - 2 contexts, 2 pairs, a shadow pool for the watched key
     - bounded, 24 cycles
   * - pair state
     - every posted pair is reported done once, only when its receive is done
       and no send is owed, and within ``4 * N_SLOTS + 4`` cycles of finishing,
       and a retry is taken only for a pair not yet reported
     - 2 contexts, 2 pairs
     - unbounded (PDR)

A task that fails with a counterexample would be listed in
``dv/formal/sby/known_failures.txt`` with its reason. ``make formal`` counts
such a task only while it fails as listed, and a listed task that passes fails
the target until it leaves the list. The list is empty today.

The first runs of these proofs found three faults of the RTL, which are fixed.
Each has a unit test that failed before the fix and passes with it, and a
checker assertion that any other test meeting the case would trip.

=================================== ====================================================== ==========================
Task                                Fault                                                  Unit test
=================================== ====================================================== ==========================
``erm_scratch_pages/any_pages``     A free of 0 pages taken in the cycle the last page of  ``tb_scratch``
                                    the previous free came back shared its done pulse. A
                                    free now waits out that cycle.
``erm_uxp_pool/prove``              A post that released an entry still being filled       ``tb_uxp``
                                    (a mismatch) freed it at once, and the blocks its
                                    fill took afterwards had no owner while the free
                                    count held them. The free now waits for the fill.
``erm_uxp_pairs/prove``             A retry taken in the cycle the done picker took its    ``tb_uxp_pairs``
                                    pair left the pair reported done with a resend owed.
                                    The picker now skips that pair for the cycle. A pair
                                    reported by the fast path also showed active in the
                                    cycle of its done, so a retry could be taken after
                                    the done. It now leaves the active set in that cycle.
=================================== ====================================================== ==========================

The checker assertions are ``free_done_each`` in the free list,
``a_no_free_while_filling`` in the pool, and ``a_retry_not_at_pick`` and
``a_done_not_active`` in the pair state.

The match pipeline's harness watches one key, picked by free values in the
first cycle, and stands in for the pool for that key, so an admission is seen
by a lookup in its own cycle as the pool forwards it. With the stage 1
forwarding of the posted-receive valid bit removed from a copy of the RTL, the
proof fails at step 4. Kills are left out of this harness.

Not yet proved is the order of each client's data through the read reorder
buffer (the R path and the buffer readers, ``erm_dma_rd_resp`` and
``erm_dma_rob_rd``).

Results
-------

These results were measured on the committed tree of this landing. All three
targets run outside CI until every unit runs at the top level.

=================================== ================= ===============================================
Check                               Target            Result
=================================== ================= ===============================================
18 proofs and 12 cover jobs         ``make formal``   all pass
11 assertion simulations            ``make formal``   all pass
30 planted faults                   ``make mutants``  fails, 7 survivors and 2 time-outs
Line and branch coverage            ``make coverage`` fails, 3 files below 90%
=================================== ================= ===============================================

Fault results
~~~~~~~~~~~~~

Of the 30 rows, 19 are killed, row 4 is proved equivalent and row 26 is
waived. Row 2 left the table because its reset value did not build on an enum,
and row 4 was drawn in its place. Row 1 first survived the ALU unit test, because an integer lane
enabled on an idle cycle only reloads stage registers that no valid line
reads. The lane-enable assertion above now catches it. Row 4 swaps the
operands of a shift by ``IMAN_W - MAN_W``, which is zero in every lane the ALU
builds, and ``eqy`` proves the three lane formats equal.

The rows below still fail the target. Each needs a test from the unit's
owner, and the table names the test that should catch it.

=== ======================= ============ ==========================================================
Row Unit                    Result       What the test misses
=== ======================= ============ ==========================================================
10  Communicator table      time-out     ``tb_comm`` hangs without a cycle watchdog
12  Collective sequencer    time-out     ``tb_seq`` hangs without a cycle watchdog
13  Collective sequencer    survived     the ring head that completions carry is never checked
14  Collective sequencer    survived     no two early aborts are waiting at once
15  Collective sequencer    survived     the early-abort table never overflows
17  DMA engine              survived     no read request is offered in reset or the cycle after it
22  Matcher (uxp)           survived     the truncation report of a replay is never checked
24  Matcher (uxp)           survived     the retry holdoff queue never fills
25  Matcher (uxp)           survived     no replay ever reads a broken pool chain
=== ======================= ============ ==========================================================

Coverage results
~~~~~~~~~~~~~~~~

Over the shipped RTL the tests reach 98.4% of the line points (882 of 896) and
98.7% of the branch points (1,497 of 1,516), and all 4 cover points. Verilator
gives one line point to each block of straight-line code, so a line point
stands for a block rather than a source line. Five structural files
(``erm_top``, ``erm_coll_seq``, ``erm_comm_table`` and the DMA's fetch and
transmit paths) hold no procedural code and have no points to reach.

The target fails on the three files below. The two points missed in
``erm_seq_early`` are the full-table path that rows 14 and 15 plant faults in.

============================== ===== ======== ==============================
File                           Lines Branches Points never reached
============================== ===== ======== ==============================
``rtl/seq/erm_seq_cpl.sv``     85.7%    93.8% lines 119 and 121
``rtl/seq/erm_seq_early.sv``   85.7%    87.5% lines 82 and 93 (full table)
``rtl/uxp/erm_uxp_steer.sv``   84.2%   100.0% lines 111, 133 and 138
============================== ===== ======== ==============================

Nine runs fail in Verilator and are left out of the count. Five are runs of
the scratch manager's unit tests (``tb_scratch`` and ``tb_combine_scratch``
with both seeds, and ``tb_combine_alu``), which stop on a cycle count or do
not finish under Verilator's scheduling. One is the DMA bandwidth test, and
three are top-level tests that miss a stated target (``turnaround_p6``,
``bandwidth`` and ``reconfig_full``).
