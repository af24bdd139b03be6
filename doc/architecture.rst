Architecture
============

The engine is one synchronous design on ``clk`` with a 1,024-bit datapath, so
every internal stream moves one 128-byte line per cycle. Three ideas carry
most of the design, and it helps to keep them in mind while reading the rest.

* A collective reserves all the scratch it will ever need at admission. Once
  admitted it never waits for space, so data we accept always has a home and
  the receive side never stalls on a remote event.
* Every decision about one pair (has the partner's chunk arrived, is our
  receive posted, must we refuse with a retry, may our send go) is taken in
  one place, the match pipeline in ``erm_uxp``. That is what keeps the retry
  protocol sound.
* A context copies everything it needs from its communicator entry at
  admission. Commits and destroys therefore touch only the communicator table
  and never the datapath.

The behaviour at the ports is specified in *Interface specification*, and the
handshakes between units in *Unit interfaces*. This page explains how the
units produce that behaviour.

Block diagram
-------------

::

          AXI4-Lite                                             irq[15:0]
              |                                                     ^
    +---------v----------+   ring and queue settings,      +--------+--------+
    | erm_regs           |   doorbells                     | erm_cq_writer   |
    | erm_counters       |-------------------------------->| 16 queues       |
    | erm_watchdog       |                                 +--------^--------+
    +----+----------+----+                                          |
         |          | register commands                             | completions
         v          v                                               |
  +--------------+ +----------------+   entry, admit,      +--------+--------+
  | erm_sq_fetch | | erm_comm_table |   commit, users      | erm_coll_seq    |
  | 16 rings     | | 2 x 1,024      |<-------------------->| admission,      |
  |              | +-------+--------+                      | 64 contexts,    |
  |              |---------|------------------------------>| pairs           |
  +------+-------+ commands|                               +--+-----------+--+
         |                 | state copy              posts,   |           |
         |                 v                         kills    v           |
         |          +------------+   headers,   +--------------------+    | pages,
         |  RX ---->| erm_pkt_rx |------------->| erm_uxp            |    | loads,
         |          +------------+   beats      | match, pool        |    | write-backs
         |                                      +---+------------+---+    |
         |                              beats       |            | sends, |
         |                      +-------------------+            | retries|
         |                      v                                v        |
         |             +-------------+     +-------------+     +------------+
         |             | erm_combine |<--->| erm_scratch |<--->| erm_pkt_tx |---> TX
         |             | erm_alu     |     | 256 KiB     |     |            |
         |             +------+------+     +------+------+     +-----+------+
         |                    |                   |                  |    |
         v                    v                   v                  v    v
  +------------------------------------------------------------------------------+
  | erm_dma: command fetch, loads, write-backs, host payloads, host writes,      |
  | completion entries                                                           |
  +--------------------------------------+---------------------------------------+
                                         |
                                    AXI4 master

Scratch has three readers and two writers, drawn as single lines above: the
combine path (read port A and the combine write port), the packet builder
(read port B) and the DMA engine (write-back reads on port A and the load
write port). The page
map is filled by the sequencer. The sequencer also drives the watchdog, the
counters, abort packets and the RX context keys, and the receive parser sends
abort answers to the packet builder. These are left out of the drawing, and
``erm_top`` holds the complete wiring.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Module
     - What it does
   * - ``erm_regs``, ``erm_regs_queues``
     - AXI4-Lite slave and register map. Holds the ring and queue registers,
       turns tail and head writes into doorbell pulses, captures the staging
       registers into a register command and holds the bus while the
       communicator table is busy.
   * - ``erm_counters``, ``erm_counters_cache``
     - Per-communicator counters in a one-port RAM behind a flop cache of
       deltas, and the four global counters in flops. Serves ``CNT_DATA``
       reads and clears a communicator's row on creation.
   * - ``erm_watchdog``
     - Scans one context per cycle and raises an expiry when a context has
       seen no progress for the limit.
   * - ``erm_sq_fetch``
     - Fetches command batches per ring, keeps each ring's commands in order
       and offers one ring head at a time to the sequencer under the weighted
       round robin. A deferred ring is offered again when pages and a context
       may be free, and while no context is free a ring that waits for pages
       is not offered at all.
   * - ``erm_cq_writer``
     - Writes completion entries with the phase bit, advances ``CQ_TAIL``
       after each write response, and runs interrupt moderation per queue.
   * - ``erm_comm_table`` with ``erm_comm_banks``, ``erm_comm_state``,
       ``erm_comm_pool_users`` and ``erm_comm_drain``
     - Active and shadow entry banks, the per-communicator state pipeline
       (valid, generation, next sequence, live users, drain), the pool users'
       generations that a commit splits the users by, commit and destroy,
       drain quiet timers and the copy of the state that the receive parser
       reads.
   * - ``erm_coll_seq``
     - Admission (checks, reservation, page claim, sequence numbers), the 64
       contexts, the step schedule and its pairs, loads and write-backs,
       abort sequencing, the early-abort table and completions.
   * - ``erm_uxp``
     - The match pipeline, the table of posted receives, the 64 KiB
       unexpected pool with quotas, retry decisions and the stamp on released
       sends, resend scheduling after the holdoff, and the pair-done events.
   * - ``erm_combine``
     - Reads the own operand from scratch in step with received beats, feeds
       the ALU, writes results to scratch or hands beats to the DMA engine for
       host writes, and returns drain tokens of aborting contexts.
   * - ``erm_alu`` with ``erm_alu_fadd`` and ``erm_alu_int``
     - Combines two lines lane by lane in six stages with no stall.
   * - ``erm_scratch`` with ``erm_scratch_banks``, ``erm_scratch_xlate``
       and ``erm_scratch_freelist``
     - 256 KiB of line storage addressed per context, the page map with its
       translation cache, and the free-page list.
   * - ``erm_dma``
     - The AXI4 master. Read reorder buffer, byte realignment, 4 KiB splits,
       the write path with its response tracking, and completion entry
       writes.
   * - ``erm_pkt_tx`` with ``erm_pkt_tx_arb`` and ``erm_pkt_tx_sendq``
     - Control packet queue, released-send queue, payload fetch from scratch
       or host, the stamp check and header and ``tkeep`` generation.
   * - ``erm_pkt_rx`` with ``erm_pkt_rx_parse``
     - Framing checks, classification against the context keys and the
       communicator state copy, abort answers and the counters of the packets
       it drops. The match pipeline counts the retries and data that hit a
       context.

Common modules live in ``rtl/common``: the two RAM wrappers
(``erm_ram_1p``, ``erm_ram_1r1w``), ``erm_fifo``, ``erm_pipe_reg``,
``erm_rr_arb``, ``erm_lzc`` and ``erm_rst_sync``.

Memories
--------

Every RAM goes through ``erm_ram_1p`` or ``erm_ram_1r1w``, both with one
cycle of read latency. Arrays up to 4,096 bits may be flops. Every larger
array maps to an ASAP7 fakeram macro (one port, no write mask) or fakeregfile
macro (one read and one write port), with wide words split over several
macros that share the address. Nothing writes part of a word, and nothing
assumes a second port on a one-port macro. The table says how each memory
meets its traffic with the ports it has.

.. list-table::
   :header-rows: 1
   :widths: 18 18 22 42

   * - Memory
     - Size
     - Organisation
     - How its ports are met
   * - scratch data
     - 256 KiB
     - 8 line-interleaved banks of 256 x 1,024 bits, fakeram
     - Up to four accesses per cycle to different banks: the combine write,
       read port A, read port B and the load write, in that order of
       priority. A combine write owns its bank in its write stage, so a read
       to that bank waits a cycle, and port A wins a bank over port B, as
       before. The load write takes its bank only in a cycle in which the
       combine write stage does not hold it and no read request names it,
       granted or not. Its request comes from a register inside scratch and
       is judged by requests rather than grants, so no path of the other
       three ports runs through it. A read
       of the line written one cycle earlier is forwarded from the write
       stage. Each of the three streams walks the banks in line order, so a
       waiting load line usually finds its bank free within a few cycles.
       Short chunks that all start in bank 0 can hold it longer, which costs
       load time but never correctness, because a pair waits for its load's
       acknowledgements.
   * - scratch page map
     - 131,072 bits
     - 16,384 x 8 bits (64 contexts x 256 pages), fakeram
     - Each reader keeps its current and next page in a translation cache and
       each writer its last page, so lookups come once per page crossing.
       An allocation uses the port only in cycles no lookup needs, and it
       pauses while a free runs. A free takes the port ahead of lookups and
       of the open allocation, one page a cycle, so a destroy depends
       neither on the traffic nor on the allocations of other contexts.
       Lookups wait during a free. A read that finds its page in another
       reader's entry copies that entry into its own in the same cycle,
       even while it waits for its bank. Copying only when the read is
       taken let the owner refill the entry in between, and the read then
       missed and waited behind a free. In ``reconfig`` this held a pool
       replay's first operand for eight cycles, and RX stalled 18 cycles
       behind the replay on the combine path.
       The first operand page of a pool replay is looked up before the
       replay takes the combine path. While the replay job is open or waits
       at the head of its queue, the match pipeline names that line, and a
       spare entry takes its page in a cycle that no free, combine write or
       read miss needs, ahead of the allocation. We do this because a
       replay holds RX behind it, and its first read used to miss outright
       whenever nobody had read that page lately. In ``reconfig_s3`` such a
       miss came during a free, lost two turns of the round robin to the
       write-back and load readers, and then waited for a second free. It
       got its page ten cycles late and RX stalled 21 cycles. A hint for a
       context that is being allocated waits, because the allocation would
       drop its entry again.
   * - free-page list
     - 2,048 bits
     - 256 x 8 bits, flops
     - one push or pop per cycle
   * - unexpected pool
     - 64 KiB
     - 2 line-interleaved banks of 256 x 1,024 bits, fakeram
     - RX writes win. A replay read takes the other bank or waits a cycle,
       after which the two streams stay out of step.
   * - pool keys
     - 3,584 bits
     - 64 x 56 bits (comm, gen, seq, step, chunk), flops
     - compared in parallel, with the match vector registered before the
       pick. A second set of comparators takes one context key a cycle,
       for a kill or for the check after a commit.
   * - posted receives
     - about 300,000 bits
     - 2,048 entries (64 contexts x 32) of ``erm_recv_t``, fakeregfile
     - Read stage and write stage of the match pipeline, with forwarding
       from write to read. Indexed by context and the low five bits of the
       chunk, so no search.
   * - read reorder buffer
     - 128 KiB
     - 2 line-interleaved banks of 512 x 1,024 bits, fakeram, reserved in
       blocks of 8 lines
     - Host payload reads win a bank, and an R beat whose bank is taken waits
       in the hold queue. R writes win over fetch and load reads. Command
       fetch has its own share, and loads and host payload reads each have a
       guaranteed half of the rest (see Loads).
   * - communicator entries
     - 2 x 1,024 x 281 bits
     - two banks, fakeram each
     - Admission reads the active bank and shadow writes go to the other.
       Register commands are serialised and only admission can wait on them.
   * - communicator state
     - 1,024 entries
     - fakeregfile
     - One operation per cycle, read in one stage and written in the next,
       with forwarding between back-to-back operations.
   * - RX state copy
     - 1,024 x 41 bits
     - fakeregfile
     - The read port belongs to the receive parser and answers the next
       cycle. The write port follows the state pipeline.
   * - drain timers
     - 1,024 entries
     - fakeregfile
     - A queue in push order, since every timer runs for the same time.
   * - counters
     - 1,024 x 256 bits
     - fakeram
     - A 16-entry flop cache merges increments, so the port sees one job at
       a time (clear, read or eviction).
   * - context and pair state
     - see the sequencer source
     - fakeregfile
     - Read-modify-write pipeline with forwarding.
   * - command buffer
     - see the fetch unit source
     - fakeregfile
     - DMA beats write, the offer reads.

Validity never lives in a RAM. The valid, shadow-written and bank-select bits
of every communicator, the valid bit of every context and the free lists are
flops or are rebuilt after reset, because RAM contents are not reset.

Datapath flow
-------------

Commands
~~~~~~~~

``erm_sq_fetch`` asks the DMA engine for a batch of commands and keeps them per
ring. It offers one ring head at a time to the sequencer, which either takes
it or defers it with the page count it needs. A taken collective gets its
entry from the communicator table, claims a sequence number and pops its pages
into the context's page map. From then on the context only uses its own copy
of the entry.

The ring weights need care when every context is busy. A deferred ring used
to be offered again every 64 cycles, so whichever ring happened to be in the
middle of such an offer when a context freed got it, and the refused offers
moved the round robin's turn. Now a ring that waits for pages or a context
stays asleep while no context is free, and every such ring wakes in the same
cycle when one frees. The arbiter moves its turn only on an offer that was
taken, and it ends a round only when an offer made without credit is taken.
With rings weighted 3 and 1, three of every four freed contexts then go to
the first ring, whatever the timing of the offers.

Combine path
~~~~~~~~~~~~

The match pipeline sends an ``announce`` beat to ``erm_combine`` when a
receive begins, so the own operand can be read from scratch port A while the
first payload beat is still in flight. Each payload beat then meets its
operand, goes through the six ALU stages with the lower rank on the left and
is written back through the write port. An operand read of a line that is
still in the ALU waits for its write, and a read in the cycle of that write
takes the written line, so a combine may follow the one that produces its
operand without a gap. The write port has no ready, so
combine results always get it. Beats for steps that only gather are either
stored in scratch through the same port, at the slot of a combine result, or
go to the DMA engine as host writes (see Halving-doubling chunks below).

Send path
~~~~~~~~~

The match pipeline releases a send to ``erm_pkt_tx`` when its post commits.
The packet builder keeps released sends in two queues of eight, one for
host-sourced sends and one for local sends (scratch payload or none), and a
fetcher runs ahead of the builder on each. The local one reads scratch lines
through port B into a payload queue. The host one asks the DMA engine
for a host payload, which is offered only when all of it is in the reorder
buffer, so a host-sourced packet never has a bubble. The match pipeline
hands sends over on two paths, one for host sends and one for local sends,
each a queue in release order. A host send that finds the host queue full
therefore never holds back a local send released after it. This matters at
the start of a halving-doubling collective, when every chunk in flight posts
its early step-0 send at once and those sends wait for the read stream,
while the first chunks' later steps are ready in scratch. The host path holds
16 sends in the match pipeline, and the sequencer picks an early post only
while eight places are left, counting the posts it may already have on their
way and the host resends waiting out the holdoff. An early post therefore
waits at the post port only when refetches of later retries took those
places in the meantime. Resends wait out the holdoff in one queue per path
as well. Other host sends may wait there for host
room, which delays the posts behind them in the sequencer's queue but never a
released local send.

A host-sourced payload of an FP8 collective is read in its host format and
widened on its way to the packet builder, so the packet carries FP32. The
source is always FP8, because no send reads the destination. The widening
adds two cycles before the first beat and none between beats.

An early step-0 send (see Halving-doubling chunks) belongs to no pair. Its
chunk's later steps use the same chunk slot in the match pipeline's tables,
so by the time a retry for the early send arrives, the send table may hold
the chunk's step-1 or allgather send instead. The match pipeline therefore
never looks an early send up in the send table. Each chunk slot keeps an
early-send bit, set when the early send is posted and cleared when the slot
is taken by the next chunk. The bit keeps bit 5 of its chunk number with it,
which is enough to tell the chunks of one slot apart because they start 32
apart and a retry for a chunk always comes before that chunk leaves. The
early post is a chunk's first post, so the next chunk's clear and its own set
are one write, and admission and the kill clear every bit of a context. A
trailing recursive-doubling chunk also takes its slot from an earlier
halving-doubling chunk this way, and its step-1 retries find its own pair in
the send table. The match pipeline keeps a copy of the context's source
address, chunk size, datatype, operation, flush and narrowed flags, rank,
survivor half and number of halving-doubling chunks, written at every
admission. A retry whose key names halving step 0 of a halving-doubling chunk
whose slot has the bit set becomes a resend read from host memory, with its
address and length formed from that copy by shifts and its handle taken from
the retry's own connection, as long as the context is live and not aborting.
The resend
belongs to no pair, and the pair tracker ignores its send-done pulse. It is
not counted either. By the causal argument of the specification none can
still be queued when the context completes normally, and a dead one is
skipped in the packet builder like any dead send, while one that has started
holds the context's busy bit.

The host path is kept from filling with early sends by a credit. The
sequencer keeps early posts in a queue of their own and picks one only while
the match pipeline shows room on its host path for every early post that can
be in flight (``EARLY_POSTS_IN_FLIGHT``). A post whose host send finds the
host path full waits at the post port, never inside the match pipeline, so
received packets are never held by it. Resends wait in the holdoff queue
until the host path has room. Only the odd rank of a fold and a step-0 pair
facing a fold survivor post host sends through the post queue, so only they
can hold a later local post of their own rank behind a full host path.

A scratch-sourced packet must not outrun its own reads, and port B gives way
to port A and to the write. Each of the two write sources and the two port A
clients walks its lines in order, so each can take a given bank once before
port B gets it, and port B loses at most four cycles in a row to the banks. A
page crossing whose next page was not prefetched adds a page map read of two
cycles or more. The longest run in the tests is four cycles (three of a page
map miss and one to port A). The runs recur, however. When port B trails a
slower stream through the banks, that stream takes each next bank just as
port B asks for it, and in the bandwidth test port B lost about every third
cycle for a whole packet (42 cycles over one 128-line packet). No fixed head
start covers that, so a scratch-sourced send is ready only when all of its
lines have been read and the first one is queued. The payload queue holds
the largest payload (128 lines, in a two-port RAM), and the fetcher fills it
for the next sends while a packet streams. A scratch read returns exactly
two cycles after it is taken, so a line in flight counts as read. With no
bank lost, a packet of n lines can start max(3, n) cycles after its first
read, and a one-line packet as soon as its line is queued.

At each packet boundary a queued control packet goes first. Otherwise the
builder looks at both queue heads. A head is ready once its payload is at
hand and every retry it was stamped with has left. The older head starts if
it is ready, and the younger one if only it is. Each local entry counts the
host sends released before it that have not started, so the older head is
known without a release number that could wrap. A local send therefore never
waits behind a host send whose 400-cycle read is still running. Host sends
leave in release order among themselves, and so do local sends. The receiver
matches every data packet on its key, so nothing depends on the order between
the two queues, and the stamp rule holds for each send on its own.

A host-sourced packet never has a bubble once its header is out. The reorder
buffer has two one-port banks, and R data used to take a bank ahead of the
packet's reads, so beat-by-beat interleaving of read data across IDs could
starve the packet's next line. We now give the packet's reads the banks first.
An R beat whose bank is taken waits in an eight-entry queue in the R path, and
``rready`` drops before that queue can fill, so no beat is lost. The price is
a slower R stream while a packet and R data want the same bank, which the DMA
unit tests (``make test``, tb_dma_interleave) show as a longer run with no
change to the read bandwidth of tb_dma_bw. The packet builder's checker
asserts that ``tvalid`` stays high from the header of a host-sourced data
packet to its last beat.

Loads
~~~~~

A load copies source bytes from host memory into the context's scratch
lines. The DMA engine realigns them to line byte 0 and hands them to
scratch's load write port. Scratch takes each line into a two-entry load
queue, whose head goes to its bank in the first cycle that the combine write
and both read ports leave that bank free. A load line therefore never waits
for a combine burst to end, and it never delays a combine, an operand read or
a send. Scratch pulses a write acknowledgement for each load line once it is
in its bank, in the order the lines were taken, and the DMA engine reports a
load done only after the acknowledgement of its last line. The sequencer
posts a pair that combines into a loaded buffer only after its load is done,
and a pool entry that matches such a pair waits in the pool until then.

Loads and host payload reads both reserve reorder-buffer space before their
first AR, and with many halving-doubling chunks in flight either class could
fill the buffer and hold the other back. So each class is guaranteed
half of the 960 lines that command fetch leaves. A class may use all 960
while the other has nothing waiting at the DMA intake, but while the other
has a request waiting, no grant takes it past 480. A class that is already
past 480 when the other starts to wait gets nothing more until it has
drained below. For example, if the early step-0 sends of several chunks hold
900 lines when a load arrives, the load is granted once the sends have drained
to 480 lines less the load's own size, and later sends are held until then. A
request of up to 16 KiB at any alignment takes at most 136 lines (17 blocks),
so one packet or load always fits in a half and neither class can starve.

An FP8 load reads a quarter of its chunk's wire bytes, and its reservation is
sized by those source bytes. After the realigner each source line goes through
the widening unit and becomes four FP32 lines (fewer for a short last line) at
consecutive scratch lines, so scratch holds FP32 exactly as for an FP32
collective. The load's done event still follows the acknowledgement of its
last scratch line.

Write-back
~~~~~~~~~~

Final results in scratch go to the destination through read port A (behind
combine reads) and the DMA write path, which realigns them to the host
address and splits at 4 KiB boundaries. A halving-doubling chunk writes back
the range it holds in scratch once the range is complete (see
Halving-doubling chunks), and it frees its buffer only when that write-back
is done. Results that arrive straight from the
network skip scratch. For a narrowed FP8 destination both routes pass the
narrowing unit, four FP32 lines to one destination line, ahead of the
realignment to the host address, and they write a quarter of the wire bytes.
The DMA engine reports a write-back or host write done
only after every write response, and the sequencer posts the completion only
after that and after every send and resend of the collective has been read
out.

Write-backs, host writes of received payload and completion bursts share the
AXI write channel. W beats must follow AW order, so a beat can only be put
ahead of others at AW, and we order AWs as follows:

* A completion burst wins the next AW. Write-backs and host writes take turns
  round robin when no completion burst is waiting for an AW it may take.
  After four completion bursts in a row, a write burst that may be granted
  goes next, so a stream of completions cannot hold write bursts back.
* A write-back or host-write burst asks for AW only when every line it writes
  is in its client's buffer and no lines of a dropped burst of the same
  client are ahead of them. A granted burst therefore never waits on scratch
  and sends its W beats at one a cycle. The exception is a write-back to a
  narrowed FP8 destination, whose beats leave the narrowing unit one every
  four cycles. Its lines are counted as the FP32 lines it takes from the
  return buffer, four to a destination line, and its bursts stop at 1 KiB,
  so eight beats take about as long on W as 32 beats of any other burst.
* Such a burst is granted only while the W beats still owed by every granted
  AW, completion bursts included, total at most two. At most one whole burst
  therefore waits behind the one finishing, and a completion burst waits
  behind at most 34 W beats of data (one burst of 32 and two beats granted
  before it) and the beats of the completion bursts ahead of it.

The two beats of overlap cover the cycles from an AW grant to its first W
beat, so back-to-back bursts still leave no gap on W. Write-backs read their
lines from scratch into a 64-line return buffer, which holds the next 32-line
burst while the one before it finishes. For example, a 16 KiB write-back to
a page-aligned address becomes four bursts of 32 lines, and the second
burst's AW is granted once its 32 lines are buffered and the first burst has
two beats to go.

Completion bursts have write ID 15 and four of the 16 outstanding writes to
themselves, counted apart from the rest. Their responses come back in order,
so several bursts can be outstanding on the one ID and their done events stay
in request order. Write-back and host-write bursts take the lowest free of
IDs 0 to 11, one burst each, so neither kind ever waits for a place the other
holds. A completion burst that waits for one of its own places does not hold
data bursts at AW.

The completion writer keeps the entries of each queue in a staging RAM laid
out as the queue's host lines, 32 entries a queue in eight single-lane RAMs,
so an entry's lane is its address bits 6:4. A picker takes a queue with
staged entries round robin, in three stages (the pick, the queue's state and
the burst's size and address), while fewer than four completion bursts are
out, and makes every staged entry of the queue one burst, cut at the ring's
wrap and at 4 KiB. A reader then streams the burst's lines at one a cycle
into a four-beat FIFO, with strobes for exactly its entries, and hands the
burst over with its first line read, so its first beat is buffered before
its AW can reach W. While the four places are held, the entries of a queue
gather, and the next burst takes all of them. In the completion writer's
unit test, 24 entries that come while four bursts wait 300 cycles for their
responses leave in six bursts, the largest of 17 entries (``make test``,
``unit/cq``).

Once its context is aborting or the tag has moved on, a dead write-back's
lines are dropped wherever they stand. A line not yet read from scratch is
not read, and a buffered line whose burst has not been granted leaves the
buffer without a W beat. A dead burst leaves without waiting for an AW turn.
The W beats of a burst already granted are not dropped. They finish, and the
destroy budget counts them. Note that a dead write-back that was accepted
into the plans behind a live one skips its lines only once the live one has
finished its scratch reads, and its context shows busy until then. Two live
plans of up to 128 lines each can be ahead of it, at the rate that combine
reads leave on read port A, and the destroy budget has no row for this wait
yet.

Halving-doubling chunks
~~~~~~~~~~~~~~~~~~~~~~~

Each halving-doubling chunk is one unit of the sequencer, exactly like a
recursive-doubling chunk. It owns the chunk slot of its low five bits and one
buffer, and its slot state holds a phase and a step counter that walks
through the fold, log2(p') halving steps, log2(p') allgather steps and the
post-fold. Every pair of the chunk is posted when the pair of the step before
is done, so a chunk never waits for another chunk, and the chunks of a
context meet only in the window. The blocks of a chunk are never named one by
one. A step's send and receive are each one range of whole lines, found from
the survivor index and the step by shifts of the chunk size.

The buffer is half a chunk on a survivor that does not fold. Take p' = 8, C =
16 KiB and survivor 5, so blocks are 2 KiB (16 lines):

.. list-table::
   :header-rows: 1
   :widths: 18 27 27 28

   * - Step
     - Send
     - Receive
     - Buffer after the step
   * - start
     - blocks 0 to 3 from host, early
     - none
     - blocks 4 to 7 loaded
   * - halving 0 (step 1)
     - (sent at the start)
     - blocks 4 to 7 from survivor 1, combined in place
     - 4 to 7 reduced over {1, 5}
   * - halving 1 (step 2)
     - blocks 6, 7 from scratch
     - blocks 4, 5 from survivor 7, combined in place
     - 4, 5 reduced over {1, 3, 5, 7}
   * - halving 2 (step 3)
     - block 4 from scratch
     - block 5 from survivor 4, combined in place
     - block 5 final
   * - allgather 0 (step 33)
     - block 5 from scratch
     - block 4 from survivor 4, stored
     - blocks 4, 5 final
   * - allgather 1 (step 34)
     - blocks 4, 5 from scratch
     - blocks 6, 7 from survivor 7, stored
     - blocks 4 to 7 final, written back
   * - allgather 2 (step 35)
     - blocks 4 to 7 from scratch
     - blocks 0 to 3 from survivor 1, straight to the destination
     -

The early send leaves at the chunk's start only when neither rank of halving
step 0 is a fold survivor. The load of the kept half starts in the same
cycle, and the step-0 receive is posted once that load is done. A rank whose
step-0 partner is a fold survivor posts its step-0 pair whole after the load
and reads the given-up half from host memory at that point. The write-back
of the kept half is queued when the second-to-last allgather step is done
(at the end of halving when p' = 2) and runs beside the last step's send,
since both only read the buffer. The buffer is freed when the last pair is
done and the write-back is done.

A fold survivor holds the whole chunk. It loads it, folds the odd rank's
chunk into it in place and runs halving step 0 from that buffer, sending the
given-up half from scratch. At the last allgather step it stores the received
half over the half it gave up at halving step 0. The whole final chunk is then
in scratch, so the post-fold is one scratch packet of C bytes and the
write-back is one write of the whole chunk. Nothing is ever read back from the
destination.

Ranges are counted in lines. With block size B = C / (128 p') lines, halving
step k keeps the range that starts at block s with its low log2(p') − k − 1
bits cleared and gives up the one beside it, and allgather step k sends the
range that starts at block s with its low k bits cleared and receives the
one beside it. Both ranges are 2\ :sup:`log2(p')−k−1` or 2\ :sup:`k` blocks
long, so the sequencer finds them with a mask and one shift by log2(B). A
survivor that does not fold clears the half bit to get the line in its buffer.
Every halving step is reported done early (``seq_uxp_post_early``) when p' ≥
4, the last one included, because its done only posts allgather step 0.

A trailing chunk shorter than C runs recursive doubling with two buffers of
its own size. On a survivor that does not fold such a buffer takes two
half-chunk buffers when the chunk is longer than C / 2, which is why the
reservation holds at least four half-chunk buffers then. A chunk starts when
its slot is free (chunk c − 32 has left) and a run of free buffers of the size
it needs is at the head of the context's buffer ring. Whole chunks wrap round
the first min(W, n\ :sub:`h`) buffers of the ring, so at most that many are in
flight even when the trailing chunk's share makes the ring longer.
A run of two or four buffers never wraps. When it would pass the ring's end
it starts at buffer 0 instead, so its buffers are whole runs of pages inside
the reservation.

Reads of a chunk's source. The scheduler queues the early send and the load
of a chunk in the same cycle, and chunks start in order, so the reorder buffer
and the load path see the source in chunk order, half as host payload and half
as a load. The early sends wait in a queue of their own in the sequencer, and
the issue stage takes one only while ``uxp_seq_early_room`` is set and fewer
than ``EARLY_POSTS_IN_FLIGHT`` (8) early posts are between its pick and the
match pipeline's port. An early send held back in this way therefore never
delays a later step whose data is in scratch, because those steps go through
the post queue. With W = 16 the first wave asks for 16 payloads and 16 loads of 8
KiB, which the read stream serves in about 2,000 cycles while TX carries the
first early sends. Each later chunk starts as an earlier one frees its
buffer, so after the first wave the reads are spread over the run.

Stores overwrite only lines that no send or resend can still read. A
survivor that does not fold stores into the kept half, whose earlier sends
were all read out before the pair that precedes the store was done. A fold
survivor stores over the half it gave up at halving step 0, which was sent
from scratch with its pair, and that pair was done, with every retry for the
send answered, before the chunk could reach its last allgather step. Stores
of an aborting context are dropped like its combines, and its queued
write-backs are dropped and counted off like any other.

Aborted contexts
~~~~~~~~~~~~~~~~

A destroy must finish within a fixed time whatever other contexts have
queued, so no queue may hold any part of the destroy behind other work. Every
queue that can hold a context's work keeps the work of an aborted context in
one of two kinds. Work that has started is finished or cut short in a bounded
time and keeps its context busy until then. Work that has not started is dead
from the abort on. It leaves the context's busy state in the abort cycle and
is discarded whenever it reaches the head of its queue, without touching host
memory, scratch or TX. Nothing of the destroy waits for dead work. Only a new
admission into the same context slot does.

Entries are told apart by an incarnation tag. The sequencer keeps an 8-bit
tag per context slot and advances it when the context aborts and again at
every admission into the slot. Each post, load, write-back, host-write beat
and released send carries its context's tag, and the sequencer broadcasts
every slot's tag with the context keys. An entry is dead when its context is
aborting or its tag is not the slot's current one. Advancing the tag at the
abort matters, because an aborted context posts its completion and clears its
key while its slot still sends abort packets. Without it, a load queued before
the abort would look live again once the key was cleared, and it would write
pages that another context may already own.

The tag alone cannot keep dead work dead, because it wraps. Suppose a dead
load waits in the DMA engine behind a slow load of another context, while a
barrier collective is admitted into the same slot and completes, 255 times
over. The 256th life has the tag of the dead load, which would then come alive
and write pages of another collective. So the queues that can hold an entry
for longer than a slot's shortest life count their entries per slot. While
the slot's context is live the count is queued work. From the cycle the queue
sees the context aborting, the same count is the slot's dead count, and every
dead entry that leaves the queue takes one off. A slot goes back to the free
list only when every dead count for it is zero, and until then its tag stays
where the abort put it, so no dead entry can see its tag come round again.
The hold keeps the slot from admission only. The slot is free as far as
``STATUS.IDLE``, ``QUIESCED``, the drain of its generation and a commit that
creates its communicator again are concerned, because dead work sends no
packet and writes no host memory.

The table lists every queue, where its work starts and how it treats an
aborted context's entries. The figures are the stage bounds that the queue's
checker asserts. Each checker counts from the cycle its own unit sees the
abort on its key input, so the units' key registers do not enter the
figures.

.. list-table::
   :header-rows: 1
   :widths: 24 20 26 30

   * - Queue
     - Started at
     - Dead entries
     - Started work of an aborted context
   * - sequencer post, load and write-back queues
     - issue
     - live count moves to the dead count, one aborting context a cycle (64
       cycles at most)
     - none
   * - sequencer post hand-off, from the issue pick to the match pipeline's
       port
     - stage 0 of the match pipeline
     - dropped at the match pipeline's port at most one cycle after it shows
       there as dead, counted per slot from the pick (``post_hold``)
     - a post taken before the match pipeline sees the abort commits, and the
       kill clears it
   * - DMA load intake
     - reorder-buffer reservation
     - dropped at the head, counted per slot
     - none
   * - DMA load reader and load path
     - reorder-buffer reservation
     - not applicable
     - leaves the busy bit at the abort, lines dropped where they wait,
       counted per slot until the last line is dropped or acknowledged
   * - scratch load queue
     - taken from the DMA engine
     - a dead head leaves at the latest in the cycle after scratch sees it
       dead, with its acknowledgement
     - a line already at its bank is written in that cycle
   * - DMA write-back plans and return buffer
     - acceptance into the plans
     - dropped at the port
     - no further AW or scratch read, remaining bursts retire at once
   * - DMA host-write burst queue
     - AW
     - dropped at the head without AW, counted per slot
     - the burst retires
   * - packet builder send queues, with the DMA payload intake and reader
     - header beat on TX
     - dropped at the head, counted per slot
     - at most 129 cycles with the transport accepting
   * - match pipeline holdoff queue
     - release of the resend
     - marked dead in the cycle the queue sees the abort, popped at the head
     - none

A send stays in the packet builder's queue until its payload read has
drained, so the builder's count also covers the read in the DMA engine. The
builder issues a payload read for every host send, dead or not, to keep the
DMA engine's payload order, so the payload intake can take a dead read after
the abort. That is the one place where dead work joins a queue after the
abort, and the send's count covers it. The holdoff queue needs no count,
because each entry keeps its dead mark from the first cycle it sees the abort,
and a marked entry never comes alive again.

A started load is dead work as far as its later lines go. Each line of a dead
load is dropped wherever it waits: when the load reader reaches it, in the
realigner and output register of the load path, and in scratch's two-entry
load queue. Lines in the load queue carry their tag, and scratch drops a dead
head without waiting for its bank or its page map entry, and acknowledges it
as if it had been written. Scratch judges the next head a cycle ahead, so a
head found dead leaves in the following cycle at the latest. The load path
counts acknowledgements to find the end of the load, so none may be lost. A
line that left the queue head before scratch saw the abort is written in that
same cycle, since the load write port writes its bank in the cycle it takes
it. The sequencer looks at a context's busy bit only from the eighth cycle
after its abort and frees pages only after that, so no line of a dead load can
reach a page that has been freed. The load stays in the DMA engine's dead
count until its last line has been dropped or acknowledged, and its
reorder-buffer blocks are released in their usual order while the slot waits.

The W beats of an AW already issued and the beats of a packet already started
on TX are never dropped. They finish, and the destroy budget counts them.
Payload reads touch no page, so they are not part of the busy bits. A host
memory error of a dead load, found after the context has completed, raises an
abort request for a slot whose context still shows aborting, because the
slot is not admitted again before the load has left the dead count. The
sequencer ignores an abort request for a context that is already aborting, so
the collective gets one completion only.

Each queue's checker asserts, for an aborting context, that no unstarted
entry of the queue counts in the busy bit from the cycle the queue sees the
abort, and that the context's started work ends within the figure in the
table. Its message names the stage and the context, so a destroy that misses
its bound points at the stage that held it. The sequencer's checker asserts
that no context is admitted into a slot that still has a dead count.

A page is freed only when nothing can still read or write it. The sequencer
frees an aborted context's pages once the drain beat behind its last combine
has left the write pipeline (``uxp_seq_killed``) and both busy bits of the
context are clear. The match pipeline's kill waits in the same way for the
packet builder's busy bit instead of a count of send-done pulses, and a kill
takes the pool's second set of comparators ahead of a commit or retired-report
check, which resumes afterwards. Resends that wait in the holdoff queue for a
dead context are dropped when they reach its head, without waiting out the
holdoff, and the kill does not wait for them. Without
this, a destroy during a post-fold send with TX throttled would free the page
to another communicator, whose load could land in it while the packet still
carries it to the odd rank.

Host memory errors
~~~~~~~~~~~~~~~~~~

The R path notes the first beat of each burst that carries SLVERR or DECERR,
and the write hub passes ``bresp`` to the owner of the burst with its address.
Each burst in error becomes one event for the registers and, when it belongs
to a context, one abort request with ``HOST_ERROR``. A mask of pending contexts
feeds the sequencer one request a cycle, so no error is lost when several come
together. The sequencer must see the abort before the request's done event,
or a context whose last write failed could complete with ``OK``. So the done
event of a failed load, write-back or host write, and the first beat of a
failed host payload, wait until the context shows as aborting in the keys.
A fetch beat with failed data is flagged and stops its ring. A failed
completion entry is flagged on its done pulse and stops its queue.

Match pipeline
--------------

``erm_uxp`` takes three kinds of requests: arriving headers from the receive
parser, posts from the sequencer, and kills of aborting contexts. They enter
one pipeline with a read stage and a decide-and-write stage over the
posted-receive table and the pool keys. Each cycle one request goes through.

* An arrival that finds its receive posted is steered to the combine path.
  One that does not is stored in the pool if the pool and the communicator's
  quota have room, and is refused with a retry otherwise. The pool decision
  is made on the header beat from ``payload_bytes``.
* A post writes its receive into the table or, when a pool entry matches,
  starts the replay at once. Its send, if any, is released in the same
  decide stage, and goes straight to the packet builder when no earlier send
  is waiting.
* The decide stage forwards to the read stage behind it, so an arrival and a
  post of the same key in neighbouring cycles always see each other, and a
  post finds a pool entry that is still being written.
* A post that contradicts its pool entry releases the entry and aborts the
  context. An entry released while it is still being written is freed once
  its last line is in, because the fill takes its blocks as the lines come.

The stamp rule closes the last gap. A retry takes a few cycles to reach the
control queue, while a released send might reach the packet builder sooner.
So each released send carries the count of answers (retries, and the abort
answers described below) the pipeline had decided by then, and the packet
builder starts it only when it has sent that many of the pipeline's control
packets. We compare the 16-bit counts in serial arithmetic, so the counters
may wrap.

These four rules (forwarding, send release at the decide stage, the stamp and
the post after a load) were each shown necessary by a cycle-level model of
this pipeline. *Protocol models* describes the models and their
counterexamples.

The sequencer marks the posts whose done it answers only with a post: the
fold pair and every doubling or halving step but the last. Such a pair counts
its receive done when the last beat enters the ALU, six cycles before the
result is written, and is reported done once its sends have left as well.
The next post's combine finds the result through the combine path, and its
scratch send is held in the match pipeline until the write. Every other pair
is reported done after its write, host write or send has finished, because
the write-back of the last step reads the result from scratch.

An aborting context is killed in the same pipeline. Its posted receives are
cleared, its later beats are discarded, and a drain beat follows its last
combine. The drain beat never splits another receive, so it waits for the
receive that holds the combine path to end. It takes a free path at once, and
after four cycles refused it goes ahead of every new receive and pool replay
until no drain is left. Without that, RX and a replay that take turns on the
path leave it no gap, and the kill would wait for both to run dry. The kill does not wait for the context's posts that are still on
their way. They are dead by the context's key and tag when they reach the
pipeline, which drops them at its port without waiting for room. Its pool
entries are found by the sequencer's key of the context, so they go even if
the context never posted. When the drain beat has been written, no send of
the context is in flight and its pool entries are free, the sequencer frees
its pages and posts the abort completion.

Contexts that end under an arrival
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive parser matches a header against the context keys a few cycles
before the match pipeline decides it, so the context can begin to abort or
post its completion in between. The parser therefore counts nothing for a
retry or a data packet that hits a context. It forwards the header with its
own view of the communicator (``comm_valid`` and ``gen_active`` in
``erm_rx_hdr_t``), and the match pipeline makes the one counter event. When
the header enters the read stage, ``erm_uxp`` looks at the context's key
again and passes two registered bits to the decide stage: the context is
present (its key is valid and still names the header's collective) and it is
live (present and not aborting). The decide stage adds the kill state, and
the context is in one of three states.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Context
     - Retry
     - Data
   * - running
     - ``RETRY_RCVD``, resent after the holdoff
     - delivered, stored, refused or a duplicate, as above
   * - present and aborting (key aborting, kill registered or arriving)
     - ``RETRY_RCVD``, no resend
     - payload discarded, not counted
   * - gone (key cleared, or the slot admitted again)
     - ``STALE_DROP``, or ``INVALID_COMM`` for an invalid communicator
     - ``SEQ_DROP`` and an abort answer for the active generation,
       ``STALE_DROP`` for an older one, and ``INVALID_COMM`` with a retry
       answer for an invalid communicator

The gone rows are the parser's own rows without a live context, applied with
the communicator state the parser read. The sequence number of a packet that
hit a context was admitted, so data of the active generation belongs to a
finished collective and the parser's sequence compare is not needed. The
abort answer is the one the parser sends, from rank 0 with reason
``PEER_ABORT`` on the arriving handle. Abort headers are left to the
sequencer.

The gone rows use only stage 1 registers, and the counter event of a retry
does not depend on the kill state, so nothing is added to the paths from the
pool compare or the kill port. The answers share the queue of refused
arrivals' retries, for which each arrival already reserves a place, and the
counter events go through the counter queue, which keeps room for two events
per arrival. No case makes more than one.

For example, take a retry for our last send of a collective that arrives
about ten cycles before the completion entry is written. If the sequencer
clears the key before the retry reaches the read stage, it counts
``STALE_DROP``. If the key is still there, it counts ``RETRY_RCVD``, and the
context resends the send if it still holds it. A completion in the decide
cycle itself is not seen, so the retry counts as if it had come a cycle
earlier. The match checker asserts these outcomes for every arrival, and the
formal job of the match pipeline proves the counts of retries and of data
whose context has gone.

Abort packets
-------------

An aborted context owes one abort packet to each partner of its schedule, at
most 12. A destroy of 64 contexts on a 4,096-rank communicator therefore owes
768 packets, and at one header beat each they cannot all leave within the
destroy's 512 cycles, let alone while other communicators use TX. So the
packets do not hold up anything the destroy is measured by. The context hands
them to the issue pipeline from its kill on, one context at a time, but its
page return and its completion go ahead without them.

What a packet needs is the context's key, its reason, its own rank and the
partner handles, and all of it is in the context slot and its snapshot. We
keep the slot instead of copying it out. After its completion the context is
no longer live and its receive key is cleared, but its slot stays taken until
the last packet has been handed over, and only then does it go back to the
free list and release its generation user. That bounds the packets owed at
any time to 64 × 12 with no extra storage. A slot held like this still counts
in the drain of its generation, and a commit that creates a destroyed
communicator again waits until no slot of the old one is left (see
Generations and drains). Without that wait, a late abort packet of the old
incarnation could reach a peer that already runs the new one on the same
generation and sequence number.

Abort packets go into the issue pipeline at most every second cycle, ahead of
everything else in their cycle, so they are never starved. In the other
cycles completions go first and then posts, loads and write-backs, so the
completions and queued work of the aborted contexts keep moving. The
sequencer's unit test destroys 64 contexts of a 4,096-rank communicator and
measures 271 cycles from the destroy, or the last load or write-back of its
contexts, to the last completion (``make test``, unit/seq).

Abort packets from peers come in through the receive parser, which looks up
the context of each abort packet and hands the ones that hit a live context
to the sequencer, with the context's slot and its view of the
communicator. The sequencer registers the packet and compares it with the
slot's key in the next cycle. If the key still matches and the context is
allocating or running, the context aborts with ``PEER_ABORT``. A context that
is already aborting keeps its first reason, and one that has finished its
last pair and host write completes with ``OK``. Neither counts the packet.

The parser's lookup and the sequencer's compare are three cycles apart, and
the context can post its completion in between. Its key is then cleared, or
the slot already holds the next collective, so the packet no longer has a
live context and takes the classification rows without one. The sequencer
counts it as ``STALE_DROP`` on the packet's communicator, or as the global
``INVALID_COMM`` if the parser found the communicator invalid. The early-abort
row does not apply, because the packet's sequence number has been admitted.
For example, a peer's abort for sequence 5 that the parser matches in the
cycle in which our context 12 posts its completion finds key 12 cleared and
counts one ``STALE_DROP``.

The sequencer has one counter port and sends at most one event a cycle, in
this order:

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Event
     - Counter
     - Leaves
   * - context completion
     - ``COMPLETION`` or ``ABORT`` on its communicator
     - in the cycle after the completion
   * - late peer abort
     - ``STALE_DROP`` on its communicator, or ``INVALID_COMM``
     - in the next cycle without a completion, oldest first, from a two-entry
       holding register
   * - early-abort drop
     - ``EARLY_ABORT_DROP``
     - in the next cycle without either, from a 4-bit count

The parser hands over at most one abort a cycle, at most three of them can
be late for one completion, and completions leave at most every third cycle.
So the holding register fills only if completions leave back to back with a
late abort in almost every cycle between them. A completion that finds it
full bounces back to the context table as if its queue were not ready, and is
offered again a few cycles later, so no count is lost. In a destroy the
abort packets keep completions at least four cycles apart, and three late
aborts per completion cannot fill the register. The unit test therefore sends
four after each completion of a 64-context destroy, which holds back 21
completions and stretches the destroy from 271 to 355 cycles.

An ``OK`` commit tells the pool its communicator and new generation. The pool
marks the communicator's entries of the generations the commit retired, and
then compares the 64 context keys with them, one key a cycle. A marked entry
that has met every key without a match belongs to no live collective, so it is
freed and counted as a stale drop, which also counts it out of its
generation's users and lets the drain end.

A packet can also reach the pool after the commit that retired its
generation, because the receive parser classified it before. We do not keep
a record of recent commits for this. Every stored entry already counts up a
user of its generation in the communicator table, and the table compares
that generation with the active one anyway. When it finds a retired
generation, it reports the communicator and generation back, and the pool
marks and checks the matching entries as after a commit. This works for
every communicator and however long the packet took. The report only starts
a check, so an entry that a live context still needs stays, and the match
pipeline's rules are untouched. An entry of a communicator destroyed in the
meantime is freed at once without a count.

Generations and drains
~~~~~~~~~~~~~~~~~~~~~~

The communicator table keeps the drain of each communicator in its state
word, next to the generation and the user counts. Contexts, slots that
still owe abort packets included, and pool entries are users of one
generation each, and each is counted by its generation against the active
one. A user always leaves the count it went into, because the active
generation changes only at a commit, and the commit splits the counts again
with the pool users' own generations (a context always holds the active
generation or an older one).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Meaning
   * - ``active_users``
     - users of the active generation
   * - ``future_users``
     - users of a generation 1 to 127 ahead of the active one, which only
       pool entries can be
   * - ``other_users``
     - users of every other generation
   * - ``drain_pending``
     - an undrained generation is left, or on an invalid communicator, the
       destroyed incarnation has not drained
   * - ``create_hold``
     - the communicator was destroyed and no creating commit has arrived
       since
   * - ``drain_oldest``
     - the oldest undrained generation
   * - ``drain_timing``
     - the communicator has an entry in the quiet timer queue
   * - ``drain_restart``
     - the quiet time starts again when that entry expires

An ``OK`` commit on a valid communicator sets ``drain_pending`` and, unless a
drain was already pending, records the retired generation in
``drain_oldest``. The undrained generations then all lie from
``drain_oldest`` up to the one before the active generation, so a commit
only needs to be ahead of ``drain_oldest``. The quiet time starts at the
commit if no older user is left, and otherwise when the last one leaves.
Every timer runs for the same ``DRAIN_QUIET``, so the timers form one queue
in push order and only its head is compared. A communicator never has more
than one entry in it. When the quiet time must start again while an entry
waits, after another commit or a user that came and went, we set
``drain_restart`` and push the entry again when it expires. That can hold a
drain for up to twice ``DRAIN_QUIET``, which only delays a commit. An expiry
that finds users stops the timer, and the last of them starts it again.

A destroy of a valid communicator keeps the generation and the counts as
they are, sets ``drain_pending`` and ``create_hold``, and leaves a running
timer alone. From then on the whole destroyed incarnation drains. While the
communicator is invalid every user counts in the drain, whatever its
generation, and the last one's release starts the quiet time as above. No
generation of a new incarnation is safe from late packets of the old one,
because a peer may have run ahead of our destroyed generation, and a peer
destroyed after us keeps sending and resending after our destroy. So every
creating commit waits, whatever its generation.

The first creating commit to arrive clears ``create_hold``, sets
``drain_pending`` and starts the quiet time again. It pushes a timer if no
user is left and none runs, or sets ``drain_restart`` if one runs, and with
users left the last release starts it. That commit and every retry wait
while ``create_hold`` or ``drain_pending`` is set or any user is counted, so
the creation comes at least ``DRAIN_QUIET`` after the later of the commit's
first arrival and the end of the last user. The creation finds no drain
pending and the new incarnation starts with none. A communicator never
destroyed since reset has both bits clear and is created as soon as no user
is counted. The decision needs only the two bits and the user count, which
the stage compares anyway, so it adds no logic after the state RAM read.

For example, take ``DRAIN_QUIET`` at 40 and a communicator destroyed with one
context left, which is released 10 cycles after the destroy. A creating
commit that arrives 5 cycles after the destroy goes about 50 cycles after it,
whatever its generation. One that arrives 100 cycles after the destroy goes
about 140 cycles after it, although the quiet time that the release started
ended at 50. One that arrives at 30 finds that timer running and restarts it
at its expiry, so it goes about 90 cycles after the destroy, 20 cycles later
than the rule needs.

Budgets
-------

Per-step turnaround
~~~~~~~~~~~~~~~~~~~

The turnaround target counts from the partner's last beat in to our next
step's header beat out, for a vector of one payload beat. On the direct path
our receive is already posted when the partner's chunk arrives. The table
gives the cycles that the turnaround tests measure, stage by stage.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage on the direct path
     - Cycles
   * - receive parser and match decision
     - 3
   * - announce, and the own operand read that it starts
     - 3
   * - ALU, with the result written in its last cycle
     - 6
   * - pair done reported
     - 1
   * - sequencer updates the slot and hands over the next pair
     - 3
   * - match pipeline commits the post and releases the send
     - 1
   * - packet builder to the header beat
     - 5
   * - total
     - 22

The table is the last doubling step, whose pair is done only after the
write. Between two doubling steps the pair is reported done when its beat
enters the ALU and its send has left, which takes the ALU off the path (17
cycles with p = 8). After the last step of a collective the write-back reads
the same line as the post-fold send, and its read port wins the bank, which
costs the packet builder one more cycle (23).

The pool-hit path is the common case right after a fold (p = 3 is the
simplest example). The survivor posts doubling step 0 only after its fold, so
the partner's step-0 chunk has often arrived and waits in the pool. Two
things keep this path short. The fold pair has no send, so it is reported
done when its beat enters the ALU, and the step-0 post reaches the pool while
the fold result is still being computed. The replay then starts in the cycle
of the pool hit, and its operand read, which lands in the cycle the fold
result is written, takes that line from the write port. The survivor's own
step-0 send waits in the match pipeline until the fold result is written. In
the table the fold chunk's last beat lands at cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage on the pool-hit path
     - Cycles
   * - fold chunk: receive parser, match decision, announce and operand
     - 6
   * - fold pair reported done as its beat enters the ALU
     - 1
   * - sequencer hands over the step-0 pair
     - 3
   * - post commits and hits the pool
     - 1
   * - replay announce, pool read and forwarded fold result
     - 3
   * - ALU
     - 6
   * - pair done reported
     - 1
   * - sequencer hands over the post-fold pair
     - 3
   * - match pipeline commits the post and releases the send
     - 1
   * - packet builder, one cycle lost to the write-back read
     - 6
   * - total
     - 31

When the step-0 chunk lands after the fold chunk, the step-0 pair is usually
posted before it arrives and the direct path applies. When it lands earlier,
the count from its own last beat grows by the difference. The turnaround
tests give both figures, and the target is met from the later of the two
beats, since no design can start the step before its own fold data is in.

FP8 vectors of up to 128 source bytes are four FP32 lines on the wire, and
the turnaround tests measure them with the same bound. Neither widening nor
narrowing lies between two steps, because every step after the loads works
on FP32 in scratch. The extra lines cost cycles where a step waits for a
whole chunk. On the direct path the last of four beats enters the ALU three
cycles after the first, so the last doubling step takes 24 cycles instead of
23. On the pool-hit path the replay of four beats adds three cycles and the
packet builder one more, because it starts a scratch-sourced send only once
all four lines are read, which gives 34 to 35 cycles with p = 3, 5, 7 and 17
against the target of 32 (``make test``, turnaround_fp8_p3 to _p17). With
p = 2 the narrowing sits on the path to the first write beat, and the DMA
engine reads four FP32 lines and narrows them before the realigner, which
gives 30 cycles.

Two attempts to report the last doubling step done when its last beat enters
the ALU were not kept. In the first the write-back read its scratch line in
the cycle of the ALU write, and narrowed results came out wrong. The second
held the write-back while its context still had an early result to write,
which kept every result exact, but the pool-hit figures did not move (35
cycles with p = 3 and 34 with p = 5, 7 and 17, ``make test``,
turnaround_fp8_p3 to _p17). The step's done waits for its own send to leave
on TX, not for the ALU. In a trace of p = 3, rank 0, the replayed last beat
enters the ALU 17 cycles after the partner's last beat, the step's send has
left 6 cycles later, and the post-fold header leaves 12 cycles after that.
About three cycles must still come off. The candidates are a done that does
not wait for the step's send, which needs a second pair-tracker entry for
the post-fold pair of the same slot, a send-done pulse at the last scratch
read instead of the last beat out, which touches the kill and busy rules, a
four-line scratch send that starts before its last line is read (one cycle),
and keeping write-backs off read port A while the post-fold send reads (one
cycle).

Bandwidth
~~~~~~~~~

The bandwidth target is a 1 MiB FP32 allreduce among eight ranks with 16 KiB
chunks and 400 cycles of host read latency. The requirements leave the window,
the threshold and the pool quota free, so the bandwidth test sets them as
software would for one large allreduce on an otherwise idle engine: W = 16,
a threshold of 64 KiB and the whole pool (64 blocks) as the communicator's
quota. The transport adds 100 cycles.

Each of the 64 chunks runs halving-doubling on its own (see Halving-doubling
chunks). A rank sends one packet per step, of 8, 4 and 2 KiB in the halving
steps and 2, 4 and 8 KiB in the allgather, and only the first, the early
step-0 send, reads host memory. The kept half is loaded into one half-chunk
buffer, so W = 16 buffers hold 16 chunks in flight, and chunk c + 16 starts
when chunk c frees its buffer. With B = 8,192 lines for the whole vector, a
chunk puts 224 payload lines and 6 headers on TX, and the vector 1.75 B =
14,336 payload lines and 384 headers. For payload on 90% of the cycles the
span from the first to the last data beat may be at most 14,336 / 0.9 =
15,929 cycles, which leaves 1,209 idle cycles once the headers are counted.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Resource
     - Work over the vector
     - Use of the 15,929-cycle span
   * - TX
     - 1.75 B payload + 384 headers
     - 90% payload, 92.4% busy
   * - AXI reads
     - 0.5 B early step-0 sends + 0.5 B loads = 1 B
     - 51%
   * - scratch combine write port
     - 0.875 B combines + 0.375 B stores = 1.25 B
     - 64%
   * - scratch load write port
     - 0.5 B loads, into banks the other three ports leave free
     - 26%
   * - scratch read port A
     - 0.875 B combine operands + 0.5 B write-backs = 1.375 B
     - 71%
   * - scratch read port B
     - 1.25 B scratch sends
     - 64%
   * - AXI writes
     - 0.5 B write-backs + 0.5 B received straight to the destination = 1 B
     - 51%

No resource is near its limit, so the figure is set by how well the chunks
keep TX fed. Sixteen chunks in flight carry 16 × 224 = 3,584 payload lines,
so in the steady state a chunk may live at most 3,584 / 0.9 = 3,982 cycles
from its start to the release of its buffer. A chunk's life has three parts:

- its reads. The early send waits for its 8 KiB payload in the reorder
  buffer (400 cycles of latency and 64 beats at best), and the load of the
  kept half goes through the load write port.
- its chain of six steps. Each step waits for the partner's packet, which
  the transport forwards only after its last beat, so a step costs 100 cycles
  of transport and the packet's beats on RX after the partner's last beat,
  then the combine or store and the next post.
- its share of TX. Its sends queue behind those of the other 15 chunks.

The budget comes from a cycle model of one rank
(``dv/scripts/bandwidth_budget.py``), a design aid that is run by hand and
that no make target runs. It holds the AXI read stream with 32 read IDs, AR
pacing and 400 cycles of latency, the reorder-buffer grant with its shares of
60 blocks, the two reorder-buffer banks that R writes, packet reads and load
reads share, the load write port, port B's fetch into its 128-line payload
queue, TX with a header beat per packet, the match pipeline's two release
paths, the packet builder's host and local queues of eight with the
older-ready-head rule, the post and release latency, the pool with its quota
of 512 lines, the write path shared by write-backs and the last allgather
step, and a store-and-forward transport with one packet at a time on RX. It
runs one rank and mirrors its partners. The step table of each chunk is that
of Halving-doubling chunks for a survivor that does not fold.

Five terms are fitted rather than derived. The lag and the load rate were
refitted to the ``CHUNK`` lines of the per-chunk tree (``make test``,
bandwidth, and ``make perf``, bandwidth_s2 to bandwidth_s5), which give the
cycles from each chunk's start to its load and to the end of each step on
every rank. The other three were fitted to an earlier tree that ran
halving-doubling on segments of eight whole chunks, and the chunk lines do not
contradict them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Term
     - Value
     - Reason
   * - partner's packet behind our own mirror packet
     - 0 to 400 cycles, uniform, one seed per rank
     - the partner's TX queue holds other chunks' sends
   * - load write port
     - 0.55 lines a cycle
     - takes only banks that the other three ports leave free
   * - R stream while a host packet reads the reorder buffer
     - 0.8 lines a cycle
     - packet reads take their bank first and R beats wait in the hold
       queue
   * - port B
     - 0.93 lines a cycle
     - trails port A's streams through the banks
   * - doorbell to admission and last release to completion entry
     - 1,040 cycles
     - the model's last release on seed 1 of the segment tree (19,895)
       against that tree's last completion (20,935)

The refit tried lags from 0 to 150 up to 0 to 500 cycles and load rates of
0.5 to 0.7 lines a cycle, and scored each against the mean step times of the
five seeds. The lag of 0 to 400 cycles stays. A lag of 0 to 450 cycles matches
the step times a little better but puts the lowest rank 4 points under the
measurement, and a lag of 0 to 200 cycles makes halving step 0 and the four
steps after halving step 1 too short by 50 to 200 cycles each. The load rate
drops from 0.7 to 0.55 lines a cycle, because the loads of the later chunks
took 617 cycles against the model's 532. The model reproduces the mean step
times within 15%, but not their spread:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Mean over the ranks and seeds 1 to 5, cycles
     - Measured
     - Model
   * - first wave (chunks 0 to 15), load done
     - 1,641
     - 1,742
   * - first wave, halving step 0 done
     - 1,921
     - 2,079
   * - chunks 16 to 47, load done
     - 617
     - 575
   * - chunks 16 to 47, halving step 0 done
     - 1,024
     - 1,144
   * - chunks 16 to 47, halving steps 1 and 2
     - 556, 654
     - 618, 591
   * - chunks 16 to 47, allgather steps 0, 1 and 2
     - 632, 747, 834
     - 601, 636, 731
   * - chunks 16 to 47, life
     - 4,448
     - 4,320

The measured allgather steps are longer than the model's, and the last one
is bimodal. Between 99 and 197 of the 512 chunk lines of a seed (64 chunks on
eight ranks) take more than 1,000 cycles from the end of allgather step 1 to
the end of allgather step 2, which is the last write into the chunk's
destination range, and the seed with the most of them (seed 4, 197) has the
lowest rank of all (73.3%). The model has no term for this wait, so it
predicts the mean well and the worst seed poorly.

Measured figures of the tree as it stands (``make test``, bandwidth, for
seed 1 and ``make perf``, bandwidth_s2 to bandwidth_s5, for seeds 2 to 5):

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Seed
     - Lowest rank
     - Mean over the ranks
     - Doorbell to the last completion
   * - 1
     - 78.8%
     - 82.7%
     - 19,739
   * - 2
     - 78.9%
     - 81.4%
     - 19,709
   * - 3
     - 77.2%
     - 79.5%
     - 20,161
   * - 4
     - 73.3%
     - 76.1%
     - 21,232
   * - 5
     - 77.8%
     - 80.8%
     - 20,064

The requirement is therefore still missed. The best lowest rank of the tree
is 78.9% (seed 2) against 90%.

Idle cycles. The model's classes of its lowest rank (seeds 1 to 8) stand
beside the lowest rank of each measured seed below. The model counts a cycle
as fill before the first local send starts and the test does so up to the
header of the first send of a later step, which is nearly the same cycle. The
test's host waits and scratch waits are counted over the whole span, so the
model's rows are summed the same way. The tail is shown on its own as well,
so the rows overlap and only the total is a sum.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Idle cycles of the lowest rank
     - Model
     - Measured, seeds 1 to 5
     - 90% allows
   * - payload share
     - 77.3%
     - 73.3% to 78.9%
     - 90%
   * - fill
     - 227
     - 71 to 166
     -
   * - tail (after the last chunk starts)
     - 1,338
     - 1,249 to 1,565
     -
   * - host send waits for its read data
     - 2,061
     - 2,001 to 3,142
     -
   * - send waits for scratch data
     - 913
     - 688 to 921
     -
   * - no send released
     - 861
     - 404 to 700
     -
   * - idle, total
     - 3,835
     - 3,434 to 4,537
     - 1,209
   * - header beats in the span
     - 383
     - 383 to 404
     - 384
   * - doorbell to the last completion
     - about 20,600
     - 19,709 to 21,232
     -

The total is within 2% of the measured mean (3,775), and the tail within 6%
(1,412). The model puts about 350 cycles too few into host waits and about
300 too many into cycles with no send, most of them in the tail. Either way
the tail alone is larger than the 1,209 idle cycles that 90% allows. The last
chunk starts 14,640 to 15,855 cycles into the span (14,897 in the model) and
lives 2,900 to 4,000 cycles, and over that time the 15 chunks before it have
too little left to send. The cycles before the last start hold another 1,900
to 3,200 idle cycles (2,497 in the model), mostly host waits. A new chunk adds
no TX work for 500 to 700 cycles while its early send waits for its reads,
and at those times the other chunks are all waiting for their partners'
packets.

Orders. The refitted model was run over five groups of eight seeds, because
the lags make the lowest rank of one group swing by a point or more
(``--groups 5``). It gives the mean of the five lowest ranks, then the mean
over all ranks. The two trials below are ``fetch_order=steps`` and that with
``tx_order=chunk``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Order
     - Model, lag 0 to 400
   * - older head first (today)
     - 76.8% (77.8%)
   * - most steps left, the two heads
     - 76.8% (77.8%)
   * - oldest chunk first, the two heads
     - 77.0% (78.2%)
   * - local fetch by step (trial 1)
     - 77.8% (79.1%)
   * - local fetch by step and oldest chunk first, the two heads (trial 2)
     - 78.3% (79.3%)
   * - most steps left, every queued send
     - 78.7% (79.7%)
   * - older head first, lag 0 to 200 cycles
     - 88.1% (88.7%)

Most steps left over every queued send needs a payload queue that hands out
the lines of any send it holds, so it was not tried. The model also ran a
payload queue of 256 lines, a host queue of 12 or 16, reorder-buffer shares
of 40 and 80 blocks and every read order, and none moved the mean lowest rank
by more than 0.3 points. It ran two changes that take more than an order
change as well. Releasing the early send of chunk c + 16 when chunk c posts
its last step gives 78.2% (``early_step``), and freeing a buffer once the
last send and the write-back have read it, without waiting for the last
receive, gives 77.8% alone and 79.4% with the local fetch by step
(``free_after_reads``). Both change the sequencer's chunk start, and the
second would need the retries for the last send answered from elsewhere.

Two orders were built and measured.

- Local fetch by step (trial 1). A local send is placed in the local queue
  ahead of the queued local sends with a later step that the fetcher has not
  reached. Port B fetches in queue order and the builder starts local sends
  in that order, so no change to the payload queue is needed. The sends behind
  the fetcher's entry stay sorted, so the new send goes in front of the run
  of later steps at the tail, and only the fetcher's own entry never moves.
- Oldest chunk first between the two heads (trial 2, on top of trial 1). Of
  two ready heads of one context, the one of the older chunk starts, with the
  chunk numbers compared by the sign of their six-bit difference. Heads of
  different contexts or of one chunk keep the older-head rule.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Seed
     - Today
     - Trial 1
     - Trial 2
   * - 1
     - 78.8% (82.7%), 19,739
     - 78.8% (80.8%), 19,774
     - 76.9% (79.3%), 20,184
   * - 2
     - 78.9% (81.4%), 19,709
     - 76.8% (79.7%), 20,298
     - 74.0% (77.7%), 20,925
   * - 3
     - 77.2% (79.5%), 20,161
     - 70.3% (71.8%), 21,985
     - 79.1% (81.9%), 19,715
   * - 4
     - 73.3% (76.1%), 21,232
     - 79.7% (82.4%), 19,584
     - 76.8% (80.0%), 20,201
   * - 5
     - 77.8% (80.8%), 20,064
     - 80.3% (82.5%), 19,439
     - 75.7% (78.8%), 20,581
   * - mean
     - 77.2% (80.1%)
     - 77.2% (79.4%)
     - 76.5% (79.5%)

Each entry gives the lowest rank, the mean over the ranks in parentheses and
the cycles from the doorbell to the last completion (``make test``,
bandwidth, for seed 1 and ``make perf``, bandwidth_s2 to bandwidth_s5). The
model predicted 1.0 and 1.5 points. Trial 1 cut the tail of the ranks it
helped by about half (rank 0 of seed 1 from 1,499 to 771 idle cycles), but
on the same seed ranks 4 to 7 lost as much (their tails grew from 536 to 703
idle cycles to 1,139 to 1,382). It left the mean of the lowest ranks where it
was, with seed 3 down 6.9 points. Trial 2 lowered the
lowest rank on three seeds of five. Neither was kept, and the builder keeps
the older-head rule with release order in each queue. The spread from seed to
seed (73.3% to 78.9% today) is larger than any gain the model finds for an
order, so five seeds cannot tell such a change from the spread. What would
close the gap is a shorter chain, and the first thing to find is what holds
the last allgather step of a third of the chunks for more than 1,000 cycles.

Recursive doubling on the same vector would need 3 B of combines and 1 B of
loads against a span of 3.33 B. It is printed for information only
(bandwidth_rd), as are two and four ranks, read jitter and the earlier
configuration with W = 12 and a quota of one chunk.

Destroy
~~~~~~~

A destroy is bounded from the later of the destroy and the last AXI response
of its contexts to the W handshake of its last abort entry, which is when the
entry is in host memory, with ``FREE_COUNT`` back to full by then. The
transport and the host must accept as the specification assumes (Abort,
destroy and watchdog, Destroy), and the completion queues must have room.
Where no queue holds the contexts' work behind other work, the bound is a sum
of fixed stage latencies, whatever the rest of the engine has queued. Each
stage has a checker that asserts its figure, so a destroy that runs late
names the stage that took the time. The table counts a destroy of k
contexts.

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - Stage
     - Cycles at most
     - Checker
   * - destroy command to the sequencer
     - 16
     - communicator table (``erm_comm_table_chk``)
   * - abort of k contexts one a cycle, and the last kill out of its flop,
       with kills ahead of any pool check
     - k + 2
     - top-level destroy checker (``erm_top_destroy_chk``), with the rows
       below
   * - the last context's drain beat gets the combine path: four refused
       cycles, then the rest of the receive that holds the path (its
       announce and at most 128 beats) and the cycle the path comes free
     - 134
     - match pipeline's kill checker (``erm_uxp_kill_chk``,
       ``uxp_drain_turn_bound``), per context
   * - the drain beat leaves the write pipeline
     - 12
     - context table (``erm_seq_ctx_chk``), from each context's abort or the
       fall of its DMA busy bit to its completion, for this row and the three
       below
   * - busy bits seen clear, kill reported
     - 4
     - context table
   * - pages of the last context pushed back to the free list, one a cycle,
       ahead of lookups and of any allocation
     - 257 − k
     - context table, and scratch free list (``erm_scratch_freelist_chk``,
       ``free_not_behind_alloc`` and ``alloc_paused_by_free``)
   * - last completion handed to its queue, in a cycle that no abort packet
       takes
     - 6
     - context table
   * - from the completion writer's acceptance to the last beat of the
       entry's burst on W: the staging write, the pick in three stages, the
       burst FIFO and the first line read (6), the turn among queues, the
       next AW, and the W beats behind at most 34 data beats, three other
       completion bursts of up to five beats and its own five
     - 80
     - top-level destroy checker (``a_writer_stage``), per entry, and the
       completion hand-off (``erm_dma_cq_chk``), 56 cycles from the hand-off
       to the burst's last beat
   * - total
     - 511
     - top-level destroy checker, against the specification's 512

The sum does not depend on k. The other k − 1 contexts hold at least one page
each and free them before the last one, so the last context frees at most
257 − k pages, and a destroy of one context of 256 pages and one of 64
contexts both come to 511 cycles. The drain's turn is counted after the last
kill, because the turn starts again for a kill that finds no drain waiting.
A data packet that started on TX just before its abort finishes within 129
cycles of the abort, inside the kill, turn and drain rows, so it adds nothing.
Each free also takes two cycles beyond its pages, which the pages row leaves
out. In ``destroy_cq_write_latency`` the completions of its four-page
contexts come six cycles apart (``make test``, with ``+destroy_stages``).
Payload reads of dead sends drain their reorder-buffer lines in order, and a
load or write-back that had started finishes before its last AXI response, so
neither adds a stage after that response. The W beats of a write burst
granted before the abort are part of the 34 data beats of the completion
writer's row.

The drain beat also waits at the combine input until the host-write beats
ahead of it have gone to the DMA engine, at most three in the combine queue
and two in the host queue, and these need room in the DMA engine's 64-line
host-write buffer. Under the host assumptions that room comes as earlier
bursts leave on W, but no stage checker bounds that wait on its own, and the
sum leaves it only one cycle up to 512. The context table's 512 and the
top-level checker assert the whole. The kill checker counts it inside its
stage figure of 198 + 12 + 4 + 64 = 278 cycles from a kill to its report.

The rows hold for the host that the specification assumes (Abort, destroy and
watchdog, Destroy), which always leaves one of the four places of completion
bursts free when a burst is ready. Write bursts of other collectives never
take those places. A slower host makes the entries of a queue gather, and
they then leave in one burst once a place is free, so the wait beyond the
rows is one completion burst's response per round of four queues. The
specification gives that bound.

The table below lists four waits on the way to a context's kill report and
its page return, with their bounds. None of them adds to the sum beyond the
rows above.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Wait
     - Held by, and its bound
     - Checker
   * - post hand-off
     - A post issued before the abort can still wait in the sequencer's
       four-entry post queue, behind live posts of other contexts that wait
       for room in the match pipeline's send queue, but the kill does not
       wait for it. The match pipeline drops it as dead at its port within
       one cycle, room or not, and the slot is not admitted again until it
       has left (see Aborted contexts). The destroy waits 0 cycles for
       posts.
     - context table (``a_kill_not_held_by_post``, and the kill stage
       assertion also counts the cycles with a post queued), match pipeline
       (``erm_uxp_match_chk``, a dead post leaves the port within one cycle
       and commits nothing)
   * - page allocation of a context aborted while it is admitted
     - A context is admitted before its pages are mapped and reaches its
       kill state once its allocation is done. If its request still waits
       in admission when the key shows the abort, admission withdraws it in
       the next cycle and the context goes on with no pages. A running or
       paused allocation ends in the cycle after the key shows the abort and
       reports the pages mapped so far, which the context later frees in the
       pages row. Either way the kill state comes at most 4 cycles after the
       abort.
     - context table (``a_alloc_abort_kill``), 4 cycles from the abort to
       the kill state, and scratch free list (``alloc_stops_at_abort``),
       asserted
   * - allocation of another communicator during the frees
     - An allocation and a free can be open together, and the free takes
       the page map first while the allocation pauses. A free is refused
       only while the free before it runs or returns its last page, so it
       waits 0 cycles for any allocation, including one that started
       between two frees of the destroy. In ``destroy_free_meets_alloc`` a
       128-page allocation starts during the fourth of seven 32-page frees,
       the last four frees run beside it for 117 cycles and the last abort
       entry comes 269 cycles after the destroy (``make test``). The unit
       test frees 120 pages beside a running allocation in 122 cycles
       (``make test``, unit/scratch).
     - scratch free list (``free_not_behind_alloc``,
       ``alloc_paused_by_free``), and the proof of the free list
       (``a_free_not_behind_alloc``, ``a_alloc_paused_by_free``)
   * - drain beat's turn on the combine path
     - The drain beat enters the combine path at once when no receive holds
       it or asks for it. Otherwise it waits at most four refused cycles and
       then goes ahead of every new receive and pool replay, so it waits for
       the rest of the one receive that holds the path, at most its announce
       and 128 beats, which is the 134-cycle row. Receives of other contexts
       stay whole around it. The turn counts the cycles from the kill to the
       drain beat on the path and leaves out cycles in which the combine
       queue is full or RX has no beat for the receive on the path, because
       these follow the host and the transport. With 64 drains waiting the
       last one goes up to 64 cycles later, so the per-context assertion is
       134 + 64 = 198 cycles. The longest turn is 19 cycles in
       ``destroy_drain_busy_path`` and 16 in the unit test, where RX and pool
       replays take turns on the path (``make test``, unit/uxp).
     - match pipeline's kill checker (``erm_uxp_kill_chk``,
       ``uxp_drain_turn_bound``, and ``uxp_kill_stage_bound`` for the whole
       stage)

The hand-off checker counts, for every completion burst, the cycles from its
hand-off on ``cq_dma_wr`` to the W handshake of its last beat, and asserts 56.
It leaves out cycles in which the host holds ``m_axi_awready`` or
``m_axi_wready`` low while the engine offers an address or a beat, and cycles
in which the burst's AW waits because its four places wait for their
responses. These are the cycles that the specification's host assumptions
rule out, so under them the count is the time on the clock. It follows the
beats through the write hub's W register, because W carries no ID. The top-level checker follows every
context of a destroyed communicator from the destroy, holds the count at 0
while any context of the communicator has an AXI burst between its address
handshake and its last response, and ends at the W handshake of the last
beat of its entry's burst. It also fires while a completion is still awaited
once the count passes the bound, so a completion that never comes is caught.
Until the completion is accepted for writing, it leaves out the same host
stalls, stalls of the transport and cycles in which the completion's queue
does not take it. A queue also refuses while the completion writer holds 32
of its entries, so that part of a slow host's delay is left out too. The
checker asserts the specification's 512 cycles,
which also holds with a started packet, and with ``+destroy_stages`` it
prints the stage times of every destroyed context. The checker finds an
entry by its queue and slot from its acceptance to its burst's hand-off, and
the burst in AW order from there to its last beat. From the acceptance on it
leaves out the host stalls and the cycles in which all four places of
completion bursts are held, and asserts 80 cycles for that stage
(``a_writer_stage``). The tests measure the same interval from the outside,
on the clock, and print it (``make test``, tests ``reconfig`` and
``destroy_*``). Outside the host assumptions the two measures differ.

Commit under load
~~~~~~~~~~~~~~~~~

A commit changes only the communicator table. Running contexts use their own
copy of the entry, the receive parser reads the state copy through its own
port, and the combine and send paths never read the table. Only admission can
wait on a commit, shadow write or destroy, for the register-command time at
most.

Reset and initialisation
------------------------

``rst_n`` is asserted asynchronously into every unit and released through
``erm_rst_sync``, two clock edges after the pin rises. Control state has an
asynchronous reset. Datapath flops have none, and nothing relies on RAM
contents.

After reset, ``erm_scratch_freelist`` pushes pages 0 to 255 into the free
list one per cycle and ``erm_uxp`` builds its free pool block list. Counter
rows need no clearing at reset because a communicator's row is cleared when it
is created. The done signals of scratch, pool and counters are combined into
``INIT_DONE``,
which gates RX ``tready`` and command fetch. The registers answer from the
first cycle, so software can set up rings and communicators while the lists
fill.
