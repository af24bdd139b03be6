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
replacement, so later draws only add rows. A unit is drawn once its own unit
tests first pass.

====================== ===== ======= ========
Unit                   Share Control Datapath
====================== ===== ======= ========
Collective sequencer       4       2        2
DMA engine                 4       2        2
Matcher (uxp)              4       2        2
Reduction ALU              3       1        2
Communicator table         3       2        1
Command fetch              2       1        1
Completion writer          2       1        1
Scratch manager            2       1        1
Packet builder             2       1        1
Receive parser             2       1        1
Registers                  2       1        1
FP8 widening unit          4       2        2
FP8 narrowing unit         4       2        2
FP8 load wrapper           3       2        1
FP8 payload wrapper        3       3        0
FP8 write-back wrapper     3       2        1
FP8 host-write wrapper     3       2        1
Total                     50      28       22
====================== ===== ======= ========

The two FP8 conversion units were drawn after the others, as units of their
own, so their rows start at 33. The DMA engine's four FP8 wrappers followed
once their unit tests passed, as rows 41 to 52. Rows 41, 44 and 46 left when
the wrappers' line counters moved into the widening unit, and rows 53 to 55
refill them, so the wrappers hold rows 42, 43, 45 and 47 to 55. The DMA
engine's share is
drawn from its ``erm_dma*`` files only, and a refill of it leaves the
``erm_dma_fp8_*`` wrappers out.

Rows 56 to 79 were placed by hand on the logic of three later changes,
because a draw over whole units would rarely land on a few new lines. Rows
56 to 62 are on completion bursts (the completion writer's pick, credits,
wrap cut, lane strobes and tail, and the write hub's completion places),
rows 63 to 66 on the drain beat's turn and the free list's two jobs, and
rows 67 to 79 on the early-send bits and refetches, the registered kill, the
two release paths and the early room of the match pipeline and packet
builder. Row 8 left with its line when the completion writer was rewritten
for bursts.

Each row names the tests that catch it, and only those run. Where several
tests catch a row, the table names the shortest, so a unit test comes before a
top-level one. A test written for a survivor takes the place of the tests that
missed it.

Running them
~~~~~~~~~~~~

``make mutants``    1 min 42 s    190 s        1 min 5 s     227 s
after the proofs. The runner copies ``rtl/``, ``dv/`` and ``include/`` into
the row's folder, plants the fault and runs the row's tests there in order,
with the same simulator command as ``make test``. It stops at the first test
that fails, and only then compiles the copy on its own to tell a build error
from a kill. Each test also runs once on an unmodified copy, and a test that
fails there makes its rows fail too.

Clean and mutated runs share ``MUTANT_JOBS`` simulation slots, by default one
for each core. The slots go first to rows with an equivalence job, whose proof
can start only after the row's test, then to top-level runs and last to unit
runs. A mutated run does not wait for its clean run. It may take ten times
the clean run, and at least two minutes, and until the clean run is in,
twenty minutes. A fault that stalls a test leaves it to the testbench's own cycle
watchdog, which may stand at several times the test's length, and a loaded
machine must not turn that into a time-out.

RTL changes move the drawn lines. The runner plants the fault on the line that
holds the old text, and where the file holds that text more than once, on the
copy whose neighbouring lines match those of the line as drawn (read from the
commit that added the row), then on the one nearest the recorded number. The
result notes the line it used. A row is judged as follows.

==================== ===============================================================
Result               Meaning
==================== ===============================================================
killed               a test failed, through a check, an assertion or its own cycle
                     watchdog
survived             every test passed
equivalent           it survived and its job in ``dv/mutants/equivalent.txt`` proved
                     it equal
waived               it survived and ``dv/mutants/waivers.txt`` gives the reason
build error          the fault does not compile, so the row must leave the table
timeout              the wall-clock limit was reached, which is not a kill
unparsed             a run exited without error but printed no end line (``TEST name
                     PASS`` at the top level, a line led by the testbench's name in a
                     unit test)
crash                the simulator ended with an exit code other than 0 or 1
line gone            the old text is no longer in the file
test fails unmutated a named test fails on the unmodified copy
no such test         a named test is in no test list
no log               the row's folder holds no log
==================== ===============================================================

The target fails unless every row is killed, equivalent or waived, and at
most two rows may be waived. It also fails without a table, and on a waiver or
equivalence job for a row that is not in the table. An equivalence job runs
``eqy`` in the row's folder with ``gold/`` as the repository's RTL and
``rtl/`` as the mutated copy. Matching only registers and ports (``nodefault``
in the match section) keeps the partitions few, and the registers stay cut
points, so each partition is a small combinational check. Where a fault
changes an output only while its valid is low, the job can compare a wrapper
that shows the output only while its valid is high, as the consumer reads it,
and keep the register and its valid out of the matched cut points
(``nomatch``) so that the two are proved together.

Coverage
--------

``make coverage``   28 min 47 s   3,442 s      9 min 24 s    3,431 s
It builds the unit testbenches, the simulations of the formal properties and
the top-level testbench of both builds with ``--coverage-line`` and
``--coverage-user`` (the line option also gives Verilator's branch points),
runs the tests named in ``dv/coverage/tests.txt`` with their own seeds and
arguments, and merges what they recorded with ``verilator_coverage`` into
``build/coverage/merged.dat``, with an lcov copy beside it. The report goes to
the console and to ``build/coverage/report.txt``. ``make coverage
COVERAGE_ALL=1`` runs every test of the lists instead, and
``dv/coverage/rank.py`` orders the runs of such a build by the points each
adds per processor second, which is how the list was chosen.

Test set
~~~~~~~~

The list was chosen from a run of every test of the lists on the tree before
the sequencer's registered kill (``run.py --all`` on two jobs, 172 runs).
``rank.py`` took the two top-level builds as given and added runs, the
cheapest per new point first, until every file was at 90% or more. The chosen
runs reach 2,660 of the 2,685 points (line and branch, after exclusions) that
all 172 runs reach together.
Each unit run below reaches a point that no other chosen run reaches or keeps
a file at 90% (the two seeds of ``tb_regs`` together keep
``erm_regs_queues.sv`` there), except the runs of command fetch and the
completion writer, which are kept for margin.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Runs
     - Why they are in
   * - ``unit/ram``
     - a read block of each RAM wrapper that no RAM of the engine uses
   * - ``unit/regs/tb_regs`` (seeds 1 and 2), ``tb_counters``, ``tb_watchdog``
     - ring and queue register writes while the ring or queue is enabled,
       two events of one communicator joined in the counter cache, and an
       expiry that waits for the sequencer
   * - ``unit/comm``, ``unit/seq``, ``unit/uxp/tb_uxp/1``
     - generation corners of the communicator state, early-abort drops that
       meet a completion, the page claim's age limit, and a kill while a
       receive waits to announce
   * - ``unit/sq/tb_sq`` and ``unit/cq/tb_cq`` (seeds 1 and 2)
     - the unit tests of command fetch and the completion writer, kept for
       margin
   * - ``unit/dma/tb_dma/1``, ``tb_dma_interleave/1``, ``unit/pkt/tb_pkt_rx/1``
     - host write carries that the engine's traffic does not make, and a bad
       beat in the receive parser
   * - ``unit/dma/tb_dma_shares/1``
     - a read that does not fit the reorder buffer and holds a claim until it
       does, which the top-level runs stopped reaching once halving-doubling
       ran inside each chunk and its first wave no longer filled the buffer
   * - ``unit/fp8/tb_fp8_widen/2`` and ``tb_fp8_narrow/2`` (AI build)
     - every FP8 code and every rounding boundary of the two conversion
       units, with stalls on both sides, which the top-level runs reach only
       in part
   * - ``unit/fp8/tb_dma_fp8_load/1``, ``tb_dma_fp8_tx/1``,
       ``tb_dma_fp8_wb/1`` and ``tb_dma_fp8_hostwr/1`` (AI build)
     - the four FP8 wrappers of the DMA engine alone, with stalls on both
       sides and every format mixed. They joined the list without a ranking
       run, and each wrapper reaches 100% of its lines and branches on its
       own unit test
   * - ``formal/tb_alu_sva/1``
     - the default arm of the integer lane's operation decode, which the
       free operands of the assertion simulation reach
   * - ``top/p2_one_beat`` on both builds
     - the base of each build, about 1,970 points
   * - ``random_3``, ``random_4``, ``random_8``, ``random_104/ai``,
       ``random_105/ai``
     - the cheapest random scenarios that add points, on both builds
   * - ``reg_reset``, ``errors``, ``malformed``, ``axil_errors``,
       ``axi_err_fetch``, ``axi_err_cpl/ai``, ``axi_err_random/ai``
     - register and command errors (a bad length), and the DMA's error
       log and request drops for each client on both builds
   * - ``dtypes`` on both builds, ``peer_p17_even``, ``hd_fold_p9``,
       ``turnaround_p5``, ``multi_comm``, ``bandwidth_p2``
     - datatypes and lane formats, large p against the peer model, fold
       ranks, and long host reads
   * - ``backpressure``, ``cq_full``, ``quiesce``, ``retry_flood``,
       ``duplicate``, ``stale_flood``, ``stale_pool``
     - stalls, full queues, retries and the drop paths of the pool
   * - ``mismatch``, ``watchdog_abort``, ``claim_starvation``,
       ``commit_skew``, ``destroy_p4096``, ``reconfig_s3``,
       ``destroy_cq_write_latency``, ``destroy_mid_alloc``
     - aborts, page claims, commits under load and destroys.
       ``destroy_cq_write_latency`` is a known issue of the test list (its
       destroy misses the bound) and is the only run that keeps all 16
       writes outstanding, which the write hub's cover point asks for.
       ``destroy_mid_alloc`` is the run of the list that stops an allocation
       at an abort, which the free list's cover point asks for. It joined the
       list without a ranking run, after the eight-core CI run of this tree
       missed that point
   * - ``fp8_p3``, ``fp8_unaligned``, ``fp8_in_place``, ``fp8_mismatch``,
       all on the AI build
     - the FP8 wrappers of the DMA engine and the conversion units in the
       build: widened loads and payloads, narrowed write-backs and host
       writes, destination read-backs of both types and the narrow flag in
       the match. They joined the list without a ranking run, and with them
       every FP8 wrapper is at 100% of its lines and branches

Every other test still runs in ``make test``, and ``COVERAGE_ALL=1`` brings
the rest back into the coverage run.

Build and run
~~~~~~~~~~~~~

Tests that share a file list, a top and defines share one build, so the
top-level tests build twice (HPC and AI) and each unit testbench once for all
its seeds. The two top-level builds are the longest path, so they start first
and the unit builds run at a lower priority beside them. The runs of a build
start as soon as it is done, on as many jobs as the machine has cores. Three
settings keep the top-level build short. The testbench, the unit testbenches
and the model are left out of the instrumentation (``dv/coverage/coverage.vlt``),
because only the RTL is graded. Verilator joins its split C++ files into as
many files as make has jobs, which left one file of several minutes at the
end of the build, so it is asked for eight. The constructors and start-up code
(Verilator's slow files) run once and are compiled without optimization.

Verilator stops at the first failed check by default. The runs are given
``+verilator+error+limit`` instead, so a failing run goes on to its end as it
does in the simulator and still writes its coverage data.

Pass criteria
~~~~~~~~~~~~~

``dv/coverage/run.py`` sums each point over instances and tests and reports
line and branch coverage for every file of the two shipped file lists. The
target is 90% of lines and 90% of branches in each file. The data of every run
that reached its end is counted, whether it passed or not. The target fails on

* a file under 90% of its lines or branches, or a file with procedural code
  but no points,
* a test that does not build, does not reach its end or runs into the
  wall-clock limit in Verilator,
* a test that fails in Verilator, unless it fails only as its line in
  ``dv/tests/known_issues.txt`` allows, or ``dv/coverage/exclusions.txt``
  waives it with a reason,
* a cover point of a testbench or checker that was never hit,
* an exclusion of lines that no longer meets any point, and a name in
  ``tests.txt`` that no test list has,
* a missing functional report or an unhit functional bin, through
  ``make functional``, which ``make coverage`` runs first.

A test that fails in Verilator while it passes in the simulator points at a
race or at a difference between the two, which is why such a run fails the
target. ``exclusions.txt`` also takes a file, a line range, the lines whose
text matches a pattern or the bodies of named functions out of the count, and
every exclusion carries its reason on the same line. A pattern or a function
name keeps pointing at the right lines when the file above them changes, so
both are preferred to line numbers. An exclusion is only for a point that
cannot be reached (a defensive default, code that runs only during
elaboration). A reachable point that no test reaches gets a test.

Verilator differences
~~~~~~~~~~~~~~~~~~~~~

Verilator and the simulator differ in two ways that the testbenches must
allow for. Once a process has waited on an event, Verilator 5.052 keeps the
earlier of two nonblocking writes to one variable in the same time step, where
the language keeps the later one. A task that lowers a valid after its
handshake, called again at once to raise it, loses the second transfer in
Verilator. The scratch testbenches stopped or hung on this until their tasks
were changed to raise and lower a valid only in different time steps.

Verilator also gives a process started by ``fork ... join_none`` its own copy
of every local variable of the enclosing task that the process reads but does
not write. A later change by the task is not seen by the process. The watcher
of ``axi_err_random`` matched each failed burst against a copy of the
collective list taken before the first collective was posted, so no
collective was allowed ``HOST_ERROR`` and the test failed with 77 errors in
Verilator. The list, the pending bursts and the stop flag are now members of
the test object. The other forks of the testbench pass only loop indices
copied into automatic variables, or share state through members.

A third difference touches the RTL's figures rather than the testbenches.
Verilator 5.052 puts the line point of a ``return`` statement behind the
return, so a ``return`` inside an if or case arm is never counted, and neither
is the branch point of that arm. A function written with one result variable
and a single ``return`` at its end is counted in full.

Functional coverage
-------------------

Line and branch coverage shows which code ran, but not which situations of
the interface the tests created. The functional cover points below name those
situations. The testbench samples them from what it sees at the engine's
ports, from its own register accesses and from the reference model, and never
from signals inside the engine, so the same points grade any implementation.

Every top-level test samples every point. At its end the test prints one line
``FCOV point bin hits`` for each bin and a closing ``FCOV_END`` line.
``make functional`` (also run by ``make coverage``) reads the logs that the
last ``make test`` left in ``build/test/``, so the top-level tests run only
once. ``dv/coverage/functional.py`` merges the lines of all logs and writes
``build/test/functional.rst`` with each bin's hits and the tests that hit it.
``make functional FUNCTIONAL_RUN=1`` runs the top-level tests first. We merge from the logs because
that works in any simulator. The same points are also covergroups in
``tb_cov`` (``cg_type``, ``cg_ftz`` and ``cg_point``, plain crosses only) for
the simulator's own report. That report is not used for sign-off, because a
cross there also counts cells the interface does not allow.

The target fails on a bin that no test hit, unless
``dv/coverage/functional_exclusions.txt`` names it with a reason, and on an
excluded bin that was hit. It also fails when a top-level log has no
``FCOV_END`` line, which means the test did not run to its end.

Cover points
~~~~~~~~~~~~

Each row is one cover point. A bin counts once per sample, and the bins of a
point need not exclude each other.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Point
     - Bins
     - Sampled when
   * - ``type``
     - datatype by operation by build, the 46 HPC and 9 AI cells that the
       interface supports
     - a collective completes with ``OK`` on its first rank
   * - ``ftz``
     - floating-point datatype by flush setting by build (10 cells)
     - as ``type``
   * - ``values``
     - ``special_float`` (NaN with payloads, infinities, subnormals and zeros
       mixed in), ``int_any_bits``, ``loc_ties`` (MINLOC or MAXLOC on small
       values, so equal values meet)
     - as ``type``, from the fill mode given to the model
   * - ``p_class``
     - ``p1``, ``p2``, ``pow2_minus_1``, ``pow2``, ``pow2_plus_1``, ``other``
     - as ``type``, engine ranks and model-played ranks alike
   * - ``p_size``
     - ``up_to_8``, ``9_to_64``, ``65_to_1024``, ``1025_to_4095``, ``4096``
     - as ``type``
   * - ``algorithm``
     - ``barrier``, ``copy_p1``, ``fold``, ``doubling``, ``halving_doubling``,
       ``hd_with_fold``, ``post_fold``
     - as ``type``, from p and the model's chunk count and choice of
       halving-doubling
   * - ``length``
     - ``one_element``, ``below_line``, ``below_chunk``, ``many_chunks``,
       ``over_64k``, ``over_256k``, ``over_512k``
     - as ``type``
   * - ``chunk``
     - ``1k`` to ``16k``
     - as ``type``
   * - ``layout``
     - ``aligned``, ``src_unaligned``, ``dst_unaligned``, ``in_place``
     - as ``type``
   * - ``early``
     - arrival before post at the ``fold``, ``doubling``, ``halving``,
       ``allgather`` and ``post_fold`` steps
     - a data packet is delivered on RX before its engine posted the
       collective, or (doubling, halving, allgather) before the engine sent
       any data packet of that step
   * - ``retry``
     - ``quota_zero``, ``quota_full`` (a retry on a communicator whose quota
       is not 0), ``resend_scratch`` (step 1 and up), ``resend_host_fold``
       (the fold step, read again from host memory)
     - an engine sends a retry or a resend on TX
   * - ``commit``
     - ``create``, ``under_traffic``, ``drain_wait``, ``gen_busy``,
       ``gen_wrap``, ``no_shadow``
     - a commit is posted or completes. ``under_traffic`` means a collective
       of the communicator was posted and not complete on that engine.
       ``drain_wait`` means the new generation is not ahead of the one the
       previous commit retired and fewer than ``DRAIN_QUIET`` cycles have
       passed since that commit completed, so the commit must wait
   * - ``abort``
     - ``destroy_idle``, ``destroy_live``, ``destroy_pool``, ``watchdog``,
       ``peer_abort``, ``early_abort``
     - a destroy is written, or an abort status completes. ``destroy_pool``
       means data of a collective not yet posted on that engine had arrived
       there. ``early_abort`` means the abort packet arrived before the post
   * - ``status``
     - every completion status, ``ok`` to ``mismatch``
     - a completion entry is read from its queue
   * - ``drop``
     - ``stale_drop``, ``duplicate``, ``seq_drop``, ``invalid_comm``,
       ``malformed``, ``pool_full``, ``early_abort_drop``
     - a counter read returns a value other than the one read before (0 for
       a communicator's first read after its creation)
   * - ``queue``
     - ``cq_full``, ``irq_count``, ``irq_timer``
     - software finds size − 1 new entries in one poll, or ``irq`` pulses. A
       pulse before the moderation count is reached is counted as the timer's
   * - ``inflight``
     - ``up_to_8``, ``9_to_32``, ``33_to_63``, ``64`` collectives posted and
       not complete on the engine
     - a collective is posted
   * - ``reset``
     - ``mid_traffic``
     - reset is asserted while a completion is outstanding
   * - ``destroy``
     - ``queued_load`` (a victim's load is queued and has read none of its
       source), ``queued_send`` (a victim's send waits behind other sends and
       has sent no data), ``queued_holdoff`` (a victim's resend waits out its
       holdoff), ``started_packet`` (a victim's post-fold packet has started
       on a throttled TX), ``commit_check`` (a commit's completion entry is
       written no more than 64 cycles before the destroy, or after it)
     - a destroy test has seen at the ports that its case was set up when it
       writes the destroy (``destroy_*``)
   * - ``hd_pairs``
     - ``early_refetch_after_close`` (a resend of an early step-0 send
       answers a retry that came after the partner's data of the step was in
       and the send had left), ``early_refetch_in_place`` (a resend of an
       early step-0 send in an in-place collective)
     - an engine sends a data packet of a whole halving-doubling chunk on TX
   * - ``hd_chunk``
     - ``halving_0``, ``halving_later``, ``allgather_last`` (a whole chunk
       reaches that step), ``seven_levels`` (halving or allgather step 6 at
       p' = 128), ``early_retry_after_later_step`` (a retry for an early
       step-0 send arrives after the engine sent a later step of the chunk),
       ``trailing_doubling`` (a halving-doubling collective whose trailing
       chunk runs recursive doubling), ``postfold_whole_chunk`` (a post-fold
       packet of a whole chunk carries the chunk's full length)
     - an engine's data packet of a whole chunk on TX or RX, and completed
       collectives for ``trailing_doubling``
   * - ``fp8``
     - ``e4m3``, ``e5m2``, ``min_max``, ``dst_fp32``, ``dst_narrowed``, each
       source type with each destination type, and with a narrowed
       destination ``subnormal_result``, ``e4m3_saturation``,
       ``e5m2_overflow``, ``nan_result``, ``infinity_in`` (an infinite FP32
       sum), ``round_tie`` (a sum halfway between two FP8 values, 464 and
       61,440 included), ``in_place_narrowed`` and ``hd_fold_narrowed``
     - an FP8 collective completes with ``OK`` on its first rank. The
       narrowing cases come from the model's FP32 sums, which the engine
       never shows

Functional coverage results
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The points have 173 bins, and ``make functional`` reads the logs of the 189
top-level tests of the test list (131 on the HPC build and 58 on the AI
build, the twenty-one random scenarios among them). On this tree every bin was hit
except ``early.post_fold``, which is excluded with its reason, and the 17 FP8
bins are all hit (``make coverage``, as the README's Measured results give
it). The least-hit bins below are from a run of 101 tests on an earlier tree.

============ ==== ======================================================
Point        Bins Least-hit bins
============ ==== ======================================================
``type``       55 ``dtypes`` and the random seeds give every cell
``early``       5 fold 19, halving 41, allgather 19, post-fold excluded
``retry``       4 resend from host at the fold step 22
``commit``      6 drain wait 5, GEN_BUSY 17
``abort``       6 destroy with data in the pool 6, watchdog 11
``drop``        7 every drop counter 21 or more
``queue``       3 full queue 4, timer interrupt 118
``reset``       1 mid-traffic 6
============ ==== ======================================================

On an earlier tree, whose ``make test`` ran twenty seeds (1 to 10 and 101 to
110), those seeds took 3,321 seconds of simulation in all, 22 to 419 each, run
two at a time while the machine carried a load average of 60 to 100 on 8
cores. The test list holds the same twenty seeds again and ``random_fp8``,
and CI time gives the times of this tree's runs.

Formal proofs
-------------

``make formal``     2 min 21 s    262 s        1 min 11 s    245 s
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
proof passes on an empty set of traces. A task passes only when its status
file and the last line of its log both say PASS. A job that ends without an
answer, with a result the script cannot parse, or after its 1,200-second limit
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

One proof is bounded, the order of the read path, because neither PDR nor
induction closed within the time that CI allows. A bounded proof shows that
no trace from reset of the given number of cycles breaks a property, and
nothing beyond. It is described with the read path below.

The free list's properties are unbounded. The invariants say that every page
outside the list sits in exactly one live page-map entry of its owner (the
entries written so far by an allocation, all of them once it is done, and
those not yet read back by a free) or is the page being read back, that the
list's FIFO holds the pages of the list once each (pages 0 upwards in order
while it fills after reset), and that the job, its done pulses, the
reservation and the free count agree with the harness's open requests. They
reach into the page map's RAM and the FIFO. Translations may take the port in
any cycle, and the invariants need nothing of them, because only the job's
own reads come back to the free list. With the fix of the 0-page free taken
out of the RTL (a free no longer waits out the cycle the previous one's last
page comes back), or with the page map granting the job the port while a
translation reads it, the induction fails.

The context table's page properties are unbounded. Their invariants state
that the harness's queues of allocations and frees hold the same contexts,
in the same order, as the table's own pending queues, that a context in the
allocation queue or about to enter it is in the allocating state, that a
context holds pages exactly from its allocation until its free comes back,
and that a free is marked sent only once the context has reached the page
state. With the table changed to finish a context when its free is sent
rather than when it comes back, the induction fails.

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
     - unbounded (3-induction), with the page map port free of
       translations and with and without requests for 0 pages, and with free
       translations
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
     - unbounded (4-induction)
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
     - unbounded (6-induction)
   * - match pipeline, with kills (task ``kill``)
     - once a context's kill has entered, the context has no bit in the
       posted-receive or send table, and no post of it is taken live
       (``a_kill_clears_tables``, ``a_no_live_post_after_kill``)
     - 2 contexts, 2 pairs
     - unbounded (6-induction)
   * - pair state
     - every posted pair is reported done once, only when its receive is done
       and no send is owed, and within ``4 * N_SLOTS + 4`` cycles of finishing,
       and a retry is taken only for a pair not yet reported
     - 2 contexts, 2 pairs
     - unbounded (PDR)
   * - read IDs
     - a read ID is taken only when free, goes out on AR only while the
       issuer holds it and no burst of it is outstanding, and comes back
       from the R path only after its last beat, real or synthetic
     - shipped sizes, readers left free
     - unbounded (2-induction)
   * - read path
     - each client's lines leave its reader in request order, with ``last``
       on the final line of each request and the data of their own line
       unless flagged as failed (the ID properties are checked here too)
     - 2 read IDs, 2 buffer blocks, 16-bit lines, 2 contexts
     - bounded, 19 cycles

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
by a lookup in its own cycle as the pool forwards it. Its invariants say that
the watched post writes the watched slot of the posted-receive table once and
sets the slot's valid bit a cycle later, that the post waits only while both
are in place, and that the shadow pool answers a watched lookup with every
entry admitted before it. With the stage 1 forwarding of the posted-receive
valid bit removed from a copy of the RTL, the base case fails at step 4.
These properties are proved without kills. The ``kill`` task reads the same
harness with ``KILLS`` defined, which lets a kill of an aborting context come
in any cycle and keeps the kill state as a shadow, and proves the kill
properties of the table in place of the arrival and post properties. Both
tasks also prove that a post seen dead at the port is taken by the next
cycle and commits nothing.

The read path harness wires the request intake, the AR issuer, the R path,
the reorder buffer and the three readers as the DMA engine does, and plays
the three clients and host memory around them. Memory accepts an AR whenever
it likes and returns the beats of any outstanding burst in any order across
IDs, interleaved and held under backpressure, and in order within an ID. A
beat's data is the low bits of its line address, so every line that leaves a
reader tells where it came from. Requests have any address and 1 to 16 lines
that fit the client's share of the buffer, contexts abort at any time, beats
may carry SLVERR or DECERR, and the readers' outputs and the path queues see
any backpressure. Each client's grants go into a shadow queue, and a line
that leaves a reader must be the next line of the oldest unfinished request.
Lines of failed or synthetic bursts are flagged and carry no data worth
comparing, so only their position and ``last`` are checked. The shadow
queue holds 8 requests per client, and the harness keeps each client below
that. The design never gets there at these sizes, because a granted request
holds at least one of the 2 blocks until its last line leaves and each intake
queue holds 2.

The sizes keep the shapes that matter: bursts are still cut at a 32-line
page, a request may span both blocks, and the readers keep their windows of
2, 4 and 8 lines. With 2 IDs and 2 blocks, the cover job reaches the reuse of
an ID at cycle 12, the reuse of a block at cycle 17, interleaved beats of two
bursts at cycle 11, a synthetic burst at cycle 7, and a finished request of
several lines for each client by cycle 18, all inside the proof's depth.

The order proof is bounded. PDR did not converge within five minutes, and
the time of each further cycle of BMC grows about threefold beyond cycle 16,
so 19 cycles is what CI allows. An induction would need invariants over every
line on its way through the R path, the buffer and the readers' windows,
which are not written yet. The depth therefore shows the first reuse of every
resource under any interleaving, and nothing about longer traces, for example
full request queues or a second wrap of the block queues under load. Those
are left to the simulation checkers below.

The ID properties have a proof of their own that closes. Its harness keeps
the AR issuer and the R path and leaves the readers free: items of any size
arrive whenever they like, blocks come back in the order each reader got
them, and the host-packet reader takes the buffer banks at random, so the
proof holds for any reader behaviour. Memory is played as in the read path
harness. The strengthening invariant counts, for every ID, the last beats
still to come: in the AR register, as a burst on the bus, as a synthetic
burst, in the two R stages and among the hold queue's tags. The count is one
for an ID in use and zero otherwise, the issuer's free map is the complement
of the IDs in use, and the R path never commits more beats than the hold
queue holds, so none is lost. With these, 2-induction closes at the shipped
sizes (32 IDs, 1,024-line buffer) in under a minute. The invariant reads the
R path's internal registers, including a copy of its beat tag, so a change to
that tag must be copied into the harness. With the R path changed to give an
ID back at an earlier beat, the induction fails and the task does not pass.

The DMA checker asserts the same properties in every simulation. For each
client it keeps the grants in order and the R beats by line address
(``a_read_requested``, ``a_read_last``, ``a_read_data``), and it tracks each
read ID from issue to release (``a_id_taken_free``, ``a_ar_id_held``,
``a_id_release_drained``, next to the bus-side ``a_ar_id_free``). Run by
hand on copies of the RTL, ``tb_dma`` fails on these assertions when the
reader's window halves are swapped, when ``last`` is taken from the block-end
flag, or when the R path gives an ID back before the last beat. Because beats
are kept by line address, the check assumes that one client does not read a
line twice, with different contents, while both reads are in flight.

Results
-------

``make formal``, ``make mutants`` and ``make coverage`` run in CI. The table
gives their results on this tree as the README's Measured results give them,
and CI time gives how long each took.

=================================== ================= ===============================================
Check                               Target            Result
=================================== ================= ===============================================
21 proofs and 14 cover jobs         ``make formal``   all pass
11 assertion simulations            ``make formal``   all pass
50 planted faults                   ``make mutants``  49 killed, 1 proved equivalent, none waived
Line and branch coverage            ``make coverage`` 99.0% of line and 98.9% of branch points,
                                                      every shipped file at 90% or more, no cover
                                                      point missed (both CI runs of CI time)
=================================== ================= ===============================================

Fault results
~~~~~~~~~~~~~

The table below covers rows 1 to 32. ``make mutants MUTANT_JOBS=2`` ran
those 30 rows on an earlier tree, the one after the sequencer work queues, the
matcher and DMA changes, the DMA read response's hold queue, the two-port RAM
tiling, the DMA checker's read-path assertions and the sequencer's registered
kill. No drawn line was gone, so no row was drawn again, and 17 rows sit on
other line numbers than drawn. 29 rows were killed and row 4 was proved equivalent. No row is waived.

The run took 72 seconds of wall time on two slots, while other work kept the
machine at a load near 22, and its runs took 111 seconds together. The
longest, row 4 with its proof, took 25 seconds, so the eight slots of CI
cannot finish sooner than that. Eight slots were not run on their own here.
The table gives each row's line on that tree and the time of its own runs.

Rows 33 to 40, in the FP8 conversion units, are under FP8 sources. Rows 41 to
55, in the DMA engine's FP8 wrappers (41, 44 and 46 have left), are in
``dv/mutants/table.tsv``, each with its wrapper's unit test on the AI build as
the test that catches it, and ``make mutants`` ran them with every other row
on this tree. Of the 50 rows, 49 were killed and row 4 was proved equivalent,
as the README gives it, so every wrapper row was killed. No per-row lines or
times of that run are recorded.

=== ======= ======== ============================ ================== ================ ========== =======
Row Unit    Class    File and line                Operator           Test             Result     Seconds
=== ======= ======== ============================ ================== ================ ========== =======
1   alu     control  ``erm_alu.sv`` 97            and_to_or          ``tb_alu_sva``   killed         0.2
3   alu     datapath ``erm_alu_int.sv`` 30        or_to_and          ``tb_alu``       killed         2.4
4   alu     datapath ``erm_alu_fadd.sv`` 57       swap_operands      ``tb_alu``       equivalent    25.1
5   sq      control  ``erm_sq_fetch.sv`` 432      invert_condition   ``tb_sq``        killed         1.9
6   sq      datapath ``erm_sq_fetch.sv`` 246      plus_to_minus      ``tb_sq``        killed         3.0
7   cq      control  ``erm_cq_moderation.sv`` 37  flip_bit_constant  ``tb_cq``        killed         1.3
8   cq      datapath ``erm_cq_writer.sv`` 184     assign_reset_value ``tb_cq``        killed         2.3
9   comm    control  ``erm_comm_state.sv`` 323    invert_condition   ``tb_comm``      killed         0.2
10  comm    control  ``erm_comm_state.sv`` 287    invert_condition   ``tb_comm``      killed         0.7
11  comm    datapath ``erm_comm_drain.sv`` 90     reset_value        ``tb_comm``      killed         0.2
12  seq     control  ``erm_seq_start.sv`` 226     and_to_or          ``tb_seq``       killed        15.4
13  seq     control  ``erm_seq_admit.sv`` 422     reset_value        ``p2_one_beat``  killed         9.8
14  seq     datapath ``erm_seq_early.sv`` 76      flip_bit_constant  ``tb_seq``       killed         4.1
15  seq     datapath ``erm_seq_early.sv`` 99      reset_value        ``tb_seq``       killed         3.5
16  dma     control  ``erm_dma_rob_rd.sv`` 287    invert_condition   ``tb_dma``       killed         2.1
17  dma     control  ``erm_dma_rd_req.sv`` 179    drop_enable_term   ``tb_dma_reset`` killed         0.4
18  dma     datapath ``erm_dma_rd_issue.sv`` 183  assign_reset_value ``tb_dma``       killed         2.9
19  dma     datapath ``erm_dma_line_fifo.sv`` 74  reset_value        ``tb_dma``       killed         2.4
20  scratch control  ``erm_scratch_banks.sv`` 88  drop_enable_term   ``tb_scratch``   killed         0.9
21  scratch datapath ``erm_scratch_xlate.sv`` 113 assign_reset_value ``tb_scratch``   killed         0.7
22  uxp     control  ``erm_uxp_replay.sv`` 138    and_to_or          ``tb_uxp``       killed         1.0
23  uxp     control  ``erm_uxp_pool.sv`` 581      reset_value        ``tb_uxp``       killed         0.8
24  uxp     datapath ``erm_uxp_retry.sv`` 45      assign_reset_value ``tb_uxp``       killed         0.8
25  uxp     datapath ``erm_uxp_pool.sv`` 304      assign_reset_value ``tb_uxp``       killed         3.7
27  pkt_tx  datapath ``erm_pkt_tx.sv`` 334        eq_to_ne           ``tb_pkt_tx``    killed         0.3
28  pkt_rx  control  ``erm_pkt_rx.sv`` 222        flip_bit_constant  ``tb_pkt_rx``    killed         0.4
29  pkt_rx  datapath ``erm_pkt_rx.sv`` 140        reset_value        ``tb_pkt_rx``    killed         0.4
30  regs    control  ``erm_counters.sv`` 309      flip_bit_constant  ``tb_counters``  killed         0.9
31  regs    datapath ``erm_regs.sv`` 590          assign_reset_value ``tb_regs``      killed         0.5
32  pkt_tx  control  ``erm_pkt_tx.sv`` 350        invert_condition   ``tb_pkt_tx``    killed         1.0
=== ======= ======== ============================ ================== ================ ========== =======

Row 2 left the table because its reset value did not build on an enum, and
row 4 was drawn in its place. Row 26 left when its line in the packet builder
changed to report skipped sends, and row 32 was drawn in its place. Row 4
swaps the operands of a shift by ``IMAN_W - MAN_W``, which is zero in every
lane the ALU builds, and ``eqy`` proves the three lane formats equal in about
half a minute. The job matches only registers and ports, and on a copy whose
shift was changed to one bit it fails, as it must.

Several rows first survived the test drawn with them. Row 1 survived the ALU
unit test, because an integer lane enabled on an idle cycle only reloads
stage registers that no valid line reads. The lane-enable assertion catches
it. Row 13 survives ``tb_seq``, and ``p2_one_beat`` catches it through the
ring head that its completions report. Three more rows survived until a test
was written for each, and row 24 got one to replace a slow top-level test.

=== ======================= =========================================================== ====================
Row Fault                   Test that kills it                                          Test
=== ======================= =========================================================== ====================
17  DMA read intake takes a a host-packet request waits on the port as reset lifts, and ``tb_dma_reset``
    request while closed    must be taken once
22  a replay reports a      a clean pool replay, also one that chases its write, aborts ``tb_uxp``
    truncation on every     nothing
    line
25  a replay never sees a   a packet cut short while its replay runs aborts its context ``tb_uxp``
    broken pool chain       with ``MISMATCH`` and frees the entry
24  the matcher sees the    sixteen retries within one holdoff get exactly one resend   ``tb_uxp``
    holdoff queue as empty  each, none before the holdoff
=== ======================= =========================================================== ====================

Row 24 survived ``tb_uxp``, ``retry_first_step`` and ``retry_cross_post``.
``retry_flood`` caught it, through the holdoff-room assertion of the
matcher's checker and completions that went missing, but only after about 100
seconds. The retry burst catches it in under a second. Row 12 stalls
``tb_seq`` until the testbench's own cycle watchdog fails it. Row 25 used to
hang ``tb_uxp``, which now fails on its own cycle watchdog instead. Rows 14
and 15 are caught by the early-abort flood of ``tb_seq``.

Coverage results
~~~~~~~~~~~~~~~~

All figures are from ``dv/coverage/run.py``, the line and branch step of
``make coverage``. The run of every test (``--all``, as ``COVERAGE_ALL=1``
gives) was made on the tree before the last merge from the main line (the
sequencer's registered kill and new proofs) and finished: 172 runs, of which
163 passed in Verilator and 9 failed as the known issues that the test list
held on that tree (``bandwidth``, the five ``reconfig`` seeds and the three
``read_interleave`` runs), each with the same message as in the simulator.
None of the nine but ``bandwidth`` is a known issue today. No run failed,
stopped or hung in Verilator otherwise, and all 5 cover points of the checkers
were hit. ``tb_dma_bw`` now passes in Verilator, so its waiver left
``exclusions.txt``. On that tree the chosen runs of ``tests.txt`` gave the
same report as all 172 runs, point for point.

The table below is the run of the chosen list in the ``.ci/run`` of commit
d23d184, where every run passed or failed as listed, with the exclusions
below taken out. The ``.ci/run`` of this tree (commit 47bab56) gave the same
figures for every file.

Verilator gives one line point to each block of straight-line code, so a line
point stands for a block rather than a source line. Structural files have no
procedural code and no points, and the packages are excluded because
Verilator gives their functions no points of their own.

=================================== ========== ==========
File                                Lines      Branches
=================================== ========== ==========
``alu/erm_alu.sv``                  16 of 16   12 of 12
``alu/erm_alu_fadd.sv``             21 of 21   57 of 58
``alu/erm_alu_int.sv``              21 of 21   22 of 22
``comm/erm_comm_banks.sv``          4 of 4     4 of 4
``comm/erm_comm_drain.sv``          5 of 5     18 of 18
``comm/erm_comm_pool_users.sv``     9 of 9     10 of 10
``comm/erm_comm_state.sv``          50 of 51   60 of 62
``common/erm_fifo.sv``              2 of 2     17 of 18
``common/erm_lzc.sv``               0 of 0     4 of 4
``common/erm_pipe_reg.sv``          3 of 3     12 of 12
``common/erm_ram_1p.sv``            3 of 3     6 of 6
``common/erm_ram_1r1w.sv``          3 of 3     6 of 6
``common/erm_rr_arb.sv``            4 of 4     6 of 6
``common/erm_rst_sync.sv``          1 of 1     2 of 2
``common/erm_shift_fifo.sv``        4 of 4     6 of 6
``common/erm_wrr_arb.sv``           11 of 11   30 of 30
``cq/erm_cq_moderation.sv``         2 of 2     9 of 10
``cq/erm_cq_writer.sv``             23 of 23   56 of 56
``dma/erm_dma.sv``                  1 of 1     10 of 10
``dma/erm_dma_busy.sv``             1 of 1     8 of 8
``dma/erm_dma_cq.sv``               2 of 2     2 of 2
``dma/erm_dma_err.sv``              11 of 11   14 of 14
``dma/erm_dma_fetch_path.sv``       3 of 3     2 of 2
``dma/erm_dma_find_first.sv``       3 of 3     2 of 2
``dma/erm_dma_fp8_hostwr.sv``       13 of 13   14 of 14
``dma/erm_dma_fp8_load.sv``         0 of 0     10 of 10
``dma/erm_dma_fp8_tx.sv``           0 of 0     6 of 6
``dma/erm_dma_fp8_wb.sv``           3 of 3     6 of 6
``dma/erm_dma_hold_queue.sv``       8 of 8     26 of 26
``dma/erm_dma_hostwr.sv``           19 of 19   50 of 50
``dma/erm_dma_line_fifo.sv``        1 of 1     10 of 10
``dma/erm_dma_load_path.sv``        13 of 13   22 of 22
``dma/erm_dma_rd_issue.sv``         12 of 12   36 of 36
``dma/erm_dma_rd_req.sv``           7 of 7     24 of 24
``dma/erm_dma_rd_resp.sv``          10 of 10   22 of 22
``dma/erm_dma_realign.sv``          4 of 4     10 of 10
``dma/erm_dma_retire.sv``           2 of 2     10 of 10
``dma/erm_dma_rob.sv``              5 of 5     4 of 4
``dma/erm_dma_rob_rd.sv``           13 of 13   48 of 48
``dma/erm_dma_rotate.sv``           0 of 0     4 of 4
``dma/erm_dma_tx_path.sv``          2 of 2     8 of 8
``dma/erm_dma_wb.sv``               15 of 15   50 of 50
``dma/erm_dma_wr.sv``               10 of 10   40 of 40
``dma/erm_fp8_narrow.sv``           10 of 10   44 of 44
``dma/erm_fp8_widen.sv``            3 of 3     14 of 14
``pkt/erm_pkt_rx.sv``               25 of 25   34 of 34
``pkt/erm_pkt_rx_parse.sv``         9 of 9     12 of 12
``pkt/erm_pkt_tx.sv``               22 of 23   55 of 56
``pkt/erm_pkt_tx_arb.sv``           4 of 4     0 of 0
``pkt/erm_pkt_tx_sendq.sv``         9 of 9     26 of 26
``regs/erm_counters.sv``            24 of 24   36 of 36
``regs/erm_counters_cache.sv``      18 of 18   18 of 18
``regs/erm_regs.sv``                83 of 83   82 of 82
``regs/erm_regs_queues.sv``         57 of 59   36 of 36
``regs/erm_watchdog.sv``            10 of 10   17 of 18
``scratch/erm_combine.sv``          18 of 18   28 of 28
``scratch/erm_combine_operand.sv``  15 of 15   32 of 32
``scratch/erm_scratch.sv``          4 of 4     12 of 12
``scratch/erm_scratch_banks.sv``    10 of 10   34 of 34
``scratch/erm_scratch_freelist.sv`` 10 of 10   24 of 24
``scratch/erm_scratch_xlate.sv``    28 of 28   36 of 36
``seq/erm_coll_seq.sv``             3 of 3     2 of 2
``seq/erm_seq_abort.sv``            13 of 13   24 of 24
``seq/erm_seq_admit.sv``            54 of 58   88 of 90
``seq/erm_seq_cpl.sv``              17 of 17   22 of 22
``seq/erm_seq_ctx.sv``              25 of 25   50 of 50
``seq/erm_seq_drop_count.sv``       5 of 5     12 of 12
``seq/erm_seq_early.sv``            7 of 7     8 of 8
``seq/erm_seq_issue.sv``            20 of 20   51 of 52
``seq/erm_seq_queue.sv``            1 of 1     12 of 12
``seq/erm_seq_sched.sv``            38 of 40   56 of 56
``seq/erm_seq_start.sv``            9 of 9     21 of 22
``seq/erm_seq_work.sv``             0 of 0     4 of 4
``sq/erm_sq_fetch.sv``              28 of 28   46 of 46
``sq/erm_sq_stage.sv``              7 of 7     20 of 20
``uxp/erm_uxp.sv``                  27 of 27   53 of 54
``uxp/erm_uxp_match.sv``            53 of 53   98 of 98
``uxp/erm_uxp_pairs.sv``            34 of 34   46 of 46
``uxp/erm_uxp_pool.sv``             43 of 43   67 of 68
``uxp/erm_uxp_release.sv``          15 of 15   32 of 32
``uxp/erm_uxp_replay.sv``           18 of 19   37 of 38
``uxp/erm_uxp_retry.sv``            6 of 6     14 of 14
``uxp/erm_uxp_steer.sv``            17 of 17   16 of 16
=================================== ========== ==========

Over the shipped RTL this is 1,139 of 1,150 line points (99.0%) and 2,094 of
2,108 branch points (99.3%). The lowest files are ``erm_cq_moderation.sv``
at 9 of 10 branches (90.0%), so one more missed point there fails the target,
and ``erm_seq_admit.sv`` at 54 of 58 lines (93.1%). Before exclusions four
files were under 90% (``erm_ram_1p.sv``, ``erm_ram_1r1w.sv``,
``erm_fp8_widen.sv`` and ``erm_uxp_steer.sv``). Each excluded point is
below.

============================== ============== ==============================================
File                           Before         Excluded points and reason
============================== ============== ==============================================
``common/erm_ram_1p.sv``       3 of 18 lines, the macro tiling functions (five, by name), which
                               6 of 8         run only during elaboration to size the arrays
                               branches
``common/erm_ram_1r1w.sv``     3 of 15 lines, the same five functions
                               6 of 8
                               branches
``uxp/erm_uxp_steer.sv``       17 of 19 lines the empty default arm of the output decode, as
                                              every state of the enum has its own arm, and
                                              the default arm for steering mode 0, which the
                                              match pipeline never starts
``dma/erm_fp8_widen.sv``       41.7% of lines the bodies of the two widening functions
                               and 81.8% of   (``widen_*()``), because Verilator counts no
                               branches on    ``return`` inside an if or case arm. The unit
                               its unit tests test widens every code of both formats and
                                              checks each against the model
============================== ============== ==============================================

Time
~~~~

The two top-level builds dominate. Each took about 1,000 processor seconds:
135 in Verilator, which runs on one core, and 870 in the compiler over the
eight files. The 13 unit and assertion builds of the list take 930 together,
and the 50 runs take 300. The run of the chosen list is a subset of the run of
every test, so its processor time is taken from that run. Spread over 8 cores
that is 403 seconds, and the longest chain (Verilator, the compiler on four
cores, then the longest run of that build, ``reconfig_s3`` at 43 seconds) is
385 seconds. We expect ``make coverage`` to take about 7 minutes alone on the
8 cores, within the 8 minutes it may take in CI. This is an estimate, because
the machine was shared during every run (load average 25 to 60), so no run
had the cores to itself. ``run.py`` prints the same estimate from the times of
its own run.

The run of every test took 51 minutes of wall time on two jobs, with 3,763
processor seconds of builds and 2,359 of runs. A run of the chosen list alone
(``dv/coverage/run.py`` as ``make coverage`` calls it, without the functional
step), made afterwards from fresh builds on the same tree, took 23 minutes on
two jobs, passed with the table above point for point, and
estimated its own time alone on 8 cores at 432 seconds (3,139 processor
seconds of builds, 319 of runs, longest chain 384 seconds). The run on the
final tree, whose unit builds had to be made again after the disk filled up,
estimated 418 seconds (2,605 processor seconds of builds, 295 of runs).

Random regression
-----------------

The random test (``random_N``, described in Top-level tests, section Random
scenarios) is the testbench's widest net. Each seed draws one whole scenario
and checks every completion, result byte and data packet against the
reference model. Twenty seeds run in ``make test`` (``random_1`` to ``_10``
on the HPC build and ``random_101`` to ``_110`` on the AI build), beside
``random_fp8`` (seed 111 with FP8 collectives on the AI build), and
``make regress SEEDS=N FIRST_SEED=S BUILD=hpc|ai JOBS=2`` runs any number of
further seeds outside CI. A seed that fails is rerun alone with the
same command, and ``+reset=0|1|2`` or ``+axi_errors`` force the reset or the
error part of its scenario.

Test plan
~~~~~~~~~

The table gives what the scenarios must reach and how they draw it.

============================== ===============================================================
Requirement                    How a scenario draws it
============================== ===============================================================
communicator sizes             1 to 8 engines (the seed's engine count is N mod 8 + 1), split
                               into up to three groups, each with one to three communicators
                               over random subsets in random rank order
large rank counts              engine 0 against the peer model, p up to 4,096, with
                               2\ :sup:`k` − 1, 2\ :sup:`k` and 2\ :sup:`k` + 1 favoured and
                               rank 0, 1, p − 1 or any other
datatypes and operations       every pair the build supports, flush to zero on or off, and
                               moderate, arbitrary or special inputs (NaN with payloads,
                               infinities, subnormals, MINLOC/MAXLOC ties)
lengths and buffers            one element to 1 MiB, source and destination at any byte
                               offset, in place now and then
communicator settings          chunks of 1 to 16 KiB, windows of 2 to 32, quotas of 0 to 64,
                               halving-doubling thresholds from 0 to never, changed by commits
concurrency                    three rings of random weight per engine, four completion
                               queues with random moderation, queues held back until full,
                               floods up to 64 live collectives per engine, commits and
                               destroys among the collectives
backpressure                   stalls on every ready and valid of AXI4, AXI4-Lite, TX and RX,
                               extra TX stalls and RX gaps per engine
transport                      20 to 400 cycles, up to 200 more per packet in half the
                               scenarios, packets of different connections interleaved
host memory                    read latency, jitter, reordering and beat interleaving, write
                               latency, and in a quarter of the scenarios SLVERR or DECERR on
                               0.1 to 3% of buffer bursts with ``HOST_ERROR`` completions and
                               the error registers checked
reset                          in two scenarios in ten a reset of every engine, in two a reset
                               of one engine alone, each in the middle of a collective, then a
                               register access presented as reset ends
============================== ===============================================================

Not drawn by the scenarios are error responses to ring fetches and completion
entries, whose effects the directed tests ``axi_err_fetch`` and
``axi_err_cpl`` check, and malformed packets beyond the one unknown type of
the drop-counter phase.

Random regression results
~~~~~~~~~~~~~~~~~~~~~~~~~

``make regress`` ran the seeds below, one job per build at a time, on an
earlier tree, before the merge that brought the DMA hold queue and the
two-port RAM tiling. The machine carried a load average of about 40
on 8 cores, and a seed took 11 to 605 seconds. The runs were stopped at the
seeds shown when the time set aside for them was used up.

===== ============== ====== ====== ======
Build Seeds          Passed Failed Listed
===== ============== ====== ====== ======
HPC   11 to 38           28      0      0
AI    111 to 135         25      0      0
===== ============== ====== ====== ======

Over these 53 seeds, 17 scenarios had error responses (148 failed bursts in
all), 11 reset one engine alone and 9 reset every engine, 14 reached 64 live
collectives on an engine, the peer model ran up to p = 4,096, and one
collective was over 600 KB. No failure was found, so no random seed is listed
as a known issue.

On the tree after the merge, seed 5, which ``make test`` then ran, hung. A
flood of 63 collectives with error responses sent more abort packets for
collectives that the partners had not admitted yet than their eight
early-abort records hold. The partners admitted those collectives without the
record, and they could only end by the watchdog, whose default of about a
million cycles is past the scenario's limit. That is the behaviour the
interface specification gives under Early aborts, so the testbench was at
fault. Scenarios with error responses now set the watchdog to 200,000 cycles
and allow ``ABORT_WATCHDOG`` on the partners of a failed rank.

With that change the twenty seeds that ``make test`` then ran (1 to 10 and 101
to 110) all passed on the tree after the merge, in 5 to 655 seconds each under
the same load. Nine of them (2, 5, 6, 7, 101, 102, 107, 109 and 110) have
since left the test list and run under ``make regress``. Between them they
reset one engine alone (HPC and AI), reset every engine, answered bursts with
errors and held 64 live collectives on an engine, on both builds.

After a further merge, which brought the DMA checker's assertion that each
client's lines leave the reorder buffer with their own data, the eleven of
those seeds that draw error responses or a reset of one engine (2, 4, 5, 6,
10, 101, 102, 104, 107, 108 and 110) were run again. Of these, 4, 10, 104 and
108 are in the test list today, and the other seven run only under
``make regress``. Ten passed and seed 2 failed on
that assertion (``a_read_data``, twice, shortly after read bursts answered
with SLVERR and DECERR), although every check at the ports passed. The
assertion was wrong. Beats of a burst that ended in an error never leave a
reader and stayed first under their line's key, so a later read of the same
line was compared with them. It now accepts any kept beat of the line, and
seed 2 passed (it now runs with ``make regress SEEDS=1 FIRST_SEED=2
BUILD=hpc``).

CI time
-------

CI runs ``.ci/run`` on a clean clone. The script installs what the checks
need and then runs the README's test command one target at a time, printing
the wall and processor time of each. A run must end within 120 minutes on a
developer's machine, which may have only two cores. We aim at 90 minutes on
two cores and about 30 on eight.

How the runs use the cores
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every runner (tests, coverage, formal proofs and planted faults) takes its
default job count from the cores the process may run on, so ``taskset`` and a
container's CPU limit are honoured. The test, regression, proof and mutant
runners also hold each simulation to one core of its own
(``dv/scripts/cores.py``). The simulator keeps a second thread busy beside
the one that simulates, and where both threads could spread over the cores a
short top-level test took five times the processor time and the eight-engine
``hd`` three times. That spread, which grows with the load of the machine, is
why the same simulations took up to twice the processor time from one earlier
run to the next.

The default job count is also held to one job per 3.5 GB of the machine's
memory, six on a machine of 24 GB. A top-level simulation takes 1.5 to 3 GB
and one with eight engines nears 4 GB, and with every core running one, runs
on a shared machine of that size were killed for memory, which fails them.

On its own core the second thread builds a faster program while the run goes
on. That build costs about 40 s of processor time and pays only on runs
longer than about a minute, so every run gets the simulator's short-run
option (``SIM_SHORT_RUN`` in the tools' make include), which keeps it to one
path with nothing built beside it, except the runs of
``dv/tests/long_runs.txt``. Those are the 25 runs that took more than about
a minute with the option and the nine random seeds that came back to CI
(below), which took 55 to 109 s without it. Both modes give the same results line for line, and the Site
tools document (section Simulation builds and threads) gives the times that
chose them. With every run in the short mode, and before the nine seeds
came back, ``make test`` took 5,094 s of processor time on three cores, of
which the 25 long runs took 2,879 s.

``make test`` prints each run's processor time beside its wall time, and the
sum in the tally. The wall-clock limit of 2,400 s per simulation stays, and a
run that reaches it fails.

Builds
~~~~~~

The simulator compiles and runs in one call. We found no way to build the
top-level testbench once and run many tests on it in four-state simulation
with the reference model linked in through DPI. The simulator's two-state
build does run many tests from one build, but X checks never fire in it and
its random scenarios differ, so it cannot stand in for the tests. The Site
tools document gives the details (section Simulation builds and threads).
Each simulation of ``make test``, ``make formal`` and ``make mutants``
therefore builds its own, which is most of the 6 to 7 s that a one-beat
top-level test takes on one core.

The coverage runs in Verilator build once per file list, top and defines,
so the two top-level builds (HPC and AI) and one build per unit testbench
serve every run of that build. The Verilator model repeats the code of the
whole engine for each engine copy of the testbench, because the sampled
values of the checkers' assertions sit at its top, and the HPC top-level
build with eight copies took 1,214 s of processor time. Each top-level build
therefore holds only as many copies as the most that its runs ask for (five
for HPC and four for AI), and the testbench fails a run that asks for more
engines than its build has. A two-copy AI build took 508 s. A planted fault
changes its copy of ``rtl/``, so its runs cannot share a build with anything.

The long runs
~~~~~~~~~~~~~

The scenario generator caps a collective at 256 chunks of its communicator,
or 32 under a quota of zero, because ``random_109`` once spent 400,000 of its
559,000 cycles in one 862 KB collective on 1 KiB chunks with a window of two
and a quota of zero, where every early packet is refused and sent again after
the holdoff. The cap draws no random number, so every other draw of a
scenario stays as it was. ``hd_early_in_place`` keeps its 1 MiB in-place
allreduce, because at 512 KiB no halving step-0 send was refused and the test
failed its own check. The reconfiguration runs, ``bandwidth`` and the busy
random seeds are long because they are busy, not idle, and they check the
figures and features that the requirements name.

What runs outside CI
~~~~~~~~~~~~~~~~~~~~

Only the bandwidth runs printed for information: ``bandwidth_w12``, ``_p2``,
``_p4``, ``_rd`` and ``_jitter`` run with ``make perf``
(``dv/tests/perf.txt``), and ``bandwidth_p2`` is also in the coverage list.
The nine random seeds that had left CI (2, 5, 6, 7, 101, 102, 107, 109 and
110) are in ``make test`` again, so it runs seeds 1 to 10 and 101 to 110 and
``random_fp8``. Seed 109 hung when it came back. It found a fault in the FP8
host-write wrapper, where a narrowed line left open by a payload cut short by
a kill held every later host write of its engine, and the wrapper now closes
such a line (see the unit interfaces, section FP8 conversion units).

Cycle limits
~~~~~~~~~~~~

A test's ``+timeout`` is its hang limit, and a test that hangs costs its whole
limit. The random scenarios take at most 92,000 cycles and stop at 500,000.
The FP8 tests stop at 30,000 to 600,000 cycles, and every other top-level
test at about five times the cycles it took when the limits were set, at
least 200,000 for most. For example ``hd`` stops at 200,000 against 26,000
taken, and ``reconfig`` at 400,000 against 69,000.

Measured time
~~~~~~~~~~~~~

Both figures were measured on a fresh clone of main with nothing else running
on the cores they used. From the clone's root, on two cores::

  env -i PATH="$PATH" HOME= taskset -c 0,1 .ci/run

and on eight cores the same command without ``taskset``.

=================== ============= ============ ============= ============
Target              Two cores,    Two cores,   Eight cores,  Eight cores,
                    wall          processor    wall          processor
=================== ============= ============ ============= ============
``make lint``       26 s          26 s         27 s          28 s
``make elab``       2 s           2 s          2 s           2 s
``make test``       35 min 11 s   4,197 s      9 min 33 s    4,405 s
``make coverage``   28 min 47 s   3,442 s      9 min 24 s    3,431 s
``make formal``     2 min 21 s    262 s        1 min 11 s    245 s
``make mutants``    1 min 42 s    190 s        1 min 5 s     227 s
``.ci/run``         68 min 30 s   8,120 s      21 min 42 s   8,339 s
=================== ============= ============ ============= ============

The two-core run was made on commit 5c73308, on which ``random_109`` on the
AI build still hung and ran to its cycle limit as a listed known issue. The
commits after it close the cut-short line in the FP8 host-write wrapper and
change documents. The eight-core run was made on commit a453a36, the tree
with that fix. Both runs passed, with every test passing or failing as
listed, every shipped RTL file at 90% or more (99.0% of lines and 98.9% of
branches over all of them), no functional bin or cover point missed, 46
proofs, covers and simulations passing, and 49 of 50 planted faults killed
and one proved equivalent. On two cores ``make test`` ran 237 simulations,
and ``make coverage`` spent 2,582 s of its processor time on builds.

On the current tree (commit 47bab56, 353 test runs; later commits change
only documents) ``.ci/run`` passed in 4,947 s on eight cores with nothing
else running: ``make lint`` 32 s, ``make elab`` 4 s, ``make test`` 3,471 s
with six jobs (the memory cap) and 20,612 s of processor time, ``make
coverage`` 1,113 s, ``make formal`` 227 s and ``make mutants`` 100 s. That
is over the 30 minutes aimed at, and within the limit of 120 minutes. Every
target took about twice its time on commit d23d184 (2,485 s in all, with
``make lint`` 18 s and ``make test`` 1,747 s and 10,374 s of processor time),
and right after the run ``make lint`` took 35.7 s on commit a7914ee, an
earlier tree, against 36.3 s on this one, so the machine, not the tree, ran
about half as fast as when d23d184 was measured. Two cores were not
measured on this tree.

Earlier runs
~~~~~~~~~~~~

Before the runners held each simulation to one core, ``.ci/run`` on a clean
clone took 41 min 51 s on eight cores with about 265 minutes of processor
time, and a later tree took 19 min 42 s with 135 minutes on a quiet day. A
two-core run of an older tree took 90 min 53 s. On the tree before the
allocation stop and the dead-post drop, ``make test`` alone took 39 min 4 s
and 18,078 s of processor time on eight cores, and by that processor time
the whole ``.ci/run`` would have needed about 160 minutes on two cores.

Release 1.0
-----------

Release 1.0 is an earlier tree, on which the runs below were made. It has
every feature of the requirements, and no data corruption or hang is known.
On it two targets were missed after at least two attempts each and stood as
known issues: the TX payload share of the bandwidth test (64.5 to 68.7%
against 90%) and the destroy bound under the reconfiguration load (548 to
632 cycles over the runs, against 512). On this tree the bandwidth test
reaches 77.4% on its lowest rank, still a known issue, and the destroy under
the reconfiguration load meets its bound, at 73 to 96 cycles to the last
abort entry (the README's Measured results).

The following was run for the release.

============================================ ==========================================================
Run                                          Result
============================================ ==========================================================
CI (``.ci/run``)                             pass on a clean clone, with the nine listed known issues
                                             failing as listed
``make synth``, HPC block and sequencer      pass, 38.4 ps of estimated slack in the block
``make synth``, both builds, every unit      pass on the tree before the registered kill
``make pnr``, HPC build                      14 of 14 units pass
``make pnr PNR_BUILD=ai``, ALU, sequencer,   pass on the tree before the registered kill
registers
``make gate``, HPC build                     reset from X and ``p2_one_chunk`` pass on the netlist
``make gate GATE_BUILD=ai``                  pass on the netlist before the registered kill
============================================ ==========================================================

Not run for the release: the whole-block layout, which is too large for one
run, ``make model`` (the protocol models, unchanged since they last passed),
a regression of more random seeds on the final tree (53 seeds passed on the
tree before the last merges), and the AI build's synthesis, layout and
netlist tests after the sequencer's registered kill.

Load write port, early step-0 sends and dead work
-------------------------------------------------

These checks were run on the tree that adds the load write port into
scratch, the halving step-0 sends at a segment's start with refetch on retry,
per-pair release, the dead-work rule in every queue and the packet builder's
scratch sends that wait for all their lines.

============================================ ==========================================================
Run                                          Result
============================================ ==========================================================
``make lint``, ``make elab``                 pass on both builds
``make formal``     2 min 21 s    262 s        1 min 11 s    245 s
``make mutants``    1 min 42 s    190 s        1 min 5 s     227 s
``make model``                               both protocol models pass, and each of the six rules
                                             switched off gives its counterexample
unit tests of the changed units              pass (sequencer, match pipeline, pool, packet builder,
                                             DMA engine with ``tb_dma_bw`` on seeds 1 to 5 and the
                                             new ``tb_dma_shares``, scratch, FP8 conversion units)
synthesis of each changed unit alone         every one meets the clock by the estimate (see
                                             *Physical design*, Units changed after the layouts)
============================================ ==========================================================

The top-level tests were run in groups. On the final RTL: the ten destroy
tests, the seven early-send and per-pair release tests, ``reconfig``,
``read_interleave`` on both builds and with stalls,
``destroy_behind_host_sends``, ``random_103`` and ``random_110`` on the AI
build and the packet builder's unit tests. On the tree just before the packet
builder's last fix (an offered scratch read stays offered): ``reconfig_s1`` to
``_s4``, the six bandwidth runs, ``hd``, six random scenarios, and the line
and branch coverage of ``dv/coverage/run.py`` (every file at 90% or more,
98.9% of line and 98.9% of branch points, and every coverage run passes but
``reconfig_s3``, which missed the destroy bound there and was a known issue
of the test list on that tree).
Every test outside the known-issues list among them passed.
The README gives the figures and the known issues the tests that fail.

Not run on this tree: the whole of ``make test`` in one run and ``.ci/run`` on
a clean clone (a full run on the shared machine was stopped after about a
fifth of its tests, because the machine ran out of memory under it and the
group runs), whole-block synthesis of either build, ``make pnr`` of the
changed units and ``make gate``. Synthesis and the netlist tests were run
later on the tree with the FP8 wrappers and the destroy fix (see Synthesis,
layout and netlist tests).

The changed units were laid out again later, one at a time, on the tree that
also has the FP8 paths of the DMA engine and the destroy changes.
``make pnr PNR_UNITS=erm_dma``, ``make pnr PNR_UNITS=erm_pkt_tx`` and
``make pnr PNR_UNITS=erm_combine`` pass, with every net routed, no DRC
violation, positive slack at both corners and the routed netlist proved equal
to its RTL. ``make pnr PNR_UNITS=erm_scratch`` stops in the floorplan, while
it builds the power grid, so the scratch has no layout of that tree. The
layouts of ``erm_coll_seq`` and ``erm_uxp`` were not finished when these
results were taken. The figures are in *Physical design*, Layout.

FP8 sources
-----------

These checks were run for FP8 sources on a tree that merges the FP8 tests
with the FP8 RTL of the AI build, as first wired into the DMA engine and
again after the admission fix for FP8 lengths on an invalid communicator.

Planted faults of the conversion units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two conversion units were drawn as units of their own, four rows each
and half of them on control lines, before any run. Every row was killed by the
unit test of its own unit on the AI build, and ``make mutants
ONLY='fp8_.*'`` took 30 seconds on two slots. Rows 41 to 55, in the DMA
engine's FP8 wrappers, are in ``dv/mutants/table.tsv`` as well and were run
by ``make mutants`` with the other rows, with the outcome that Fault results
gives.

===  ==========  ========  =======================  ============================================
Row  Unit        Class     Operator                 Result
===  ==========  ========  =======================  ============================================
33   widening    control   drop_enable_term         killed, FP32 lines lost and out of order
34   widening    control   invert_condition         killed, wrong FP32 values
35   widening    datapath  assign_reset_value       killed, wrong quarter numbers and a checker
36   widening    datapath  sized_constant_plus_one  killed, wrong FP32 values
37   narrowing   control   assign_reset_value       killed by the testbench's cycle watchdog
38   narrowing   control   invert_condition         killed, wrong FP8 codes
39   narrowing   datapath  swap_mux_arms            killed, wrong FP8 codes
40   narrowing   datapath  swap_mux_arms            killed, wrong FP8 codes
===  ==========  ========  =======================  ============================================

Coverage of the conversion units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AI runs of both unit tests are in ``dv/coverage/tests.txt``. Their file
list names the model's C source, so ``dv/coverage/run.py`` gives Verilator the
C include paths for any such list. Run alone, they reach 100% of the lines
and branches of ``erm_fp8_narrow.sv``, but only 41.7% of the lines and 81.8%
of the branches of ``erm_fp8_widen.sv``. Every point it misses is a
``return`` inside an if or case arm of its two conversion functions, which
Verilator never counts (see Verilator differences). Those lines do run: the
unit test checks all 512 codes, and rows 34 and 36 sit on them and are
killed. ``dv/coverage/exclusions.txt`` therefore takes the bodies of the two
widening functions (``widen_*()``) out of the count, with the reason that
Verilator counts no return statement inside an if or case arm, so the two
functions show as unrun, while the unit test widens every code of both
formats and checks each against the model.

FP8 cover point
~~~~~~~~~~~~~~~

The FP8 point has 17 bins. With FP8 in the RTL every one of them is hit by the
FP8 tests, so none is excluded any more. ``round_tie`` and the four bins of
source type by destination type are new.

Top-level tests
~~~~~~~~~~~~~~~

============================================ ==========================================================
Tests                                        Result
============================================ ==========================================================
``fp8_p1`` to ``fp8_p8``, ``fp8_peer_p9``,   all pass, in 3,500 to 53,300 cycles each
``fp8_peer_p17``, ``fp8_hd_p3``,
``fp8_hd_p5``, ``fp8_peer_hd_p9``,
``fp8_unaligned``, ``fp8_short``,
``fp8_mixed``, ``fp8_mismatch``,
``fp8_in_place``, ``fp8_hpc_reject``
``fp8_checks``                               passes since the admission fix. Before it, an FP8
                                             length over 256 MiB on an invalid communicator gave
                                             ``INVALID_COMM``
``turnaround_fp8_p1`` to ``_p17``            13 pass. p = 3, 5, 7 and 17 miss the target on the
                                             pool-hit path (35, 34, 34 and 34 cycles), the direct
                                             path takes 17 to 24 cycles and p = 2 takes 30 cycles
                                             to the first result write
``random_101`` to ``_110`` and               all pass on the AI build, with 3 to 22 FP8 collectives
``random_fp8``                               traced in each besides its floods
============================================ ==========================================================

The FP8 tests stop at the ``+timeout`` that the test list gives each, from
30,000 cycles (``fp8_mixed``) to 600,000 (``fp8_in_place``).

Synthesis, layout and netlist tests
-----------------------------------

These ran from clean clones of commit 087d2e4, whose RTL, constraints,
layout settings and scripts are those of this tree (later commits change
documents and add one lint directive), with the split port
budgets of *Physical design*, Constraints, which also gives every table.
Each tool ran with eight threads on one machine, with ``make synth`` and
``make pnr`` side by side.

============================= ===========================================================
Run                           Result
============================= ===========================================================
``make synth``                pass in 23.7 min. The whole block has 32.4 ps of estimated
                              slack in the HPC build and 2.2 ps in the AI build, and
                              2,098.2 ps on the reset release in both. Every unit
                              alone meets the clock in both builds, the thinnest the
                              communicator table (1.1 ps) and the HPC ALU (3.3 ps).
``make gate``                 reset from X on the RTL and the netlist, and
                              ``p2_one_chunk`` on the netlist, pass
``make gate GATE_BUILD=ai``   the same three pass
``make pnr``                  pass in 124.3 min: all 14 units of the HPC build and the
                              AI build's register block, ALU, sequencer and DMA
                              engine. Every net is routed with no DRC violation,
                              setup and hold are met at both corners, and every
                              routed netlist is proved equal to its RTL. The thinnest
                              slacks are 10.5 ps of setup (communicator table, slow
                              corner) and 2.7 ps of hold (combine path, fast corner).
============================= ===========================================================

The ten units that the AI build does not change are laid out once, from the
HPC build, because their RTL is the same in both builds. The whole block is
not laid out, because it is too large for one layout.
