# Erromango allreduce offload engine

Erromango runs a whole allreduce or barrier for a 400 Gb/s HPC and AI scale-out
NIC. The host posts one 64-byte command on a submission ring, the engine runs
the fold, recursive doubling or halving-doubling and post-fold steps with its
peer engines over the NIC's reliable transport, writes the result vector to
host memory and posts one 16-byte completion. It has a 1,024-bit datapath at
400 MHz, 64 collectives in flight and 1,024 communicators of up to 4,096 ranks,
in an HPC build and an AI build.

This is release 1.0 with the structural changes that followed it. It has
every feature of the requirements, and no data corruption or hang is known.
Halving-doubling now runs inside each whole chunk instead of on segments of
p' chunks, and completion entries of one queue leave as one write burst.
FP8 sources, the first item of later work, now run in the AI build. The
targets it still misses are listed under Known issues.

```
            AXI4-Lite                                    AXI4 master (host memory)
                |                                                  |
          +-----+------+   +-----------+   +------------+   +------+------+
  irq <---| registers, |   | command   |-->| collective |<->|  DMA engine |
          | counters,  |-->| fetch     |   | sequencer  |   | reorder buf |
          | watchdog   |   +-----------+   +-----+------+   +--+-------+--+
          +-----+------+   +-----------+         |             |       |
                |          | completion|<--------+        loads|       |host payload
          +-----+------+   | writer    |         |             v       |
          |communicator|   +-----------+   +-----+------+   +--+----+  |
          |   table    |<----------------->| match pipe,|-->|combine|  |
          +-----+------+                   | pool, retry|   |  ALU  |  |
                |                          +--+------+--+   +--+----+  |
          +-----+------+                      |      |         |       |
  RX ---->| receive    |--------------------->+      |      +--+----+  |
  stream  | parser     |                             +----->|scratch|  |
          +------------+                    +------------+  +--+----+  |
  TX <--------------------------------------| packet     |<----+       |
  stream                                    | builder    |<------------+
                                            +------------+
```

## Features

- Allreduce and barrier for any rank count from 1 to 4,096: fold, recursive
  doubling and post-fold, and halving-doubling inside each whole chunk above
  the communicator's threshold, one packet per step of C / 2 down to C / p'
  bytes. Every rank's result is bit-identical, with the
  lower rank's operand always on the left.
- HPC build: FP64, FP32, INT32, UINT32, INT64, UINT64 with sum, min, max,
  bitwise and logical operations and MINLOC/MAXLOC. AI build: FP32, FP16 and
  BF16 with sum, min and max. Round to nearest even and optional flush to zero.
- FP8 E4M3 and E5M2 sources with FP32 accumulation and an FP32 or narrowed
  FP8 destination, for the AI build. Each rank widens its source as it enters
  the engine, scratch, packets and every combine hold FP32, and a narrowed
  destination is rounded to nearest even from the final FP32 result. The
  widening and narrowing units sit at the DMA engine's client boundaries
  (see the unit interfaces, section FP8 conversion units), and the HPC build
  answers FP8 commands with `UNSUPPORTED`.
- 16 submission rings with weighted round robin, 16 completion queues with
  phase bits and interrupt moderation, source and destination at any byte
  alignment.
- Chunks of 1 to 16 KiB pipelined across steps, a 64 KiB unexpected pool with
  per-communicator quotas, and retry with resend when the pool refuses.
- Communicator commit as a ring command with 8-bit generations, drain
  tracking, destroy with abort completions, a creating commit that waits for
  the destroyed incarnation to drain, a per-context watchdog, and
  per-communicator counters.
- AXI error responses end the collective with `HOST_ERROR`, or stop the ring
  or completion queue they hit, and the first one is held in registers.

The documents are in `doc/`: the interface specification
(`interface.rst`), the architecture (`architecture.rst`), the unit interfaces
(`units.rst`), the design review (`design_review.rst`), the protocol models
(`protocol_models.rst`), the physical design with synthesis and layout
(`physical.rst`) and the sign-off checks (`signoff.rst`). The register header
for software is `include/erm_regs.h`. Everything that names the site's
simulator, synthesis, layout and equivalence tools is in `tools/`.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator and slang on both builds, and `make elab` runs the
synthesis front end for latches, loops and undriven or multiply driven nets.
`make test` runs every unit test and every top-level test against the C
reference model (directed tests, twenty random scenarios `random_N` on fixed
seeds, ten on each build, and an FP8 one, the turnaround and reconfiguration
tests and the bandwidth test against its target), prints one tally with the
processor time of every run, and then runs the model's own self-test and its
lane arithmetic and FP8 conversions against softfloatpy and ml-dtypes. Every
top-level run builds the engine with the RAM macros' simulation models, as
synthesis builds it. A test in the known-issues list passes CI only when it
fails on exactly the figures its line names, and two runs of listed tests with
one result byte corrupted in the testbench must be graded as failures.
`make coverage` grades line and branch coverage of the RTL in Verilator over
the unit tests and the top-level runs named in `dv/coverage/tests.txt`, and
the functional cover points from the logs of `make test`, so it runs after
it. `make formal` runs the SymbiYosys proofs and the simulations of the same
properties. `make mutants` runs the planted faults of
`dv/mutants/table.tsv`, which are deliberate test bugs applied to copies of
`rtl/`, each against the tests that catch it. Outside CI,
`make regress SEEDS=N` runs more random scenarios, `make model` the Murphi
protocol models, `make synth` and `make pnr` synthesis and layout, and
`make gate` the netlist checks, and `make perf` the bandwidth runs that are
printed for information only (`bandwidth_w12`, `_p2`, `_p4`, `_rd` and
`_jitter`, listed in `dv/tests/perf.txt`). The sign-off checks, section CI
time, give the time CI takes on two and on eight cores and what runs outside
it. The tools behind each target and their versions are in
`tools/README.rst`. Where a Python package named in the requirements is used,
it is the one of that name on PyPI (softfloatpy, ml-dtypes).

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| per-step turnaround, direct path, p = 3 to 17 | at most 32 cycles | 17 to 23 cycles | `make test` (turnaround_p3 to _p17) |
| per-step turnaround, pool-hit path, from the later of the two receives that feed the step | at most 32 cycles | 21 to 31 cycles | `make test` (turnaround_p3 to _p17) |
| per-step turnaround, pool-hit path, from the step partner's beat alone | information | up to 41 cycles | `make test` (turnaround_p3 to _p17) |
| p = 2, partner's last beat in to the first result write beat | at most 32 cycles | 24 cycles | `make test` (turnaround_p2) |
| FP8 collectives against the model on the AI build: p = 1, 2, 3, 5, 7, 8, 9 and 17, recursive doubling and halving-doubling, both destination types, subnormals, overflow on narrowing, NaNs, unaligned buffers and 4 KiB splits, short vectors next to barriers, mismatched destination types, in place, the admission checks, FP8 in the random scenario, rejection by the HPC build | every test passes | all pass | `make test` (fp8_*, random_fp8) |
| halving-doubling inside each chunk against the model: p = 2 to 17 with folds, in place, FP8, p' = 128 with one-line blocks, 1 KiB chunks with p = 8, trailing chunks that run doubling and their reservation with W = 2 and 3, a length at the threshold, a retry on every step and an early-send retry after the chunk's later steps, post-fold with p = 3 to 17, destroy and watchdog with chunks at different steps | every test passes | all pass | `make test` (hd_*) |
| FP8 per-step turnaround, 128 source bytes (four wire lines) or less, direct path, p = 3 to 17 | at most 32 cycles | 18 to 24 cycles | `make test` (turnaround_fp8_p3 to _p17) |
| FP8 per-step turnaround, pool-hit path, from the later of the two receives | at most 32 cycles | 25 cycles with p = 6 and 30 with p = 9, but 34 with p = 5, 7 and 17 and 35 with p = 3 (missed) | `make test` (turnaround_fp8_p3 to _p17) |
| FP8 with p = 2, partner's last beat in to the first write beat of the narrowed or FP32 result | at most 32 cycles | 30 cycles | `make test` (turnaround_fp8_p2) |
| TX payload cycles, 1 MiB FP32, eight ranks, 16 KiB chunks, 400-cycle reads, W = 16, whole pool as quota | at least 90% | 75.8% on the lowest rank and 78.8% over the ranks on seed 1; lowest rank 75.8% to 81.0% over seeds 1 to 5 (missed) | `make test` (bandwidth), `make perf` (bandwidth_s2 to _s5) |
| the same, doorbell to the last completion | information | 20,493 cycles on seed 1 (20,576 with segments), 19,249 to 20,493 over seeds 1 to 5 | `make test` (bandwidth), `make perf` (bandwidth_s2 to _s5) |
| the same with W = 12 and a quota of one chunk, with two and four ranks, recursive doubling, read jitter | information | see `make perf` (bandwidth_w12, _p2, _p4, _rd, _jitter) | `make perf` |
| RX stall during a commit on another communicator, 200 commits and 20 destroys under load | at most 16 cycles | 12 to 14 cycles on seeds 1 to 5 and 13 on seed 5 in the AI build | `make test` (reconfig, reconfig_s1 to _s4, reconfig on the AI build) |
| destroy to abort completions after the last AXI response, under the reconfiguration load | at most 512 cycles | 65 to 95 cycles to the last abort entry on seeds 1 to 5 and on seed 5 in the AI build, `FREE_COUNT` full 6 to 26 cycles after the last destroy | `make test` (reconfig, reconfig_s1 to _s4, reconfig on the AI build) |
| destroy with the aborted contexts' work queued in the load intake, a send queue, the holdoff queue or behind host sends, during a commit check, under streaming, in a throttled post-fold send, mid-load, mid host write, after the contexts' completion, with the slot admitted again | at most 512 cycles (641 with a started packet) | every such test meets it: destroy_mid_load 88 cycles and destroy_dead_work_after_completion 47 on both builds, destroy_queued_load 156, destroy_postfold_throttled 134 (bound 641), destroy_slot_reuse_dead_load 49, destroy_mid_host_write 52 | `make test` (destroy_*) |
| destroy of a 256-page collective during its page allocation, 6 to 251 cycles after its admission | at most 512 cycles | 50, 68, 108, 198 and 289 cycles to the abort entry (533 and 515 at 6 and 21 cycles before the allocation stopped at the abort) | `make test` (destroy_mid_alloc) |
| destroy of a collective whose send waits behind twelve host sends with 1,200-cycle reads | at most 512 cycles | 41 cycles to the abort entry, 34 to `FREE_COUNT` full | `make test` (destroy_behind_posts) |
| destroy of 64 contexts of a 4,096-rank communicator, one engine against the model | at most 512 cycles | every abort entry and `FREE_COUNT` full before the last AXI response of the contexts | `make test` (destroy_p4096) |
| destroy with slow host writes: 100 to 200-cycle write responses with six write bursts out | at most 512 cycles | 381 cycles to the last of 52 abort entries | `make test` (destroy_cq_write_latency) |
| destroy with AW accepted once every 100 cycles, outside the host that the specification assumes | information | the victims' abort entries 78 and 117 cycles after the later of the destroy and their last AXI response; the 63 fillers' last entries 884 and 879 cycles after it | `make test` (destroy_dead_hostwr_tag_wrap, destroy_dead_wb_plan_tag_wrap) |
| destroy of a collective whose kill meets a combine path held by other receives, and one whose frees meet an allocation of another communicator | at most 512 cycles | the drain beat's turn 19 cycles after the kill, the frees never wait behind the allocation; the budget's sum is 511 cycles for any number of contexts | `make test` (destroy_drain_busy_path, destroy_free_meets_alloc) |
| a ring head that waits for admission while the commands behind it are fetched, with the RAM macros: three and six 128 KiB collectives behind one doorbell, two rings of 30 NOPs with reads in order, three rings of 100 commands | every command completes once, in ring order | all pass on both builds | `make test` (ring_head_*) |
| a communicator created again after its destroy: with pool entries of a generation ahead released after the destroy, with an admission decided just before the destroy, and with a store of the old generation after re-creation | the creating commit completes with `OK` no sooner than `DRAIN_QUIET` after its doorbell, no assertion fires | all pass on both builds | `make test` (recreate_after_pool, recreate_after_admission, recreate_store_ahead) |
| late packets of a destroyed incarnation (transport latency 250, `DRAIN_QUIET` 1,000): data, resends and abort packets of the old collective while the creating commit waits, creations at g, g − 1 to g − 127 and g + 1 to g + 127, abort packets still owed with TX held 600 cycles, a commit posted 3,000 cycles after the destroy, a destroy while an older generation drains, a creation after reset | nothing of the old incarnation is stored or combined (it counts `INVALID_COMM`, data answered with one retry), the new collective's result matches the model, and every creation comes no sooner than `DRAIN_QUIET` after the later of its arrival and the last old user's end (at once after reset) | all pass on both builds | `make test` (recreate_late_packet, recreate_drain_behind, recreate_drain_ahead, recreate_drain_owed, recreate_drain_late_commit, recreate_drain_running) |
| a context slot taken again by a collective with the same key, retries after a remap and after another communicator used the slot, 70 header-only packets under a quota of one block, packets for a destroyed communicator | every collective `OK` with `DUPLICATE` 0, retries carry the active entry's rank, one block taken and 69 retries, the destroyed communicator's counters unchanged | all pass on both builds | `make test` (match_recreate_same_gen, match_remap_retry_rank, match_other_comm_retry_rank, pool_header_only_quota, destroyed_comm_counters) |
| the receive side under pressure: RX held against 400 packets that want control answers, quota-0 batches whose resends wait behind holdoffs of 600 and 2 cycles under made-up traffic, twelve pool hits back to back under a line-rate flood, inverted twins swept over the replay, a retry swept over a pair's last send and last receive (p = 2, a fold pair, step 2, an early step-0 send), back-to-back retries for live and finished contexts, a resend falling due as a later pair is posted and its partner chunk arrives, barriers of p = 2 to 17 with headers before, at and after our send of the pair | every collective `OK` against the model, counters and copies balanced exactly, no send or source read after the completion write, every offered RX beat held until taken | 12 of 13 pass on both builds; `rx_late_retry_early` sends an early step-0 resend 9 to 38 cycles after the completion write (failing, listed as a known issue) | `make test` (rx_*) |
| one packet per collective swept through its end: a retry from −12 to +44 cycles around our watchdog abort packet, a retry, a peer abort and a second copy of the partner's chunk swept through the completion write | exactly one counter per retry (`RETRY_RCVD` while the context is there, `STALE_DROP` after), no resend for an aborting context; `DUPLICATE`, or `SEQ_DROP` with one abort packet back; a peer abort ends the collective with `PEER_ABORT`, is ignored once the last host write is done, or counts `STALE_DROP` after the completion | all pass on both builds | `make test` (rx_count_watchdog_retry, rx_count_retry, rx_count_abort, rx_count_twin) |
| a communicator created again at g − 127, g − 128 and g + 1 of its destroyed generation g, around 0 and 255; its counters read at the `DESTROY` response and 2,000 cycles later with packets arriving 30 cycles either side | resends stored within the quota and freed by the destroy or by the commit past g, or counted stale; the destroyed communicator's counters unchanged after the response, but for the aborted allreduce's own entry in `ABORT`, written up to the destroy's finish | all pass on both builds | `make test` (recreate_gen_edges, destroy_counters_sweep, destroy_counters_live) |
| completion entries of several contexts on one queue, a full queue, a burst answered with an error | one write burst per queue, phase bits across the wrap, the specification's error status | as specified | `make test` (cq_burst_wrap, cq_burst_full, cq_burst_error) |
| completion entry from the writer's acceptance to the last beat of its burst on W | at most 80 cycles (destroy budget) | within 80 cycles in every destroy and reconfiguration test, asserted per entry | `make test` (reconfig, destroy_*, with `+destroy_stages`) |
| functional cover points | every bin hit or excluded with a reason | 178 bins over the 301 top-level tests of the test list, every one hit or excluded with its reason | `make coverage` |
| line and branch coverage of the RTL | 90% of each file | 99.0% of line and 99.3% of branch points over all shipped RTL with the exclusions of `dv/coverage/exclusions.txt`, every file at 90% or more | `make coverage` |
| planted faults | every one killed or proved equivalent, at most two waived | 72 of 73 killed and 1 proved equivalent, none waived, on this tree (rows 56 to 79 placed by hand on completion bursts, the destroy waits, the early-send bits and the release paths; row 8 left with its line) | `make mutants` |
| proofs | all pass | 46 proofs, covers and simulations pass on this tree; every proof unbounded but the read reorder buffer's request order (19 cycles) | `make formal` |
| synthesis of the whole block and of every unit alone, both builds, ASAP7 slow corner at 2.5 ns, with the core reset's release timed | no negative slack | the block HPC +32.4 ps, AI +2.2 ps by synthesis's estimate, reset release +2,098.2 ps; every unit alone meets the clock, the thinnest the communicator table (+1.1 ps) and the HPC ALU (+3.3 ps), on commit 087d2e4 | `make synth` |
| layout of every unit, both builds, slow and fast corners, with minimum and maximum delays on all ports | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to its RTL | all 14 units of the HPC build and the AI build's register block, ALU, sequencer and DMA engine pass (the other ten units have the same RTL in both builds), in one run of 124.3 min on commit 087d2e4; thinnest slacks 10.5 ps of setup (communicator table) and 2.7 ps of hold (combine path). The port budgets add up between units but at the ten boundaries listed under Known issues | `make pnr` |
| netlist from unknown state leaves reset with every output known | pass | pass on both builds, netlists of commit 087d2e4 | `make gate`, `make gate GATE_BUILD=ai` |
| two-rank one-chunk test on the whole block's netlist | pass | pass on both builds (2,072 cycles), netlists of commit 087d2e4 | `make gate`, `make gate GATE_BUILD=ai` |
| `.ci/run` on a clean clone, two cores and eight cores | 90 minutes on two cores, about 30 on eight | on commit 47bab56 4,947 s in all (lint 32 s, elab 4 s, test 3,471 s, coverage 1,113 s, formal 227 s, mutants 100 s) on eight cores with six test jobs (the memory cap) and nothing else running, over the 30 minutes aimed at; every target took about twice its time on commit d23d184 (2,485 s), and lint of an older commit took twice as long as there, so the machine ran at about half speed; two cores not measured on this tree (68 min 30 s on commit 5c73308) | `.ci/run` (sign-off checks, section CI time) |

The whole block is too large for one layout, so `make pnr` takes it unit by unit from one
configuration and constraint file: all fourteen units of the HPC build, then the
register block, ALU, sequencer and DMA engine of the AI build. The other ten
units read no build setting, so their RTL is the same in both builds (and
`make synth` gives them the same figures in both), and their HPC layouts stand
for the AI build. `make pnr PNR_BUILD=ai PNR_UNITS="erm_alu erm_dma"` runs a part. The
physical design document gives the tables and the sign-off checks give the
sign-off results.

## Known issues

Each line is a missed target, a failing test, a weakness or a feature not yet
built. The failing tests stay in the suite and are listed in
`dv/tests/known_issues.txt` with the figures they miss, and CI fails a listed
test that fails in any other way.

- Bandwidth: the 1 MiB FP32 eight-rank allreduce carries payload on 75.8% of
  TX cycles on the lowest rank (78.8% over the ranks) on seed 1 against the
  90% target (`make test`, bandwidth, with W = 16 and the whole pool as
  quota), and the last completion comes 20,493 cycles after the doorbell.
  Over seeds 1 to 5 the lowest rank is 75.8% to 81.0% (`make perf`,
  bandwidth_s2 to bandwidth_s5). Halving-doubling inside each chunk gave
  78.8% on seed 1 before the completion bursts, the destroy waits and the
  replay's operand lookup were merged beside it, and on this tree seed 1
  shows resends of refused early sends (up to 384 resent lines on a rank)
  that the earlier run did not, which was not looked into. The tail after
  the last chunk start alone holds more idle cycles than 90% allows, and the
  steady state loses most of the rest to host sends that wait for their
  reads while every other chunk waits for its partners. The cycle model of
  one rank (`dv/scripts/bandwidth_budget.py`, run by hand), refitted to the
  per-chunk lines, matches the mean step times within 15% and the idle total
  of the lowest rank within 2%, but not the slow last allgather steps of the
  worst seeds. Two packet builder orders were tried and not kept: a local
  queue ordered by step gave a mean lowest rank of 77.2% over the five seeds
  (77.2% without it), and that with the oldest chunk first between the two
  queue heads 76.5%. The figures and causes are in the architecture
  (Budgets, Bandwidth).
- A retry for an early step-0 send that is taken while its context is live
  can get its resend 9 to 38 cycles after the completion entry is written,
  and three of the match pipeline's checker assertions fire
  (rx_late_retry_early, on both builds). A partner that follows the protocol
  sends its last retry before it accepts our copy, so it cannot send this
  one so late, but the specification promises the resend before the
  completion.
- A commit that creates a communicator again waits `DRAIN_QUIET` cycles
  from its first arrival, whatever its generation, so that no late packet
  of the destroyed incarnation reaches the new one. The engine sees only its
  own rank, so this holds only if software posts that commit after the
  destroy has finished on every rank and sets `DRAIN_QUIET` to cover the
  abort packets that a destroyed rank may still send after its destroy has
  finished (see the specification, Communicators, Creation). After a reset
  software must let the transport drain by itself.
- A destroy of many contexts misses 512 cycles when the host accepts AW
  only once every 100 cycles, which lies outside the host that the
  specification assumes (Abort, destroy and watchdog, Destroy): the 63
  fillers post their last abort entries 884 and 879 cycles after the
  destroy in destroy_dead_hostwr_tag_wrap and destroy_dead_wb_plan_tag_wrap,
  because each completion burst waits up to 100 cycles for its AW. The
  victims' checks of both tests pass.
- The destroy budget's sum is 511 cycles against 512 (architecture, Budgets,
  Destroy). The drain beat's wait at the combine input for the host-write
  beats ahead of it has no stage checker of its own and is left one cycle.
  The turn of the drain beat depends on how fast RX delivers the receive
  that holds the combine path, so a peer that stalls mid-packet can hold a
  kill, and while drains go first RX of other communicators can wait up to
  about 64 cycles during a destroy.
- FP8 turnaround on the pool-hit path misses the target for four-line
  vectors: 34 cycles with p = 5, 7 and 17 and 35 with p = 3, against 32
  (`make test`, turnaround_fp8_*). The last doubling step's done waits for
  its own send to leave on TX, and the replay of four beats and the read of
  four scratch lines add four cycles to the 31 of a one-line chunk. Two
  attempts to report that step done as its last beat enters the ALU were not
  kept: one gave wrong narrowed results, and the other, which held the
  write-back until the result was written, kept the results exact but moved
  no figure. The architecture (Budgets, Per-step turnaround) lists what is
  left to try.
- A write-back to a narrowed FP8 destination sends its W beats one every four
  cycles, as the narrowing unit makes them, so its bursts stop at 1 KiB to keep
  a completion entry's wait behind one burst within the hand-off row of the
  destroy budget. The write hub's checker exempts such bursts from its
  one-beat-a-cycle rule.
- The pool-hit turnaround, counted from the step partner's beat alone, takes
  up to 41 cycles. Counted from the later of the two receives that
  feed the step, as the specification counts it, it meets the target.
- A post issued for an aborted context does not hold its kill, and a
  context aborted while it is admitted reaches its kill state within 4
  cycles and frees only the pages it was given (destroy_mid_alloc).
- A context slot whose aborted life still has dead work queued is not
  admitted again until that work has left, which can take as long as the
  slow loads of other contexts ahead of it, or the live posts of other
  contexts ahead of its dead posts in the sequencer's post queue. The
  specification states the rule but gives no bound for that wait.
- The early-send room that the match pipeline shows the sequencer is not a
  hard reserve: a retry that arrives after the room was last computed can
  take a host place once its holdoff ends, so an early post can wait briefly
  at the post port. A host send that is not early (the odd rank of a fold,
  and a step-0 pair facing a fold survivor) waits at the post port while the
  host path is full and holds that rank's later posts behind it.
- An aborted context keeps its slot until its abort packets have left, at
  most one every second cycle, so after a destroy of 64 contexts of 12
  partners the last slot is free again no sooner than 1,536 cycles later.
- A write-back burst issued just before its context aborts may write
  unspecified bytes to the destination. The specification says an aborted
  collective's destination is unspecified.
- In every FP8 wrapper the input ready follows the output ready in the same
  cycle, so the packet builder's ready reaches the payload path and the
  host-write unit's ready reaches the combine path's host queue through a
  conversion unit.
- Paths from an input straight to an output of a unit, the two chains
  that cross two units in one cycle (combine to scratch, completion writer
  to sequencer) and ten port boundaries
  that close under no split of the cycle are timed end to end only by
  whole-block synthesis, which is not laid out. Those boundaries are the
  scratch's read requests and `scr_dma_rd_ready`, `uxp_cmb_beat`,
  `uxp_tx_host_send`, `uxp_seq_post_ready`, `tx_uxp_host_start`,
  `tx_dma_beat_ready` and `seq_comm_commit_valid`, and unit runs give them
  the earlier 600 ps budgets. The block's own ports keep 600 ps on each
  side for the NIC and the host bus.
- The hold minimum of 20 ps at every unit port holds at both corners
  because the receiving units pad their inputs with hold buffers, up to
  about 38,000 in the AI build's DMA engine, whose hold repair aims 10 ps
  above zero at 40% utilization (`make pnr`).
- Random scenarios draw no error responses on ring fetches or completion
  entries (the directed tests `axi_err_fetch` and `axi_err_cpl` check them),
  1 MiB vectors are rare in them, a collective is capped at 256 chunks, and
  when one engine is reset alone the transport model drops its packets in
  flight instead of delivering them.
- The CHUNK lines of the bandwidth test read the sequencer's start, free
  and event probes and its phase numbers, so a rename inside the sequencer
  breaks them.
- On a netlist the testbench leaves out its TX cycle accounting, which reads
  signals inside units, so the bandwidth tests cannot run on a netlist. The
  top-level destroy checker also reads registers inside the sequencer, the
  completion writer and the DMA engine.
- The increment cache of the counters holds the receive port when nearly full,
  so adversarial counter traffic slows reception rather than losing counts.
- The order of each client's data through the read reorder buffer is proved
  only to 19 cycles at two IDs and two buffer blocks, and the shares of loads
  and payload reads in it are asserted in simulation but not proved. The
  proofs of the free list, context table and match pipeline read registers
  inside the RTL, so renaming them breaks the proofs until their harnesses
  follow.
- Planted faults 1 and 13 are caught only at the top level or by an assertion
  simulation, not by their unit's own test, and the retry tests
  `retry_first_step` and `retry_cross_post` pass with the resend holdoff read
  as zero (the matcher's unit test catches that).
