Unit interfaces
===============

This page is the contract between the units inside ``erm_top``. Types and
widths are those of ``erm_pkg``, and signal names follow the
``source_destination_meaning`` rule, so ``seq_uxp_post`` goes from the
collective sequencer to the unexpected pool and matcher. Every unit runs on
``clk`` and the synchronized active-low reset.

Handshakes
----------

A port with ``_valid`` and ``_ready`` transfers in each cycle where both are
high. Once ``_valid`` is raised it stays high, with stable data, until the
transfer. A ``_valid`` without a ``_ready`` is an event: a one-cycle pulse
that the receiver always takes. Read data returned by the scratch ports is
such an event, so a client must keep room for every read it has issued.

Settings and doorbells
----------------------

``regs_all_ctl`` carries the global settings (quiesce, watchdog limit, drain
quiet time, retry holdoff). ``regs_sq_cfg`` and ``regs_cq_cfg`` carry the ring
and queue settings. A doorbell (``erm_db_t``) is a one-cycle pulse with the
ring or queue number in ``index`` and the written tail or head in ``value``.
Writing a ring's enable bit to 0 resets its head and tail to 0.

Command fetch and admission
---------------------------

``erm_sq_fetch`` offers one staged command at a time on ``sq_seq_cmd``, with
its ring and the ring head that follows it. At most one command per ring is
between offer and result, so order within a ring is kept. The sequencer
answers each accepted offer later with one ``seq_sq_result`` pulse:

* ``taken`` = 1: the command is consumed (admitted, completed at once, or a
  commit executed) and the ring head advances.
* ``taken`` = 0: deferred. ``seq_sq_result_pages`` is the reservation it
  needs. The ring is offered again once ``seq_sq_free_pages`` covers that
  number and ``seq_sq_ctx_avail`` is set, or 64 cycles later if a context is
  free by then, and otherwise as soon as one is. A deferred command that
  needs no context (a commit waiting for a drain, or a completion waiting for
  its queue) comes back with all ones in ``seq_sq_result_pages`` and is
  offered again after the 64 cycles alone.

The weighted round robin charges a ring's credit when its offer is accepted
and gives it back when the result is a deferral. Only a result that takes the
command moves the turn on, so deferred offers leave the round as it was. When
no requesting ring has credit left and no offer is out, one ring is offered
without credit, and the round ends only if that command is taken.

Fetch reads go to the DMA engine as ``erm_fetch_req_t`` (64-byte aligned
address, 64 to 512 bytes). The beats come back in order with the first
requested byte at line byte 0. A beat with ``err`` set holds bytes from a
burst answered with an error, or with bytes after such a burst in the same
request. The ring then enters its error state. The commands of that beat are
not staged, the ring's staged commands are dropped, its fetch index follows
its head, and the beats of its other batches in flight are discarded as for a
disabled ring. ``regs_sq_restart`` has one bit per ring and pulses for every
write of ``SQ_CTRL``. It clears the error, and ``sq_regs_error`` shows the
error per ring.

Communicator table
------------------

Register commands (``regs_comm_cmd``) write the staged entry into the shadow
bank or destroy a communicator. ``comm_regs_cmd_done`` pulses when the command
has taken effect, at most 16 cycles after it was accepted. A destroy also
pulses ``comm_all_destroy`` to the sequencer and the matcher.

The sequencer reads an entry with ``seq_comm_rd`` and receives
``comm_seq_rsp`` in request order. ``comm_seq_rsp.valid`` is 0 for an invalid
communicator. ``seq_comm_admit`` then claims the sequence number that the
response showed: it increments the communicator's next sequence number and
counts a live user of the active generation. The sequencer issues no other
read of that communicator between a response and its admit.

``seq_comm_commit`` executes a ring ``COMMIT``, and ``comm_seq_commit_done``
answers it with the result of the first row that matches. A ``COMMIT_WAIT``
changes nothing, and the sequencer defers the command.

.. list-table::
   :header-rows: 1
   :widths: 62 18 20

   * - Condition
     - Result
     - Effect
   * - no shadow entry written since the last commit or destroy
     - ``COMMIT_INVALID``
     - none
   * - communicator invalid, and no creating commit has arrived since its
       destroy
     - ``COMMIT_WAIT``
     - the quiet time of the destroyed incarnation starts again
   * - communicator invalid, and a user of it is still counted or its
       destroyed incarnation has not drained
     - ``COMMIT_WAIT``
     - none
   * - communicator invalid
     - ``COMMIT_OK``
     - the communicator is created with the shadow entry and the new
       generation, its next sequence number is 0, no generation is draining
       and its counters are cleared
   * - new generation not 1 to 127 ahead of the active one
     - ``COMMIT_BUSY``
     - none
   * - an older generation still draining, and the new one not 1 to 127
       ahead of the oldest undrained one
     - ``COMMIT_WAIT``
     - none
   * - otherwise
     - ``COMMIT_OK``
     - the shadow bank becomes active, the generation is the new one and
       the next sequence number is 0

A destroy of a valid communicator leaves the whole incarnation draining.
Every creating commit after it waits, whatever its generation, until no user
of the communicator is counted and ``DRAIN_QUIET`` cycles have passed since
the later of the first such commit's arrival and the last user's release.
A communicator never destroyed since reset is created as soon as no user of
it is counted.

``seq_comm_release`` and ``uxp_comm_user`` count users of a generation down
and up. The sequencer releases a context when it frees it, which for an
aborted context is after its last abort packet, not at its completion.
``comm_uxp_commit_valid`` pulses with ``comm_uxp_commit_comm`` and the new
generation in ``comm_uxp_commit_gen`` in the cycle that an ``OK`` commit
(creation included) answers the sequencer, so the pool can free the entries of
the generations it retired.

A ``uxp_comm_user`` count-up for a generation that is neither the active one
nor ahead of it, or for a communicator that is not valid, is reported back
two cycles after the table takes it, as a ``comm_uxp_retired`` pulse with the
communicator and generation. ``comm_uxp_retired_gone`` is set when the
communicator is not valid. The count-ups wait in a queue, so the report can
come any number of cycles after the pool entry was stored.

The receive parser reads the classification copy with ``rx_comm_rd`` and gets
``comm_rx_rsp`` in the next cycle. This port never stalls.

Scratch
-------

Scratch lines are addressed per context as ``erm_scr_addr_t`` (context,
virtual line). Virtual line ``v`` lies in page ``v / 8`` of the context's page
map. ``seq_scr_alloc`` pops the requested number of pages into page-map
entries 0 up to n-1 of the context and pulses ``scr_seq_alloc_done`` when they
are in place, with the number of pages it mapped in ``scr_seq_alloc_pages``.
``seq_scr_free`` pushes entries 0 up to n-1 back and pulses
``scr_seq_free_done``. Every request gets a done pulse of its own, a request
for 0 pages included, and the pulses of each kind come in request order.
``scr_seq_free_pages`` drops by n when an allocation is accepted and rises
when pages are pushed back. The sequencer never asks for more pages than are
free.

.. list-table:: Page ports of ``erm_scratch``
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``seq_scr_alloc_valid``, ``scr_seq_alloc_ready``
     - in, out
     - ``logic``
     - handshake of an allocation, which the sequencer may withdraw (below)
   * - ``seq_scr_alloc``
     - in
     - ``erm_page_req_t``
     - context and the n pages it reserved
   * - ``scr_seq_alloc_done``
     - out
     - ``logic``
     - the allocation has ended and its pages are in the map
   * - ``scr_seq_alloc_pages``
     - out
     - ``npages_t``
     - pages mapped, entries 0 up to this number less one, valid with the done
       pulse
   * - ``seq_scr_free_valid``, ``scr_seq_free_ready``
     - in, out
     - ``logic``
     - handshake of a free
   * - ``seq_scr_free``
     - in
     - ``erm_page_req_t``
     - context and the pages it holds, which is the count its allocation
       reported
   * - ``scr_seq_free_done``
     - out
     - ``logic``
     - every page of the free is back in the list
   * - ``scr_seq_free_pages``
     - out
     - ``npages_t``
     - pages free for new allocations

An allocation ends early when its context aborts. Scratch reads the
``aborting`` flag of the context's key (``seq_scr_ctx_keys``) through one
register, so a page may still be mapped in the cycle in which the key first
shows the abort, and none is mapped after it. The job ends in the next cycle,
``scr_seq_alloc_done`` pulses in the cycle after that with the pages mapped so
far, and the pages it did not map go back into ``scr_seq_free_pages`` in the
same cycle. For example, a 256-page allocation whose key shows the abort in
the cycle of its 23rd page reports 23 pages, and the context later frees
those 23. An allocation taken in the cycle the key shows the abort maps none.

A waiting allocation request is the one exception to the handshake rule
above: when its context aborts, the sequencer lowers ``seq_scr_alloc_valid``
without a transfer and the context goes on with no pages. The fields never
change while the request is valid, and scratch reads the count only in the
cycle it takes the request.

Read port A serves combine operands ahead of write-back reads; read port B
serves the packet builder. Each read request is a valid/ready transfer, and
its data returns as an event in request order, at least ``SCRATCH_RD_LAT``
cycles later. The combine write port takes combine results and stored receive
beats (``RCV_STORE``) every cycle (``cmb_scr_wr_valid`` has no ready). A read
accepted after a write to the same line was accepted returns the new data.

The match pipeline also names the first operand line of its next pool replay
(``uxp_scr_hint_valid``, ``uxp_scr_hint_addr``, both from flops). It is the
replay that is open, or else the job at the head of the replay queue, and
only a combining replay with a payload is named. Scratch translates the page
of that line into an entry of its own, so the replay's first read on port A
finds it. The hint carries no handshake and reads no data, and a wrong or
stale hint costs only a page-map cycle.

Loads have a write port of their own (``dma_scr_wr_valid``,
``scr_dma_wr_ready``, ``dma_scr_wr``, ``scr_dma_wr_done``).
``scr_dma_wr_ready`` comes from a flop (room in scratch's two-entry load
queue), so it never depends on the other ports in the same cycle. The head of
the queue is translated like a fourth reader of the page map, and it is
written to its bank in a cycle in which the combine write stage does not hold
that bank and no read request on port A or B names it, whether or not the
read is granted. Judging by requests rather than grants keeps the load write
off every read path, and a load line never delays the other three ports.

``scr_dma_wr_done`` pulses in the cycle after a load line's bank write, once
per line and in the order the lines were taken. A read accepted in the cycle
of the pulse or later returns the loaded data, so the DMA engine reports a load
done only after the pulse of its last line. A line that has been taken is
always acknowledged, once, and in order. Each line carries its load's tag
(``dma_scr_wr_inc``). It is written unless it is dead against
``seq_scr_ctx_keys`` while it is the head, in which case it leaves the queue
in that cycle without a bank write or a page map lookup, so a dead load never
waits for a bank. The order of a load line and a combine write to the same
line is not defined (the sequencer never issues both).

One allocation and one free can be open at the same time.
``scr_seq_free_ready`` is low only while the free before it runs or returns
its last page, and ``scr_seq_alloc_ready`` only while the allocation before it
runs, so neither kind waits for the other. A free takes the page-map port
ahead of the readers' misses and prefetches and ahead of the open allocation,
which pauses until the free has read its last entry. An aborted context's
pages therefore go back one a cycle under any read traffic and any
allocation, and only the combine write's lookup, which cannot wait, goes
first. A paused allocation whose context aborts ends as a running one does
(above).

DMA engine
----------

``seq_dma_load`` copies ``bytes`` from host address ``src_addr`` (any
alignment) into scratch lines starting at ``dst_vline``, with the first byte
at line byte 0. Bytes past the end of the last line are unspecified.
``dma_seq_load_done`` pulses when scratch has acknowledged the last line.

``seq_dma_wb`` reads scratch lines from ``src_vline`` and writes ``bytes`` to
host address ``dst_addr`` (any alignment). ``dma_seq_wb_done`` pulses after
every write response has returned.

``tx_dma_rd`` asks for the payload of a host-sourced packet. The DMA engine
reserves reorder-buffer space for the whole payload before its first read and
returns beats in request order on ``dma_tx_beat``, line-aligned, the last one
flagged. The first beat of a payload is offered only once all of its beats are
in the buffer, so the packet builder can send it without a bubble.

Reorder-buffer shares. Loads and payload reads reserve their space in blocks of
8 lines. Command fetch may hold 8 blocks, and loads and payload reads share
the other 120. A grant never takes a class past 120 blocks, and never past 60
while the other class has a request at the head of its intake. A class that
is already past 60 when the other starts to wait gets nothing more until it
is below. A request spans at most 17 blocks, so one fits in every half.

``cmb_dma_hostwr`` carries received payload straight to host memory. Each
beat names the host address of its line byte 0 and the bytes to write
(``keep``). ``dma_uxp_hostwr_done`` pulses for the pair once the beat marked
``last`` and all before it have their write responses. Lines gather into
bursts, and a burst closes at a 4 KiB page end, at the beat marked ``last``,
at the next beat that does not continue it, or after 16 cycles without a
beat, so a payload cut short by a kill still closes its last burst.

``cq_dma_wr`` asks for one completion burst (``erm_cplwr_req_t``): the queue,
the address of its first entry and its beat count less one. Its beats follow
in order on ``cq_dma_beat`` (``erm_cplwr_beat_t``), with strobes for exactly
the burst's entries and ``last`` on the final beat. The completion writer
hands a burst over only with its first beat already buffered and then
offers a beat in every cycle, so the DMA engine passes the beats straight to
the write hub. ``dma_cq_wr_done`` pulses once per burst, in request order,
after its write response, with ``dma_cq_wr_err`` set when that response was
an error.

Aborted contexts. Every context slot has an incarnation tag (``inc_t``,
``INC_W`` = 8 bits), which the sequencer advances at each admission into the
slot and at the abort of its context. The DMA engine takes the context keys on
``seq_dma_ctx_keys`` (the same keys as ``seq_rx_ctx_keys``). Loads,
write-backs, payload reads and host-write beats carry the tag of their
context. A request is dead when the ``aborting`` bit of its slot's key is set
or its tag differs from the slot's current one (``ctx_work_dead`` of
``erm_pkg``), so work of an aborted life stays dead after the context's key
has been cleared.

Each kind of request starts at a fixed point, and a dead request is treated
by whether it has started:

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Request
     - Started at
     - Dead before it started
   * - load
     - its reorder-buffer reservation
     - taken at the port even while the intake is full, or dropped at the
       intake head, with no reservation, burst or scratch write
   * - write-back
     - its acceptance into the plans
     - taken at the port even while the plans are full and dropped
   * - payload read
     - its reorder-buffer reservation
     - queued like a live one, then dropped at the intake head with no
       reservation and returned as a single beat with ``err`` and ``last``
       set, in its place in the order
   * - host-write burst
     - its AW
     - dropped with its lines when the closed burst reaches AW

A dead payload read is not taken while its intake is full, because its beat
must keep its place among the payloads ahead of it. A started read issues no
further AR once its context is aborting, and its remaining bursts pass the R
path as synthetic bursts. Every line of a dead load is dropped where it is:
when the load reader reaches it, in the load path and in scratch's load
queue. Scratch acknowledges a line that it drops as one it has written. A
started write-back issues no further AW once it is dead, and its remaining
bursts retire at once. Its unread lines enter the return buffer without a
scratch read (a read already offered to scratch stays offered), and lines
of a burst without AW leave the buffer with no W beat. A burst granted
before the abort has all its lines read already and sends them. A started
payload read that is dead at its first beat has ``err`` on every beat, and
the packet builder consumes it without sending anything. Bursts already
issued complete, and the W beats of an issued AW are sent in full.

No done event is sent for a request that is dead when its done event is due,
whether it started or not. The decision is taken one cycle ahead of the event,
so an event can still appear in the cycle that the abort or the new tag
becomes visible.

``dma_seq_ctx_busy`` has one bit per context, set while started work of the
context that can still touch its pages is unfinished. The engine counts per
slot the loads it has reserved and not ended, the write-backs and the
host-write bursts. While the slot's context is live, every started request
counts in the busy bit. From the cycle the key shows ``aborting``, the loads
count in ``dma_seq_ctx_dead`` instead, because their lines are dropped from
then on. Write-backs and host-write bursts stay in the busy bit until they
end. A load ends at the acknowledgement of the last line it handed to
scratch, or at its dropped last line. A write-back ends when its last scratch
line has been read or skipped and its last burst has retired, and a
host-write burst when it retires. Each end is counted in the cycle after the
done event it goes with, so the bit falls no earlier than the cycle after the
context's last done event. Payload reads are left out, because they touch no
scratch page. A dead payload read that has started drains its reorder-buffer
lines in its place in the order, at the packet builder's pace.

``dma_seq_ctx_dead`` has one bit per context slot. It is set while the load
intake, the load reader and load path, or the queue of closed host-write
bursts holds work of an aborted life of the slot. Each of these counts its
entries per slot, and the count shows in this bit instead of as queued work
once the slot's key shows ``aborting``.

Host memory errors. Every read ID and every write burst remembers its client,
its context and its address. A read burst in error is noted on the first beat
that carries SLVERR or DECERR, and a write burst on its response. For a
context's load, payload read, write-back or host write, ``dma_seq_abort``
raises an abort with ``ST_HOST_ERROR`` for that context, at most one per
cycle, with no event lost when several contexts fail at once. A failed
load, write-back or host write holds its done event until the context is dead,
and then sends none, so the sequencer never sees it and never posts a send from
a failed load. Each burst in error also gives one ``dma_regs_err`` event with
its address, kind, client and ring or queue. The reorder buffer keeps an
error bit per block. A payload read whose blocks hold an error returns its
first beat with ``err`` set once the context shows as aborting, and the packet
builder, which looks at the first beat before it sends the header, consumes
the payload without sending the packet. ``dma_tx_beat`` carries ``err`` on
every beat of such a payload. The send still pulses ``tx_uxp_send_done``,
possibly ahead of the done of a packet still on the stream.

Read data. Reads go out in bursts of at most 16 lines that do not cross a
2 KiB boundary, so the 32 read IDs cover the 400-cycle latency with half the
reorder buffer, and the other half holds data that returns ahead of older
reads. The AR issuer sends up to 64 lines at once and then 9 lines per 8
cycles on average, a little above the R rate, so few reads fall due together
at the host and the order it picks among them delays the oldest read little.
Each R beat reaches its reorder-buffer line two cycles after it
arrives. When a payload read takes the bank in that cycle, the beat waits in
an eight-line hold queue, and ``m_axi_rready`` falls before that queue can
fill. The queue keeps its lines in a two-port RAM (``erm_ram_1r1w``) and
reads the oldest two ahead into flops, so a waiting beat still goes to the
buffer in the first cycle its bank is free.

Write channel. Completion bursts win the next AW and have write ID 15 and
four of the 16 outstanding writes to themselves, and a write-back or
host-write burst asks for AW only once all of its lines are buffered. A dead
burst leaves its client without an AW turn. A write-back burst to a narrowed
FP8 destination is flagged ``narrow`` in its AW request and is at most eight
lines, and the hub's checker lets its W beats wait on the narrowing unit. The
FP8 load wrapper hands every FP32 line to scratch with the incarnation tag of
its source line, so scratch drops the lines of a dead load as it does for
FP32. The rules for the grant and the
write IDs are given in *Architecture*, Write-back, and the write hub's
checker asserts them.

Host payloads. The first beat of a payload is offered only once all of its
beats are in the reorder buffer, and from then on the DMA engine offers one
beat every cycle until the last, whatever the interleaving of read data on
AXI. The packet builder, once it has sent the header of a host-sourced data
packet, sends its payload beats on consecutive cycles while
``m_axis_tx_tready`` is high, and its checker asserts exactly that. The same
holds for packets from scratch, because the packet builder starts one only
when all of its lines have been read, and the checker asserts it for every
data packet.

FP8 conversion units
--------------------

``erm_fp8_widen`` and ``erm_fp8_narrow`` carry out the conversions of
*Interface specification*, section "FP8 sources". Both use the handshake
above on each side, carry a tag of any type (the ``tag_t`` parameter)
unchanged, and move one FP32 line per cycle while both sides stream. There is
no flush input, because a widened FP8 value is never an FP32 subnormal and
narrowing ignores the flag. A format input other than ``DT_FP8_E4M3`` or
``DT_FP8_E5M2`` is an error that the checkers catch. Their unit tests
(``dv/unit/fp8``) run them alone.

In the AI build the DMA engine places one instance at each client boundary
where host data changes format. Every request names the format of the host
side, and the sequencer sizes it in host bytes, so the read and write machinery
in between does not change. Lines of other formats pass a wrapper unchanged
once its unit is empty, so lines never overtake each other. The HPC build
contains none of these modules.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Wrapper
     - Placed between
     - Operation
   * - ``erm_dma_fp8_load``
     - load path and scratch's load port
     - Widens each realigned source line into up to four FP32 lines at
       consecutive scratch lines. The load path steps its scratch line by
       four per source line. Scratch acknowledges every FP32 line, and the
       wrapper passes on one acknowledgement per source line, at its last
       quarter.
   * - ``erm_dma_fp8_tx``
     - payload path and the packet builder
     - Notes the format and last quarter of each payload request as it is
       taken and widens the returned beats. The unit takes the next source
       beat in the cycle that the last quarter of the previous one leaves, so
       a payload still streams without a bubble.
   * - ``erm_dma_fp8_wb``
     - write-back return buffer and its realigner
     - Narrows four FP32 lines into one destination line and closes the last
       line of a request early. Once the last line of a request is in the
       unit, it takes nothing more until the realigner pops that request's
       plan, because the plan gives the format and the line count. In that
       gap the wrapper may offer the next request's first line with the old
       routing and withdraw it at the pop, so the realigner must take no line
       of a request before it has popped the plan of the one before.
   * - ``erm_dma_fp8_hostwr``
     - combine path and ``erm_dma_hostwr``
     - Narrows received beats for an FP8 destination. The combine path gives
       each beat the address of its destination line and its quarter
       (``dst_dtype``, ``quarter`` in ``erm_hostwr_beat_t``), and the wrapper
       builds the line's byte enables from the FP32 enables, one byte per
       element. The FP32 enables of a beat must cover whole elements from
       element 0 up. A narrowed beat leaves with ``dst_dtype`` set to
       ``DT_FP32`` and ``quarter`` 0, which ``erm_dma_hostwr`` ignores. A
       payload cut short by a kill leaves its line open, so the next beat at
       quarter 0, or the next beat that passes through, first closes that
       line with the bytes it holds and ``last`` clear. The context is dead
       by then and ``erm_dma_hostwr`` drops the line.

The request fields are ``src_dtype`` in ``erm_load_req_t`` and
``erm_txrd_req_t`` and ``dst_dtype`` in ``erm_wb_req_t``. A payload read of a
post-fold send that comes from the destination carries the destination's
format, so an FP32 destination is read back as it is.

.. list-table:: ``erm_fp8_widen``
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``rd_widen_valid``, ``rd_widen_ready``
     - in, out
     - ``logic``
     - handshake of a source line
   * - ``rd_widen_line``
     - in
     - ``line_t``
     - 128 FP8 elements, element i in byte i
   * - ``rd_widen_dtype``
     - in
     - ``dtype_e``
     - format of every element of the line
   * - ``rd_widen_last_quarter``
     - in
     - 2 bits
     - last FP32 line to produce (0 to 3)
   * - ``rd_widen_tag``
     - in
     - ``tag_t``
     - given back with every FP32 line of the source line
   * - ``widen_rd_valid``, ``widen_rd_ready``
     - out, in
     - ``logic``
     - handshake of an FP32 line
   * - ``widen_rd_line``
     - out
     - ``line_t``
     - 32 FP32 elements, from source bytes 32q to 32q + 31
   * - ``widen_rd_quarter``, ``widen_rd_last``
     - out
     - 2 bits, ``logic``
     - q, and whether q is the last quarter asked for
   * - ``widen_rd_tag``
     - out
     - ``tag_t``
     - tag of the source line
   * - ``widen_rd_empty``
     - out
     - ``logic``
     - no source line is in the unit, from flops

The source line waits in a holding register while a multiplexer picks its
quarters in order, and the conversions of a quarter go straight into the
output register. The first FP32 line is offered two cycles after the source
line is taken. The next source line is taken in the cycle in which the last
quarter of the one before goes out, so full lines give an FP32 line every
cycle. A tail of n source bytes asks for quarters 0 to ⌈n / 32⌉ − 1, and the
bytes past the vector in its last quarter are converted like any others.

A source line is in the unit from the cycle after it is taken until its last
quarter leaves the output register. ``widen_rd_empty`` is high when neither
register is valid, which is the same, because a quarter other than the last
one leaves its line in the holding register. The load and payload wrappers
let a line of another format pass only while it is high.

.. list-table:: ``erm_fp8_narrow``
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``wr_narrow_valid``, ``wr_narrow_ready``
     - in, out
     - ``logic``
     - handshake of an FP32 line
   * - ``wr_narrow_line``
     - in
     - ``line_t``
     - 32 FP32 elements
   * - ``wr_narrow_dtype``
     - in
     - ``dtype_e``
     - target format, the same for every FP32 line of one destination line
   * - ``wr_narrow_last``
     - in
     - ``logic``
     - this FP32 line closes its destination line before the fourth
   * - ``wr_narrow_tag``
     - in
     - ``tag_t``
     - tag of the FP32 line
   * - ``narrow_wr_valid``, ``narrow_wr_ready``
     - out, in
     - ``logic``
     - handshake of a destination line
   * - ``narrow_wr_line``
     - out
     - ``line_t``
     - FP8 elements of FP32 line k in bytes 32k to 32k + 31, zero past the
       last FP32 line
   * - ``narrow_wr_keep``
     - out
     - ``keep_t``
     - bytes that hold elements, 32 for each FP32 line
   * - ``narrow_wr_tag``
     - out
     - ``tag_t``
     - tag of the FP32 line that closed the destination line

A destination line closes after its fourth FP32 line, or earlier at one
marked ``wr_narrow_last``. The first stage classifies every element, shifts
its significand into the FP8 precision (one to four places further in the
subnormal range) and keeps the guard and sticky bits. The second stage
rounds to nearest even, lets a carry run into the exponent field, clips
overflow and writes the quarter into an assembly register. A closed line
moves to the output register when that is free, so the output is offered
three cycles after the closing FP32 line is taken and a stream of FP32 lines
is taken every cycle.

In both units the input ready depends on the output ready in the same
cycle. Synthesized alone at 2.5 ns on the slow corner, the widening unit has
6,503 cells with 1,402 registers and the narrowing unit 11,168 cells with
2,564 registers, and both meet the clock by about 320 ps by synthesis's
estimate. The worst path of each starts at the output ready port, which the
constraints give 600 ps, and ends at the enables of the line registers.

Match pipeline, combine path and packets
----------------------------------------

The sequencer hands each pair to ``erm_uxp`` as one ``erm_post_t``: the
receive it expects and the send it owes. Either half may be absent
(``valid`` = 0). The match pipeline is the only place that decides between a
post and an arrival of the same key. Posted receives are indexed by context
and the low five bits of the received chunk number, so the sequencer never
has two pairs in flight whose received chunks share those bits.

A send is released at the stage where its post commits, stamped with the
number of retry packets the match pipeline has decided so far. The packet
builder starts a data packet only when it has sent at least that many retry
packets. Control packets win arbitration at packet boundaries.

Released sends go to ``erm_pkt_tx`` on two paths, one for host-sourced sends
with payload (``src`` = ``SRC_HOST`` and ``bytes`` other than 0) and one for
local sends (scratch payload or none). Each path is a queue in release order
in the match pipeline, 16 host sends and four local sends deep, and feeds
the packet builder's queue of the same kind. A host send that waits for room
in the builder therefore never holds back a local send released after it,
and a post without a host payload waits for local room alone. To keep the
post's fields off the path to ``uxp_seq_post_ready``, the first cycle of a
post at the port asks for room on both paths, and a flop tells from the next
cycle on whether the post has a host payload. So such a post waits at most
one cycle while only host room is missing. Received
retries wait out ``RETRY_HOLDOFF`` in two queues of eight, one per path, so
a host resend that finds no host room never holds back a local resend either. Sends leave in
release order within each path, and a local send may pass a host send whose
payload is not yet in. ``tx_uxp_send_done`` pulses when the last beat of a
send has left.

.. list-table:: Release paths of ``erm_uxp`` to ``erm_pkt_tx``
   :header-rows: 1
   :widths: 32 12 56

   * - Signal
     - Direction
     - Meaning
   * - ``uxp_tx_host_send_valid``, ``_ready``, ``uxp_tx_host_send``
     - out
     - host-sourced send with payload
   * - ``uxp_tx_local_send_valid``, ``_ready``, ``uxp_tx_local_send``
     - out
     - local send, scratch payload or none
   * - ``uxp_tx_local_ahead``
     - out
     - host sends released before the local send and not yet started,
       valid with ``uxp_tx_local_send_valid``
   * - ``tx_uxp_host_start``
     - in
     - the builder took the head of its host queue, to send or to drop
   * - ``uxp_tx_ctx_queued``
     - out
     - one bit per context, a send of it waits on either path
   * - ``uxp_seq_early_room``
     - out
     - the host path has room for ``EARLY_POSTS_IN_FLIGHT`` more host sends

The packet builder starts the older of its two heads when both are ready, by
release order. Each local send counts the host sends released before it that
have not started, in the match pipeline while it waits there and in the
builder after it is handed over, and one comes off the count at every
``tx_uxp_host_start``. Host sends start in release order, so the count is
exact without a release number that could wrap.

``uxp_seq_early_room`` comes from a flop and is high only while the host path
of the match pipeline has room for ``EARLY_POSTS_IN_FLIGHT`` (8) more host
sends, counting those it holds, one that may be in its decide stage and the
host resends waiting out the holdoff. A retry that arrives after the flop
was last updated can still take a place, after its holdoff. The
sequencer picks an early post only while it is high. Other host sends may
still wait at ``seq_uxp_post`` for room on the host path.

An early step-0 send is a post with ``send.early`` set and no receive. It
belongs to no pair: it takes no send-table entry, starts no pair and never
leads to ``uxp_seq_pair_done``. Each chunk slot keeps an early-send bit with
bit 5 of the chunk number. The early post sets it. A later post of the slot
with another bit 5 clears it, because the chunks that share a slot start 32
apart, and so does the trailing recursive-doubling chunk of a
halving-doubling context, which takes a slot after an earlier
halving-doubling chunk. The admission of the context (``seq_uxp_snap_valid``)
and its kill clear every bit of the context.

At admission the sequencer writes a copy of the context (``erm_early_snap_t``:
source address, chunk size, datatype and operation, flush and narrow flags,
own rank, the half it gives up and ``hd_chunks``, the number of its
halving-doubling chunks) into a 64-entry table in the match pipeline. A
retry whose key names header step 1 of chunk j, with j below ``hd_chunks``,
in a slot whose bit is set for j, becomes one resend read again from host
memory, whatever step the chunk has reached. The send table is not read for
it. It is formed from the copy by shifts of the chunk size C:

.. list-table:: Refetch of an early send
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``src_addr``
     - source address + (j × C + C / 2 if the upper half is given up), the
       offset a quarter as large for an FP8 source
   * - ``bytes``
     - C / 2, FP32 bytes for an FP8 collective
   * - ``host_dtype``, ``dtype``
     - the source datatype
   * - ``handle``
     - the handle the retry arrived on
   * - ``comm``, ``gen``, ``seq``, ``inc``
     - the context key, ``step`` 1, ``chunk`` j, ``pair`` the low five bits
       of j
   * - ``resend``, ``early``
     - 1

The refetch waits out ``RETRY_HOLDOFF`` in the holdoff queue like every
resend and is answered only while the context is live and not aborting. It
is not counted as owed by any pair.

The early send and its resends belong to no pair, and nothing waits for
them. At each release the match pipeline marks the context and slot in the
pair tracker, and the tracker takes the next ``tx_uxp_send_done`` of that
context and slot as that send's own, leaving the owed count of any pair in
the slot alone. If a later pair of the slot has a send out at the same time,
either done may come first, and the pair is reported only after both. The
partner retries a copy only after receiving it, so at most one such send per
slot is out at a time. By the causal argument in *Interface specification*
(Early step-0 sends), none is left when a live context completes. The
checker asserts both. A kill clears the marks of its context, because a dead
send reports no done.

No packet of the match pipeline or the packet builder assumes a whole chunk.
Halving-doubling steps carry C / 2 down to C / p' bytes, and the pool, the
receive check against ``payload_bytes``, the replay and the builder all work
from each packet's own length.

Every released send carries its context's incarnation tag. The match
pipeline passes on the tag of the post, which the sequencer fills at issue,
and does not read it from the key at release. The tag advances at the abort,
so a send of the aborted life released after it must keep the old one.

A post is dead when its context's key in ``seq_uxp_ctx_keys`` shows
``aborting`` or a tag other than the post's (``ctx_work_dead``, with
``send.ctx`` and ``send.inc``). The match pipeline takes a dead post from
``seq_uxp_post`` at most one cycle after it first shows there as dead,
whether or not the send queue and the replay queue have room. The cycle goes
to a register between the key read and ``uxp_seq_post_ready``, which keeps
the read off the pool lookup and off the loop through the sequencer's post
queue. A dead post that wins the match pipeline's first stage is dropped in
the second like a post of a killed context. It sets no table bit, claims or
releases no pool entry, starts no pair, raises no ``MISMATCH`` and releases
no send, so a retry can never find it. A post taken in the cycle of its
context's abort still sees the old key and is taken live. It commits a cycle
later, at least two cycles before the kill can arrive, and the kill clears
it like any other post, while its released send carries the old tag and is
dropped by the packet builder. A dead post behind a live post of another
context in the sequencer's four-entry post queue waits for that post, which
delays only the next admission of its slot (see the rules below).

The packet builder takes the context keys (``seq_tx_ctx_keys``, the same as
``seq_rx_ctx_keys``) and finds a send dead when its context is aborting or
its tag is not the current one. A dead send sends nothing and pulses no
``tx_uxp_send_done``. A dead local head is dropped at once, whatever the
host head is doing. The scratch fetcher does not start a dead send, and the
lines it had already read for one are thrown away as they reach the head of
the payload queue, including reads still in flight. Every host send has its
payload read issued, dead or not, so the host queue stays in step with the
DMA engine's payload order, and a dead host head drains its payload without a
packet once no host packet holds the DMA beats. A send counts as started at
its header beat, and one whose header has left is sent to its end.

``tx_uxp_ctx_busy`` has one bit per context. It is set from the cycle after
the header beat until the cycle after ``tx_uxp_send_done``, which pulses in
the cycle after the last beat is accepted on TX. Every scratch line of the
send has been read by then. The bit is the OR of three one-hot terms: the
packet being built, a data beat in the output register and the send whose
done pulses. Two data packets overlap at most, one finishing in the output
register while the next is built.

``tx_seq_ctx_dead`` has one bit per context slot, set while either send queue
holds a send of an aborted life of the slot. Each queue counts its sends per
slot, and the count shows in this bit instead of as queued work once the
slot's key shows ``aborting``. The count covers the send's payload read too,
since a host send leaves its queue only after its payload has drained. The
release paths of the match pipeline count their sends per slot as well and
report them on ``uxp_tx_ctx_queued``, which the packet builder adds to the
bit, because a host send can wait there for a long time while the builder's
host queue is full.

``uxp_seq_pair_done`` pulses when a pair is finished: its receive has been
combined or stored and written (``cmb_uxp_done``) or written to host
(``dma_uxp_hostwr_done``), its send and every resend owed have left, and no
retry for it is open. Only then may the sequencer reuse the pair's source.
A retry is taken for the pair only until its done pulses. One taken in the
cycle the pair would be reported holds the done back until the resend has
left.
The sequencer marks a post with ``seq_uxp_post_early`` when it will answer
the pair's done only with posts, never with a write-back or a free: a fold
pair, a doubling step before the last, and every halving step when p' ≥ 4,
since even the last one is answered only with allgather step 0.
For such a pair the receive counts as done in the cycle its last beat is
taken by the combine path, so the pair is reported done as soon as its sends
have left too, while the result may still be in the ALU. A later receive that
combines onto that result gets it from the combine path (see the rules
below), and a send from scratch of the same context waits in the match
pipeline until the result has been written.

Early step-0 sends reach the match pipeline on ``seq_uxp_post`` like any
post, with ``send.early`` set and no receive. The sequencer offers one only
while ``uxp_seq_early_room`` is set, and it never has more than
``EARLY_POSTS_IN_FLIGHT`` of them between its issue pick and the port, dead
ones included. The match pipeline sets ``uxp_seq_early_room`` while its host
release path has room for that many. Such a send gets no
``uxp_seq_pair_done``. At admission ``seq_uxp_snap_valid`` pulses with the
context's ``erm_early_snap_t`` in ``seq_uxp_snap``, one cycle before the
context's key turns valid.

The receive parser forwards each classified packet as ``erm_rx_beat_t``
beats. The first beat carries the decoded header and no payload. Payload
beats of ``RXC_CTX_DATA`` and ``RXC_UNEXPECTED`` packets follow. Retry, abort
and ``RXC_NACK_ONLY`` packets are the header beat alone.

The match pipeline steers payload to ``erm_combine`` as ``erm_cmb_beat_t``.
An ``announce`` beat without data opens each receive so that operand reads
can start early. For ``RCV_COMBINE`` the combine path reads the own operand
at ``operand_vline + beat``, puts it on the left when ``local_left`` is set,
runs the ALU and writes ``result_vline + beat``. ``RCV_STORE`` writes the
received line unchanged. ``RCV_HOST`` beats go to the DMA engine with
``dst_addr + 128 * beat``. After the last written line of a combine or store,
``cmb_uxp_done`` pulses. A ``drain`` beat pulses ``cmb_uxp_drained`` once every
earlier beat has been written.

``seq_uxp_kill`` starts the abort of a context in the match pipeline. It
leaves the sequencer from a flop, a cycle after its arbiter picks the context,
so that no path runs from the sequencer's kill arbiter into the pair reports of
the match pipeline in one cycle. The match pipeline registers it again before
it acts on it, which keeps the kill off ``uxp_seq_post_ready``. Only the
decide stage compares the arriving kill with its own context, so a post of
the context that reaches that stage in the kill's arrival cycle commits
nothing. From the next cycle its posted receives, send-table entries and
early-send bits are cleared, its beats are discarded, a drain beat follows
its last combine, and ``uxp_seq_killed`` pulses once the drain is back,
``tx_uxp_ctx_busy`` of the context is clear and its pool entries are free.
The drain beat goes between receives, never inside one of another context.
It goes at once when no receive holds or asks for the combine path, and after
four cycles refused it goes ahead of every new receive and pool replay until
no drain is left. The kill does not wait for posts of the context, and a post of the
aborted life that reaches the match pipeline after the kill, or after the
context's completion, is dropped as dead. The kill does not count send-done
pulses, because the packet builder pulses none for dead sends. The match
pipeline takes the busy bit from a flop and reports no kill within four
cycles of its arrival, so a send that the packet builder starts in the cycle
of the kill or the next two is seen. The
holdoff queue pops a resend whose context is being killed, is aborting or has
a new tag as soon as it reaches the head, without waiting out the holdoff,
and the kill does not wait for the queue. Replay jobs of the context that
have not started leave the replay queue at once, one a cycle, and free their
pool entries, and a replay already streaming is cut. Kills take the pool's
second set of comparators ahead of a commit or retired-report check, which
resumes after them. The sequencer frees the context's pages after
``uxp_seq_killed`` once ``dma_seq_ctx_busy`` of the context is clear as well.
The pool entries are found by the context's key in ``seq_uxp_ctx_keys`` (the
same keys as ``seq_rx_ctx_keys``), so a context that never posted loses its
entries too. After an ``OK`` commit the pool compares each entry of a retired
generation with every valid context key, one key a cycle, and frees and counts
(``STALE_DROP``) those that no key matches. Entries that the receive parser
classified before the commit and that reach the pool after it come back as a
``comm_uxp_retired`` report, for any communicator, and the pool checks every
entry of that communicator and generation in the same way. When the report
says the communicator is gone, those entries are freed at once without a
count, as the destroy would have freed them.

The ALU has a fixed latency of ``ALU_STAGES`` cycles and no stall. The tag
travels with the data.

Completion queues and registers
-------------------------------

``erm_cq_writer`` accepts a completion whenever ``cq_seq_ready`` is set for
its queue, which needs a free slot in the ring and room among the 32 entries
that the writer stages for the queue. It writes the waiting entries of one
queue as one burst (see *Architecture*, Write-back) and keeps at most four
bursts out. When ``dma_cq_wr_done`` comes with ``dma_cq_wr_err``, the queue
enters its error state (``cq_regs_error``): its tail stays at the failed
burst's first slot, the entries staged behind it are dropped before the DMA
engine, the bursts already handed over have their done pulses ignored, and
every later completion for the queue is accepted at once and dropped. Each
dropped completion, every entry of the failed burst included, counts once in
``cq_regs_drop_count``, which carries up to two a cycle. Disabling the queue
clears the state, and its bursts not yet handed over leave without a write.

The register file counts ``dma_regs_err`` events in ``HOST_ERR_COUNT`` and
records the first one. ``regs_top_err_irq`` pulses when a ring or a queue
enters its error state and queue 0 has interrupt enable set, and ``erm_top``
ORs it into ``irq[0]``. ``FREE_COUNT`` reads ``scr_seq_free_pages`` and the
pool's ``uxp_regs_free_blocks``, each through one register stage.

Events and counters
-------------------

Each source raises at most one counter event per cycle, and the counter unit
never loses one. ``comm_cnt_clear`` zeroes a communicator's counters when it
is created. The watchdog counts cycles without a progress event for each live
context and raises ``wd_seq_expire`` when the limit is reached.

Rules the units rely on
-----------------------

The following rules come out of the unit designs and bind every client:

* A receive's beats are contiguous on ``uxp_cmb_beat``: the announce, then
  payload beats from 0 in order. A receive ends early only when a drain or the
  next announce follows it.
* A receive of 0 bytes (a barrier) is an announce alone, and
  ``cmb_uxp_done`` pulses for it for every kind except ``RCV_NONE``, including
  ``RCV_HOST``. The DMA engine never sees a 0-byte transfer.
* ``cmb_uxp_drained`` means every earlier scratch write has been accepted and
  every earlier host beat has been handed to the DMA engine.
* The combine path starts its operand reads at the announce. A read of a line
  that an earlier beat in the ALU will write waits until that write, and a
  read taken in the cycle of the write gets the written line instead of the
  old one. So a receive whose operand is the result of an earlier combine may
  be announced as soon as the last beat of that combine has been taken.
* The own operand lines and the result lines of one receive are either the
  same lines (in place) or do not overlap at all.
* ``cmb_uxp_done`` pulses once for every receive of kind ``RCV_COMBINE`` or
  ``RCV_STORE`` whose beat marked ``last`` was taken, in the order of those
  beats.
* A scratch client touches only lines inside its context's allocation, between
  ``scr_seq_alloc_done`` and the free, and below the pages that
  ``scr_seq_alloc_pages`` reported. Page-map entries above that count may
  still hold pages of an earlier life, so nothing may translate them.
* A context slot is offered for admission only while ``dma_seq_ctx_dead``,
  ``tx_seq_ctx_dead`` and the sequencer's own dead counts are all clear for
  it, and no post of its aborted life is between the issue stage and
  ``uxp_seq_post_ready``. Until then its tag stays where the abort put it, so
  a dead entry or post never sees its tag come round again and always finds
  its key aborting. The hold does not count in ``STATUS``, the drain of a
  generation or a commit.
* Scratch drops the head of its load queue when ``ctx_work_dead`` finds it
  dead against ``seq_scr_ctx_keys`` and the line's tag (``dma_scr_wr_inc``),
  and pulses ``scr_dma_wr_done`` for it as for a written line.
* The sequencer takes the first abort request of a context and ignores later
  ones, also after the context's completion, until the slot is admitted
  again. A host memory error of a dead load found after the completion
  therefore changes nothing but ``HOST_ERR_*``.
* ``comm_seq_rsp_valid`` also pulses together with ``comm_seq_commit_done`` and
  carries the state the commit saw, so the sequencer can tell
  ``INVALID_COMM`` from ``BAD_COMMAND`` and report the active generation with
  ``GEN_BUSY``.
* A context key turns valid two cycles before the receive copy shows the new
  next sequence number, so the receive parser reads its keys no earlier than
  its communicator answer.
* Scratch reads take exactly ``SCRATCH_RD_LAT`` = 2 cycles from acceptance to
  the data event on every port. A read and a write of one line accepted in the
  same cycle return the old data, and a read accepted one cycle after the write
  returns the new data.
* Every post fills ``send.ctx``, ``comm``, ``gen``, ``seq``, ``src_rank``
  and ``inc``, even a post without a send, because the match pipeline keys
  its tables and its refusals on them and judges the post dead by
  ``send.ctx`` and ``send.inc``. A post with a receive carries the same
  context and tag in ``recv``.
* Sent chunks in flight in one context have distinct low five bits, as
  received chunks do. A chunk takes its slot only after the chunk 32 below
  it has left.
* Every admission writes the context's copy on ``seq_uxp_snap`` before the
  context's first post, whether or not it sends early, because the write
  also clears the early-send bits of the context's last life.
* An early post carries a send and no receive. The sequencer picks one only
  while ``uxp_seq_early_room`` is high, and at most
  ``EARLY_POSTS_IN_FLIGHT`` posts are between its pick and
  ``uxp_seq_post_ready``.
* Barrier posts on every rank carry the same datatype and operation (the
  sequencer sends 0 for both), or the match pipeline reports ``MISMATCH``.
* A forwarded packet that turns out malformed in mid-payload is closed with an
  empty last beat (``last`` set, no ``keep`` bit). If it was being combined,
  the context is aborted with ``MISMATCH``. The combine path accepts a receive
  cut short in this way or by a kill, followed by the drain beat.
* ``tx_uxp_send_done`` pulses when the last beat of the packet is accepted on
  the transmit stream.
