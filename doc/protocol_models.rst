Protocol models
===============

The retry protocol and the match pipeline that enforces it were checked with
two Murphi models before their RTL was written. ``make model`` runs both with
Rumur (outside CI) and fails unless each reports no error. Counterexamples are
searched on one thread, so each prints the same shortest trace on every run.
The whole target, compiles included, takes about 80 seconds on a shared
eight-core machine.

=============================== ========== =========== =========================
Run                             States     Time        Result
=============================== ========== =========== =========================
``match_pipe.m``                220        below 1 s   no error
``retry_msg.m``                 390,586    20 s        no error
``retry_msg.m``, two-rank runs  19,451     below 1 s   (part of the run above)
=============================== ========== =========== =========================

Each counterexample below is found in under a second, after at most 10,342
states.

Message model
-------------

``dv/formal/murphi/retry_msg.m`` plays three ranks through two collectives,
on generations 0 and 1, with a commit in between on every rank. Both
collectives run halving-doubling in place over one chunk of two blocks
(p' = 2), so the destination write of a block overwrites the source line of
that block. The model includes the early halving step-0 sends, which were
added to it before their RTL.

Every step of the chunk uses the one chunk slot of its rank. The slot has one
send-table entry, which each post with a send overwrites, and the early-send
bit, which the chunk's first post writes with the chunk's early flag. An
early send is written to the send table like any send, but no pair holds it,
so the chunk's next send (the last allgather step with p' = 2) takes its
place. A retry that names halving step 0 of an early chunk finds the bit set
and is answered by a refetch of the rank's own contribution from host memory,
standing in for the address formed from the context's copy. Every other retry
is looked up in the send table by its step and is dropped when the entry names
another step or is empty. Posted receives are kept per step, which gives the
same decisions as the slot's step counter because a chunk posts its steps in
order.

Three ranks cannot hold a fold survivor and a step-0 pair without one in the
same collective, so the collectives have different schedules:

=========== ==================================================================
Schedule    Pairs
=========== ==================================================================
Fold        Rank 1 folds its chunk into rank 0 from host memory and
            receives the result by post-fold. Rank 0, the fold survivor,
            exchanges halving step 0 and then the last allgather step with
            rank 2. On this pair step 0 keeps the order of the other steps,
            so each side releases its send with its pair.
Early       Ranks 0 and 2 send step 0 from host memory at admission, post the
            step-0 receive once their load is done and then exchange the
            last allgather step. Rank 1 has no pair and completes at
            admission.
Two ranks   Both collectives run the early schedule and rank 1 takes no part,
            which is a communicator of two ranks (p = 2).
=========== ==================================================================

The start chooses the fold collective first, the fold collective second or
the two-rank run, so an early send meets a partner that has not admitted its
collective yet or that is still running the collective before. The fold send
and the post-fold receive each carry the whole chunk, so there is one fold
pair per collective instead of one per block.

Each ordered pair of ranks has an in-order channel of up to five packets for
data and abort packets. A retry that refuses an early send or a fold send
travels on a channel of its own, which stands for a partner whose handle
names another connection than ours. So nothing in the argument for those
sends can rest on connection order. Every other retry shares the channel of
the refusing rank's data, because the stamp rule needs that order (see
*Interface specification*, Orderings). An unexpected data packet is either
pooled (one pool entry per rank) or refused with a retry, chosen freely,
which covers every quota state. In half of the runs one rank aborts either of
its collectives at any point, standing in for a destroy or a watchdog expiry.

An aborted rank owes one abort packet to each partner, and each owed packet
leaves on its own at any later time, also after the rank has completed,
committed and started its next collective. So the model covers an abort
packet of generation 0 that reaches a peer already on generation 1, and data
of the next collective that overtakes the abort packet of the one before on
the same connection. Early-abort records are kept per generation, and the
commit clears those of other generations and frees pool entries of older
ones, as the engine does.

A packet that its receiver's state does not expect stops the run with an
error. The model checks the following:

* No contribution is combined twice, every destination line holds all
  contributions when it is written, and a rank completes only with both
  lines written. A resend carries the payload of the send it repeats, so a
  refetch of the wrong bytes fails the first check.
* A retry for a send that its pair holds never finds the pair closed and the
  source released, and a resend from the send table finds its entry still
  there.
* A post never overwrites a send-table entry that its pair still holds. The
  early-send bit is written once per chunk and is set only while the chunk
  that sent early is live.
* No retry for an early send arrives after the partner's last allgather data
  of the chunk.
* A refetch from host memory never reads a source line that the destination
  write has already overwritten.
* No retry reaches a rank whose context has completed while the refusing rank
  still waits for the data, and in a run without an abort no data or retry
  arrives for a collective that has ended.
* No pool entry is left behind.
* From every state the run can still end with every channel empty and no
  abort packet owed, and no state is left with no rule to fire.

Eight cover points make sure that the cases of the early sends are reached:

* a retry for an early send before its step-0 receive is posted,
* one after the partner's step-0 data but before the next post,
* one after the last allgather send has taken the slot, on three ranks and on
  two,
* a refetch after the own block has been written back,
* an early send refused by a rank still on the older collective,
* the partner's step-0 chunk waiting in the survivor's pool,
* a retry for the survivor's step-0 send.

Rumur reports a cover point that is never hit as an error.

Two rules of the early sends each prove necessary. ``make model`` switches
each one off in a copy and expects a counterexample. Without the first, rank 2
also sends step 0 early in the fold collective. The survivor's own step-0
send cannot leave before its fold is in, so it keeps its place. Without the
second, a retry for an early send is looked up in the send table like every
other retry. The rule also answers a retry that comes before any pair of the
chunk is open, because the bit is set from the chunk's first post.

=========================== ============================================== =========================================
Rule                        Counterexample when it is switched off         Directed top-level test
=========================== ============================================== =========================================
Early sends only where      Rank 2 sent step 0 early to the survivor.      ``hd_early_fold_survivor`` (p = 5
neither side is a fold      After its fold the survivor posted its pair,   halving-doubling, pool full, skewed
survivor                    sent its chunk, combined rank 2's chunk and    starts)
(``EARLY_ONLY_HOST_PAIRS``) closed the pair. Rank 2, whose load was not
                            done, refused the survivor's chunk, and the
                            retry found the survivor's source released.
                            The engine drops it and rank 2 waits for
                            ever. With a drop in place of the check, the
                            model ends in a deadlock.
Refetch by the slot's       In the two-rank run both ranks sent step 0     ``hd_early_retry_late_load`` (two ranks,
early-send bit              early. Rank 0 posted its step-0 receive,       quota 0, late loads) and
(``EARLY_SEND_BIT``)        combined rank 2's chunk and posted the last    ``hd_early_send_retry_order``
                            allgather step, whose send took the slot's
                            entry. Rank 2 refused rank 0's early chunk,
                            and its retry, on a connection of its own,
                            reached rank 0 only then. The send table
                            named the allgather step, so the retry was
                            dropped. Rank 2 waited for rank 0's step-0
                            chunk and rank 0 for rank 2's allgather data
                            (deadlock after nine rules).
=========================== ============================================== =========================================

Match pipeline model
--------------------

``dv/formal/murphi/match_pipe.m`` follows one pair between rank A and this
rank B, cycle by cycle on B. B's match pipeline has a read stage and a
decide-and-write stage over the posted-receive table and the pool. A decided
retry needs two more cycles to reach the control queue, and the packet builder
sends control packets first. Rank A and both links run freely against B's
clock. The model checks at most one combine, that a combine never uses an
operand that has not landed, that no retry reaches A after A freed its source,
and that the pair can always finish.

Four rules of the plan each prove necessary. ``make model`` switches each one
off in a copy and expects a counterexample:

=================== ============================================ ===================================================
Rule                Counterexample when it is switched off       Directed top-level test
=================== ============================================ ===================================================
Forwarding          An arrival read the table in the cycle the   ``retry_cross_post`` (arrival one cycle before and
                    post was decided, was refused, and A had     after the post, pool quota 0)
                    already freed its source when the retry came
Send at commit      The send left before the post was decided,   ``retry_cross_post``
                    so a retry decided later followed B's data
Retry stamp         The retry was still being formatted when     ``retry_cross_post``
                    B's data started, and overtook nothing
Post after load     A pooled arrival was replayed against an     ``skew_start`` (partner starts 1,000 cycles early
                    operand that had not been loaded             with 400-cycle host latency)
=================== ============================================ ===================================================

Decisions
---------

The models settled the following, which the interface specification states as
rules:

* A send-only source (the post-fold send) is released once the send has left.
  This is safe because the odd rank posts its post-fold receive together with
  its fold send, before the even rank can start the post-fold.
* Abort packets are never answered. With an answering rule the message model
  finds two aborted ranks exchanging aborts for ever (the liveness check
  fails).
* An aborted rank may complete and go on to its next collective before its
  abort packets have left. The model finds no error with the packets owed
  past the commit and the next admission.
* A retry for a collective that has ended is an error in a run without aborts,
  so the receiver may drop such a retry without reply.
* The retry stamp is needed whenever a decided retry takes longer to reach the
  control queue than a released send takes to reach the packet builder.

The early halving step-0 sends added these:

* A retry for an early send is answered by one refetch from host memory
  whenever its context is live and not aborting, with no open pair needed.
  The engine knows the send was early from the slot's early-send bit, never
  from the send table, which by then may hold a later step of the chunk.
  The partner refuses copies of the chunk only until it accepts one, and we
  send each copy only after the retry for the one before, so every retry
  reaches us before we send the copy that is accepted. The partner's
  allgather data for the chunk depends on that copy, and our last write of
  the chunk's lines and our completion come after that data. So a refetch
  never reads a line that the in-place write has overwritten, and no retry
  comes after the completion, whatever connections the retries and the data
  use.
* Step 0 sends early only where neither rank of the pair is a fold survivor.
  A survivor's pair closes when the partner's chunk arrives, and an early
  partner can refuse the survivor's chunk after its own chunk has left, so
  the retry comes too late.
* The last allgather step may be posted while a refetch is still owed, and
  the completion waits for it like any other send.
* The stamp rule still needs the retry and the refusing rank's data of a pair
  on one connection, wherever the send is released with the post. In a trial
  with every retry on a channel of its own, the survivor refused rank 2's
  step-0 chunk before posting its own pair, the survivor's chunk then reached
  rank 2 ahead of the retry, and rank 2 closed the pair before the retry came. Fold sends and early sends
  do not depend on it.

What the models leave out
-------------------------

The models have one context per rank and one chunk of two blocks per
collective, so chunk windows, several chunks and contexts, and a slot taken
by chunk c + 32 are covered only by simulation. The upper chunk bits kept
with the early-send bit are therefore not modelled, and neither is the clear
of a context's slots at admission beyond the first post of the one chunk.
The resend's address and length, formed from the context's copy, are
abstracted into the rank's own contribution. The credit that keeps early
sends from filling the host path, and resends waiting for room there, are
abstracted into arbitrary delays. With p' = 2 the rank that receives our
step-0 chunk also sends the last allgather step, and with p' ≥ 4 the same
order runs through more ranks, which only the directed tests cover. The fold
send and the post-fold carry the whole chunk. Recursive doubling is no
longer run on its own, since its fold, its one doubling step with the survivor
and its post-fold are the fold schedule without the allgather step. The pool
holds one entry and quotas are abstracted into a free choice. Holdoff timers,
host read latency, transport latency and drain timers are abstracted into
arbitrary delays. Data of both collectives between two ranks share one
in-order channel. Communicators larger than three ranks are not modelled.
