Design review
=============

Rows 1 to 12 are the faults found when the plan was first reviewed, rows
13 to 18 those found when the fixed plan was reviewed again, and rows 19 to 22
those found in the change that keeps allgather blocks in scratch and splits the
send queue. Rows 23 to 26 were found in the change that sends an aborted
context's abort packets after its completion. Rows 27 to 31 were found in a
change that gave scratch read port B its bank ahead of port A and parked a
write that lost its bank. That change was not kept, because synthesis of
``erm_scratch`` alone put its port paths from ``tx_scr_rd_addr`` to the port A
readies about 215 ps past their budget, and the bandwidth test moved from
67.1% to 66.8%, so the rows stand for a later attempt. Rows 32 to 36 were
found when the load write port, the early step-0 sends, the dead-work rule for
destroys and FP8 inputs were planned, before the plans were written into the
architecture, and rows 37 to 47 when the written change was reviewed again. Each row gives a
case that fails, how bad it is, what changed, and the test or run that covers
it. A test marked "not yet written" is the one we intend to add under that
name.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Two ranks, one 4 KiB chunk. The old reservation gave one buffer, so
       the doubling step combined in place, and a resend after a retry
       carried the sum instead of the partial. The ranks disagree. A
       128-byte vector on a 16 KiB-chunk communicator also took 16 pages.
     - high
     - A buffer is min(chunk, vector) in pages. Fold and doubling reserve
       min(W, 2 x chunks) buffers and keep at most W/2 chunks in flight.
     - top-level tests ``retry_first_step``, ``small_many`` (128-byte
       vectors on 16 KiB chunks) and ``inflight64``
   * - 2
     - p = 5 with halving-doubling. The even survivor streamed halving
       step 0 from host, so rank 1's folded data dropped out of every
       block. Post-fold had no copy of chunks received in the allgather.
     - high
     - A fold survivor sends halving step 0 from its fold buffers. Post-fold
       re-reads allgathered chunks from the destination after their write
       response.
     - top-level tests ``hd_fold_p5``, ``hd_fold_p9`` and ``hd_fold_p17``
       against the model, which plays the other ranks for p = 9 and 17
   * - 3
     - The partner's chunk enters our match pipeline one cycle before we
       post the same pair. The retry is decided after our send was queued
       and leaves behind our data, so the partner has already freed its
       source.
     - high
     - Sends are released where the post commits and carry the count of
       retries decided so far. The packet builder starts a data packet only
       after those retries have left.
     - match-pipeline model under ``make model``, top-level test
       ``retry_cross_post``
   * - 4
     - Partner starts 1,200 cycles early. Its halving step-0 chunk is pooled,
       and our post replays it before the 400-cycle load of our kept half
       lands, so it combines with stale scratch. The even fold rank has the
       same hazard.
     - high
     - A pair that combines into a loaded buffer is posted only after its
       load is done. A matching pool entry waits.
     - match-pipeline model under ``make model``, top-level test
       ``skew_start``
   * - 5
     - Ranks A and B share communicators C1 and C2, each needing most of
       scratch. A admits C1 first and B admits C2 first, and each waits for
       the other's pages. A large head command can also starve behind small
       admissions from another ring.
     - high
     - The longest-waiting head places a page claim that later admissions
       may not break. The posting-order rule is specified, and a violation
       ends by the watchdog.
     - top-level tests ``claim_starvation`` and ``order_violation``
   * - 6
     - Both ranks commit between two posts on one ring, but rank A admitted
       the first collective before the commit and rank B after it. A's
       second and B's first collective share the key (g+1, 0) and combine
       into wrong sums with status ``OK``.
     - high
     - ``COMMIT`` is a ring command executed at admission in ring order.
       Destroy stays an immediate register command.
     - top-level test ``commit_skew``, and ``reconfig`` (200 commits and 20
       destroys under load)
   * - 7
     - A destroy lands while a 16 KiB packet for the context is still
       arriving. Its pages are freed and given to a new context, and the tail
       beats are combined into the new owner's pages.
     - high
     - From the abort on, beats for the context are discarded. Pages are
       freed only after a drain token behind its last combine has been
       written.
     - top-level test ``destroy_mid_packet`` with the buffer-ownership
       checker
   * - 8
     - After an abort, a peer keeps sending data of the same collective. It
       is pooled for ever, leaks quota and blocks the drain, so later commits
       fail. An abort packet that arrives before admission is lost.
     - high
     - Data of a finished sequence in the active generation is dropped,
       counted and answered with an abort. Early aborts are kept in a small
       table. Orphaned pool entries are freed at a commit.
     - top-level tests ``abort_in_flight`` and ``early_abort``
   * - 9
     - A 64 KiB reorder buffer holds only 16 reads of 4 KiB. Host-sourced
       sends waiting to be whole can fill it with partial packets and hang.
     - high
     - The buffer is 128 KiB. A host-sourced packet reserves its whole
       payload before its first read, and a share is kept for loads and
       command fetch.
     - DMA unit tests ``tb_dma_bw`` (32 reads of 4 KiB at 400 cycles) and
       ``tb_dma_txflood``, top-level test ``bandwidth`` (fails its 90%
       target, listed as a known issue)
   * - 10
     - Page map, communicator state, slot state and counters needed two
       ports on one-port macros. Back-to-back stale barrier packets would
       need a counter read and write every cycle.
     - medium
     - Each memory's port organisation is stated, with a state copy for the
       receive parser, 1R1W macros for state, and a flop cache in front of
       the counter RAM.
     - top-level test ``stale_flood`` with exact counter values,
       full-design synthesis mapping every array to a macro (not
       yet run)
   * - 11
     - p = 3. The survivor posts step 0 after its fold combine, so the
       partner's chunk usually takes the pool-hit path, which the turnaround
       budget left out. Context and page-map lookups were missing too.
     - medium
     - The budget includes the lookups. Replay starts in the cycle the post
       hits the pool, and the just-written result is forwarded.
     - top-level tests ``turnaround_p1`` to ``turnaround_p17`` on both
       paths
   * - 12
     - Under a retry flood RX stalls on a full control queue that drains only
       through TX. If the transport made TX wait on RX, two engines could
       stall each other.
     - low
     - None in the engine. Control packets go first and drain at line rate,
       and the transport requirement is specified.
     - top-level test ``retry_flood`` with both engines backpressured
   * - 13
     - A send's source in scratch or host memory is overwritten or freed
       before the send has been read out, for example when TX is
       backpressured and the completion lets software reuse the buffer.
     - high
     - Every source is held until its send and every resend it owes have
       been read out, and the completion is posted only after that.
     - top-level test ``source_reuse``
   * - 14
     - A peer sends first data on a new communicator that this rank has not
       created yet. The data was dropped and the collective hung.
     - high
     - Data for an invalid communicator is answered with a retry. Resends
       do not count as watchdog progress, so a peer that never creates it
       still ends by the watchdog.
     - top-level test ``late_create``
   * - 15
     - A commit is refused with ``GEN_BUSY`` on one rank only, because its
       drain had not ended there yet. Later collectives split across two
       generations.
     - high
     - Such a commit waits at its ring head until the drain ends. Only
       generation steps that are illegal on every rank are refused. Pool
       entries of a generation ahead do not hold the drain open.
     - top-level test ``commit_during_drain``
   * - 16
     - Two ranks that both aborted answer each other's abort packets for
       ever.
     - high
     - Only data packets of finished sequences are answered. Retry and abort
       packets never are.
     - message model under ``make model``, top-level test ``mutual_abort``
   * - 17
     - Three communicators X = {A, B}, Y = {B, C} and Z = {C, A} each share
       one rank with the next. Admitted in different orders on the three
       ranks, they deadlock on scratch.
     - high
     - The posting-order rule covers communicators linked through chains of
       shared ranks. It is a software rule, and a violation ends by the
       watchdog.
     - top-level test ``linked_order``
   * - 18
     - The pool-hit turnaround after a fold adds up to about 35 cycles
       against the 32-cycle target.
     - medium
     - A pair that feeds the next step is done when its last beat enters the
       ALU, the operand read takes a line still in the ALU, and replay and
       send release skip their queues. Counted from the later of the two
       receives that feed a step the path takes at most 31 cycles. Counted
       from the step partner's beat alone it still takes up to 50 cycles
       (p = 6), which stays a known issue.
     - top-level tests ``turnaround_p3`` to ``turnaround_p17`` measure the
       path
   * - 19
     - p = 9, a segment above the threshold, rank 0 a fold survivor. Blocks 1
       to 3 are stored in scratch at allgather steps 0 and 1 and their
       write-backs are queued. Post-fold then sends chunks 0 to 7 to rank 1
       reading them from the destination, where chunks 1 to 3 may not be yet.
       Rank 1 gets old destination bytes.
     - high
     - A post-fold send of a kept-half block comes from scratch, where the
       block stays until the segment ends. Only the other half, which the
       last allgather step writes straight to the destination and whose pairs
       are done after the write response, is read back from there.
     - top-level tests ``hd_fold_p5``, ``hd_fold_p9`` and ``hd_fold_p17``,
       and the sequencer unit test, which fails a destination read before
       the block's write
   * - 20
     - The scratch write port carries loads, combines and stores, 14 chunks
       per segment, as many lines as TX carries. At 90% TX payload the port
       must be busy on about 99% of the cycles of the steady state, and every
       load beat it refuses stretches halving step 0.
     - medium
     - No fix yet. The bandwidth test counts the port's busy cycles and the
       cycles in which it refuses a load beat (see Budgets, Bandwidth in
       *Architecture*). A second write path for loads is the remedy we see.
     - top-level test ``bandwidth`` prints the port counts
   * - 21
     - The read port budget left out the forwards that now come from scratch,
       so a port shared by sends and combine operands would not fit.
     - medium
     - Sends use read port B alone. Port A carries combine operands and
       write-backs, 1.375 B lines in the 1.94 B span. The budget gives each
       port on its own.
     - top-level test ``bandwidth`` prints the port counts
   * - 22
     - The span budget counted 112 header beats, but resends and this rank's
       retries carry headers too.
     - low
     - The budget takes the header and control beats the test counts.
     - top-level test ``bandwidth``
   * - 23
     - A destroy of 64 contexts on a 4,096-rank communicator with a
       ``DRAIN_QUIET`` of 300. Every abort completion is posted about 450
       cycles after the destroy, but the abort packets leave over about
       1,536 cycles. Software re-creates the communicator and wraps the
       generation back within about 600 cycles, and a late abort packet of
       the old (g, s) aborts the new (g, s) at a peer.
     - high
     - A context that owes abort packets still counts as a user of its
       generation, and a commit that creates its communicator again waits at
       its ring head until the old incarnation's contexts and pool entries are
       gone.
     - communicator table and sequencer unit tests (``unit/comm``,
       ``unit/seq``), top-level test ``reconfig``
   * - 24
     - A destroyed context's scratch send waits in the packet builder's queue
       behind a host send of another communicator and six more sends. Its
       kill is answered only when that send has left, about 900 to 1,400
       cycles later, past the 512-cycle bound.
     - medium
     - Not fixed. A queued send of an aborting context should be dropped at
       the head without its payload. Listed as a known issue.
     - top-level test ``reconfig`` (seeds 1 to 5) measures every destroy
   * - 25
     - The completion and drop terms of the destroy budget assumed that the
       aborted contexts win every issue cycle that abort packets leave free.
       Shared round robin with 32 streaming contexts, 64 completions alone
       would take 640 cycles.
     - medium
     - Completions go ahead of posts, loads and write-backs in the issue
       pipeline, and abort packets take at most every second cycle.
     - sequencer unit test (64-context destroy, 275 cycles), top-level test
       ``destroy_p4096``
   * - 26
     - The message model freed, at a commit, pool entries of older
       generations that a live collective would still claim, so a liveness
       failure could be false.
     - low
     - The model frees only entries that no live context will claim, and its
       commit rule is written beside it.
     - ``make model``
   * - 27
     - Buffers are whole pages, so every chunk starts in bank 0. Four
       one-line sends released together read bank 0 in four cycles running,
       a combine result for bank 0 parks behind them, and an operand read of
       bank 0 waits five cycles. With one-line packets on both streams a
       write-back read of bank 0 waits as long as both run. Port A had no
       stated bound.
     - low
     - Change not kept. A later attempt must give port A's bound with this
       case, or rotate the bank by page and context.
     - none, the change was not kept
   * - 28
     - With the park, up to three writes land in one cycle on different
       banks, and port B waits on a pending write of its own line or a full
       park. The memory table still said one write a cycle and port B always
       served.
     - low
     - Change not kept. The memory table is unchanged and still right for
       the kept design.
     - none, the change was not kept
   * - 29
     - The path to port A's ready ran through three 17-bit compares of port
       B's line against the write stage and both park entries, which the
       change note did not name.
     - low
     - Change not kept. This path is the one that missed its budget.
     - synthesis of ``erm_scratch`` alone, run on the change
   * - 30
     - The unit text gave one read latency for both ports, then relied on
       port B answering exactly then, with refusals excused only through the
       packet builder's unit test.
     - low
     - Change not kept.
     - none, the change was not kept
   * - 31
     - The change quoted a bandwidth figure that the architecture's bandwidth
       section did not repeat.
     - low
     - Change not kept. The bandwidth figure is given once, in the README.
     - top-level test ``bandwidth``
   * - 32
     - p = 5 with halving-doubling and a full pool. Rank 3 sends its step-0
       chunk early to fold survivor rank 0. Rank 0's step-0 chunk reaches rank
       3 before its load is done and is refused, but rank 0's pair has already
       closed on rank 3's chunk, so the retry is dropped and the watchdog
       aborts all five ranks. Retries and data can travel on different
       connections, so connection order proves nothing.
     - high
     - Step-0 sends leave early only where neither rank of the pair is a fold
       survivor. A retry for such a send is answered by a refetch from host
       memory while the context is live. The safety argument is causal and is
       written in the specification (Early step-0 sends).
     - message model under ``make model`` with early sends, a fold survivor and
       an in-place destination; top-level tests ``hd_early_fold_survivor``,
       ``hd_early_fold_survivor_p9`` and ``hd_early_fold_survivor_p17`` (p =
       5, 9 and 17, pool full, skewed starts) and ``hd_early_in_place``
   * - 33
     - p = 8, rank 5. With each pair released as its inputs land, the own
       block's three allgather sends are posted together and share one send-
       table entry, so a retry for the earlier step fails the step check and is
       dropped, and the partner hangs.
     - high
     - A pair is released only when no open pair of the context sends the same
       chunk.
     - top-level test ``allgather_retry_own_block`` (forced retries on
       allgather steps 0 and 1 of the own block); the match checker asserts
       that no two open sends share an entry
   * - 34
     - A destroy during a post-fold send with TX throttled. The queued write-
       back of the same buffer was counted off and its pages freed at once,
       another communicator's load landed in the page while the packet still
       read it, and the odd rank completed with foreign bytes and ``OK``. Beats
       still in the ALU could also write a freed page.
     - high
     - Only work that has not started is counted off at once. A page is freed
       after the drain beat and after the last line of any started reader. The
       bound is stated with the transport accepting, and a started packet adds
       at most 129 cycles.
     - top-level test ``destroy_postfold_throttled`` under the buffer-ownership
       checker
   * - 35
     - FP8 with p = 3 and halving-doubling. The post-fold send of the half
       written straight to the destination reads it back. An FP32 destination
       would be widened as FP8, and with destination types chosen per rank the
       odd rank's result would differ from the others.
     - high
     - The destination type travels in the header and the match check, a read
       of the destination is typed by the destination, narrowing what was
       widened from a narrowed value gives the same value, and in place needs
       equal element sizes.
     - top-level tests ``fp8_p3``, ``fp8_p5``, ``fp8_peer_p9``,
       ``fp8_mismatch`` and ``fp8_in_place`` on the AI build, written and
       listed as known issues until FP8 runs in the RTL
   * - 36
     - A 128-byte FP8 vector is four wire lines, and the pool-hit turnaround,
       31 cycles for one line, grows to about 34 at p = 3.
     - medium
     - The turnaround target holds for FP8 vectors up to 128 bytes, and the
       multi-line path is shortened where needed.
     - top-level tests ``turnaround_fp8_p1`` to ``_p17`` on the AI build,
       written and listed as known issues until FP8 runs in the RTL
   * - 37
     - A destroy aborts a context while its load waits in the DMA load intake.
       The context frees its pages, posts its completion and clears its key
       while its slot still sends abort packets, so its abort bit falls and its
       tag has not moved. At the head the load looks live and writes pages that
       another context may own. Dead sends and write-backs leave in the same
       way.
     - high
     - The slot's tag also advances at the abort, and the sequencer issues no
       work for an aborted context.
     - top-level test ``destroy_dead_work_after_completion``
   * - 38
     - p' = 8, no fold, survivor 5. A refused send of block 6 at halving step 1
       holds that pair, which receives block 4, open through the holdoff. Step
       2 finishes without block 6, and the allgather step-0 pair, which also
       receives block 4, would be released while the step-1 pair is open. Both
       need posted-receive entry (context, 4).
     - high
     - A pair is also held back while an open pair of the context receives a
       chunk with the same low five bits.
     - top-level test ``hd_release_recv_slot_busy``
   * - 39
     - An early send's resend was to be counted per context until it left. When
       the context is destroyed while the resend waits in the host send queue,
       the dead resend is skipped with no send-done pulse, so the count never
       returns to zero and the kill waits for ever.
     - high
     - Such resends are not counted. The kill waits only for the packet
       builder's busy bit, which covers started sends, and a dead queued resend
       is skipped like any dead send.
     - top-level test ``destroy_queued_early_resend``
   * - 40
     - A dead host payload waits for release in request order behind three 16
       KiB packets of other communicators, 387 cycles, and a busy bit that
       covered payload reads held back the page free past the bound.
     - medium
     - Payload reads touch no page and are left out of the DMA engine's busy
       bit. They still drain in order for the reorder buffer.
     - top-level test ``destroy_behind_host_sends``
   * - 41
     - The local fetcher reads ahead a line of a send of a context that is then
       destroyed. If reading ahead counted as a start, the kill would wait
       while up to eight ready host packets leave first, about 1,032 cycles.
     - medium
     - A send starts at its header beat. A dead local head is dropped at once
       with its prefetched lines flushed, whatever the host queue is doing.
     - top-level test ``destroy_local_send_prefetched``
   * - 42
     - A resend of the context waits in the holdoff queue with a holdoff of
       4,000 cycles when the context is destroyed, and the kill waited for it.
     - medium
     - The holdoff queue drops a dead context's resends at once, and the kill
       does not wait for them.
     - top-level test ``destroy_during_holdoff``
   * - 43
     - A destroyed communicator holds 192 pages while 32 other contexts stream
       1 KiB chunks. Page lookups take the page-map port about half the time,
       so frees at the leftover rate took about 384 cycles and the destroy
       about 549.
     - medium
     - The free of an aborted context takes the page-map port ahead of lookups,
       one page a cycle.
     - top-level test ``destroy_under_stream``
   * - 44
     - An ``OK`` commit check and two retired-report checks occupy the pool's
       second set of comparators, one key a cycle, just before the destroy's
       kills, which share it. The last kill came about 192 cycles late.
     - medium
     - Kills take the comparators first, and an interrupted check resumes after
       them.
     - top-level test ``destroy_during_commit_check``
   * - 45
     - A started load has a line in scratch's load queue when its context
       aborts. If scratch dropped lines of aborting contexts, the last line
       would never be acknowledged and the load never end, and if the DMA
       engine ended the load early the line could be written after its page was
       reused.
     - medium
     - A line that reached scratch's load queue is always written and
       acknowledged. The DMA engine drops an aborting context's lines before
       scratch, and its busy bit covers the load until the last
       acknowledgement.
     - top-level test ``destroy_mid_load``
   * - 46
     - The message model played three ranks with fold and doubling only, so the
       causal argument that replaces the source-hold rule for early sends was
       checked by no model.
     - medium
     - The message model adds halving-doubling on two ranks that do not fold,
       with early sends, refetch after the pair closed, an in-place destination
       and chunk-slot reuse by a second segment.
     - ``make model``, top-level test ``hd_early_in_place``
   * - 47
     - The specification's row for a retry and data of the same pair said that
       the partner's retry always arrives before its data. For an early step-0
       pair the partner's data leaves before its receive is posted, so its
       retry may follow its data, and a checker written from that row fails a
       legal run.
     - low
     - The row and the Orderings section give the exception for early step-0
       pairs.
     - top-level test ``hd_early_send_retry_order``
