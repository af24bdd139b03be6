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
   * - ``erm_comm_table`` with ``erm_comm_banks``, ``erm_comm_state`` and
       ``erm_comm_drain``
     - Active and shadow entry banks, the per-communicator state pipeline
       (valid, generation, next sequence, live users, drain), commit and
       destroy, drain quiet timers and the copy of the state that the receive
       parser reads.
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
       communicator state copy, abort answers and drop counters.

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
       Allocation and the free of a context that completed use the port only
       in cycles no lookup needs. The free of an aborted context takes the
       port ahead of lookups, one page a cycle, so a destroy does not depend
       on the traffic of other contexts. Lookups wait during that free.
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
go to the DMA engine as host writes (see Halving-doubling segments below).

Send path
~~~~~~~~~

The match pipeline releases a send to ``erm_pkt_tx`` when its post commits.
The packet builder keeps released sends in two queues of eight, one for
host-sourced sends and one for local sends (scratch payload or none), and a
fetcher runs ahead of the builder on each. The local one reads scratch lines
through port B into a payload queue. The host one asks the DMA engine
for a host payload, which is offered only when all of it is in the reorder
buffer, so a host-sourced packet never has a bubble.

A retry for a halving step-0 send that left early (see Halving-doubling
segments) is answered from the send table even when its pair is closed. The
match pipeline keeps such an entry until the segment's chunk slot is freed and
turns the retry into a resend read from host memory again, as long as the
context is live and not aborting. The resend belongs to no pair, and the pair
tracker ignores its send-done pulse. It is not counted either. By the causal
argument of the specification none can still be queued when the context
completes normally, and a dead one is skipped in the packet builder like any
dead send, while one that has started holds the context's busy bit.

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
first AR, and with several halving-doubling segments in flight either class
could fill the buffer and hold the other back. So each class is guaranteed
half of the 960 lines that command fetch leaves. A class may use all 960
while the other has nothing waiting at the DMA intake, but while the other
has a request waiting, no grant takes it past 480. A class that is already
past 480 when the other starts to wait gets nothing more until it has
drained below. For example, if the step-0 sends of three segments hold 900
lines when a load arrives, the load is granted once the sends have drained
to 480 lines less the load's own size, and later sends are held until then. A
request of up to 16 KiB at any alignment takes at most 136 lines (17 blocks),
so one packet or load always fits in a half and neither class can starve.

Write-back
~~~~~~~~~~

Final results in scratch go to the destination through read port A (behind
combine reads) and the DMA write path, which realigns them to the host
address and splits at 4 KiB boundaries. A segment writes back its own block
at the end of halving and each block it stored during the allgather once
that block is in scratch, and it frees its buffers only when every one of
these write-backs is done. Results that arrive straight from the
network skip scratch. The DMA engine reports a write-back or host write done
only after every write response, and the sequencer posts the completion only
after that and after every send and resend of the collective has been read
out.

Halving-doubling segments
~~~~~~~~~~~~~~~~~~~~~~~~~

A segment of p' chunks is one unit of the sequencer. It takes a run of
buffers and one chunk slot per chunk and holds both until its last step is
done. A rank that does not fold holds p'/2 buffers, one per block of the half
it keeps at halving step 0, and a fold survivor holds p' buffers. The work of
a segment runs in this order:

1. At the segment's start the kept half is loaded. In the same cycle, when
   neither this rank nor its step-0 partner is a fold survivor, the halving
   step-0 sends of the other half are posted as sends alone and leave from
   the source in host memory. Their receives are posted as each loaded chunk
   lands. A fold survivor, or a rank whose step-0 partner is one, posts each
   step-0 pair whole once its chunk is loaded, and a fold survivor sends from
   its fold buffers.
2. Each later pair, of halving steps 1 to log2(p') − 1, of every allgather
   step and of post-fold, is posted as soon as the pairs before it that
   wrote or sent its blocks are done, so a pair never waits for the other
   pairs of its step. By then no open pair of the context sends the same
   chunk, and no open pair receives a chunk with the same low five bits.
3. At the end of halving the own block is written back.
4. Allgather steps 0 to log2(p') − 2 store each received block in the
   buffer that held its partial, and each stored block gets its own
   write-back as soon as its pair is done. The last allgather step receives
   the other half and writes it straight to the destination.
5. Every allgather send comes from scratch. A post-fold send of a kept-half
   block comes from scratch too, because that block's write-back may still be
   queued. Only the other half is read back from the destination, after the
   write response of its receive.
6. The buffers are freed when the last pair is done and the count of open
   write-backs is zero.

The send table of the match pipeline has one entry per context and chunk
slot, so two open pairs that send the same chunk would share an entry, and a
retry for the older send would find the younger one and be dropped. The own
block is the case in point: it is sent at every allgather step. Step 2 above
therefore holds a pair back while another open pair of the context sends its
chunk, which orders the own block's sends one after the other. The receive
rule matters when a resend holds a pair open. With p' = 8 and own block 5, a
refused send of block 6 at halving step 1 keeps that pair, which receives
block 4, open through the holdoff, while step 2 finishes without block 6.
The allgather step-0 pair, which also receives block 4, must wait for it,
because the posted-receive table has one entry per chunk slot. The early
step-0 sends keep their entries after their pairs close (see Send path), and
no later pair of the segment sends a chunk of the other half, so those
entries are never shared.

The scheduler keeps, per block, the number of pair-done events the block has
seen. The pairs that carry a block's number finish in a fixed order (its fold,
its halving receives, its allgather store, its post-fold send), so the count
names the step of each done. The event then reads the count of the other
block of the next pair, and whichever of the two events comes second releases
that pair. A gather pair that stores a block releases two pairs of the next
step at once, one that sends the stored block and one that sends the pair's
own sent block again, and they are formed one per cycle at the post queue
head. The last allgather pair of a rank that sent early also waits for the
early send of the block it receives, because both carry that block's pair
index.

Take p' = 8 and own block 5. Halving keeps blocks 4 to 7 in buffers 0 to 3.
Allgather step 0 stores block 4 in buffer 0, step 1 sends blocks 4 and 5
from buffers 0 and 1 and stores blocks 6 and 7 in buffers 2 and 3, and step 2
sends buffers 0 to 3 and writes blocks 0 to 3 to the destination. Four
write-backs are queued in all (blocks 5, 4, 6 and 7). The halving step-1
pair that receives block 4 and sends block 6 is posted when the step-0
receives of blocks 4 and 6 are both done, whatever the step-0 receives of
blocks 5 and 7 are doing.

A store overwrites a buffer whose block this rank sent at an earlier halving
step. No send or resend can still read it, because the block arrives from the
rank that reduced it, which needed our send to have reached it first. Stores
of an aborting context are dropped like its combines, and its queued
write-backs are dropped and counted off like any other.

Aborted contexts
~~~~~~~~~~~~~~~~

A destroy must finish within a fixed time whatever other contexts have
queued, so no queue may hold an aborted context's work behind other work. The
rule is the same for every queue that can hold a context's work: the
sequencer's post, load and write-back queues, the DMA engine's load,
write-back and payload-read intakes and its host-write buffer, the packet
builder's two send queues and the pool's replay queue. An entry that has not
started when its context aborts is counted off at once, and when it later
reaches the head it is skipped without touching host memory, scratch or TX.
Work that has started is finished. A packet already started on TX is sent to
its end, a burst already issued on AXI retires, and a write-back burst that
has started to read scratch finishes reading.

Entries are told apart by an incarnation tag. The sequencer keeps an 8-bit
tag per context slot and advances it when the context aborts and again at
every admission into the slot. Each post, load, write-back and released send
carries its context's tag, and the sequencer broadcasts every slot's tag with
the context keys. An entry is dead at a head when its context is aborting or
its tag is not the slot's current one. Advancing the tag at the abort matters,
because an aborted context posts its completion and clears its key while its
slot still sends abort packets. Without it, a load queued before the abort
would look live again once the key was cleared, and it would write pages that
another context may already own. The sequencer issues no work for a context
after its abort.

A slot can be admitted again while dead entries of its earlier life still
wait, and the tag keeps them dead as long as it does not wrap. Each life of a
slot takes at least two tag values and lasts at least 20 cycles (admission,
abort and completion each pass a pipeline), so 256 values cover at least
2,560 cycles. The deepest queue that can hold a dead entry is the DMA
engine's load intake, whose entries each wait for one reservation of at most
16 KiB (128 lines at one line a cycle), so with its 16 entries no entry waits
longer than about 2,100 cycles when AXI reads return at full rate. A host that
stalls reads for longer can break this argument, so each unit's checker
asserts that no waiting entry sees its slot's tag come round again.

A unit that owes nothing for dead entries no longer reports them. Instead the
DMA engine and the packet builder each show, per context, whether any work of
the context that can touch its pages has started and not finished. For the
DMA engine that is a load until scratch has acknowledged the last line handed
to it, a write-back until its last scratch line is read and its bursts have
retired, and a host write with a burst out. For the packet builder it is a
send from its header beat until its last beat is on TX and its last scratch
line read. A send whose header has not left is dropped at once when it is
dead, also at the head of the local queue while the host queue is busy, and
its prefetched lines are flushed. Payload reads from host memory touch no
page, so they are not part of the busy bits. A skipped host send whose payload
read was already issued still drains its reorder-buffer lines in order, with
``err`` set, so the buffer stays in step, but nothing in the destroy waits for
that drain. A load line that has reached scratch's load queue is always
written and acknowledged, so a started load ends cleanly.

The sequencer's own post, load and write-back queues count, per context, the
items that are live and the items that are dead. At an abort the live count
moves to the dead count in one step, one aborting context a cycle, and an item
whose context still has dead items is skipped at the head. Dead items are the
oldest items of their context, so a context admitted again before its dead
items have left never loses a new one.

A page is freed only when nothing can still read or write it. The sequencer
frees an aborted context's pages once the drain beat behind its last combine
has left the write pipeline (``uxp_seq_killed``) and both busy bits of the
context are clear. The match pipeline's kill waits in the same way for the
packet builder's busy bit instead of a count of send-done pulses, and a kill
takes the pool's second set of comparators ahead of a commit or retired-report
check, which resumes afterwards. Resends that wait in the holdoff queue for a
dead context are dropped at once. Without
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
So each released send carries the count of retries the pipeline had decided
by then, and the packet builder starts it only when it has sent that many
retries. We compare the 16-bit counts in serial arithmetic, so the counters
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
combine. Its pool entries are found by the sequencer's key of the context, so
they go even if the context never posted. When the drain beat has been
written, no send of the context is in flight and its pool entries are free,
the sequencer frees its pages and posts the abort completion.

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
communicator again waits until no slot of the old one is left. Without that
wait, a late abort packet of the old incarnation could reach a peer that
already runs the new one on the same generation and sequence number.

Abort packets go into the issue pipeline at most every second cycle, ahead of
everything else in their cycle, so they are never starved. In the other
cycles completions go first and then posts, loads and write-backs, so the
completions and queued work of the aborted contexts keep moving. The
sequencer's unit test destroys 64 contexts of a 4,096-rank communicator and
measures 220 cycles from the destroy, or the last load or write-back of its
contexts, to the last completion (``make test``, unit/seq).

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

Bandwidth
~~~~~~~~~

The bandwidth target is a 1 MiB FP32 allreduce among eight ranks with 16 KiB
chunks and 400 cycles of host read latency. The requirements leave the window,
the threshold and the pool quota free, so the bandwidth test sets them as
software would for one large allreduce on an otherwise idle engine: W = 16,
a threshold of 64 KiB and the whole pool (64 blocks) as the communicator's
quota. Halving-doubling then runs on eight segments of eight chunks, and a
rank that does not fold holds four buffers per segment, so four segments are
in flight. The transport adds 100 cycles.

Per segment a rank sends 4 + 2 + 1 chunks in the halving steps and 1 + 2 + 4
in the allgather, of which only the four of halving step 0 read host memory.
It loads its kept half (4 chunks), combines 4 + 2 + 1 chunks, stores 1 + 2
allgather chunks, writes back 4 chunks from scratch and writes the 4 chunks of
the last allgather step straight to the destination. With B = 8,192 lines for
the whole vector, TX carries 112 chunks, which is 1.75 B = 14,336 payload
lines and 112 header beats. For payload on 90% of the cycles the span from
the first to the last data beat may be at most 1.75 B / 0.9 = 15,929 cycles,
which leaves 1,593 cycles for headers, control packets and idle time.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Resource
     - Work over the vector
     - Use of the 15,929-cycle span
   * - TX
     - 1.75 B payload + 112 headers and a few control beats
     - 90% payload, 90.8% busy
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
   * - scratch banks
     - 4.375 B accesses over 8 banks
     - 28% of the bank cycles
   * - AXI reads
     - 0.5 B halving step-0 sends + 0.5 B loads = 1 B
     - 51%
   * - AXI writes
     - 0.5 B write-backs + 0.5 B received straight to the destination = 1 B
     - 51%

Before this structure, loads shared the one write port with combines and
stores and came last, so a load beat was refused on about a quarter of the
cycles, and the four loads of a segment took about 2,300 cycles. Halving
step 0 was posted only after the loads, and each step waited for every pair
of the step before. With three segments in flight (W = 12) each lived about
8,190 cycles, where 90% allows 5,973. Three changes remove these waits: the
load write port, step-0 sends at the segment's start, and the release of each
pair as its inputs land.

Steady state. Four segments carry 4 × 1,792 payload lines, so each segment
may live at most 4 × 1,792 / 0.9 = 7,964 cycles from its start to the release
of its buffers. Its reads take 1,024 cycles of the AXI read rate. Its step-0
sends (512 lines) leave as their reads land, its loads go into scratch at the
read rate, and its later 1,280 payload lines come from scratch. A segment is
then limited by TX alone, which is shared by the four segments.

First wave. The four segments of the first wave start together and request
16 step-0 payloads and 16 loads, 4,096 lines of reads. The reorder buffer
gives loads and payload reads each a guaranteed share, and both intakes are
served in request order, so segment 0's reads come first, then segment 1's,
and so on. Counting from the first data beat, which leaves when the first
payload is whole in the reorder buffer (about 530 cycles after admission),
segment 0's reads end about 900 cycles later. In that time TX has only the 512
step-0 lines of segment 0 and the first of segment 1 to carry, so the first
wave costs about 400 idle cycles. From then on segment 0's scratch sends and
the step-0 sends of the later segments keep TX busy.

Tail. The last segment starts when the first one frees its buffers, and the
final segments end with a chain of steps that each wait for the partner's
data (100 cycles of transport, the packet and about 30 cycles of turnaround).
While other segments still send, these waits are hidden. The last segment
alone leaves about five such waits uncovered, so the tail costs about 650
idle cycles.

Budget. 112 header beats, about 400 idle cycles in the first wave and about
650 in the tail add up to about 1,160 of the 1,593 cycles that 90% leaves,
which is 92.5% payload if every other cycle carries payload. The budget
holds for the test's 100 cycles of transport. With the 250 cycles of the
turnaround tests the tail alone would take about 1,400 cycles and 90% would
not be reached. The margin
covers resends, which the full quota makes rare, and short holes while a
host send waits for its last read.

Measured. The bandwidth test (``make test``, bandwidth, seed 1) reaches 76.0%
on the lowest rank and 76.0% to 79.7% over the eight ranks, so the target is
still missed. This is rank 7, the lowest:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Class or port
     - Cycles
     - Share of the span
   * - payload
     - 14,336
     - 76.1%
   * - resent payload
     - 0
     - 0.0%
   * - header or control beat
     - 111
     - 0.6%
   * - idle, no send released
     - 1,433
     - 7.6%
   * - idle, host send waits for its payload while later host sends wait too
     - 1,498
     - 7.9%
   * - idle, host send waits for its payload and no local send is ready
     - 689
     - 3.7%
   * - idle, scratch send waits until all its lines are read
     - 783
     - 4.2%
   * - span
     - 18,850
     - 100%
   * - combine write port, combine or store
     - 10,240
     - 54.3%
   * - load write port, load line written
     - 3,939
     - 20.9%
   * - load write port, line waiting for its bank
     - 1,825
     - 9.7%
   * - read port A, combine operand and write-back
     - 11,264
     - 59.8%
   * - read port B, send payload
     - 10,240
     - 54.3%

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Segment (first chunk)
     - Start (cycle of the first data beat = 0)
     - Loads done after start
     - Life to the release of its buffers
   * - 0
     - −801
     - 1,579
     - 7,668
   * - 8
     - −798
     - 2,701
     - 8,663
   * - 16
     - −795
     - 3,876
     - 10,206
   * - 24
     - −790
     - 5,653
     - 11,965
   * - 32
     - 6,870
     - 1,659
     - 8,576
   * - 40
     - 7,868
     - 1,593
     - 8,904
   * - 48
     - 9,414
     - 1,629
     - 7,859
   * - 56
     - 11,178
     - 1,722
     - 7,701

The load write port did what it was meant to do: no load line waits for a
combine, and a later segment's four loads are done about 1,600 cycles after
its start, against about 2,300 before. Early step-0 sends and per-pair release
work as well, and no payload was resent. The miss comes from the reads. In
the first wave the four segments ask for 16 payloads and 16 loads at once, and
the AXI read stream serves them in order, so the loads of the fourth segment
are done only 5,653 cycles after its start and that segment lives 11,965
cycles. A host send can start only when its whole 16 KiB payload is in the
reorder buffer, so TX waits on reads for 11.6% of the span, and 7.6% more
passes with no send released while segments wait for their loads or their
partner's data. Later segments live 7,700 to 8,900 cycles, close to the 7,964
that 90% allows, so the steady state nearly holds and the first wave and the
tail are what is left. Two variants were measured and not kept: payload reads
allowed 88 of the 120 shared reorder-buffer blocks while loads wait (69.7%,
because the loads then finish later and early sends are refused and resent),
and a payload queue of two packets in the packet builder (75.9%).

Recursive doubling on the same vector would need 3 B of combines and 1 B of
loads against a span of 3.33 B. It is printed for information only
(bandwidth_rd), as are two and four ranks, read jitter and the earlier
configuration with W = 12 and a quota of one chunk.

Destroy
~~~~~~~

A destroy is bounded from the later of the destroy and the last AXI response
of its contexts to the last abort completion and ``FREE_COUNT`` back to full,
with the transport accepting and with room in the completion queues. Because
no queue holds the contexts' work behind other work, the bound is a sum of
fixed stage latencies, whatever the rest of the engine has queued.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles at most
   * - destroy command to the sequencer, abort of 64 contexts one a cycle,
       and the last kill out of its flop, with kills ahead of any pool check
     - 16 + 64 + 2
   * - drain beat behind the last combine leaves the write pipeline
     - 12
   * - in parallel with the two rows above, a packet started on TX before the
       abort finishes
     - 129
   * - busy bits seen clear, kill reported
     - 4
   * - pages pushed back to the free list, one a cycle, ahead of lookups
     - 256
   * - last completion handed to its queue, in a cycle that no abort packet
       takes
     - 6
   * - total, taking the longer of the parallel paths
     - 395

Payload reads of dead sends drain their reorder-buffer lines in order, and a
load or write-back that had started finishes before its last AXI response, so
neither adds a stage after that response. The last row counts 256 pages, the whole of scratch. A destroy that frees
fewer pages ends sooner. The sequencer's checker measures every aborting
context from the later of its abort and its last AXI response to its
completion and its pages back, and asserts the 512 cycles of the
specification.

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
