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
FP8 sources, the first item of later work, are specified and modelled but
not yet in the RTL. The targets it still misses are listed under Known
issues.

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
  doubling and post-fold, and halving-doubling on segments of p' chunks above
  the communicator's threshold. Every rank's result is bit-identical, with the
  lower rank's operand always on the left.
- HPC build: FP64, FP32, INT32, UINT32, INT64, UINT64 with sum, min, max,
  bitwise and logical operations and MINLOC/MAXLOC. AI build: FP32, FP16 and
  BF16 with sum, min and max. Round to nearest even and optional flush to zero.
- FP8 E4M3 and E5M2 sources with FP32 accumulation and an FP32 or narrowed
  FP8 destination, for the AI build: specified, in the reference model (checked
  against ml-dtypes), and with widening and narrowing units whose unit tests
  cover every FP8 value and every rounding boundary. The RTL still rejects FP8
  commands (see Known issues).
- 16 submission rings with weighted round robin, 16 completion queues with
  phase bits and interrupt moderation, source and destination at any byte
  alignment.
- Chunks of 1 to 16 KiB pipelined across steps, a 64 KiB unexpected pool with
  per-communicator quotas, and retry with resend when the pool refuses.
- Communicator commit as a ring command with 8-bit generations, drain
  tracking, destroy with abort completions, a per-context watchdog, and
  per-communicator counters.
- AXI error responses end the collective with `HOST_ERROR`, or stop the ring
  or completion queue they hit, and the first one is held in registers.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the unit interfaces `doc/units.rst`, the design review
`doc/design_review.rst`, the protocol models `doc/protocol_models.rst`,
synthesis and layout `doc/physical.rst`, and sign-off checks
`doc/signoff.rst`. The register header for software is
`include/erm_regs.h`. Everything that names the site's simulator, synthesis,
layout and equivalence tools is in `tools/`.

## Running

The test command, which CI runs through `.ci/run`:

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator and slang on both builds, and `make elab` runs the
synthesis front end for latches, loops and undriven or multiply driven nets.
`make test` runs every unit test and every top-level test against the C
reference model (directed tests, the twenty random scenarios `random_N` and
the performance tests), prints one tally, and then runs the model's own
self-test and its lane arithmetic and FP8 conversions against softfloatpy
and ml-dtypes.
`make coverage` grades line and branch coverage of the RTL in Verilator over
the unit tests and the top-level runs named in `dv/coverage/tests.txt`, and
the functional cover points from the logs of `make test`, so it runs after
it. `make formal` runs the SymbiYosys proofs and the simulations of the same
properties. `make mutants` runs the planted faults of
`dv/mutants/table.tsv`, which are deliberate test bugs applied to copies of
`rtl/`, each against the tests that catch it. Outside CI,
`make regress SEEDS=N` runs more random scenarios, `make model` the Murphi
protocol models, `make synth` and `make pnr` synthesis and layout, and
`make gate` the netlist checks. The tools behind each target and their
versions are in `tools/README.rst`. Where a Python package named in the
requirements is used, it is the one of that name on PyPI (softfloatpy,
ml-dtypes).

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| per-step turnaround, direct path, p = 3 to 17 | at most 32 cycles | 17 to 23 cycles | `make test` (turnaround_p3 to _p17) |
| per-step turnaround, pool-hit path, from the later of the two receives that feed the step | at most 32 cycles | 23 to 31 cycles | `make test` (turnaround_p3 to _p17) |
| per-step turnaround, pool-hit path, from the step partner's beat alone | information | up to 41 cycles | `make test` (turnaround_p3 to _p17) |
| p = 2, partner's last beat in to the first result write beat | at most 32 cycles | 24 cycles | `make test` (turnaround_p2) |
| TX payload cycles, 1 MiB FP32, eight ranks, 16 KiB chunks, 400-cycle reads, W = 16, whole pool as quota | at least 90% | 76.0% (lowest rank), 76.0 to 79.7% over the ranks (missed) | `make test` (bandwidth) |
| the same with W = 12 and a quota of one chunk, with two and four ranks, recursive doubling, read jitter | information | see `make test` (bandwidth_w12, _p2, _p4, _rd, _jitter) | `make test` |
| RX stall during a commit on another communicator, 200 commits and 20 destroys under load | at most 16 cycles | 12 to 15 cycles on seeds 1 to 5 | `make test` (reconfig, reconfig_s1 to _s4) |
| destroy to abort completions after the last AXI response | at most 512 cycles | 550 to 563 cycles on seeds 1, 2, 4 and 5, 132 on seed 3 and 548 on seed 3 in the coverage build (missed) | `make test` (reconfig, reconfig_s1 to _s4) |
| destroy with the aborted contexts' work queued in the load intake, a send queue, the holdoff queue or behind host sends, during a commit check, under streaming, in a throttled post-fold send | at most 512 cycles (641 with a started packet) | 8 of 10 directed tests meet it, for example 67 cycles behind host sends and 135 in the throttled post-fold send; destroy_mid_load 737 and destroy_dead_work_after_completion 12,642 (missed) | `make test` (destroy_*) |
| destroy of 64 contexts of a 4,096-rank communicator, one engine against the model | at most 512 cycles | 99 cycles to the last abort completion, 94 cycles to `FREE_COUNT` back to full | `make test` (destroy_p4096) |
| functional cover points | every bin hit or excluded with a reason | not counted over a whole `make test` on this tree; the 8 new bins of destroys and early sends are hit in the group runs, and the 12 FP8 bins are excluded until FP8 runs in the RTL | `make coverage` |
| line and branch coverage of the RTL | 90% of each file | every file at 90% or more, 98.9% of line and 98.9% of branch points, with the exclusions of `dv/coverage/exclusions.txt` (on the tree before the packet builder's last fix) | `make coverage` |
| planted faults | every one killed or proved equivalent, at most two waived | 29 of 30 killed, 1 proved equivalent, none waived | `make mutants` |
| proofs | all pass | 20 proofs and 14 covers pass, 11 simulations pass; every proof unbounded but the read reorder buffer's request order (19 cycles) | `make formal` |
| synthesis of the whole block, ASAP7 slow corner at 2.5 ns | no negative slack | HPC: 1,006,590 cells, 569 macros, +38.4 ps by synthesis's estimate; AI: 999,852 cells, 569 macros, +42.8 ps (before the registered kill) | `make synth` |
| layout unit by unit, HPC build, both corners | every net routed, no DRC violation, no negative slack, routed netlist equal to its RTL | 14 of 14 units pass | `make pnr` |
| layout of the AI build's own units (ALU, sequencer, registers) | as above | 3 of 3 pass (before the registered kill) | `make pnr PNR_BUILD=ai` |
| netlist from unknown state leaves reset with every output known | pass | pass on both builds | `make gate` |
| two-rank one-chunk test on the whole block's netlist | pass | pass on both builds | `make gate` |

The whole block is too large for one layout, so `make pnr` takes it unit by
unit from one configuration and constraint file. `doc/physical.rst` gives
the tables and `doc/signoff.rst` the sign-off results.

## Known issues

Each line is a missed target, a failing test, a weakness or a feature not yet
built. The failing tests stay in the suite and are listed in
`dv/tests/known_issues.txt`, so they do not fail CI.

- Bandwidth: the 1 MiB FP32 eight-rank allreduce carries payload on 76.0% of
  TX cycles on the lowest rank (76.0 to 79.7% over the ranks) against the 90%
  target (`make test`, bandwidth, with W = 16 and the whole pool as quota).
  The structure was changed for it (a load write port into scratch, halving
  step-0 sends at a segment's start with refetch on retry, each pair released
  as its inputs land), and the accounting in `doc/architecture.rst` (Budgets,
  Bandwidth) shows what is left. The first four segments ask for 16 payloads
  and 16 loads at once, so the last of them waits 5,653 cycles for its loads,
  and a host send starts only once its whole payload is in the reorder
  buffer, which leaves TX waiting on reads for 11.6% of the span. Later
  segments live 7,700 to 8,900 cycles against the 7,964 that 90% allows. Two
  variants were measured and not kept (a larger reorder-buffer share for
  payload reads, 69.7%, and a payload queue of two packets, 75.9%).
- The pool-hit turnaround, counted from the step partner's beat alone, takes
  up to 50 cycles (p = 6). Counted from the later of the two receives that
  feed the step, as the specification counts it, it meets the target.
- A destroy still misses its 512-cycle bound under the reconfiguration load:
  550 to 563 cycles on seeds 1, 2, 4 and 5 and 132 cycles on seed 3 (548
  in the coverage build) (`make test`, reconfig, reconfig_s1 to _s4), against
  548 to 632 before
  the change. Every queue now skips the aborted contexts' work, the sequencer
  frees pages once the DMA engine and the packet builder show no started work,
  and the sequencer's checker, which asserts 512 cycles from each abort to
  the completion handed to the completion writer, never fires in these runs.
  So the rest of the time lies between the completion writer and the entry in
  host memory. Our reading is that the entry waits behind other contexts'
  write bursts on the shared AXI write path, which is a queue the dead-work
  rule does not cover, but that has not been measured.
- Two directed destroy tests still miss the bound: destroy_mid_load (737
  cycles, a destroy while a load's last lines land) and
  destroy_dead_work_after_completion (12,642 cycles, destroyed contexts whose
  dead loads sit behind slow loads of other contexts). Neither shows wrong
  data or a page with two owners. What their contexts wait for has not been
  found.
- hd_release_recv_slot_busy cannot check its rule: in its run the sequencer
  does not release halving step 2 and the allgather pair of block 4 ahead of
  the open step-1 pair, so the case of two open pairs on one receive slot does
  not arise.
- An aborted context keeps its slot until its abort packets have left, at
  most one every second cycle, so after a destroy of 64 contexts of 12
  partners the last slot is free again no sooner than 1,536 cycles later.
- A write-back burst issued just before its context aborts may write
  unspecified bytes to the destination. The specification says an aborted
  collective's destination is unspecified.
- Layout and whole-block synthesis were not run again after the load write
  port, the early step-0 sends and the dead-work rule changed `erm_coll_seq`,
  `erm_uxp`, `erm_dma`, `erm_scratch` and `erm_pkt_tx`. Each of these was
  synthesized alone and meets the clock by the estimate (`doc/physical.rst`),
  but the layout figures above are from the tree before the change, and
  neither build's whole block was synthesized on it. The equivalence check of
  the routed `erm_uxp` netlist needs about half of its 3,600 s budget on a
  lightly loaded machine. Hold repair in `erm_dma` reaches its buffer limit
  after the clock tree, because the I/O clock takes one latency for both
  corners, and passes only through the repair after global routing.
- Three combinational chains cross two units in one cycle (combine to
  scratch, completion writer to sequencer, sequencer to communicator table)
  and are timed only by whole-block synthesis.
- The testbench's SEGMENT lines of the bandwidth test still decode the
  sequencer's unit phases as they were before per-pair release, so they give
  a segment's start, loads and end but no longer its step ends.
- On a netlist the testbench leaves out its TX cycle accounting, which reads
  signals inside units, so the bandwidth tests cannot run on a netlist.
- The increment cache of the counters holds the receive port when nearly full,
  so adversarial counter traffic slows reception rather than losing counts.
- The order of each client's data through the read reorder buffer is proved
  only to 19 cycles at two IDs and two buffer blocks, and the shares of loads
  and payload reads in it are asserted in simulation but not proved. Longer traces rely on
  the DMA checker's assertions in simulation. The proofs of the free list,
  context table and match pipeline read registers inside the RTL, so renaming
  them breaks the proofs until their harnesses follow.
- CI took about 40 minutes against the half hour it aims at before this
  change, and this change adds about 60 top-level tests (the destroy, early
  send and FP8 tests), so it takes longer now. The whole of `make test` was
  not timed on this tree. Three files sat at the 90% coverage edge
  (`erm_cq_moderation`, `erm_dma_err`, `erm_uxp_replay`), so one lost point
  fails `make coverage`.
- Random scenarios draw no error responses on ring fetches or completion
  entries (the directed tests `axi_err_fetch` and `axi_err_cpl` check them),
  1 MiB vectors are rare in them, and when one engine is reset alone the
  transport model drops its packets in flight instead of delivering them.
- FP8 sources are a feature not yet built. The conversion units
  (`erm_fp8_widen`, `erm_fp8_narrow`) are not wired into the DMA engine, so
  the AI build answers FP8 commands with `UNSUPPORTED`, and the model predicts
  that until the testbench resets it as an AI build with FP8. The units stay
  out of the build file lists until then, because `make coverage` would grade
  them as shipped files with no test of theirs in its list. The FP8 top-level
  tests (`fp8_*`, `turnaround_fp8_*`, `random_fp8` on the AI build) are
  written from the specification and listed as known issues until then, and
  the units have no planted faults yet.
- Planted faults 1 and 13 are caught only at the top level or by an assertion
  simulation, not by their unit's own test, and the retry tests
  `retry_first_step` and `retry_cross_post` pass with the resend holdoff read
  as zero (the matcher's unit test catches that).
