Interface specification
=======================

The Erromango engine runs a whole allreduce or barrier on behalf of the host.
Software writes one 64-byte command into a submission ring in host memory and
rings that ring's doorbell. The engine fetches the command, binds it to the
active generation of its communicator and to the next sequence number,
exchanges the vector chunk by chunk with the engines of the other ranks over
the NIC's reliable transport, writes the result to the destination buffer and
posts one 16-byte completion. Nothing else is seen by software in between.

This page covers everything observable at the ports and registers of
``erm_top``. A reference model written from it predicts the content of every
packet, every byte written to host memory and every completion. Timing is free
except where a rule below names it.

As an example, take two ranks running a 4 KiB FP32 sum on a communicator with
4 KiB chunks. Each engine reads its source vector, sends it to the other rank
as one data packet (a header beat and 32 payload beats), adds the vector it
receives to its own with rank 0's operand on the left, writes the 4 KiB sum to
its destination and posts a completion with status ``OK``. Both ranks end with
the same bits.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

Every port is synchronous to ``clk``, which runs at 400 MHz in the reference
flow. ``rst_n`` is active low
and asynchronous. Inside, it is released through a two-flop synchronizer, so
the engine leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. What each port shows during and after reset is given under Reset.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - clock of the engine and of all its interfaces
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset
   * - ``irq``
     - out
     - 16
     - bit q pulses high for one cycle per interrupt event of completion
       queue q

Host memory (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``m_axi_awid``
     - out
     - 6
     - write ID
   * - ``m_axi_awaddr``
     - out
     - 64
     - write byte address
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one, 0 to 31
   * - ``m_axi_awsize``
     - out
     - 3
     - always 7 (128 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_wdata``
     - out
     - 1024
     - write data
   * - ``m_axi_wstrb``
     - out
     - 128
     - byte enables, set for exactly the bytes written
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_bid``
     - in
     - 6
     - write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - write response, SLVERR and DECERR are errors (see Host memory errors)
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_arid``
     - out
     - 6
     - read ID
   * - ``m_axi_araddr``
     - out
     - 64
     - read byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - beats minus one, 0 to 31
   * - ``m_axi_arsize``
     - out
     - 3
     - always 7 (128 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_rid``
     - in
     - 6
     - read data ID
   * - ``m_axi_rdata``
     - in
     - 1024
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response, SLVERR and DECERR are errors (see Host memory errors)
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake

The master follows AXI4. A burst never crosses a 4 KiB boundary. At most 32
reads and 16 writes are outstanding, and every outstanding read carries its
own ID, so read data of different bursts may come back in any order and
interleaved. OKAY and EXOKAY are taken as success, and SLVERR and DECERR as
errors, which are handled as described under Host memory errors.

The engine reads only ring slots between head and tail, the source vectors and
the destination vectors of live collectives. A read may cover the whole
128-byte lines that hold those bytes. The engine reads no destination byte
except as part of such a source line or in place. It writes only destination bytes and completion
entries, with ``wstrb`` set for exactly those bytes. Software must leave the
source unchanged and must not touch the destination from the doorbell until
the completion. The destination may equal the source (in place). Any other
overlap of the two gives an unspecified result.

Registers (AXI4-Lite slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``s_axil_awaddr``
     - in
     - 16
     - write byte address, bits 1:0 ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte enables: a write changes only the strobed bytes (unstrobed bytes
       of ``COMM_CMD`` count as 0), and every write has its other side
       effects
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR (see Register map)
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - read byte address, bits 1:0 ignored
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or DECERR (see Register map)
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake

Write address and write data may arrive in either order. The slave serves one
access at a time. When a read and a write are presented in the same cycle,
the write is served first. A write takes effect no later than its response, so
a master that needs a write to act before a read waits for the write
response.

Transport (AXI4-Stream)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``m_axis_tx_tdata``
     - out
     - 1024
     - packet data, byte 0 in bits 7:0
   * - ``m_axis_tx_tkeep``
     - out
     - 128
     - valid bytes of the beat
   * - ``m_axis_tx_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``m_axis_tx_tuser``
     - out
     - 16
     - connection handle, constant over a packet
   * - ``m_axis_tx_tvalid``, ``m_axis_tx_tready``
     - out, in
     - 1
     - transmit handshake
   * - ``s_axis_rx_tdata``
     - in
     - 1024
     - packet data
   * - ``s_axis_rx_tkeep``
     - in
     - 128
     - valid bytes of the beat
   * - ``s_axis_rx_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``s_axis_rx_tuser``
     - in
     - 16
     - connection handle the packet arrived on, constant over a packet
   * - ``s_axis_rx_tvalid``, ``s_axis_rx_tready``
     - in, out
     - 1
     - receive handshake

A packet is a header beat followed by its payload beats (see Packets).
``tvalid`` may be low between beats of one packet in both directions.
Once initialised, ``s_axis_rx_tready`` is low only while a local resource is
busy or full (scratch port, host write queue, control packet queue, or the
counter unit's increment cache, which holds the port while it has fewer than
eight free entries). It never waits for a remote event.
The engine treats handles as opaque numbers. It sends data on the handle that
the communicator entry gives for the partner, and it answers a packet (retry
or abort) on the handle that packet arrived on.

Registers
---------

Register map
~~~~~~~~~~~~

Every register is 32 bits wide. Unused bits read 0 and ignore writes. An
access to an address that is not in the map gets DECERR: a read returns 0 and
a write changes nothing. A write to a read-only register gets SLVERR and
changes nothing. Every other access gets OKAY, including a read of the
write-only ``COMM_CMD``, which returns 0. Earlier versions of this page
answered OKAY to every access, with unmapped reads returning 0.

The mapped addresses are exactly those in the tables below: 0x0000 to 0x0018,
0x0020 to 0x0028, 0x0030 to 0x0060, 0x0080 to 0x0084, 0x0090, 0x00A0 to
0x00B0, and 0x1000 to 0x11FC and 0x2000 to 0x21FC for the rings and queues.
For example, 0x001C, 0x0064, 0x0088, 0x1200 and 0x8000 are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Contents and side effects
   * - 0x0000
     - ``ID``
     - RO
     - 0x45524D01
     - identification
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - bit 0 is 1 in the AI build and 0 in the HPC build
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x00000002
     - engine state (fields below)
   * - 0x000C
     - ``CONTROL``
     - RW
     - 0
     - bit 0 ``QUIESCE`` (see Quiesce)
   * - 0x0010
     - ``WATCHDOG_LIMIT``
     - RW
     - 0x00100000
     - bits 31:0, cycles without progress before a context aborts, 0
       disables
   * - 0x0014
     - ``DRAIN_QUIET``
     - RW
     - 4096
     - bits 31:0, quiet cycles that end a generation drain
   * - 0x0018
     - ``RETRY_HOLDOFF``
     - RW
     - 64
     - bits 15:0, least cycles from a retry's arrival to its resend
   * - 0x0020
     - ``COMM_ID``
     - RW
     - 0
     - bits 9:0, communicator for ``COMM_CMD``
   * - 0x0024
     - ``COMM_CMD``
     - WO
     - none
     - bits 1:0, 1 = ``SHADOW``, 2 = ``DESTROY``, other values do nothing.
       Every write clears ``COMM_STATUS.ERROR``.
   * - 0x0028
     - ``COMM_STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bit 1 ``ERROR``
   * - 0x0030
     - ``STAGE_NRANKS``
     - RW
     - 0
     - bits 12:0, rank count p
   * - 0x0034
     - ``STAGE_RANK``
     - RW
     - 0
     - bits 11:0, own rank
   * - 0x0038
     - ``STAGE_CHUNK``
     - RW
     - 0
     - bits 2:0, chunk code, chunk bytes = 1024 << code
   * - 0x003C
     - ``STAGE_WINDOW``
     - RW
     - 0
     - bits 5:0, window W in chunk buffers
   * - 0x0040
     - ``STAGE_HD_THRESH``
     - RW
     - 0
     - bits 31:0, halving-doubling threshold in bytes
   * - 0x0044
     - ``STAGE_QUOTA``
     - RW
     - 0
     - bits 6:0, pool quota in 1 KiB blocks
   * - 0x0048 + 4j
     - ``STAGE_HANDLE``
     - RW
     - 0
     - j = 0 to 6, handle 2j in bits 15:0 and handle 2j+1 in bits 31:16
       (bits 31:16 of j = 6 are unused)
   * - 0x0080
     - ``CNT_SEL``
     - RW
     - 0
     - communicator in bits 9:0, counter index in bits 19:16
   * - 0x0084
     - ``CNT_DATA``
     - RO
     - none
     - value of the counter selected by ``CNT_SEL``
   * - 0x0090
     - ``FREE_COUNT``
     - RO
     - none
     - free scratch pages (0 to 256) in bits 8:0, free unexpected-pool
       blocks (0 to 64) in bits 22:16
   * - 0x00A0
     - ``HOST_ERR_STATUS``
     - RW
     - 0
     - first host memory error (fields below). Any write clears it and
       ``HOST_ERR_ADDR_LO`` and ``HOST_ERR_ADDR_HI``.
   * - 0x00A4
     - ``HOST_ERR_ADDR_LO``
     - RO
     - 0
     - bits 31:0 of the first error's burst address
   * - 0x00A8
     - ``HOST_ERR_ADDR_HI``
     - RO
     - 0
     - bits 63:32 of the first error's burst address
   * - 0x00AC
     - ``HOST_ERR_COUNT``
     - RO
     - 0
     - AXI bursts answered with an error, 32 bits, wraps
   * - 0x00B0
     - ``CPL_DROP_COUNT``
     - RO
     - 0
     - completions dropped by queues in error state, 32 bits, wraps
   * - 0x1000 + 0x20r
     - ring r registers
     - 
     - 
     - r = 0 to 15 (table below)
   * - 0x2000 + 0x20q
     - queue q registers
     - 
     - 
     - q = 0 to 15 (table below)

``STATUS`` fields:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``INIT_DONE``
     - free-page and pool lists are initialised after reset
   * - 1
     - ``IDLE``
     - no context is live and no context owes abort packets
   * - 2
     - ``QUIESCED``
     - ``CONTROL.QUIESCE`` is set, no context is live and no context owes
       abort packets
   * - 3
     - ``COMM_BUSY``
     - copy of ``COMM_STATUS.BUSY``
   * - 4
     - ``HOST_ERROR``
     - copy of ``HOST_ERR_STATUS.VALID``
   * - 14:8
     - live count
     - number of live contexts, 0 to 64

A context is live from its admission until its completion has been accepted
for writing, including any time it waits for room in its completion queue. An
aborted context may then still owe abort packets (see Abort). It is no longer
live and the live count leaves it out, but ``IDLE`` and ``QUIESCED`` wait for
it.

``FREE_COUNT`` shows the free-page list and the pool's free-block list as they
stand. Once ``INIT_DONE`` is set, no context is live and the pool holds no
entry, it reads 256 pages and 64 blocks (0x00400100), so a test can check that
a destroy or an abort returned every buffer.

``HOST_ERR_STATUS`` fields:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``VALID``
     - an error has been recorded since reset or the last write
   * - 1
     - ``WRITE``
     - 1 for a write response (``bresp``), 0 for a read response (``rresp``)
   * - 2
     - ``DECERR``
     - 1 for DECERR, 0 for SLVERR
   * - 3
     - ``MORE``
     - a later error arrived while ``VALID`` was set
   * - 6:4
     - ``CLIENT``
     - 0 command fetch, 1 load, 2 host-sourced send payload, 3 write-back,
       4 received payload written to host, 5 completion entry. Results
       that a survivor writes from scratch (the kept half of a
       halving-doubling chunk, the whole chunk on a fold survivor, and
       every recursive-doubling chunk) are write-backs, and the half that a
       survivor that is not a fold survivor receives at the last allgather
       step, and every post-fold packet on rank 2i + 1, are received
       payload
   * - 11:8
     - ``INDEX``
     - ring for a command fetch, queue for a completion entry, 0 otherwise

Ring and queue registers, at offsets from the ring or queue base:

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Contents and side effects
   * - 0x00
     - ``SQ_BASE_LO``
     - RW
     - ring base bits 31:0, bits 5:0 read 0 (64-byte aligned)
   * - 0x04
     - ``SQ_BASE_HI``
     - RW
     - ring base bits 63:32
   * - 0x08
     - ``SQ_SIZE``
     - RW
     - bits 4:0, log2 of the entry count, 1 to 16
   * - 0x0C
     - ``SQ_WEIGHT``
     - RW
     - bits 7:0, commands per arbitration round, 0 counts as 1
   * - 0x10
     - ``SQ_CTRL``
     - RW
     - bit 0 enable. Writing 0 sets head and tail to 0. Every write clears
       ``SQ_STATUS.ERROR``.
   * - 0x14
     - ``SQ_TAIL``
     - RW
     - bits 15:0, doorbell. The value is stored modulo the ring size. Ignored
       while the ring is disabled.
   * - 0x18
     - ``SQ_HEAD``
     - RO
     - bits 15:0, slot of the oldest command not yet taken
   * - 0x1C
     - ``SQ_STATUS``
     - RO
     - bit 0 ``ERROR``, a command fetch of the ring failed (see Host memory
       errors)
   * - 0x00
     - ``CQ_BASE_LO``
     - RW
     - queue base bits 31:0, bits 3:0 read 0 (16-byte aligned)
   * - 0x04
     - ``CQ_BASE_HI``
     - RW
     - queue base bits 63:32
   * - 0x08
     - ``CQ_SIZE``
     - RW
     - bits 4:0, log2 of the entry count, 1 to 16
   * - 0x0C
     - ``CQ_MOD``
     - RW
     - moderation count in bits 7:0 (0 counts as 1), timer in cycles in
       bits 31:16 (0 is off)
   * - 0x10
     - ``CQ_CTRL``
     - RW
     - bit 0 enable, bit 1 interrupt enable. Writing enable = 0 sets head and
       tail to 0 and clears ``CQ_STATUS.ERROR``.
   * - 0x14
     - ``CQ_HEAD``
     - RW
     - bits 15:0, doorbell, stored modulo the queue size
   * - 0x18
     - ``CQ_TAIL``
     - RO
     - bits 15:0, slot the next entry goes to
   * - 0x1C
     - ``CQ_STATUS``
     - RO
     - bit 0 ``ERROR``, a completion entry write of the queue failed (see
       Host memory errors)

Every register of a ring or queue resets to 0. Base and size must be written
while the ring or queue is disabled, and a size outside 1 to 16 gives
unspecified behaviour. ``WATCHDOG_LIMIT``, ``DRAIN_QUIET``, ``RETRY_HOLDOFF``
and ``CQ_MOD`` may be changed at any time. A timer that is already running
uses either the old or the new value.

Submission rings and commands
-----------------------------

Rings
~~~~~

Each of the 16 rings holds 2\ :sup:`n` command slots of 64 bytes at its base
(n = 1 to 16). Software writes commands at the tail and then writes the new
tail to ``SQ_TAIL``. The ring is empty when head equals tail, so software
never fills the last slot and at most size − 1 commands are outstanding.
Commands must be in host memory before the doorbell write, and software only
moves the tail forward.

The engine reads commands in batches of up to eight slots (512 bytes) that are
contiguous in the ring, so a batch never wraps. It reads no slot outside head
to tail. A command is taken when it is admitted as a collective, completed at
once, or executed as a commit. ``SQ_HEAD`` then moves past it, and software may
reuse the slot. Commands of one ring are taken in ring order. A ring head that
cannot be taken yet blocks only its own ring.

Across rings, a weighted round robin picks among the rings whose head command
can be taken now. In each round a ring may have up to its weight of commands
taken. Which ring goes first is free, and the model must not depend on the
order between rings.

Writing enable = 0 to a ring that is not empty leaves it unspecified which of
its pending commands are still taken. Every command that is taken runs to its
completion.

Command layout
~~~~~~~~~~~~~~

Multi-byte fields are little-endian. Reserved bytes and unused bits are
ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bytes
     - Field
     - Contents
   * - 0
     - ``opcode``
     - 0 ``NOP``, 1 ``ALLREDUCE``, 2 ``BARRIER``, 3 ``COMMIT``
   * - 1
     - ``dtype_op``
     - datatype in bits 3:0, operation in bits 7:4
   * - 2
     - ``flags``
     - bit 0 flush to zero, bit 1 narrowed destination (FP8 only)
   * - 3
     - ``cq``
     - bits 3:0, completion queue for this command
   * - 4-5
     - ``comm``
     - bits 9:0, communicator
   * - 6
     - ``new_gen``
     - new generation (``COMMIT`` only)
   * - 7
     - reserved
     - 
   * - 8-11
     - ``length``
     - length of the source vector in bytes
   * - 12-15
     - reserved
     - 
   * - 16-23
     - ``src_addr``
     - source vector, any alignment
   * - 24-31
     - ``dst_addr``
     - destination vector, any alignment
   * - 32-39
     - ``user_tag``
     - returned in the completion
   * - 40-63
     - reserved
     - 

``ALLREDUCE`` uses every field except ``new_gen``. Flag bit 1 is read only
for the FP8 datatypes, where it gives the destination the source's format
instead of FP32 (see FP8 sources), and it is ignored for every other datatype.
``BARRIER`` uses ``cq``, ``comm`` and ``user_tag`` and ignores the rest.
``COMMIT`` uses ``cq``, ``comm``, ``new_gen`` and ``user_tag`` (see
Communicators). ``NOP`` completes at once with ``OK``. Any other opcode
completes at once with ``BAD_COMMAND``.

Checks
~~~~~~

An ``ALLREDUCE`` is checked when it reaches admission, in this order, and the
first failing check gives its status:

#. Datatype or operation not in the build: ``UNSUPPORTED``.
#. Length 0, length not a multiple of the element size, more than 65,536
   chunks, or an FP8 source in place (``dst_addr`` equal to ``src_addr``) with
   an FP32 destination: ``BAD_COMMAND``. The chunks are counted with the
   communicator's chunk size, and with 16 KiB on an invalid communicator, so a
   length over 1 GiB always fails here. An FP8 vector is counted in FP32 bytes,
   four for each source byte, so an FP8 length over 256 MiB always fails.
   In place is allowed only where source and destination elements have the
   same size.
#. Communicator invalid: ``INVALID_COMM``.

A ``BARRIER`` gets ``INVALID_COMM`` on an invalid communicator and is
otherwise admitted. A command that fails a check, a ``NOP`` and an unknown
opcode complete at once. They send nothing, take no context and no sequence
number, and report generation 0 and sequence 0.

Element sizes in bytes:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Datatype and operation
     - Element size
   * - FP64, INT64, UINT64
     - 8
   * - FP32, INT32, UINT32
     - 4
   * - FP16, BF16
     - 2
   * - FP8 E4M3, FP8 E5M2
     - 1 in the source, which the length check uses, and in a narrowed
       destination. 4 in an FP32 destination, in scratch and in packets.
   * - INT32 with MINLOC or MAXLOC
     - 8 (value, index)
   * - INT64 with MINLOC or MAXLOC
     - 16 (value, index)

Completion queues
-----------------

Completion layout
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bytes
     - Field
     - Contents
   * - 0-7
     - ``user_tag``
     - copied from the command
   * - 8-9
     - ``seq``
     - sequence number of the collective, 0 for a command that took none
   * - 10
     - ``status``
     - status code (see Statuses)
   * - 11
     - ``gen``
     - generation the collective ran on. For ``COMMIT`` the new generation
       when ``OK``, else the active one (0 on an invalid communicator).
   * - 12-13
     - ``sq_head``
     - ring slot that follows this command (its slot + 1, modulo the size)
   * - 14
     - ``ring``
     - bits 3:0, ring the command came from
   * - 15
     - ``phase``
     - bit 7, phase bit

Unused bits are written as 0.

Queue operation
~~~~~~~~~~~~~~~

Queue q holds 2\ :sup:`n` entries of 16 bytes at its base. The engine writes
entries at ``CQ_TAIL``, and software consumes them and writes its new head to
``CQ_HEAD``. The queue is full when (tail + 1) mod size equals head. A full or
disabled queue holds its completions back without loss, and the completions
of other queues go on. ``CQ_TAIL`` advances past an entry only after the
entry's write response, so an entry is in host memory before ``CQ_TAIL`` or
an interrupt shows it. Entries of one queue are written in tail order.

The entries that wait for one queue leave as one write burst of consecutive
slots. A burst ends at the ring's last slot and before a 4 KiB boundary, and it
holds at most 32 entries. Up to 32 entries wait for one queue, and one more
taken command may wait for a place among them. A 128-byte beat carries up to
eight entries, each at its own 16 bytes of the line in the layout above, and
``wstrb`` covers exactly the entries of the burst, so the first and last beats
of a burst may be partial. ``CQ_TAIL``
advances over every entry of a burst after the burst's write response. For
example, with a queue of 16 entries at a 128-byte aligned base and its tail at
slot 13, five waiting entries go as a burst of one beat for slots 13 to 15
(strobes of bytes 80 to 127 of the second line) and a burst of one beat for
slots 0 and 1, whose entries carry the flipped phase bit.

Completion bursts use write ID 15 and have four of the 16 outstanding writes to
themselves, and data writes take the other twelve, each on an ID of its own. A
completion therefore never waits for a write ID or a place held by a data
write, and a data write never waits for completions. The bursts of every queue
share the one ID, so their responses come back in the order of their AWs.

Where two entries meet on one queue, they are ordered as follows:

* Completions of several contexts for one queue take its slots in the order
  the engine accepts them. Waiting entries go in one burst in slot order, and
  the bursts of a queue are issued in slot order. Queues with waiting entries
  take turns round robin, one burst each.
* A full queue accepts no completion, and the ones that wait for it are held
  without loss, as for one entry. Entries accepted before the queue became
  full are written as usual, since the full test counts every slot taken, and
  the queues behind it go on.
* A burst answered with SLVERR or DECERR fails as a whole (see Host memory
  errors). ``CQ_TAIL`` stays at its first slot, and its entries and every later
  completion of the queue are dropped.

Completions of one ring come in the order the collectives finish, not in
ring order. A collective's completion is written only after every data write
of the collective has its write response and every send of the collective,
resends included, has been read out, so software may reuse both buffers once
it sees the completion.

The phase bit is 1 in every entry written in the first pass after the queue
is enabled, and it flips each time the tail wraps to slot 0. Software finds
new entries by their phase.

Interrupts and moderation
~~~~~~~~~~~~~~~~~~~~~~~~~

Each queue counts the entries written since its last interrupt event. An
event happens when that count reaches the moderation count (0 counts as 1),
or when the moderation timer is non-zero and that many cycles have passed
since the oldest entry not yet signalled was written. An event clears the
count and stops the timer until the next entry. ``irq[q]`` pulses high for one
cycle per event when ``CQ_CTRL`` bit 1 is set. With that bit clear the event
still clears the count but no pulse is given.

The entries of one write burst count one a cycle from the cycle after its
write response, as if they had been written one after another. Entries of a
later burst of the queue count after those of earlier bursts, one a cycle.
``irq[q]`` pulses within six cycles of its event. For example, with a count of
4 and a timer of 1,000, a burst of ten entries gives events after the fourth
and eighth entries, and a third event 1,000 cycles after the ninth.

Statuses
--------

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Produced when
   * - 0x00
     - ``OK``
     - a collective finished, a commit succeeded, or a ``NOP``
   * - 0x01
     - ``UNSUPPORTED``
     - datatype or operation of an ``ALLREDUCE`` not in the build
   * - 0x02
     - ``BAD_COMMAND``
     - unknown opcode, a bad length or an FP8 command in place with an FP32
       destination (see Checks), or a ``COMMIT`` on a valid communicator with
       no shadow written since its last commit
   * - 0x03
     - ``INVALID_COMM``
     - a collective on an invalid communicator, or a ``COMMIT`` on an invalid
       communicator with no shadow written since reset or its last destroy
   * - 0x04
     - ``GEN_BUSY``
     - a ``COMMIT`` whose new generation is not 1 to 127 ahead of the active one
   * - 0x05
     - ``ABORT_DESTROY``
     - the communicator was destroyed while the collective was live
   * - 0x06
     - ``ABORT_WATCHDOG``
     - the context made no progress for ``WATCHDOG_LIMIT`` cycles
   * - 0x07
     - ``PEER_ABORT``
     - an abort packet arrived for the collective, before or after admission
   * - 0x08
     - ``MISMATCH``
     - a data packet for the context had a different datatype, operation,
       destination format or length
   * - 0x09
     - ``HOST_ERROR``
     - a read or write of host memory for the collective was answered with
       SLVERR or DECERR

A context that is aborted keeps the first reason that reached it. Later
reasons are ignored.

Communicators
-------------

Entry
~~~~~

A communicator (0 to 1,023) has an active entry, a shadow entry, a valid bit,
an 8-bit active generation and a 16-bit next sequence number. Every
communicator is invalid after reset, with no generation draining.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Field
     - Legal values
     - Meaning
   * - rank count p
     - 1 to 4,096
     - ranks in the communicator
   * - rank
     - 0 to p − 1
     - own rank
   * - chunk code
     - 0 to 4
     - chunk bytes C = 1024 << code (1 to 16 KiB)
   * - window W
     - 2 to 32, W × C ≤ 256 KiB
     - chunk buffers per collective
   * - threshold
     - any
     - vectors longer than this many bytes may use halving-doubling
   * - quota
     - 0 to 64
     - unexpected pool blocks the communicator may hold
   * - handles 0 to 12
     - any
     - connection handles (see Handle slots)

Software computes the handles. The engine does not check them. The rank
count, chunk code and threshold must be the same in every rank's entry of a
communicator, because each rank picks the algorithm of every chunk from
them and the packet lengths follow from that pick.

Shadow write
~~~~~~~~~~~~

Software writes the staging registers and ``COMM_ID`` and then writes
``SHADOW`` to ``COMM_CMD``. The staged values are captured when that write is
accepted, and later staging writes do not change the command in progress. The
fields are checked against the legal values above. A write that passes
replaces the shadow entry and marks the shadow as written. A write that fails
changes nothing and sets ``COMM_STATUS.ERROR``. Note that the staging registers reset to values that
fail the check.

``COMM_STATUS.BUSY`` is set while a register command (``SHADOW`` or
``DESTROY``) runs, which takes at most 16 cycles. A ``COMM_CMD`` write that
arrives while one is busy is not accepted on the bus until the previous one is
done. A ``COMMIT`` that should use a shadow entry must be posted after the
``SHADOW`` write's response.

Commit
~~~~~~

``COMMIT`` is a ring command, so it executes at admission in ring order.
Every collective posted before it on the ring runs on the old generation, and
every one posted after it runs on the new one, on every rank alike. A commit
needs no context and no pages. Its outcome is decided by the first matching
row:

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Condition
     - Status
     - Effect
   * - communicator invalid, no shadow written since reset or its last
       destroy
     - ``INVALID_COMM``
     - none
   * - communicator invalid after a destroy, shadow written, and its
       destroyed incarnation has not drained (see Creation)
     - none yet
     - the commit waits at its ring head, blocking that ring only, until the
       incarnation has drained, and is then decided again from the first row
   * - communicator invalid, shadow written
     - ``OK``
     - creates the communicator (see Creation)
   * - no shadow written since the last commit
     - ``BAD_COMMAND``
     - none
   * - new generation not 1 to 127 ahead of the active one
     - ``GEN_BUSY``
     - none
   * - an older generation is still draining and the new one is not 1 to
       127 ahead of the oldest undrained generation
     - none yet
     - the commit waits at its ring head, blocking that ring only, until the
       drain ends, and is then decided again from the first row
   * - otherwise
     - ``OK``
     - the shadow entry becomes active, the generation becomes the new one,
       the next sequence number becomes 0 and the shadow is marked unwritten

Every rank gets the same answer from the rows that give a status because they
depend only on what software did. A drain, or the end of a destroyed
incarnation, comes at a different time on each rank, which is why it makes
the commit wait instead of refusing it. A context of a destroyed incarnation
is there until it has posted its completion and sent its abort packets (see
Abort), and a pool entry until it is freed.

On an ``OK`` commit, pool entries of the communicator whose generation is not
the new one or ahead of it, and that no live context will claim, are freed and
each counted once as ``STALE_DROP``. A packet of such a generation that was
classified before the commit and is stored after it is freed and counted in
the same way, on every communicator. Early-abort records of the communicator
are cleared without a count. Collectives already admitted keep the entry they
started with to the end.

Creation
~~~~~~~~

A commit that creates a communicator takes any new generation. The shadow
entry becomes active, the communicator becomes valid, its next sequence
number is 0, its counters are zeroed and no generation is draining. Counter
values of a communicator never created since reset are unspecified.

A destroyed incarnation may still have packets in the transport, of every
generation that its ranks used, and a rank that has not been destroyed yet
goes on sending and resending. Software therefore posts a commit that creates
a communicator again only after the communicator's destroy has finished on
every rank. The creating commit then waits until the destroyed incarnation
has drained here: no context or pool entry of it is left, none of its
contexts owes abort packets, and ``DRAIN_QUIET`` cycles have passed since the
later of the commit's first arrival at its ring head and the end of the last
of those users; that quiet time may be started again as Drain describes.
Every late packet of the old incarnation arrives before the creation and
counts ``INVALID_COMM``, whatever generation the new incarnation takes. Abort
packets may still leave a rank after its destroy has finished (see Destroy),
so ``DRAIN_QUIET`` must cover the time they take as well as the transport's
delivery time.

For example, with ``DRAIN_QUIET`` at 1,000, a communicator whose last context
ends 40 cycles after its destroy, and whose creating commit reaches its ring
head 300 cycles after the destroy, is created no sooner than 1,300 cycles
after the destroy. Had the commit arrived 20 cycles after the destroy, the
creation would come no sooner than 1,040 cycles after it. A communicator that
was never destroyed since reset is created without this wait. A reset forgets
destroyed incarnations, so after a reset software lets the transport drain
before it creates a communicator again.

Generations
~~~~~~~~~~~

Generations are compared in serial arithmetic modulo 256. Generation b is
ahead of a when (b − a) mod 256 is 1 to 127, and behind it otherwise, so
(b − a) mod 256 = 128 counts as behind. Wrap from 255 to 0 is ordinary. For
example, with active generation 250, a commit to 5 is 11 ahead and succeeds,
while a commit to 250 or to 100 gets ``GEN_BUSY``.

Drain
~~~~~

An ``OK`` commit on a valid communicator leaves the previous generation
undrained. An undrained generation may still have packets in the transport,
and a commit that would make such a generation look ahead of the active one
must wait. The drain ends when no context and no pool entry of any generation
older than the active one is live and no such context owes abort packets, and
``DRAIN_QUIET`` cycles have passed since the later of the commit and the end
of the last such user. A quiet time that already runs when a later commit or
the end of the last such user would start one is started again when it ends,
so the drain may end up to ``DRAIN_QUIET`` cycles later. Software must set
``DRAIN_QUIET`` to at least the transport's longest delivery time.

For example, with generation 200 still draining and 250 active, a commit to
80 is 86 ahead of 250 but 136 ahead of 200, so it waits until generation 200
has drained and then succeeds.

Sequence numbers
~~~~~~~~~~~~~~~~

Each admitted collective takes the next sequence number of its communicator,
in admission order, and the next sequence number then increments modulo
65,536. Sequence numbers are compared in serial arithmetic modulo 65,536 (s is
at or after n when (s − n) mod 65,536 is below 32,768).

Posting-order rule
~~~~~~~~~~~~~~~~~~

Software must obey two rules, which the engine does not check:

* Collectives and commits of one communicator are posted on one ring.
* Communicators linked through shared ranks have their collectives posted on
  one ring per rank, in one common order on every rank. Two communicators are
  linked when they share a rank, directly or through a chain of communicators
  that each share at least one rank with the next (X = {A, B}, Y = {B, C} and
  Z = {C, A} are all linked).

A violation can deadlock on scratch space, because two ranks can admit linked
collectives in opposite orders and each hold pages the other needs. Only the
watchdog ends it.

Admission and scratch
---------------------

A collective (``ALLREDUCE`` or ``BARRIER`` that passed its checks) is admitted
when a context is free (64 in all, and a context that owes abort packets is
not free), its communicator is valid and enough
scratch pages (256 pages of 1 KiB) are free for its reservation. At admission
it takes the next sequence number and a copy of the active entry.

A context whose collective was aborted is not admitted into while work of
that collective that never started still waits inside the engine (for example
a load queued behind reads of other collectives, or a send whose payload read
has not drained). Such work touches no scratch page, writes no host memory
and sends no packet, and it leaves as soon as the work ahead of it does. So
when every other context is busy, an admission can wait for it. ``STATUS``,
the drain of a generation and a commit do not count such a context.

With chunk bytes C, vector length L, chunk count n = ⌈L / C⌉ and buffer size b
= ⌈min(C, L) / 1024⌉ pages, the reservation is given below. A collective
counts as halving-doubling here when at least one of its chunks runs
halving-doubling (see Algorithms, Halving-doubling), and n\ :sub:`h` = ⌊L /
C⌋ is the number of such chunks.

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - Case
     - Buffers reserved
     - Buffer size in pages
     - Chunks in flight
   * - ``BARRIER``
     - two buffers of one page
     - 1
     - 1
   * - p = 1
     - min(W, n)
     - b
     - up to W
   * - halving-doubling, a survivor that is not a fold survivor
     - max(min(W, n\ :sub:`h`), t)
     - ⌈C / 2048⌉
     - not specified
   * - halving-doubling, fold survivor (rank 2i, i < r)
     - max(min(W, n\ :sub:`h`), t)
     - ⌈C / 1024⌉
     - not specified
   * - fold and recursive doubling, and rank 2i + 1 of a fold in every case
     - min(W, 2n)
     - b
     - max(1, ⌊W / 2⌋)

A halving-doubling chunk needs one buffer, half a chunk on a survivor that
does not fold and a whole chunk on a fold survivor. t is the number of those
buffers that the trailing chunk's recursive doubling needs: 0 when L is a
multiple of C, 2 on a fold survivor, and on any other survivor 2 when the
trailing chunk has at most C / 2 bytes and 4 otherwise. For example, with p =
8, C = 16 KiB, W = 2 and L = 1 MiB + 9,000 bytes, each rank reserves max(2, 4)
buffers of 8 pages, so the trailing chunk's two 9-page buffers fit.

The reservation in pages is buffers × buffer size, and it never exceeds 256
pages because of the window check. The chunks-in-flight limits change timing, not
results.

Page claim. The ring head that has waited longest for pages places a claim
for its reservation. While a claim stands, no other command is admitted if it
would leave fewer free pages than the claim. Commands that need no pages
(commits, ``NOP`` and commands that complete at once) are never held back by a
claim. The claim is removed when its command is admitted, and the next oldest
waiting head may then place one.

Algorithms
----------

The reference model follows these rules exactly, because they fix the
reduction tree of every element and so the bits of every result.

Notation
~~~~~~~~

p is the rank count, p' the largest power of two not above p and r = p − p'.
``x ⊕ y`` is the operation applied elementwise with x as the left operand.
Vector chunk j holds bytes j × C to min((j + 1) × C, L) − 1. A ``BARRIER``
runs as one chunk of 0 bytes, so its data packets are header beats alone.

Fold and survivors
~~~~~~~~~~~~~~~~~~

For i < r, rank 2i + 1 sends its whole vector to rank 2i, which computes
``own ⊕ received`` (rank 2i on the left). Ranks 2i + 1 (i < r) then wait for
the post-fold. The survivors are ranks 2i (i < r) and every rank ≥ 2r. They
are renumbered densely: survivor index s = rank / 2 for rank < 2r and s =
rank − r otherwise. Survivor s' has original rank 2s' for s' < r and s' + r
otherwise.

Recursive doubling
~~~~~~~~~~~~~~~~~~

At step k (k = 0 to log2(p') − 1) survivor s exchanges its current partial of
the chunk with the survivor s XOR 2\ :sup:`k` and combines the two, with the
operand of the lower rank (equivalently the lower survivor index) on the left.
Every rank applies the same tree, so every rank gets identical bits.

Post-fold
~~~~~~~~~

Rank 2i (i < r) sends each final chunk to rank 2i + 1, which writes it to its
destination unchanged.

Halving-doubling
~~~~~~~~~~~~~~~~

A collective runs halving-doubling chunk by chunk. Chunk j runs
halving-doubling when all of these hold, and fold and recursive doubling
otherwise:

* the command is an ``ALLREDUCE`` and L is greater than the communicator's
  threshold,
* p' ≥ 2 and C ≥ 128 × p', so a chunk splits into p' blocks of whole 128-byte
  lines,
* the chunk is whole, (j + 1) × C ≤ L.

So only a trailing chunk shorter than C runs recursive doubling inside a
halving-doubling collective, and every chunk does when p' is above C / 128.
The choice depends only on the entry, L and j, so every rank makes the same
one. Block i of a chunk (i = 0 to p' − 1) is its bytes i × C / p' to (i + 1)
× C / p' − 1.

Reduce-scatter by recursive halving, step k (k = 0 to log2(p') − 1), uses mask
m = p' >> (k + 1) and partner s XOR m. Survivor s holds a range of blocks of
the chunk, at first all p' of them. It keeps the lower half of its range if (s
AND m) = 0 and the upper half otherwise. It sends the other half to the
partner as one packet and combines the partner's copy of its kept half into
its own, lower rank on the left. After the last step survivor s holds the
reduced block s.

Allgather, step k (k = 0 to log2(p') − 1), uses mask m = 1 << k and partner s
XOR m. Survivor s holds blocks (s AND NOT (m − 1)) to (s OR (m − 1)). It sends
that whole range as one packet and receives the partner's range, which is the
adjacent one, without combining. After the last step it holds every block.

So a halving-doubling chunk crosses 2 log2(p') steps with one packet each way
per step. The payload of halving step k is C / 2\ :sup:`k+1` bytes and that of
allgather step k is C / 2\ :sup:`log2(p')−k` bytes. With p' = 8 and C = 16
KiB the six packets a rank sends for a chunk carry 8, 4, 2, 2, 4 and 8 KiB,
and the header's ``chunk`` field is j in every one of them.

With a fold, rank 2i + 1 sends the whole chunk to rank 2i first and rank 2i
combines it, as in recursive doubling. Rank 2i then runs the halving and
allgather steps of the chunk, and after the last allgather step it sends the
whole final chunk to rank 2i + 1 as one post-fold packet.

Pairs
~~~~~

At each step, the pair of chunk j joins the packet of chunk j that this rank
sends at that step with the one it expects. A send or a receive without a
counterpart at that step forms a pair alone: the fold receive of rank 2i, the
post-fold send of rank 2i, and the halving step-0 receive of a rank whose
step-0 send left early. The one exception is rank 2i + 1 of a fold,
whose fold send of chunk j and post-fold receive of chunk j form one pair.
Early step-0 sends (see Early step-0 sends) are not part of any pair. Pairs
matter for the retry rules below.

Step numbers and handle slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Phase
     - Header step
     - Handle slot used
   * - fold
     - 0
     - 0
   * - recursive doubling step k
     - 1 + k
     - 1 + k
   * - halving step k
     - 1 + k
     - log2(p') − k (partner at distance p' >> (k + 1))
   * - allgather step k
     - 33 + k
     - 1 + k
   * - post-fold
     - 63
     - 0

Handle slot 0 holds the fold partner and slot 1 + k the partner at survivor
distance 2\ :sup:`k`.

p = 1
~~~~~

The result equals the input. The engine copies the source to the destination
through scratch, sends nothing and completes with ``OK``. A ``BARRIER`` with
p = 1 completes with ``OK``.

Example with p = 5
~~~~~~~~~~~~~~~~~~

p' = 4 and r = 1. Rank 1 folds into rank 0. The survivors are rank 0 (s = 0),
rank 2 (s = 1), rank 3 (s = 2) and rank 4 (s = 3). For one chunk with inputs
a0 to a4:

.. list-table::
   :header-rows: 1
   :widths: 16 10 30 44

   * - Phase
     - Step
     - Packets (handle slot)
     - Results
   * - fold
     - 0
     - 1 → 0: a1 (slot 0)
     - rank 0: f = a0 ⊕ a1
   * - doubling k = 0
     - 1
     - 0 → 2: f, 2 → 0: a2, 3 → 4: a3, 4 → 3: a4 (slot 1)
     - ranks 0 and 2: t = f ⊕ a2, ranks 3 and 4: u = a3 ⊕ a4
   * - doubling k = 1
     - 2
     - 0 → 3: t, 3 → 0: u, 2 → 4: t, 4 → 2: u (slot 2)
     - ranks 0, 2, 3 and 4: t ⊕ u
   * - post-fold
     - 63
     - 0 → 1: t ⊕ u (slot 0)
     - rank 1 writes t ⊕ u

Every rank ends with ((a0 ⊕ a1) ⊕ a2) ⊕ (a3 ⊕ a4). Slots 0, 1 and 2 of the
handles point to these ranks:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Rank
     - Slot 0
     - Slot 1
     - Slot 2
   * - 0
     - 1
     - 2
     - 3
   * - 1
     - 0
     - unused
     - unused
   * - 2
     - unused
     - 0
     - 4
   * - 3
     - unused
     - 4
     - 0
   * - 4
     - unused
     - 3
     - 2

Per chunk, rank 0 has four pairs: the fold receive alone, (send f, receive
a2), (send t, receive u) and the post-fold send alone. Rank 1 has one pair
(send a1, receive the result).

Example of halving-doubling with p' = 4
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four ranks, no fold, a vector above the threshold, and C at least 512 bytes,
so each whole chunk splits into four blocks. The survivor index equals the
rank, and ar[i] is block i of rank r's chunk. Every arrow is one packet of the
same chunk.

.. list-table::
   :header-rows: 1
   :widths: 16 8 38 38

   * - Phase
     - Step
     - Packets
     - Results
   * - halving k = 0, m = 2
     - 1
     - 0 → 2: blocks 2, 3. 2 → 0: blocks 0, 1. 1 → 3: blocks 2, 3.
       3 → 1: blocks 0, 1.
     - rank 0 keeps {0, 1}: a0[i] ⊕ a2[i]. Rank 2 keeps {2, 3}: a0[i] ⊕
       a2[i]. Rank 1 keeps {0, 1} and rank 3 keeps {2, 3}: a1[i] ⊕ a3[i].
   * - halving k = 1, m = 1
     - 2
     - 0 → 1: block 1. 1 → 0: block 0. 2 → 3: block 3. 3 → 2: block 2.
     - rank i holds block i = (a0[i] ⊕ a2[i]) ⊕ (a1[i] ⊕ a3[i])
   * - allgather k = 0, m = 1
     - 33
     - 0 ↔ 1 and 2 ↔ 3, one block each way
     - ranks 0 and 1 hold {0, 1}, ranks 2 and 3 hold {2, 3}
   * - allgather k = 1, m = 2
     - 34
     - 0 ↔ 2 and 1 ↔ 3, two blocks each way
     - every rank holds all four blocks

Note that the tree differs from recursive doubling, which would give (a0[i] ⊕
a1[i]) ⊕ (a2[i] ⊕ a3[i]). With C = 4 KiB and L = 10 KiB, chunks 0 and 1 run
the steps above with 1 KiB blocks, and chunk 2, which holds 2 KiB, runs
recursive doubling. Each rank reserves max(min(W, 2), 2) buffers of 2 pages.

Datatypes and arithmetic
------------------------

Support
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Build
     - Datatypes
     - Operations
     - Not supported
   * - HPC
     - FP64, FP32, INT32, UINT32, INT64, UINT64
     - SUM, MIN, MAX for all. BAND, BOR, BXOR, LAND, LOR, LXOR for integers.
       MINLOC, MAXLOC for INT32 and INT64.
     - FP16, BF16, FP8 E4M3, FP8 E5M2
   * - AI
     - FP32, FP16, BF16, and FP8 E4M3 and FP8 E5M2 as sources
     - SUM, MIN, MAX
     - every 64-bit and integer type, every integer operation

Codes: datatypes FP64 0, FP32 1, FP16 2, BF16 3, INT32 4, UINT32 5, INT64 6,
UINT64 7, FP8 E4M3 8, FP8 E5M2 9. Operations SUM 0, MIN 1, MAX 2, BAND 3, BOR 4, BXOR 5, LAND 6,
LOR 7, LXOR 8, MINLOC 9, MAXLOC 10. Any other combination or code is
``UNSUPPORTED``. Elements are little-endian in host memory and in packets.

Floating point
~~~~~~~~~~~~~~

FP64, FP32 and FP16 are the IEEE 754 binary formats and BF16 has 8 exponent
and 7 fraction bits. SUM is IEEE 754 addition in the operand format with
round to nearest, ties to even, and overflow to infinity. FP16 and BF16 add in
their own format with one rounding per add. No exception flags are kept.

* NaN. If the left operand is a NaN the result is the left operand with its
  quiet bit (the top fraction bit) set. Otherwise, if the right operand is a
  NaN, the result is the right operand with its quiet bit set.
* Infinity plus infinity of the other sign gives the canonical quiet NaN
  (FP64 0x7FF8000000000000, FP32 0x7FC00000, FP16 0x7E00, BF16 0x7FC0).
* Zero sums. (+0) + (+0) = +0, (−0) + (−0) = −0, and x + (−x) = +0.
* MIN and MAX propagate NaNs by the same rule as SUM. min(−0, +0) = −0 and
  max(−0, +0) = +0 in either order. Otherwise equal values return the left
  operand.
* Flush to zero (command flag bit 0). Subnormal inputs are replaced by zero
  of the same sign before the operation, and a subnormal result is replaced
  by zero of the same sign after rounding. Without the flag subnormals are
  exact. The flag has no effect on NaNs and integers.

Software must use the same flush setting on every rank to get identical
results. The engine combines with its own command's setting.

FP8 sources
~~~~~~~~~~~

In the AI build a vector can be given in one of two 8-bit formats and still
be reduced in FP32. Each rank widens its own source elements to FP32 as they
enter the engine, on loads and on every send read from the source (fold
sends, halving step-0 sends and their resends). From then on the collective
is an FP32 collective: scratch, packet payloads and every combine hold FP32,
and SUM, MIN and MAX follow the FP32 rules above, with the same operand order,
rounding and flush to zero. The destination is FP32, or, with command flag
bit 1, the source's format, into which the final FP32 result is narrowed.

For example, two ranks sum the E4M3 vectors {1.0, 448} and {1.0, 448} with a
narrowed destination. The wire carries the FP32 values 1.0 and 448, both
ranks compute 2.0 and 896 in FP32, and both write {0x40, 0x7E}, because 896
saturates to 448. With an FP32 destination they write 0x40000000 and
0x44600000.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - 
     - E4M3 (code 8)
     - E5M2 (code 9)
   * - Bits
     - sign, 4 exponent, 3 fraction
     - sign, 5 exponent, 2 fraction
   * - Exponent bias
     - 7
     - 15
   * - Largest finite value
     - 448 (0x7E)
     - 57,344 (0x7B)
   * - Smallest normal
     - 2\ :sup:`−6` (0x08)
     - 2\ :sup:`−14` (0x04)
   * - Smallest subnormal
     - 2\ :sup:`−9` (0x01)
     - 2\ :sup:`−16` (0x01)
   * - Infinities
     - none
     - 0x7C and 0xFC
   * - NaNs
     - 0x7F and 0xFF only
     - exponent 31 with a non-zero fraction (0x7D to 0x7F, 0xFD to 0xFF)

E4M3 is the OCP 8-bit format that uses exponent 15 for normal numbers and
keeps only S.1111.111 for NaN. E5M2 follows IEEE 754 in the way it encodes
infinities and NaNs.

Lengths. ``length`` counts source bytes, which for FP8 is the element count.
On the wire the vector has 4 × ``length`` bytes. L in Algorithms and the
halving-doubling threshold count these FP32 bytes, and so do the chunks of C
bytes, the scratch pages they take and the buffers of the window. Chunk j is
therefore source bytes j × C / 4 to min((j + 1) × C, L) / 4 − 1. A chunk's
source read is a quarter of its wire bytes, and so is its destination write
when the destination is narrowed. Source and destination may start at any
byte and a chunk may cross 4 KiB boundaries in both, as for every datatype.
A 1,000-byte E4M3 vector on a communicator with 1 KiB chunks is 4,000 wire
bytes in four chunks: three of 1,024 bytes (256 source bytes each) and a last
one of 928 bytes, which holds source bytes 768 to 999.

Widening is exact:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - FP8 input
     - FP32 result
   * - ±0
     - ±0
   * - normal or subnormal
     - the same value, which is always an FP32 normal. For example E4M3
       0x01 (2\ :sup:`−9`) gives 0x3B000000 and E5M2 0x03 gives 0x38400000.
   * - E5M2 ±infinity
     - ±infinity (0x7F800000, 0xFF800000)
   * - NaN
     - 0x7FC00000 with the FP8 sign bit (0xFFC00000 when it is set). The
       fraction of an E5M2 NaN is not kept.

Narrowing rounds the FP32 value x to nearest, ties to even, with the FP8
format's own precision, so in the subnormal range fewer bits are kept (at
most 3 fraction bits for E4M3 and 2 for E5M2 at the smallest exponent). A
result of zero keeps the sign of x.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - FP32 input
     - E4M3 result
     - E5M2 result
   * - NaN
     - 0x7F with the sign of x
     - 0x7E with the sign of x
   * - ±infinity
     - 0x7F with the sign of x (NaN)
     - ±infinity (0x7C, 0xFC)
   * - finite, \|x\| > 464 (E4M3) or \|x\| ≥ 61,440 (E5M2)
     - ±448 (0x7E, 0xFE), saturated
     - ±infinity
   * - \|x\| ≤ 2\ :sup:`−10` (E4M3) or 2\ :sup:`−17` (E5M2), FP32
       subnormals included
     - ±0
     - ±0
   * - anything else
     - rounded to nearest even
     - rounded to nearest even

The bounds are where rounding to nearest even decides. For E4M3, 464 lies
halfway between 448 and the next step (480), and the tie goes to 448, whose
fraction is even. For E5M2, 61,440 lies halfway between 57,344 and 65,536,
and the tie goes up to infinity, because 57,344 has an odd fraction.
Likewise half the smallest subnormal goes to zero. Some ties in between: E4M3
narrows 400 to 384 (0x7C) and 432 to 448 (0x7E), and E5M2 narrows 1.125 to
1.0 (0x3C) and 1.375 to 1.5 (0x3E).

The OCP 8-bit Floating Point Specification (OFP8) allows a saturating and a
non-saturating conversion. We saturate finite E4M3 overflow, so a large sum
keeps its sign and stays usable, whereas ml-dtypes (``float8_e4m3fn``) gives
NaN for a finite \|x\| above 464. This is the only place where our
conversions differ from the ``float8_e4m3fn`` and ``float8_e5m2`` conversions
of ml-dtypes. An infinity still narrows to NaN in E4M3, as in ml-dtypes. It
cannot arise in an E4M3 collective anyway, because 4,096 inputs of at most
448 cannot overflow FP32.

Flush to zero acts only on the FP32 combines. A widened FP8 value is never
an FP32 subnormal, so the flag never flushes a widened input, and narrowing
ignores the flag, so FP8 subnormal results are written as they are. MIN and
MAX of FP8 inputs therefore give one of the inputs back exactly, except that
a NaN comes out in the form above.

With p = 1 the destination is the widened source, or the source narrowed
back, which is the source itself except that E5M2 NaNs become 0x7E or 0xFE.

Post-fold packets. Every post-fold packet, of recursive doubling and of
halving-doubling alike, is sent from the fold survivor's scratch and carries
the FP32 result x, and the fold partner narrows it to narrow(x) itself. So
every rank writes the same destination bits.

Integers
~~~~~~~~

SUM wraps in two's complement. MIN and MAX compare signed for INT types and
unsigned for UINT types. BAND, BOR and BXOR are bitwise. LAND, LOR and LXOR
give 1 when the relation holds between (a ≠ 0) and (b ≠ 0) and 0 otherwise,
in the element width.

MINLOC and MAXLOC work on (value, index) pairs. The value is the low half of
the element (lower address) and the index the high half, both signed. An
INT32 pair is 8 bytes and an INT64 pair 16 bytes. The result is the pair with
the smaller value (MINLOC) or the larger value (MAXLOC). When the values are
equal it is the pair with the smaller index.

Packets
-------

Header beat
~~~~~~~~~~~

Every packet starts with one 128-byte header beat. Multi-byte fields are
little-endian, byte 0 is in ``tdata[7:0]``, and the header beat's ``tkeep`` is
all ones.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bytes
     - Field
     - Contents
   * - 0
     - ``type``
     - 1 data, 2 retry, 3 abort
   * - 1
     - ``flags``
     - bit 0 resend, bit 1 flush to zero of the collective, bit 2 narrowed
       destination of an FP8 collective
   * - 2-3
     - ``comm``
     - bits 9:0, communicator
   * - 4
     - ``gen``
     - generation of the collective
   * - 5
     - ``step``
     - bits 5:0, header step (see Step numbers and handle slots)
   * - 6-7
     - ``seq``
     - sequence number of the collective
   * - 8-9
     - ``chunk``
     - chunk number in the vector
   * - 10
     - ``dtype_op``
     - datatype in bits 3:0, operation in bits 7:4
   * - 11
     - ``reason``
     - abort packets, status of the abort
   * - 12-13
     - ``src_rank``
     - bits 11:0, sender's rank
   * - 14-17
     - ``payload_bytes``
     - payload bytes after the header beat
   * - 18-127
     - 
     - sent as 0, ignored on receive

Unused bits are sent as 0 and ignored on receive.

Packet types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Contents
   * - data
     - One step's range of one chunk. ``comm``, ``gen``, ``seq``,
       ``dtype_op`` and the flush flag are the collective's, ``step`` and
       ``chunk`` name the step and the chunk, ``src_rank`` is the sender's
       rank, ``reason`` is 0 and ``payload_bytes`` is the length of the
       range: the whole chunk for fold, recursive doubling and post-fold, and
       the step's blocks for halving-doubling (see Algorithms). An FP8 collective sends its
       source code (8 or 9) in ``dtype_op`` and sets flag bit 2 when its
       destination is narrowed. Its payload is FP32 and ``payload_bytes``
       counts FP32 bytes. Other datatypes send flag bit 2 clear. A barrier
       sends ``dtype_op`` 0, flag bits 1 and 2 clear and ``payload_bytes``
       0. The
       payload is the range's bytes in ascending order from line byte 0 of
       the first payload beat. Resent packets have flag bit 0 set and carry the same
       payload.
   * - retry
     - Copies ``comm``, ``gen``, ``seq``, ``step``, ``chunk`` and
       ``dtype_op`` of the refused data packet. ``src_rank`` is the refusing
       engine's rank in the communicator's active entry (0 if the
       communicator is invalid). Flags, reason and payload are 0.
   * - abort
     - ``comm``, ``gen`` and ``seq`` of the aborted collective and
       ``reason`` the abort status. ``src_rank`` is the context's own rank.
       An abort that answers data of a finished collective has reason
       ``PEER_ABORT`` and ``src_rank`` 0. Other fields and payload are 0.

A packet has ⌈``payload_bytes`` / 128⌉ payload beats and ``tlast`` on its final beat.
Every payload beat but the last has ``tkeep`` all ones. The last has exactly
the low (``payload_bytes`` mod 128) bits set, or all 128 when that is 0. Bytes
outside ``tkeep`` are unspecified. A packet with no payload is its header beat
alone, with ``tlast`` set.

Receive classification
----------------------

Malformed packets
~~~~~~~~~~~~~~~~~

A packet is malformed, dropped and counted (``MALFORMED``) when its type is
unknown, its header beat's ``tkeep`` is not all ones, ``tlast`` or ``tkeep``
does not agree with ``payload_bytes``, ``payload_bytes`` is over 16 KiB, or a
retry or abort has a non-zero ``payload_bytes``. A fault seen on the header
beat drops the packet with no other effect. A fault seen only on a later beat
(``tlast`` early or missing, a wrong payload ``tkeep``) drops the rest of the
packet up to ``tlast``. If earlier beats already went to a live context, that
context aborts with ``MISMATCH``. If they were going into the pool, the entry
is freed, and the collective that would have claimed it ends by the watchdog.
Such a packet still counts in ``POOL_ADMIT``.

Classification
~~~~~~~~~~~~~~

Every other packet is classified by its header. The first matching row
decides. "Live context" means an admitted collective of the same ``comm``,
``gen`` and ``seq`` that has not yet posted its completion. "Next" is the
communicator's next sequence number. A packet whose context posts its
completion while the packet is on its way in takes one row or the other (see
Where requests meet), and every packet takes exactly one row.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Type
     - Condition
     - Outcome
   * - data
     - live context that is aborting
     - discarded, not counted
   * - data
     - live context
     - delivered to the context (see Unexpected data, retries and resends)
   * - retry
     - live context
     - ``RETRY_RCVD`` counted. The context resends the named send once if it
       is not aborting and the ``step`` and ``chunk`` name a send that it still
       holds (see Source hold) or one of its early step-0 sends.
   * - abort
     - live context
     - the context aborts with ``PEER_ABORT`` (ignored if already aborting,
       or if it has finished its last pair and host write)
   * - any
     - communicator invalid
     - dropped, ``INVALID_COMM`` counted. A data packet is answered with a
       retry, because the peer may simply not have created the communicator
       yet.
   * - data
     - active generation, ``seq`` at or after next
     - unexpected
   * - data
     - generation 1 to 127 ahead of the active one
     - unexpected
   * - data
     - active generation, ``seq`` before next
     - dropped, ``SEQ_DROP`` counted and answered with an abort packet,
       because the collective has finished or aborted here
   * - data
     - any other generation
     - dropped, ``STALE_DROP`` counted
   * - retry
     - no live context
     - dropped, ``STALE_DROP`` counted
   * - abort
     - active generation, ``seq`` at or after next
     - recorded in the early-abort table (see Abort, destroy and watchdog)
   * - abort
     - otherwise
     - dropped, ``STALE_DROP`` counted

Retry and abort packets are never answered. ``src_rank`` and the arriving
handle are not checked against the schedule.

Unexpected data, retries and resends
------------------------------------

Delivery to a context
~~~~~~~~~~~~~~~~~~~~~

A data packet for a live context is matched to the context's pairs by
``step`` and ``chunk``:

* If the receive of that pair is posted, the payload is combined with the
  context's partial, or, at an allgather step, stored in scratch, except at
  the last allgather step of a survivor that is not a fold survivor, where it
  is written straight to the destination. Rank 2i + 1 of a fold writes its
  post-fold packets straight to the destination.
* If that pair was already received, the packet is dropped and counted
  (``DUPLICATE``). It is never combined.
* If its datatype, operation or ``payload_bytes`` differs from what the
  context expects for that step and chunk, or, for an FP8 collective, flag bit
  2 differs from the context's own destination format, the context aborts
  with ``MISMATCH``.
* Otherwise the pair is not posted yet and the packet is unexpected.

Unexpected data
~~~~~~~~~~~~~~~

An unexpected packet needs ⌈``payload_bytes`` / 1024⌉ blocks of the 64 KiB
pool, and at least one. It is stored when the pool has that many free blocks
(64 in all) and the communicator's entries of every generation, with this one,
stay within its quota. A stored packet is counted (``POOL_ADMIT``) and waits
until its context posts the pair, which then takes it from the pool exactly as
if it had just arrived, including the ``DUPLICATE`` and ``MISMATCH`` checks.
A second unexpected packet with the same key as a stored one is dropped and
counted (``DUPLICATE``).

Otherwise the payload is dropped and counted (``POOL_FULL``, and
``RETRY_SENT`` for the communicator), and a retry goes back on the arriving
handle. Quota 0 means every unexpected packet of the communicator is
refused.

Pool entries are freed when they are taken by a post, when their context
ends, when their communicator is destroyed, and on an ``OK`` commit as
described under Commit.

Resends
~~~~~~~

A retry for a live context that is not aborting makes it send the named data
packet once more, with flag bit 0 set, no earlier than ``RETRY_HOLDOFF``
cycles after the retry's header beat was accepted. Each retry gets exactly one
resend. Resends do not count as watchdog progress.

Orderings
~~~~~~~~~

The retry protocol is sound because of two orderings that the engine keeps.

First, every arrival and every post of the same pair is decided in one place,
and an arrival and a post in neighbouring cycles see each other in both
orders. So each data packet of a live or future collective is handled exactly
once: combined or written directly, stored and taken by the post, or refused
and later resent. Which of these happens depends on timing, and the result is
the same.

Second, the stamp rule. A retry that the engine sends for the partner's data
of pair i leaves on TX before the engine's own data packet of pair i. A retry
can only be decided while pair i is not yet posted, and the data of pair i is
released only when pair i is posted, so this holds for every pair. Because the
transport keeps order on a connection, the partner sees our retry before our
data of the same pair. Early step-0 sends do not rely on this rule (see Early
step-0 sends), so for them the partner's retry may follow its data. The rule
covers retries for live and future collectives. A retry for an invalid
communicator may follow our data of the same pair.

Source hold
~~~~~~~~~~~

The engine keeps the source of every send until two things are true. The send
and every resend it owes have been read out, and the partner's chunk of the
same pair has arrived, with every retry that came before it answered. By the
stamp rule no retry for that send can come later, so the engine can answer
every retry for a live context's send with the same payload. Rank 2i + 1 of a
fold keeps its fold send in the same pair as its post-fold receive for this
reason. Its source is host memory, which it reads again for each resend.

Early step-0 sends
~~~~~~~~~~~~~~~~~~

In a halving-doubling chunk whose halving step-0 ranks are both survivors
that do not fold, each of the two sends the half it gives up straight from
host memory as soon as the chunk starts, before its own receive of the step
is posted and before the half it keeps is loaded. Where either rank of the
step is a fold survivor, the step-0 send leaves with its pair, after the
loads, as at every other step. A rank that is not a fold survivor then reads
the half it gives up from host memory, and a fold survivor sends it from its
scratch copy of the folded chunk.

An early send may reach its partner before the partner has posted, so it is
more often refused. A retry for an early send is answered with one resend read
again from host memory whenever the context is live and not aborting, whatever
step the chunk has reached. The retry can arrive after the partner's step-0
data and after the chunk's later steps have been posted, and it is still
answered. The resend leaves on the handle the retry arrived on, which the
transport requirement makes the connection of halving step 0, carries the flush and narrowed-destination flags of the collective with flag
bit 0 set, and reads exactly the bytes of the early send. A retry that names
halving step 0 of a chunk that this collective sent early is the only one
answered this way. A retry that names any other chunk or step gets a resend
only if it names a send that the context still holds, as for every retry.
This does not rely on the stamp rule or on the order of
connections, because it is causal. Every retry for the send reaches us before
we send the copy that the partner accepts. That acceptance comes before the
partner's last allgather packet of the chunk, and our last write of the chunk
to the destination and our completion come after that packet. So a resend
never reads a source line that our destination write has replaced, which
matters for an in-place command, whose last allgather step writes exactly the
source lines that the early send reads.

Abort, destroy and watchdog
---------------------------

Abort
~~~~~

A context aborts for one of five reasons: ``ABORT_DESTROY``,
``ABORT_WATCHDOG``, ``PEER_ABORT``, ``MISMATCH`` or ``HOST_ERROR``. From the abort on it sends
no new data packet, but a packet already started is sent to its end and issued
AXI bursts complete. Loads, write-backs and payload reads of the context that
have not gone out on AXI yet are dropped and never issued, so the destination
of an aborted collective holds unspecified bytes. Data packets steered to it
are discarded. It frees its pages once its last combine has drained and frees
its pool entries. It then posts a completion with its reason, its sequence
number and its generation. The completion does not wait for reads already
issued, whose data is discarded. A context that has finished its last pair and
its last host write no longer aborts, whatever the reason, and completes with
``OK``.

It also sends one abort packet to each distinct partner of its schedule (the
handles its schedule uses), at most 12. The completion does not wait for
them, so they may leave before or after it, and after data packets of our
later collectives on the same connection. Until the last one has left, the
context owes abort packets. It is not live, but it is not free for a new
admission either, it still counts in the drain of its generation, and a
commit that creates its communicator again waits for it.

Destroy
~~~~~~~

``DESTROY`` on a communicator aborts every context of it, of every
generation, with ``ABORT_DESTROY``. A context that has finished its last pair
and host write completes with ``OK``. It frees the communicator's pool entries,
clears its early-abort records and the drain of its generations, marks the
shadow unwritten and makes the communicator invalid. A commit that creates
it again waits for the destroyed incarnation to drain (see Creation). Its counters keep their values until it is
created again, except that the completions of the collectives it aborts
still count in ``ABORT`` (or ``COMPLETION``) as their entries are written,
up to the destroy's finish below. A destroy of an invalid communicator does nothing more than
take its register-command time.

A destroy has finished when the W beat of its last abort entry has been
accepted, and by then every page and pool block of the communicator is free
again. It finishes within 512 cycles after the destroy command or, if later,
after the last AXI response of the bursts issued for its contexts. The bound holds
whatever other communicators have queued in the engine. A data packet that
had started on TX before the abort is sent to its end first, which adds at
most 129 cycles. The abort completions may wait longer for room in their
completion queues. The bound does not depend on the number of abort packets,
which may still be leaving after it.

The bound assumes that the transport and the host take what the engine offers
without delay, from the destroy command until the destroy has finished:

* ``m_axis_tx_tready`` is high in every cycle in which ``m_axis_tx_tvalid``
  is high.
* ``m_axi_awready`` is high in every cycle in which ``m_axi_awvalid`` is
  high, and ``m_axi_wready`` in every cycle in which ``m_axi_wvalid`` is high.
* Completion bursts are answered soon enough that one of their four places is
  free whenever a burst is ready to go. The engine holds a place from the
  burst's forming to the fourth cycle after its B handshake, so at most two
  completion bursts (write ID 15) may be outstanding at the ports, counting
  the AW handshakes up to a cycle less the B handshakes up to it. Write
  bursts of other collectives never take these places, so their responses
  may come as late as the host likes.

Outside these assumptions the abort entries wait for the host, and the
destroy finishes that much later, but the entries of one queue never wait
longer than one completion burst's response. While all four places are held,
the entries of a queue gather, and as soon as a place is free they go in one
burst of up to 32 entries. A destroy whose abort entries go to one queue
therefore ends at most one response time R (from a completion burst's AW to
its B) after the bound above, plus the beats of the bursts ahead of its last
one, and a destroy that spreads its entries over q queues at most ⌈q / 4⌉
such responses later. A cycle in which the host holds ``m_axi_awready`` or
``m_axi_wready`` low while the engine offers an address or a beat delays the
bursts behind it by up to one cycle. A host that accepts one AW every N cycles
takes N cycles per burst, or 5N/4 while write bursts of other collectives
also wait, because such a burst may take every fifth AW, and each burst
carries every entry of its queue that waited for it. For example, with AW
accepted once every 100 cycles, the last of 63 abort entries on one queue
reaches W 879 to 884 cycles after the destroy (``make test``, tests
``destroy_dead_hostwr_tag_wrap`` and ``destroy_dead_wb_plan_tag_wrap``).

Watchdog
~~~~~~~~

Each live context has a watchdog. Progress is a pair finished, a load from
host memory done or a write to host memory done. A context with no progress
for ``WATCHDOG_LIMIT`` cycles aborts with ``ABORT_WATCHDOG``. Expiry comes
between the limit and the limit + 256 cycles after the last progress. A limit
of 0 disables the watchdog. The watchdog stops when a context has finished its
last pair and its last host write, so a context that only waits for room in
its completion queue is never aborted.

Early aborts
~~~~~~~~~~~~

An abort packet for a collective not yet admitted here (see Classification)
is recorded in an 8-entry table by ``comm``, ``gen`` and ``seq``. A record
that is already present is not added twice. When the table is full, the oldest
record is dropped and counted (``EARLY_ABORT_DROP``). A collective admitted
with a matching record takes its sequence number, sends no data, sends abort
packets to its partners as any aborted context does and completes with
``PEER_ABORT``. The record is then removed.

Host memory errors
------------------

The engine checks ``rresp`` on every read beat and ``bresp`` on every write
response. A burst is in error when any of its read beats or its write response
is SLVERR or DECERR, and each such burst adds one to ``HOST_ERR_COUNT``. The
first burst in error after reset, or after a write to ``HOST_ERR_STATUS``, is
recorded there with its kind and client, and its ``araddr`` or ``awaddr`` goes
to ``HOST_ERR_ADDR_LO`` and ``HOST_ERR_ADDR_HI``. A later burst in error only
sets ``MORE`` until software writes ``HOST_ERR_STATUS``. Note that two
requests may read the same 128-byte line (for example the chunks on either
side of an unaligned chunk boundary), so a test that needs an exact count puts
its fault on a line that only one request covers.

What happens next depends on the client of the burst:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Client
     - Effect
   * - command fetch
     - The ring enters its error state and ``SQ_STATUS.ERROR`` is set. A
       command whose bytes came back with an error is never taken. The ring
       takes no further command, the commands fetched but not taken are
       discarded, and ``SQ_HEAD`` stays at the oldest command not taken. A
       command already offered for admission when the error reaches the ring
       may still be taken. Doorbells are still recorded.
       Writing ``SQ_CTRL`` with bit 0 set clears ``ERROR``, and the ring then
       fetches again from ``SQ_HEAD``.
   * - load, host-sourced send payload (a resend included), write-back,
       received payload written to host
     - The collective's context aborts with ``HOST_ERROR`` exactly as under
       Abort: abort packets to its partners, every page and pool block freed,
       and a completion with ``HOST_ERROR``. This holds even when every pair
       has finished and only the last write was outstanding. A partner that
       has already finished drops the abort packet and counts
       ``STALE_DROP``. A context that is already aborting keeps its first
       reason.
   * - completion entry
     - The queue enters its error state and ``CQ_STATUS.ERROR`` is set.
       ``CQ_TAIL`` stays at the first slot of the failed burst, and
       ``HOST_ERR_ADDR`` holds the burst's ``awaddr``, the line of its first
       entry. From the failed burst on, every completion for the queue is
       dropped and counted in ``CPL_DROP_COUNT``, each entry of the failed
       burst included, until the queue is disabled. The count may trail the
       error by one cycle per dropped entry. Dropped completions end their contexts and free their ring
       heads as written ones do, so nothing waits on the queue. Entries that
       were already on their way behind the failed one may still land in the
       slots after ``CQ_TAIL``, so software must not consume entries past
       ``CQ_TAIL`` while ``ERROR`` is set. Dropped entries, those that land
       behind the failed burst included, give no interrupt event. Writing
       ``CQ_CTRL`` with enable = 0 clears ``ERROR`` and, as usual, head and
       tail.

No data packet ever carries bytes from a read that was answered with an error.
The payload of a host-sourced data packet is read whole before its header
beat is sent, and a packet whose payload read failed is not sent at all. Data
loaded into scratch from a failed read is never sent, because the load's
error aborts the context before its send can be posted. The bytes that a
failed write burst covers are unspecified in host memory.

When a ring or a queue enters its error state, ``irq[0]`` pulses for one
cycle if queue 0 has interrupt enable (``CQ_CTRL`` bit 1) set. This pulse is
in addition to queue 0's own moderation events and does not change its count,
and when both fall in the same cycle they give one pulse. Software finds the
ring or queue from ``HOST_ERR_STATUS`` or from ``SQ_STATUS`` and
``CQ_STATUS``.

A read of a collective's source or destination bytes is client 1 when the
bytes go into the engine's scratch and client 2 when they go straight into a
data packet. Which of the two reads a given chunk depends on the schedule, so
a model accepts either for such a read.

For example, take a p = 1 collective of 1 KiB from source 0x10800, where the
read of the source (one burst of eight lines at 0x10800) gets SLVERR.
``HOST_ERR_STATUS`` reads 0x11 (``VALID``, a read, SLVERR, client 1),
``HOST_ERR_ADDR_LO`` reads 0x10800, ``HOST_ERR_COUNT`` reads 1, nothing is
written to the destination and the collective completes with ``HOST_ERROR``.
With p = 2 instead, the partner completes with ``PEER_ABORT``.

Counters
--------

Counters are 32 bits and wrap. Counters 0 to 7 belong to a communicator and
are zeroed when it is created. Counters 8 to 11 are global, reset to 0, and
read with any communicator in ``CNT_SEL``. Counter indices 12 to 15 read 0.
A packet for an invalid communicator counts only the global ``INVALID_COMM``.

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 58

   * - Index
     - Name
     - Scope
     - Counts
   * - 0
     - ``STALE_DROP``
     - comm
     - data packets of an older generation, retries and aborts with no
       target, and pool entries freed at a commit
   * - 1
     - ``DUPLICATE``
     - comm
     - data packets for a pair already received or already in the pool
   * - 2
     - ``RETRY_SENT``
     - comm
     - retries sent for unexpected data that found no room
   * - 3
     - ``RETRY_RCVD``
     - comm
     - retries received for a live context
   * - 4
     - ``POOL_ADMIT``
     - comm
     - unexpected packets stored in the pool
   * - 5
     - ``COMPLETION``
     - comm
     - collectives that completed with ``OK``, entries dropped by a queue in
       error included
   * - 6
     - ``ABORT``
     - comm
     - collectives that completed with an abort status, entries dropped by a
       queue in error included
   * - 7
     - ``SEQ_DROP``
     - comm
     - data packets of a finished collective (answered with an abort)
   * - 8
     - ``INVALID_COMM``
     - global
     - packets for an invalid communicator
   * - 9
     - ``MALFORMED``
     - global
     - malformed packets
   * - 10
     - ``POOL_FULL``
     - global
     - unexpected packets refused for lack of pool or quota room
   * - 11
     - ``EARLY_ABORT_DROP``
     - global
     - early-abort records dropped from a full table

A ``CNT_DATA`` read returns the counter selected by ``CNT_SEL`` when the read
is accepted, and its response waits for the counter memory. No increment is
lost or counted twice. ``RETRY_SENT``, ``POOL_ADMIT``, ``POOL_FULL`` and
``RETRY_RCVD`` depend on timing (see Orderings), so the model checks them only
in directed tests that fix the timing. So do ``DUPLICATE``, ``SEQ_DROP`` and
``STALE_DROP`` of a packet that meets its context's completion (see Where
requests meet), and the abort packet that answers such a data packet.

Quiesce
-------

Setting ``CONTROL.QUIESCE`` stops the engine from taking new commands.
Doorbells are still recorded, and commands already taken run to completion. A
command whose admission had already started may still be taken. ``QUIESCED``
is set once no context is live, no context owes abort packets and no command is
being taken, and it stays set while ``QUIESCE`` stays set. Completions of the last contexts may still be on
their way to host memory, and ``CQ_TAIL`` shows when they land. Clearing
``QUIESCE`` resumes taking commands.

Reset
-----

There is one clock domain and one reset, so the only reset is ``rst_n`` of the
whole engine.

While ``rst_n`` is low, no port accepts or offers a transfer.
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axis_rx_tready``, ``m_axi_bready`` and ``m_axi_rready`` are low, every
``valid`` output is low and ``irq`` is all zeros.

After reset, every register holds its reset value and the register port
accepts from the first cycle after the engine leaves reset. An access
presented as ``rst_n`` rises waits with ``ready`` low for those two cycles and
is then accepted. Every communicator is invalid and every ring and queue is disabled.
RX ``tready`` stays low and no command is fetched until the free-page and pool
lists are initialised, which takes at most 300 cycles and is shown by
``STATUS.INIT_DONE``. No AXI request and no packet leaves before that.

A reset in mid-traffic abandons every transfer in progress. The environment
must reset its side of both AXI interfaces with the engine and must not
deliver a response to a request issued before the reset. A TX packet cut short
by reset (``tvalid`` low without ``tlast``) must be discarded by the
transport. Peers lose nothing of their own. Their data for this engine is
answered with retries because every communicator is invalid, and since
resends are not progress, their contexts end by the watchdog.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - doorbell and fetch of the same ring
     - A fetch in flight covers commands up to the old tail. The commands
       added by the doorbell are fetched by a later batch. No command is
       skipped or taken twice.
   * - two rings at once
     - Order is free within the weighted round robin. Each ring keeps its own
       order.
   * - commit and admission on one communicator
     - Both execute in ring order on the one ring the posting-order rule
       requires. If software breaks the rule, the order is free.
   * - shadow write and commit of one communicator
     - The commit uses the shadow as it was before or after the write,
       whichever the table took first. Software waits for the write response
       before posting the commit.
   * - commit and an arriving packet
     - The packet is classified against the state before or after the
       commit, and the outcome is the same. Data of the new generation is
       unexpected either way. Data of the retired generation that no live
       context takes is dropped and counted once as ``STALE_DROP``, either on
       arrival or when its pool entry is freed.
   * - creating commit and an arriving packet
     - Before the creation the packet counts ``INVALID_COMM``, and data is
       answered with a retry. After it the packet is classified against the
       new incarnation. Packets of the destroyed incarnation arrive before
       the creation when software keeps the rule of Creation.
   * - completion of a context and an arriving packet of it
     - The communicator's state is read when the header is accepted and the
       context's a few cycles later, when the packet reaches it. A packet
       that reaches the context before the completion is posted takes the
       live-context rows of Classification. One that reaches it after takes
       the rows that name no live context, with the communicator's state as
       it was read, so data of the active generation counts ``SEQ_DROP`` and
       is answered with an abort packet, and a retry or abort counts
       ``STALE_DROP``. Either way the packet raises at most the counters of
       one row.
   * - destroy and admission
     - A collective admitted before the destroy aborts with
       ``ABORT_DESTROY``. One taken after it gets ``INVALID_COMM``.
   * - destroy and an arriving packet
     - Before the destroy, the packet reaches its context or the pool and the
       destroy cleans it up. After it, the packet counts ``INVALID_COMM`` and
       data is answered with a retry. No page or pool block of the
       communicator survives, and each packet is counted once.
   * - destroy and an abort of the same context
     - One completion is posted, with the first reason that reached the
       context. When both arrive together, either reason may be reported.
       A host memory error counts as an abort here.
   * - doorbell and a fetch error of the same ring
     - The tail is recorded. The ring fetches nothing until ``SQ_CTRL`` is
       written with bit 0 set.
   * - abort packets and later traffic of the aborting engine
     - An abort packet may follow the collective's completion, a commit of its
       communicator and data packets of later collectives on the same
       connection. The peer classifies each packet as it arrives, as in
       Classification.
   * - abort packet and admission of the same collective
     - The abort is either recorded and found at admission or hits the live
       context. The collective completes with ``PEER_ABORT`` either way.
   * - arrival and posting of the same pair, arrival first
     - The packet is stored in the pool and the post takes it, or it is
       refused and the retry leaves before our data of that pair.
   * - arrival and posting of the same pair, post first
     - The packet is combined or written directly.
   * - retry and data of the same pair
     - The partner's retry for our send always arrives before the partner's
       data of that pair (stamp rule). The pair finishes only after the
       resend has been read out. Early step-0 sends are the exception. They
       belong to no pair, the partner's step-0 data may leave before its
       receive is posted, and its retry for our early send may come after
       that data and after our later steps of the chunk. We answer it while
       the context is live.
   * - full completion queue
     - Completions for it are held without loss and the others go on. A
       collective keeps its context (live) until its entry is accepted, but
       has already freed its pages. A command that completes without a
       context waits at its ring head, blocking that ring only.
   * - two completions for one queue
     - They take slots in the order the engine accepts them, in either order,
       each in its own slot. When both wait, they leave in one burst (see
       Queue operation).
   * - a completion and a full queue
     - The completion waits without loss, and the entries already accepted
       are written. Completions of other queues go on.
   * - a completion burst and a write error
     - The whole burst fails, and the queue stops at its first slot (see Host
       memory errors).
   * - full pool or quota
     - The unexpected packet is refused with a retry and resent by the peer
       after the holdoff.
   * - full control queue
     - RX ``tready`` goes low until retries and aborts have left on TX, which
       drains at one control packet per cycle while the transport accepts.
   * - page claim and a smaller admission
     - The smaller command is admitted only if it leaves at least the claim
       free. Otherwise it waits.
   * - register command while busy
     - The new ``COMM_CMD`` write waits on the bus until the previous one is
       done, then runs. No command is lost.
   * - counter read and increment of the same counter
     - The read returns the value just before or just after that increment.
       The increment is not lost.
   * - watchdog expiry and completion of the same context
     - A context that has finished its last pair and host write completes
       with ``OK``. Otherwise it aborts with ``ABORT_WATCHDOG``. Exactly one
       completion is posted.
   * - read and write of the same register in one cycle
     - The write is served first.

Transport requirement
---------------------

The engine relies on the transport for the following:

* Delivery is reliable and in order per connection. Connections may
  interleave freely.
* A connection is named by the same handle in both directions, because
  retries and aborts go back on the handle a packet arrived on.
* The handle that a communicator entry gives for a partner names the same
  connection on which that partner's packets arrive. The stamp rule needs it,
  because a retry goes back on the arrival connection while our own data for
  the same pair leaves on the entry's handle, and the two must stay in order.
  Early step-0 sends and fold sends do not rely on this.
* Acceptance on TX never waits on this engine's RX. RX can stall while the
  control queue is full, and that queue drains only through TX, so two
  engines could otherwise hold each other.
* Delivery time has a bound, which software writes into ``DRAIN_QUIET`` (see
  Drain).

Performance
-----------

The targets below are measured by ``make test``, and the results are
reported in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Requirement
   * - per-step turnaround
     - At most 32 cycles from the partner's last beat accepted on RX to our
       next step's header beat on TX, for vectors up to 128 bytes, measured
       for p = 1 to 17 with 250 cycles of transport latency. With p = 1
       there is no step. With p = 2 there is no next step, so the figure runs
       to the first AXI write data beat of the result. When two receives
       feed a step (the fold and the step partner's chunk), the tests count
       from the later of the two, and they print the figure counted from the
       step partner's beat alone as well. When the partner's chunk arrived
       before our header of the step before, the tests count from that
       header. For FP8 sources the same bound holds for vectors of up to 128
       source bytes.
   * - reconfiguration under load
     - While 32 contexts stream on other communicators, 200 commits and 20
       destroys hit busy communicators. No result anywhere is wrong, no
       commit stalls another communicator's datapath for more than 16
       cycles, and every destroy meets the bound given under Destroy. A
       commit itself holds RX ``tready`` low for at most 16 cycles. Stalls for
       scratch, host-write, control-queue or counter room are not commit
       stalls.
   * - bandwidth
     - In a 1 MiB FP32 allreduce among eight ranks with 16 KiB chunks and
       400 cycles of host read latency, each rank's TX carries payload on at
       least 90% of the cycles from its first to its last data beat.
