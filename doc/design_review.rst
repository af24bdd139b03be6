Design review
=============

The table lists the faults that review found in the engine's design and in
its later changes. Each row gives a case that fails, how bad it is, the fix
and where it is made, and the test or run that covers it. A test marked "not
yet written" is the one we intend to add under that name.

Rows 27 to 31 belong to a change that gave scratch read port B its bank
ahead of port A and parked a write that lost its bank. That change was not
kept, because synthesis of ``erm_scratch`` alone put its port paths from
``tx_scr_rd_addr`` to the port A readies about 215 ps past their budget, and
the bandwidth test moved from 67.1% to 66.8%, so the rows stand for a later
attempt. Row 48 replaces the fix of row 1. Rows 99 to 113 belong to the
change that runs halving-doubling inside each whole chunk instead of on
segments of p' chunks. Rows 99 to 102 were found in the plan of that change
and rows 103 to 113 in the written specification and architecture, before
their RTL. Rows 114 to 123 were found in the first specification of the wait
that keeps a destroyed incarnation's packets out of the communicator created
again, before its RTL. That specification let a creation whose generation was
ahead of the destroyed ones go at once and ran the quiet time from the
destroy. Rows 114 and 115 showed that neither is safe, so it was replaced.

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
     - top-level test ``stale_flood`` with exact counter values, and
       whole-block synthesis (``make synth``), which maps the arrays to 666
       macros in both builds on the tree before the allocation stop and the
       dead-post drop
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
       with early sends, refetch after the pair closed and an in-place
       destination. Chunk-slot reuse by a later chunk is not modelled and is
       left to simulation.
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
   * - 48
     - A dead load line waits in scratch's load queue behind a live line that
       waits for bank 0 under port A and B reads. The load has left the busy
       bit at the abort, so the context completes, its key is cleared and its
       page is given to another context. The line then looks live and is
       written through the stale page map entry into the new owner's page.
     - high
     - Load lines carry their tag into scratch, which drops a dead head in the
       cycle it is the head, acknowledges it, and does not wait for its bank
       or page map entry. The load stays in the DMA engine's dead count until
       its last acknowledgement, so the slot is not admitted again and the tag
       stays stale. A line that left the head before the abort was seen is
       written in that cycle, eight cycles ahead of the first page free.
     - top-level tests ``destroy_mid_load`` and ``destroy_load_behind_bank0``,
       scratch unit test ``tb_scratch`` (a dead load line behind a live one)
   * - 49
     - A closed host-write burst of an aborted context waits for its AW while
       completion entries of a barrier ring take every AW, and the barriers
       are admitted into the same slot 255 times. The burst's tag then
       matches again and it writes the destination of the aborted collective.
       A dead load behind a slow load of another context does the same.
     - high
     - The DMA engine counts per slot its queued loads, its started loads and
       its closed host-write bursts, and the packet builder its queued sends.
       A slot with any dead count is not admitted again. Write-backs start at
       acceptance into the plans and stay in the busy bit until they end.
     - top-level tests ``destroy_dead_work_after_completion``,
       ``destroy_slot_reuse_dead_load``, ``destroy_dead_hostwr_tag_wrap`` and
       ``destroy_dead_wb_plan_tag_wrap``
   * - 50
     - A slot held for a dead payload read kept ``STATUS.IDLE`` clear for about
       400 cycles after the last completion, with no live context and no
       abort packet owed.
     - medium
     - The hold keeps the slot from admission only. ``STATUS``, the drain of a
       generation and a commit do not see it.
     - top-level test ``destroy_idle_dead_payload``
   * - 51
     - A dead load's burst returns SLVERR after the context has completed, and
       the DMA engine raises ``HOST_ERROR`` for its slot, which could give the
       collective a second completion.
     - medium
     - No change. The sequencer keeps a context aborting until the slot is
       admitted again and ignores later abort requests, and the slot is not
       admitted while the load is in the dead count. The rule is stated in
       *Unit interfaces*.
     - top-level test ``destroy_mid_load_slverr``
   * - 52
     - The packet builder issues a payload read for every host send, so a
       dead read joins the DMA payload intake after the abort, and a checker
       that says dead counts only fall fails a legal run.
     - medium
     - The exception is stated, and the payload intake is covered by the
       packet builder's count of the send, which leaves its queue only after
       the payload has drained.
     - top-level test ``destroy_behind_host_sends``
   * - 53
     - The checkers were to assert stage bounds that the destroy budget does
       not give for most queues, and to start in the cycle after the abort,
       which some units see several cycles later through their key
       registers.
     - medium
     - *Architecture* lists every queue with its start point and figure, and
       each checker counts from the cycle its unit sees the abort.
     - the stage checkers in every destroy, abort and watchdog test
   * - 54
     - Under the reconfiguration load, write-back AWs were granted round robin
       before their lines were read from scratch, so an abort entry's AW
       could follow a dozen 32-beat bursts whose W beats trickled in behind
       combine reads. Giving the entry priority on W instead breaks AXI,
       because W must follow AW order.
     - high
     - Completion entries win the next AW. A write burst asks for AW only
       with all its lines buffered (a 64-line write-back buffer) and is
       granted only while every granted AW owes at most two W beats. Entries
       keep write ID 15 to themselves. The budget gains the hand-off row.
     - top-level tests ``reconfig`` and ``reconfig_s1`` to ``_s4``, the
       completion hand-off checker, ``tb_dma_bw`` for the write-back rate
   * - 55
     - A stream of completion entries with strict priority could hold a
       write burst back without bound.
     - low
     - After four entries in a row, a write burst that can go now takes the
       next AW.
     - the write hub's checker (its cover of the turn)
   * - 56
     - A kill cuts a host-write payload short, and no beat marked ``last``
       reaches the DMA engine. If its open burst never closed, every later
       host write would wait behind it.
     - high
     - No change. A burst already closes at the next beat that does not
       continue it or after 16 cycles without a beat, and a closed dead burst
       leaves without an AW turn. The unit interfaces now say so.
     - top-level test ``destroy_mid_host_write``
   * - 57
     - 64 abort entries come one every four cycles while 12 write bursts are
       outstanding and the host answers writes in 100 cycles. Four entries
       in flight cannot keep up, and the last entry's AW comes hundreds of
       cycles after its hand-off.
     - high
     - Partly fixed. The budget ends at the entry's W handshake, states that
       the hand-off row assumes write responses within 16 cycles, and the
       hand-off checker leaves out cycles in which every write waits for its
       response. Writing waiting entries of one queue as one burst is not
       done.
     - top-level test ``destroy_cq_write_latency`` (fails, listed in the
       known issues), DMA unit test ``tb_dma_cq_cap`` (not yet written)
   * - 58
     - The top-level checker started at the fall of the DMA busy bit, which
       comes long after the last AXI response when dead load lines wait for
       scratch banks, so it passed ``destroy_mid_load`` while the test
       measured 737 cycles.
     - medium
     - The checker starts at the abort or the destroy of the communicator and
       restarts at every AXI response of the context.
     - top-level test ``destroy_mid_load``
   * - 59
     - The 129-cycle packet row ran in parallel with the abort of all 64
       contexts, but the last context can start a packet just before its own
       abort, and along the rows the total was 515.
     - low
     - The packet row starts at the last abort, and the pages row counts the
       pages of the last context, at most 193 after a packet. The total is
       454.
     - top-level test ``destroy_p4096``
   * - 60
     - Read per burst, "two W beats left" lets an entry wait 35 beats when a
       burst and an entry both owe beats as a new burst is granted.
     - low
     - The rule counts the beats owed by every granted AW, entries included,
       and the write hub's checker asserts it.
     - the write hub's checker
   * - 61
     - The bandwidth model's payload figures do not follow from its own
       release times. It releases its last buffers 618 cycles after its last
       data beat, where the tree takes 29, so every predicted gain read off
       the slot sums is 3 to 5 points too high.
     - medium
     - The budget gives the gap as a compared figure and the lowest rank
       counted from the model's last release as well. The model ranks
       candidates only, and a change is kept on the tree's figures.
     - bandwidth test on seeds 1 to 4, model comparison table
   * - 62
     - The model's slot sums agree with the tree only because errors cancel.
       Single segments differ by up to 12% in life and 34% in loads done, and
       both proposed changes act on the terms that fit worst.
     - medium
     - The comparison table has a row per segment. No change is credited from
       the model alone.
     - model comparison table, bandwidth test on seeds 1 to 4
   * - 63
     - The first wave is bound by the R stream, so a larger payload share only
       moves payloads ahead of loads. Late loads fill the pool with the
       partners' step-0 chunks, as the earlier 88-block variant showed.
     - medium
     - Measured with 68 payload and 52 load blocks: first-wave loads ended up
       to 822 cycles later, no chunk was refused, and the lowest rank fell from
       76.0% to 72.0%. The share was not kept.
     - bandwidth test, seed 1, with the shares alone
   * - 64
     - Shares of 72 and 48 blocks hold four payloads but only two loads when
       sources are not aligned to 1 KiB, because every 16 KiB request then
       spans 17 blocks.
     - medium
     - Any share tried is a multiple of 17 blocks for the class it protects
       (68 and 52, then 52 and 68).
     - ``tb_dma_shares`` with 17-block requests; a bandwidth test at unaligned
       offsets is not yet written (``bandwidth_unaligned``)
   * - 65
     - A scratch send started after three lines has a hole when port A and
       the combine write take its next line's bank on alternate cycles (a
       flood of 128-byte collectives on bank 0), or when a free holds the
       page map at one of its 15 page crossings. The combine write has no
       ready, so no bound on port B's wait can be given without parking
       writes.
     - medium
     - The head start and the read windows were withdrawn. A scratch send
       still starts only with all of its lines read.
     - none needed for the tree as it stands; ``destroy_under_stream`` and
       ``small_many`` mixed with 16 KiB scratch sends would be the tests for
       a later attempt
   * - 66
     - The deadline order that was evaluated put every load of a segment
       ahead of its payloads, which delays the first data beat by definition,
       and its reason for rejection did not match its own figures.
     - medium
     - Loads and payloads were granted in step instead (fewer grants first,
       a load on a tie), which is the deadline order when each load is due
       with the payload of the same index. In the bandwidth test no grant
       changed, and it was not kept.
     - bandwidth test, seed 1, with the shares of row 63
   * - 67
     - Oldest-segment-first was run over the whole collective, though it was
       meant for the tail.
     - medium
     - The model ran it from the last segment's admission only: 77.6% against
       77.5%, so it was not built.
     - model run
   * - 68
     - The units text on the load write port contradicted the proposed
       four-line window, and the pick chain behind port B ran through the
       region that missed timing before.
     - low
     - Withdrawn with row 65, and the units text is as before.
     - none
   * - 69
     - Under the reconfiguration load, write-back AWs were granted round robin
       before their lines were read from scratch, so an abort entry's AW came
       after a dozen 32-beat bursts. Giving the entry priority on W instead
       breaks AXI, because W beats must follow AW order.
     - high
     - Completion entries win the next AW, a write burst's AW waits until its
       lines are buffered and at most one granted burst still has W beats to
       go, entries keep one write ID, and the destroy budget has a row for the
       hand-off to W.
     - top-level tests ``reconfig`` and ``reconfig_s1`` to ``_s4`` within 512
       cycles, with the completion hand-off checker bounding the hand-off
   * - 70
     - A dead load waits behind a slow load of another context while its slot
       is admitted again 255 times by short barriers. The 8-bit incarnation
       tag wraps, the load looks live again and writes pages of another
       collective.
     - medium
     - Every queue keeps a dead count per slot, and a slot is admitted again
       only when its dead counts are zero, so only the admission waits and
       never the destroy.
     - top-level test ``destroy_slot_reuse_dead_load``
   * - 71
     - Combining a load into a partner chunk that landed first: with 70 of 128
       load lines acknowledged when the partner's header is decided, either
       rule overwrites or combines stale lines, and the post-after-load rule
       that the pipeline model needed is lost.
     - high
     - Ruled out. A pair that combines into a loaded buffer is still posted
       only after its load, and the first wave is to be served by read order
       instead.
     - top-level test ``skew_start`` and the early-send tests keep passing,
       and the bandwidth budget gives the read order's figure
   * - 72
     - A later segment admitted block by block reuses the send-table entries
       (chunk low bits) that an earlier segment's early sends still need. A
       retry for chunk 4 finds chunk 36 and is dropped, and the partner
       hangs.
     - high
     - Ruled out. A segment's buffers and chunk slots are released together.
     - the early-send retry tests with a full pool
       (``hd_early_fold_survivor``, ``allgather_retry_own_block``) keep
       passing
   * - 73
     - The bandwidth budget counted 26% idle where the tree shows 23.4%,
       and removing every host and scratch wait alone gives 90.3%, a margin
       of about 50 cycles. Payloads got 60 blocks while loads waited, which
       caps host payload near 0.59 lines a cycle in the first wave, two
       second-wave segments already lived longer than 90% allows, and the
       tail was left out.
     - medium
     - The budget is rebuilt from the slot arithmetic and first reproduces
       the measured tree, the reorder-buffer shares are planned again with
       the payload read-ahead, and the tail gets its levers and a figure.
     - *Architecture*, Budgets, Bandwidth: the predictions beside the measured
       per-slot sums
   * - 74
     - A destroy lands at the start of the page allocation of a context that
       reserves 256 pages. The context reaches its kill state only once the
       allocation is done and then frees the same pages, so by the budget's
       rows the destroy takes 81 + 2n cycles, more than 512 above 215 pages.
     - high
     - A running allocation now ends in the cycle after the key shows the
       abort and reports the pages it has mapped, and the context frees only
       those. A request still waiting in admission is withdrawn, so the kill
       state comes at most 4 cycles after the abort (rows 78 to 88). Before
       the change, ``destroy_mid_alloc`` measured 533 and 515 cycles for
       destroys 6 and 21 cycles after admission.
     - make test (``destroy_mid_alloc``), ``tb_scratch`` and ``tb_seq``
       (``alloc_abort_phase``)
   * - 75
     - A post issued before the abort waits behind posts of other contexts
       for room in the match pipeline's send queue, which drains only as
       packets of other collectives start, and the kill waits for the post.
       Four starts behind 129-cycle packets alone pass 512.
     - high
     - The kill no longer waits for posts. The match pipeline drops a post
       of an aborted context at its port within one cycle of seeing it dead,
       whether or not the send queue has room, and the slot is not offered
       for admission while a post of its aborted life is still queued (rows
       89 to 98).
     - ``destroy_behind_posts`` (41 cycles), ``tb_uxp`` (``run_dead_posts``)
       and ``tb_seq`` (``post_stall_phase``)
   * - 76
     - The kill's drain beat takes the combine path only in a cycle in which
       no receive or pool replay asks for it, so a steady stream of other
       receives holds it without bound.
     - medium
     - None yet. The budget lists the wait. Giving a waiting drain beat the
       path ahead of a new receive would leave only the receive that holds
       the path ahead of it.
     - the match pipeline's kill checker; a test with a stream of pool
       replays is not yet written (``destroy_drain_behind_replays``)
   * - 77
     - The specification's destroy bound said nothing of the host's writes,
       though the abort entries are writes, so ``destroy_cq_write_latency``
       and the AW-throttled tag-wrap tests could not be judged against it.
       The top-level checker also leaves out the cycles in which a
       completion waits for the completion writer's full entry FIFO, which
       slow writes cause, and passes ``destroy_cq_write_latency`` with at
       most 424 cycles where the test measures 670.
     - medium
     - The specification states what the bound assumes of the host and how
       long each entry waits beyond that, and the architecture says what
       each checker leaves out. The checker is unchanged.
     - ``destroy_cq_write_latency``, ``destroy_dead_hostwr_tag_wrap`` and
       ``destroy_dead_wb_plan_tag_wrap`` (fail, listed in the known issues)
   * - 78
     - A stopped allocation of an aborting context, or a free of one, is
       followed at once by the allocation of a live context.
       ``job_abort_q`` still holds the previous job's flag, so the live
       allocation maps no page, reports 0 and runs on stale page-map entries.
     - high
     - This is not a fault, because an allocation starts only in a cycle with
       ``alloc_busy_q`` low, in which ``alloc_abort_q`` loads the flag of the
       new allocation's own context and the stop cannot fire. The checks were added anyway
       (``stop_only_at_own_abort``, ``free_runs_to_end``), and the unit test
       holds every allocation of a context that is not aborting to its full
       count.
     - ``tb_scratch`` (``directed_back_to_back``, behind a stopped allocation
       and behind a free of an aborting context), ``a_stop_own_abort`` in
       ``erm_scratch_pages.sby``. ``destroy_mid_alloc`` with a second
       communicator's admission waiting is not yet written
   * - 79
     - The free list takes waiting frees first, and frees of completed
       contexts and a running allocation of another communicator use the page
       map only in cycles with no lookup. A 0-page request of the destroyed
       context and the destroy's own frees wait behind them without bound.
     - high
     - A request waiting in admission is now withdrawn when its context aborts
       (``alloc_skip_valid``), so no 0-page request waits for the free list.
       An allocation and a free can now be open together, and the free takes
       the page map first while the allocation pauses, so no free of the
       destroy waits for any allocation, including one that starts between
       two of its frees.
     - ``tb_scratch`` (``directed_abort_waiting``,
       ``directed_free_beside_alloc``, random aborts under full lookup
       traffic), ``erm_scratch_pages.sby``, ``destroy_free_meets_alloc``
   * - 80
     - A request that waits in admission behind every free of the destroyed
       communicator reaches its completion about 488 − n cycles after the
       destroy. That leaves 24 cycles of margin, and the time is counted
       apart, not asserted.
     - medium
     - The withdrawal removes this path, because the request no longer waits
       behind any free. The time from the abort to the kill state is asserted
       as a whole at 4 cycles (``a_alloc_abort_kill``), whether the request
       waited or ran.
     - ``a_alloc_abort_kill`` in ``tb_seq`` (``alloc_abort_phase``, destroy
       before the request is taken) and in make test (``destroy_mid_alloc``)
   * - 81
     - The stop takes 4 cycles from the cycle in which scratch's key shows the
       abort, while the context table's checker counts from the sequencer's
       abort. The assertion fails by the key lag.
     - medium
     - The keys reach scratch straight from the context table's ``keys_q``, and
       ``ctx_abort`` is that register's abort flag, so the lag is 0.
       ``a_alloc_abort_kill`` counts from the cycle in which the key shows the
       abort and asserts at most 4 cycles, and the fault-case figure was
       dropped from the text.
     - ``tb_seq`` (``alloc_abort_phase``, destroy at the first, middle and last
       page), ``tb_scratch`` (``directed_alloc_abort``, abort at the first page
       and at the last two pages)
   * - 82
     - ``alloc_abort_q`` is reloaded in every cycle of ``AD_ALLOC``. An abort
       event, or an early abort not yet shown, lets the page count rise back
       from 0 to n while the request waits.
     - medium
     - ``alloc_abort_q`` now comes from ``aborting_q``, which holds until the
       next admission, and is ORed into itself until the request leaves
       admission. An early-abort admission loads it from ``admit_early_abort``.
       The page count of a waiting request never changes, and the valid may
       fall only when the context shows the abort (``a_alloc_stable``,
       ``alloc_stable``).
     - ``a_alloc_stable`` and ``alloc_stable`` in the unit and top-level runs,
       the early-abort case of ``tb_seq``. A destroy in the admission cycle is
       not yet written as a directed case
   * - 83
     - The page count may now fall while the allocation request waits. The
       free list's proof harness, any pipe register on the port and the
       testbench models still assume stable data.
     - medium
     - With the withdrawal the count never changes, and the withdrawal is
       stated as the exception of the port in the unit interfaces (Scratch).
       ``erm_top`` wires the port with no register, the free-list harness
       assumes only that a request still valid keeps its data, and the models
       of both unit tests take the held count from the reported one.
     - ``erm_scratch_pages.sby``, ``tb_scratch`` (``directed_abort_waiting``),
       ``tb_seq``
   * - 84
     - The listed checks agree with one another in the case of row 78, so
       none would show a lost or double-owned page.
     - medium
     - The free list's checker gains ``pages_conserved``,
       ``free_reads_mapped_pages`` and ``free_runs_to_end``, and the scratch
       checker flags any read, load or combine write of a context at or above
       its mapped pages. ``FREE_COUNT`` after a destroy is read back by the
       top-level destroy tests.
     - ``tb_scratch`` (``directed_abort_sweep`` over every cycle of a 32-page
       allocation without lookups, random aborts under full lookup traffic),
       make test (``destroy_mid_alloc``, ``FREE_COUNT`` back to 256 pages and
       64 blocks)
   * - 85
     - The description does not say which context's ``pages_q`` a done pulse
       loads while the next admission's request is already out.
     - low
     - A done pulse loads ``pages_q`` of the context at the head of the table's
       queue of allocations in flight (``alloc_done_ctx``), never the
       admission's context, and a withdrawal loads 0 for ``alloc_accept_ctx``.
     - ``a_alloc_pages_kept``, ``a_skip_no_pages`` and ``a_free_mapped_pages``
       in ``tb_seq`` and make test
   * - 86
     - The fault-case figures do not add up (81 + 2 × 256 − 22 is about 571,
       not 517 to 522). The allocation row is called asserted, though the
       time in admission is counted apart, and the post change's edit of the
       same table disagrees.
     - low
     - The budget now gives the terms of the bound and quotes no fault-case
       figure. The two changes' edits of the waits table were merged, so its
       lead-in and its allocation row agree that the allocation is asserted
       and that an allocation of another communicator starting between two
       frees of a destroy is not bounded by the rows.
     - make test (``destroy_mid_alloc``). A run with ``+destroy_stages``
       checked against the budget table is not yet done
   * - 87
     - ``job_abort_q`` and ``alloc_abort_q`` take 64:1 selects whose inputs
       may come straight from other units.
     - low
     - Both selects run flop to flop. ``alloc.ctx`` is ``alloc_accept_ctx``, a
       register in admission, ``ctx_aborting`` is taken from the context
       table's ``keys_q`` with no logic between, and ``ctx_abort`` is
       ``aborting_q``. Synthesis of the two units alone has not been run.
     - synthesis of ``erm_scratch`` and ``erm_coll_seq`` alone at 2.5 ns, slow
       corner (not yet run)
   * - 88
     - No test is named for the allocation stop.
     - medium
     - Scratch's unit test aborts an allocation before its request, at its
       first page, at page 22, at its last two pages, while it waits, back to
       back, in a sweep and at random. The sequencer's unit test destroys a
       256-page context before its request is taken and at its first, middle
       and last page. ``destroy_mid_alloc`` sweeps a destroy across a 256-page
       allocation at 6, 21, 61, 151 and 251 cycles after admission.
     - ``tb_scratch``, ``tb_seq`` (``alloc_abort_phase``), make test
       (``destroy_mid_alloc``). Top-level cases of a live allocation behind a
       stopped one, an early-abort admission, a 256-page life admitted again
       with results compared bit for bit, and sustained lookups of other
       contexts are not yet written
   * - 89
     - A dead post can reach the port after its context has completed and
       cleared its key. The new check "stale tag implies aborting key" then
       fires on a correct design.
     - medium
     - The premise does not hold, because the completion clears only the key's
       valid bit, and ``aborting`` and the tag stay until the next admission
       rewrites the key. A dead post that arrives after the completion
       therefore still finds ``aborting`` set. The check was kept and now also
       asserts that the key's tag is the post's tag plus one
       (``a_stale_post_aborting``).
     - ``tb_uxp`` (dead post after ``ctx_gone``), ``tb_seq``
       (``post_stall_phase``, post held past the completion and the slot not
       offered until it has gone), ``a_stale_post_aborting`` in every top-level
       test
   * - 90
     - The tag test needs every post of the aborted life to carry the old
       tag. A post picked after the tag advances looks live once the key is
       cleared and releases a send from freed pages. Nothing asserts this.
     - medium
     - No post is picked with the advanced tag. ``aborting_q`` and the tag move
       on the same edge, and from that edge the scheduler's post push is gated
       by ``ctx_abort`` and the post queue drops its head on it, so a post
       picked in the abort cycle carries the old tag. ``a_current_post_live``
       asserts at the port that a post with the key's tag has a valid key that
       is not aborting.
     - ``a_current_post_live`` and ``a_stale_post_aborting`` in every top-level
       test, ``tb_uxp`` (``run_abort_sweep``). A destroy of 64 contexts with
       posts at the pick in and after the abort cycle is not yet written
   * - 91
     - A post taken live before the match pipeline sees the abort is safe only
       while the key lag is shorter than the abort-to-kill latency. This is
       not asserted, and a late live post leaves table bits for the slot's
       next life.
     - medium
     - ``a_no_live_post_after_kill`` in ``erm_uxp_match_chk`` asserts that no
       post of a context is taken live from the cycle its kill enters until the
       key shows a new life. The ``kill`` task of ``erm_uxp_match.sby`` proves
       this and ``a_kill_clears_tables`` unbounded, with the kill left free to
       come in any cycle after the key turns aborting.
     - ``erm_uxp_match.sby`` (task ``kill``), ``tb_uxp`` (``run_abort_sweep``,
       the key moved from 2 cycles before to 4 after the post's first port
       cycle with the kill 3 cycles behind)
   * - 92
     - A dead post that wins ``OP_POST`` is gated only by a list. The list
       leaves out pool-entry release, the ``MISMATCH`` abort, counters and
       forwarding, and a release beside the kill's sweep frees the blocks
       twice.
     - medium
     - This does not hold, because every stage-1 effect of an ``OP_POST`` is
       gated by the one qualifier ``killed_m1``, into which ``post_dead_m1`` is
       ORed, and counter events come only from arrivals. A release needs a
       claim, so no pool block is freed twice. The checker now also asserts
       that a dead post raises no ``match_done`` or mismatch, and
       ``a_dead_post_tables_unchanged`` compares the tables before and after.
     - ``tb_uxp`` (``run_dead_pool_posts``, a dead post meeting a matching and
       a contradicting pooled arrival with the kill behind them)
   * - 93
     - The dead term may drive the table write enables in stage 0, behind the
       key mux and at the end of the ``op_m0`` path.
     - medium
     - The stage-0 gate on the table write enables was removed, so the dead
       term reaches only flops (``post_dead_q``, ``post_dead_m1``), and it
       reads ``send.ctx`` and ``send.inc``, which removes the select between
       receive and send. A dead post that wins stage 0 may write RAM contents
       but sets no valid bit, and no reader uses an entry without it. Synthesis
       of ``erm_uxp`` alone has not been run.
     - synthesis of ``erm_uxp`` alone at 2.5 ns, slow corner (not yet run)
   * - 94
     - ``post_dead_q`` drops the next post if the port's data ever changes
       without a transfer.
     - low
     - The dependency is stated where the flag is set. ``a_post_stable``
       asserts that a post holds still while valid is high and ready low, and
       ``a_post_one_context`` that its receive and send halves name the same
       context and tag.
     - ``a_post_stable`` and ``a_post_one_context`` in ``tb_uxp`` and every
       top-level run, the random runs included
   * - 95
     - The match-pipeline proof assumes the watched post live, so the
       abort-cycle races of its own context are not covered.
     - medium
     - A separate ``kill`` task of ``erm_uxp_match.sby`` lets the watched
       context's kill come in any cycle after its key turns aborting and keeps
       the kill state as a shadow. It proves ``a_kill_clears_tables`` and
       ``a_no_live_post_after_kill``, while the existing task keeps the watched
       post live for its own invariants.
     - ``erm_uxp_match.sby`` (tasks ``prove`` and ``kill``)
   * - 96
     - ``dead_q`` now includes ``post_hold``, which is high for live contexts.
       Any reader besides the free-slot offer would count live contexts as
       dead.
     - low
     - This does not hold. ``dead_q`` feeds only ``admit_free``, the free-slot
       offer behind ``seq_sq_ctx_avail`` and ``free_ctx``, while ``STATUS``,
       the live count, idle, drain and commits read ``is_free`` or
       ``in_notice``. A live context has ``is_free`` low, so its ``post_hold``
       changes nothing.
     - ``a_admit_no_dead_work``, make test (``reconfig`` and the drain tests)
   * - 97
     - The post hand-off leaves the waits table but gets no row in the queue
       table under Aborted contexts. The kill's description and the list of
       unbounded waits do not match the allocation change.
     - low
     - The queue table under Aborted contexts has a row for the post hand-off,
       and the ``seq_uxp_kill`` paragraph of the unit interfaces says that a
       post of the aborted life can arrive after the kill and is dropped. The
       waits table keeps a post row of 0 cycles, and the two changes' edits of
       it were merged so that its lead-in and the allocation row agree.
     - read-through of Budgets and Aborted contexts after the merge
   * - 98
     - The tests do not cover a dead post after its context's completion, the
       abort-cycle post, a dead post with a pool match, a held slot, or a
       destroy with the send queue full.
     - medium
     - The unit tests cover a dead post after its context's completion, posts
       in and around the abort cycle, a dead post winning ``OP_POST`` with pool
       matches, a destroy with the post held, and the cover of a kill sent with
       ``post_hold`` up. ``destroy_behind_posts`` destroys a collective whose
       send waits behind twelve slow host sends, which fill the send queue. The
       barrier run that holds a slot with a queued post and then compares
       results bit for bit on every rank is not yet written.
     - ``tb_seq`` (``post_stall_phase``), ``tb_uxp`` (``run_abort_sweep``,
       ``run_dead_pool_posts``), ``destroy_behind_posts`` (41 cycles). The
       held-slot barrier run is not yet written
   * - 99
     - p = 2, rank 1's load late and its pool full. Rank 0's early step-0
       send is refused, but rank 1's step-0 data reaches rank 0 first, and
       rank 0 posts allgather step 0 of the same chunk, whose send takes the
       chunk slot's send-table entry. The retry finds no send and is dropped,
       and both ranks end on the watchdog.
     - high
     - Early sends belong to no pair. Each chunk slot keeps an early-send bit,
       and a retry for an early send is answered by a host refetch formed
       from the context's copy in the match pipeline, never from the send
       table (Architecture, Send path).
     - ``hd_early_retry_late_load``, ``hd_chunk_retry_every_step``, ``tb_uxp``
       (refetch after the chunk's later steps), and the message model with
       ``EARLY_SEND_BIT`` off (deadlock) and on (``make model``)
   * - 100
     - p = 3, 5, 7, 9 and 17. The fold survivor's post-fold would be half
       from scratch and half re-read from the destination under one key. The
       packet builder has no mixed packet, and two half packets with one key
       give ``MISMATCH`` or a dropped duplicate and a hang.
     - high
     - The fold survivor holds the whole chunk, stores the last allgather
       half over the half it gave up, sends the post-fold as one scratch
       packet and writes the chunk back from scratch. Nothing reads the
       destination any more.
     - ``hd_postfold_p3_p17`` on both builds (FP8 on the AI build),
       ``hd_chunk_peer_p9_p12``, ``hd_chunk_peer_p13_p17``
   * - 101
     - Bandwidth fill. Sixteen early host sends posted at once fill the host
       queue of a single release path, so chunk 0's step-1 send waits until
       about cycle 960 to 1,200, 440 to 670 idle cycles instead of about 250.
     - high
     - Host and local sends are released on separate paths, and early posts
       wait in a sequencer queue of their own and are picked only while the
       host path has room (``uxp_seq_early_room``).
     - the bandwidth test's ``FILL_TAIL`` lines (``make test``, bandwidth)
       beside the cycle model's classes (Budgets, Bandwidth)
   * - 102
     - p = 8, W = 2, L = 1 MiB + 9,000 bytes. Two half-chunk buffers (16
       pages) cannot hold the trailing chunk's recursive doubling (two
       buffers of 9 pages), so it never starts and the watchdog aborts.
     - medium
     - The reservation is at least the buffers of the trailing chunk's
       doubling (the t of Admission and scratch).
     - ``hd_trailing_reservation`` (trailing chunks of 9 and 13 KiB with W = 2
       and 3, a short vector with W = 16, ``FREE_COUNT`` against the table),
       the model's self-test
   * - 103
     - W = 32. Chunk 32 takes slot 0, which would clear its early-send bit,
       and posts its early send, which sets it, in the same cycle. If the
       clear wins, a retry for chunk 32 finds the bit clear, is dropped, and
       both ranks end on the watchdog.
     - high
     - The early post is the chunk's first post and sets the bit with bit 5
       of the chunk number. A later post of the slot with another bit 5
       clears it, so the next chunk's clear and its own set are one write.
       Admission and the kill clear every bit of the context.
     - ``tb_uxp`` (the bit cleared by the next chunk, by a trailing chunk and
       by admission), ``hd_chunk_retry_every_step``
   * - 104
     - A retry is checked only against the slot's bit. A later collective in
       the same context, or chunk c + 32 while the slot holds chunk c, would
       answer a retry with a host read outside its source.
     - medium
     - The slot keeps bit 5 of the chunk number beside the bit, which tells
       apart the chunks that share a slot, because a retry for a chunk always
       comes before that chunk leaves. Only a retry naming halving step 0 of
       a chunk below the context's count of halving-doubling chunks is
       answered by a refetch, and admission clears the bits of the earlier
       collective.
     - ``tb_uxp`` (refetch checks), ``a_refetch_early_slot`` in the match
       checker
   * - 105
     - The context copy had no header flags, so a refetch of an FP8 early send
       with a narrowed destination would leave with flag bit 2 clear and the
       partner would abort with ``MISMATCH``.
     - medium
     - The copy holds the flush and narrowed flags, and the specification
       names the source of every header field of the refetch (Early step-0
       sends).
     - ``tb_uxp`` (FP8 refetch), ``hd_chunk_fp8`` on the AI build
   * - 106
     - The architecture sent the refetch on the retry's connection while the
       specification sent data on the entry's handle.
     - medium
     - The specification states that the refetch leaves on the handle the
       retry arrived on, which the transport requirement makes the step-0
       connection.
     - ``hd_early_retry_late_load``, whose transport model delivers every
       packet by its handle
   * - 107
     - p = 3. The half that a survivor receives at the last allgather step
       was described as written straight to the destination, but the fold
       survivor stores it and writes it back, so a write error on it named
       client 4 in one document and client 3 in the other.
     - medium
     - ``HOST_ERR_STATUS`` gives the client of each range, and Delivery to a
       context says which steps store and which write straight to the
       destination.
     - text read against the sequencer; no error test on that range is
       written
   * - 108
     - W = 2, C = 16 KiB, L = 63 x 16 KiB + 9,000. The trailing chunk's
       first 9-page buffer would be made of half-chunk buffers 3 and 0 across
       the ring's end, and its 9th page would lie outside the reservation.
     - medium
     - A run of two or four buffers never wraps. It starts at buffer 0 when
       it would pass the ring's end.
     - ``hd_trailing_reservation``, ``tb_seq`` (buffers never owned twice)
   * - 109
     - W = 32. Thirty-two early sends and up to thirty-two resends meet a
       host path whose depth and full case were not given. A stall inside
       the match pipeline would hold RX and local sends.
     - medium
     - Early posts are picked only while the host path has room for
       ``EARLY_POSTS_IN_FLIGHT`` more, a post whose host send finds the path
       full waits at the post port, and resends wait in the holdoff queue.
     - ``tb_uxp`` (a local post with the host path full, the early room)
   * - 110
     - The bandwidth target did not state the window, threshold, quota or
       transport latency that the per-chunk algorithm depends on.
     - medium
     - Budgets, Bandwidth gives the test's entry (W = 16, threshold 64 KiB,
       the whole pool as quota) and 100 cycles of transport.
     - ``make test`` (bandwidth)
   * - 111
     - The data-packet row, the lone pairs, the meeting table and the
       ``MISMATCH`` rule still spoke of whole chunks and pairs.
     - low
     - Reworded for ranges of a step and for early sends outside pairs.
     - text
   * - 112
     - "The engine never reads the destination" is wrong where the
       destination shares a line with the source's last bytes.
     - low
     - The engine reads no destination byte except as part of a source line
       or in place.
     - text
   * - 113
     - Ranks whose entries differ in threshold, chunk size or rank count
       pick different algorithms for a chunk, and one aborts with
       ``MISMATCH`` on a packet length no rule predicts.
     - low
     - The specification requires the rank count, chunk code and threshold
       to be the same in every rank's entry (Entry).
     - text
   * - 114
     - Rank 1 takes a commit from generation 7 to 8 and sends data of
       (8, sequence 0) while rank 0 is destroyed at 7. Rank 0 creates the
       communicator again with 8, which the first rule let through at once,
       and combines the late packet into its new collective 0. A late abort
       packet of 8 would abort it.
     - high
     - Every creating commit after a destroy waits, whatever its
       generation, and software posts it only after the destroy has
       finished on every rank (Creation).
     - ``recreate_drain_ahead``, ``tb_comm`` (creation ahead of the
       destroyed generation waits)
   * - 115
     - The quiet time ran from our destroy, but a rank destroyed later goes
       on sending and resending generation 7 after it, so a creation with 7
       about 1,040 cycles after our destroy could still take its packets.
     - high
     - The quiet time runs from the later of the creating commit's first
       arrival at its ring head and the end of the destroyed incarnation's
       last context or pool entry.
     - ``recreate_drain_late_commit``, ``recreate_late_packet``,
       ``tb_comm`` (a commit long after the destroy waits its whole quiet
       time)
   * - 116
     - The new Commit row ("not 1 to 127 ahead of both") also read as "ahead
       of neither".
     - low
     - The row now names only the destroyed incarnation's drain.
     - text
   * - 117
     - After a creation that went at once, the instant from which the
       remaining drain's quiet time ran was not defined, so a verifier could
       not predict a later commit.
     - medium
     - No creation goes at once. A created communicator starts with no
       generation draining.
     - ``recreate_drain_running``, ``tb_comm``
   * - 118
     - The Creation text missed a generation ahead of the destroyed one but
       not of an older draining one, its example held only with no older
       generation draining, and "about 1,040 cycles" gave nothing to check.
     - low
     - The example gives the earliest creation for two arrival times of the
       commit, and the rule no longer depends on the generation.
     - ``recreate_drain_running``, ``recreate_drain_behind``
   * - 119
     - The row for a commit and an arriving packet said the outcome is the
       same either way. For a creating commit it is not: ``INVALID_COMM``
       before it, the new incarnation's rows after it.
     - medium
     - Where requests meet has a row for a creating commit and an arriving
       packet.
     - ``recreate_late_packet`` (the old packet counts ``INVALID_COMM`` and
       is answered with a retry before the creation)
   * - 120
     - The new Classification paragraph made a packet's row depend on a
       timing that cannot be seen at the ports, while Counters listed only
       four counters that depend on timing.
     - medium
     - Where requests meet has a row for a context's completion and an
       arriving packet of it, and Counters adds ``DUPLICATE``,
       ``SEQ_DROP`` and ``STALE_DROP`` of such packets and the answering
       abort packet to what the model checks only in directed tests.
     - ``rx_count_retry``, ``rx_count_watchdog_retry``, ``rx_count_abort``,
       ``rx_count_twin`` (exactly one row per packet in a sweep through the
       completion), ``tb_seq`` (a peer abort whose context completes before
       the sequencer's compare)
   * - 121
     - A packet judged unexpected before a destroy and stored after it
       would hold a pool entry that nothing frees, and the creating commit
       would wait for it for ever.
     - medium
     - None needed in the rule. The communicator table reports a pool user
       of an invalid communicator as retired and the pool frees it at once,
       as the row for a destroy and an arriving packet says.
     - ``tb_comm`` (retired reports of a destroyed communicator's pool
       users)
   * - 122
     - The drain state now outlives a creation, so its value after reset
       mattered and was not given, and packets of incarnations lost to a
       reset come back on our retries as after a destroy.
     - low
     - Every communicator is invalid after reset with no generation
       draining (Entry), and Creation asks software to let the transport
       drain before it creates a communicator again after a reset.
     - ``tb_comm`` (a creation after reset does not wait)
   * - 123
     - The Destroy, Drain and Creation paragraphs named the generations that
       stay undrained in three ways, and one changed line was not wrapped.
     - editorial
     - One wording, in Creation.
     - text
