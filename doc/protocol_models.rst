Protocol models
===============

The retry protocol and the match pipeline that enforces it were checked with
two Murphi models before their RTL was written. ``make model`` runs both with
Rumur (outside CI) and fails unless each reports no error. The match pipeline
model finishes in well under a second and the message model in under half a
minute.

Message model
-------------

``dv/formal/murphi/retry_msg.m`` plays three ranks through two collectives,
on generations 0 and 1, with a commit in between on every rank. Three ranks
are the smallest case with every kind of send: rank 1 folds into rank 0 from
host memory, ranks 0 and 2 run one doubling step from scratch, and rank 0
returns the result by post-fold. Each connection is an in-order channel of up
to five packets. An unexpected data packet is either pooled (one pool entry
per rank) or refused with a retry, chosen freely, which covers every quota
state. In half of the runs one rank aborts either of its collectives at any
point, standing in for a destroy or a watchdog expiry.

An aborted rank owes one abort packet to each partner, and each owed packet
leaves on its own at any later time, also after the rank has completed,
committed and started its next collective. So the model covers an abort
packet of generation 0 that reaches a peer already on generation 1, and data
of the next collective that overtakes the abort packet of the one before on
the same connection. Early-abort records are kept per generation, and the
commit clears those of other generations and frees pool entries of older
ones, as the engine does.

A packet that its receiver's state does not expect stops the run with an error.
The model checks that no contribution is combined twice, that every completed
rank holds all three contributions, that a retry never finds its source
released, that no data of an ended collective arrives in a run without an
abort, that no pool entry is left behind, and that from every state the run
can still end with every channel empty and no abort packet owed. It explores
69,505 states.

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

What the models leave out
-------------------------

The models have one context per rank and one pair per step, so chunk windows,
several contexts and slot reuse are covered only by simulation. The pool holds
one entry and quotas are abstracted into a free choice. Holdoff timers,
transport latency and drain timers are abstracted into arbitrary delays.
Halving-doubling and communicators larger than three ranks are not modelled.
