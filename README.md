# Erromango allreduce offload engine

Erromango runs a whole allreduce or barrier for a 400 Gb/s HPC and AI scale-out
NIC. The host posts one 64-byte command on a submission ring, the engine runs
the fold, recursive doubling or halving-doubling and post-fold steps with its
peer engines over the NIC's reliable transport, writes the result vector to
host memory and posts one 16-byte completion. It has a 1,024-bit datapath at
400 MHz, 64 collectives in flight and 1,024 communicators of up to 4,096 ranks,
in an HPC build and an AI build.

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
- 16 submission rings with weighted round robin, 16 completion queues with
  phase bits and interrupt moderation, source and destination at any byte
  alignment.
- Chunks of 1 to 16 KiB pipelined across steps, a 64 KiB unexpected pool with
  per-communicator quotas, and retry with resend when the pool refuses.
- Communicator commit as a ring command with 8-bit generations, drain
  tracking, destroy with abort completions, a per-context watchdog, and
  per-communicator counters.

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
make lint elab test
```

`make lint` runs Verilator and slang on both builds, `make elab` runs the
synthesis front end for latches, loops and undriven or multiply driven nets,
and `make test` runs every unit test, every top-level test against the C
reference model and the model's arithmetic cross-check, and prints one tally.
`make model` runs the Murphi protocol models, and `make synth` and `make pnr`
run synthesis and layout. None of these three runs in CI.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| per-step turnaround, direct path (p = 3, 4, 8) | at most 32 cycles | 27 cycles | `make test` (turnaround_p3, _p4, _p8) |
| per-step turnaround, pool-hit path (p = 3) | at most 32 cycles | up to 50 cycles | `make test` (turnaround_p3) |

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

- The per-step turnaround on the pool-hit path after a fold misses the
  32-cycle target (up to 50 cycles, turnaround_p3).
- The p = 2 turnaround test measures to the completion write (52 cycles
  against 32).
