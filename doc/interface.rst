Interface specification
=======================

Pescara-QEC decodes the syndrome stream of up to eight rotated surface-code
patches with union-find and keeps the Pauli frame of each patch. The readout
front end sends it one packet per tile and round. The control processor sends
it timed commands that allocate, merge, split and read out patches, and it
answers with outcomes, frames, fence tokens and errors. This chapter specifies
everything that you can see at the ports and registers of ``psc_top``, so that
you can write a reference model and tests without reading the RTL. The lattice,
the detector graphs and the decoding algorithm are specified in the chapter
"Lattice and decoding rules", which this chapter does not repeat.

The block has one clock domain, ``clk_i``, and one reset, ``rst_ni``. Every
port is synchronous to ``clk_i``. The nominal clock is 480 MHz, which gives 480
cycles per syndrome round.

Variants
--------

One RTL source builds two variants through parameters of ``psc_top``. Both
variants have the same ports and the same register map.

.. list-table:: Parameters of psc_top
   :header-rows: 1

   * - Parameter
     - Variant A, orchestrator
     - Variant B, memory
     - Meaning
   * - ``SURGERY_EN``
     - 1
     - 0
     - seam engines, seam store, MERGE and SPLIT
   * - ``GRID_ROWS``
     - 2
     - 2
     - rows of the tile grid
   * - ``GRID_COLS``
     - 4
     - 4
     - columns of the tile grid
   * - ``MAX_DISTANCE``
     - 13
     - 13
     - largest code distance

Tile t sits in grid row t / ``GRID_COLS`` and grid column t mod ``GRID_COLS``.
Two tiles are horizontal neighbours when they share a grid row and their
columns differ by one, and vertical neighbours when they share a grid column
and their rows differ by one. In variant B the command controller rejects
MERGE and SPLIT with ``UNSUPPORTED``, and everything else behaves as in
variant A.

Ports
-----

.. list-table:: Ports of psc_top
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``syn_tvalid_i``
     - in
     - 1
     - syndrome stream, AXI4-Stream TVALID
   * - ``syn_tready_o``
     - out
     - 1
     - syndrome stream, TREADY
   * - ``syn_tdata_i``
     - in
     - 128
     - syndrome stream, TDATA (one packet beat)
   * - ``syn_tlast_i``
     - in
     - 1
     - syndrome stream, TLAST (last beat of a packet)
   * - ``replay_tvalid_o``
     - out
     - 1
     - replay request stream, TVALID
   * - ``replay_tready_i``
     - in
     - 1
     - replay request stream, TREADY
   * - ``replay_tdata_o``
     - out
     - 32
     - replay request word
   * - ``cmd_tvalid_i``
     - in
     - 1
     - command stream, TVALID
   * - ``cmd_tready_o``
     - out
     - 1
     - command stream, TREADY
   * - ``cmd_tdata_i``
     - in
     - 64
     - command word
   * - ``res_tvalid_o``
     - out
     - 1
     - result stream, TVALID
   * - ``res_tready_i``
     - in
     - 1
     - result stream, TREADY
   * - ``res_tdata_o``
     - out
     - 64
     - result word
   * - ``csr_awvalid_i``
     - in
     - 1
     - register port, AXI4-Lite write address valid
   * - ``csr_awready_o``
     - out
     - 1
     - write address ready
   * - ``csr_awaddr_i``
     - in
     - 12
     - write byte address
   * - ``csr_wvalid_i``
     - in
     - 1
     - write data valid
   * - ``csr_wready_o``
     - out
     - 1
     - write data ready
   * - ``csr_wdata_i``
     - in
     - 32
     - write data
   * - ``csr_wstrb_i``
     - in
     - 4
     - write byte strobes
   * - ``csr_bvalid_o``
     - out
     - 1
     - write response valid
   * - ``csr_bready_i``
     - in
     - 1
     - write response ready
   * - ``csr_bresp_o``
     - out
     - 2
     - write response, OKAY (0) or SLVERR (2)
   * - ``csr_arvalid_i``
     - in
     - 1
     - read address valid
   * - ``csr_arready_o``
     - out
     - 1
     - read address ready
   * - ``csr_araddr_i``
     - in
     - 12
     - read byte address
   * - ``csr_rvalid_o``
     - out
     - 1
     - read data valid
   * - ``csr_rready_i``
     - in
     - 1
     - read data ready
   * - ``csr_rdata_o``
     - out
     - 32
     - read data
   * - ``csr_rresp_o``
     - out
     - 2
     - read response, OKAY (0) or SLVERR (2)
   * - ``hold_logical_clock_o``
     - out
     - 1
     - asserted while a decoding window is late

Stream rules
~~~~~~~~~~~~

The four streams follow AXI4-Stream. A transfer takes place at a rising edge
of ``clk_i`` at which TVALID and TREADY are both high. Once a sender raises
TVALID, it keeps TVALID high and TDATA and TLAST stable until the transfer. A
receiver may raise or lower TREADY at any time, and the block never makes its
TREADY depend combinationally on the TVALID of the same stream. The streams
have no TKEEP, TSTRB, TID, TDEST or TUSER signal, and every byte of TDATA is
valid. Only the syndrome stream has TLAST. On the other three streams each
transfer is one complete word.

The block may hold ``syn_tready_o`` low in any cycle, also in the middle of a
packet, so the front end must be able to stall. The block drives
``replay_tvalid_o`` and ``res_tvalid_o`` low during reset and until the
initialization sweep has finished.

Register port rules
~~~~~~~~~~~~~~~~~~~

The register port is an AXI4-Lite slave with 32-bit data and 12-bit byte
addresses. It has no AWPROT or ARPROT input, and the interconnect drops them.
Address bits 1:0 are ignored, so every access reads or writes the aligned
word.

The block accepts a write when both the write address and the write data are
valid, and it raises ``csr_awready_o`` and ``csr_wready_o`` together in that
case. The write takes effect at the clock edge of that handshake, and
``csr_bvalid_o`` rises in the following cycle. The block accepts a read with
``csr_arready_o``, samples the register at the edge of that handshake and
raises ``csr_rvalid_o`` in the following cycle. Each channel holds at most one
transaction: no new write is accepted until the write response has been
taken, and no new read until the read data have been taken. Reads and writes
are served independently. When a read handshake and a write handshake happen
at the same edge, the read returns the value from before the write.

The response is OKAY for every mapped address. An access to an unmapped
address returns SLVERR, and a read of one returns 0. A write to a read-only
register returns SLVERR and changes nothing. A write updates only the bytes
whose strobe is set. A field of type W1S, W1C or WO sees zero in every byte
whose strobe is clear, and a write with no strobe set changes nothing and
returns OKAY at a writable address.

Clock and reset
---------------

``rst_ni`` resets the whole block at once. It is asserted asynchronously and
released through a two-stage synchronizer. Because the block has one clock
domain, there is no partial reset. In what follows, cycle n is the clock cycle
that begins at the n-th rising edge of ``clk_i`` after ``rst_ni`` rises. If
``rst_ni`` rises closer to an edge than the synchronizer's setup time, that
edge may not count, so every figure below can be one cycle later.

The register port accepts transfers from cycle 3 on. Its ready signals are low
in cycles 1 and 2, so an access that you start in cycle 1 completes in cycle 3
at the earliest. From cycle 3 the block runs its RAM initialization sweep,
which writes the code word of zero data into every word of every RAM, all RAMs
at once and one word per cycle: the 2,048 words of each window store bank, the
rows of the seam store, and the 4,096 words of each node table of every
union-find engine. ``STATUS.INIT_DONE`` becomes 1 when the sweep ends, at most
4,200 cycles after ``rst_ni`` rises, and stays 1 until the next reset. The
syndrome, command and result ports accept no transfer and offer none while
``STATUS.INIT_DONE`` is 0. The register port works during the sweep, and
writes made then take effect as usual.

.. list-table:: State after reset
   :header-rows: 1

   * - State
     - After reset
   * - registers
     - the reset values of section Registers
   * - current-round timer
     - round 0, stopped until ``CTRL.START`` is set
   * - layout table and projected state
     - every tile free, no open or last closed merge, no last command round
   * - timed command queues
     - empty
   * - result FIFO
     - empty, with all 32 slots free
   * - replay request queue
     - empty
   * - link receiver
     - no round received or erased, no packet in progress
   * - window store and seam store
     - zero code words after the sweep, every ring slot invalid
   * - decoding windows and carry rows
     - none pending, carry rows zero
   * - frames
     - X and Z frame bits, offsets and untrusted flags zero, no tile live, no
       pending split, committed-through round 0
   * - counters and ``ENGINE_CYCLES_MAX``
     - zero
   * - fault log
     - empty, overflow flag clear
   * - ``hold_logical_clock_o``
     - low

A reset in the middle of traffic drops every partly received packet, every
command in a queue and every result word that has not been transferred, and
it forgets every patch. Nothing of it survives. The front end and the control
processor must treat a reset as the loss of all state: start the syndrome
stream again at a packet boundary, allocate the patches again and resend the
commands that they need.

Round numbers
-------------

Inside the block a round number is 24 bits wide and wraps at 2^24. Round r is
after round x when (r - x) mod 2^24 lies in 1 to 2^23 - 1. Round r has been
reached by round x when r equals x or x is after r. All round arithmetic in
this chapter, such as r + ``MISS_ROUNDS``, is modulo 2^24.

A packet carries only bits 15:0 of its round. The link receiver expands it to
the unique 24-bit round r with those low bits in the receive window from
current - LATE to current + ``AHEAD_ROUNDS`` (section Timing). The command and
result words and the replay requests carry all 24 bits.

Syndrome packets
----------------

A packet is 512 bits sent as four beats of 128 bits. Beat b carries packet
bits 128b + 127 to 128b, so beat 0 holds bits 127:0, and TLAST is high on beat
3 only. Byte k of the packet is bits 8k + 7 to 8k. The packet holds a header
in bits 63:0, a payload of 416 bits in bits 479:64 and a CRC-32 in bits
511:480. Payload bit p is packet bit 64 + p.

A tile sends exactly one packet per round, from its allocation round A through
its readout round M. The packet of round M has kind READOUT and every other
packet has kind SYNDROME. The front end sends at most one round per 480
cycles. The deadlines and decode times of this specification hold at that
rate and slower. Unused bits, and bits that lie beyond the tile's
distance, must be zero. The block ignores them, but they are covered by the
CRC.

Header
~~~~~~

.. list-table:: Packet header
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - TILE
     - tile number, 0 to 7
   * - 7:4
     - KIND
     - packet kind
   * - 8
     - REPLAY
     - 1 in a packet resent in answer to a replay request
   * - 15:9
     - RESERVED_LOW
     - zero
   * - 31:16
     - ROUND
     - bits 15:0 of the round
   * - 63:32
     - RESERVED_HIGH
     - zero

.. list-table:: Packet kinds
   :header-rows: 1

   * - Value
     - Kind
     - Sent
   * - 1
     - SYNDROME
     - every round of a live tile except its readout round
   * - 2
     - READOUT
     - at the readout round M of a MEASURE

SYNDROME payload
~~~~~~~~~~~~~~~~

.. list-table:: SYNDROME payload
   :header-rows: 1

   * - Payload bits
     - Field
     - Content
   * - 83:0
     - STAB_Z
     - Z stabilizer of Z-graph node (row, h) at bit 6 row + h
   * - 167:84
     - STAB_X
     - X stabilizer of X-graph node (row, h) at bit 84 + 6 row + h
   * - 336:168
     - ERASURE
     - erasure flag of data qubit (i, j) at bit 168 + 13 i + j
   * - 350:337
     - SEAM
     - seam stabilizer k, or seam readout k, at bit 337 + k
   * - 363:351
     - SEAM_ERASURE
     - erasure flag of seam qubit k at bit 351 + k
   * - 415:364
     - RESERVED
     - zero

A stabilizer bit is the raw measurement of that round, 1 for the outcome -1.
Node (row, h) of each graph is the corner that the chapter "Lattice and
decoding rules", section Graph coordinates, assigns to it. For the X graph the
plaquette row is therefore a lattice column. A graph of distance d uses rows 0
to d and h from 0 to (d - 3) / 2. Data qubit (i, j) is the qubit in lattice
row i and column j, with i and j from 0 to d - 1. An erasure flag heralds the
loss of that qubit in that round, and it gives its edges zero weight in both
graphs as the decoding chapter states.

The seam field is used only in the packets of the seam owner of a merge,
which is the lower-numbered tile of the pair. It is zero in every other
packet. A merge that starts at round S and has length L merges rounds S to
E - 1, where E = S + L is the split round.

* In rounds S to E - 1 the seam field holds the d + 1 seam stabilizers of the
  measured type, k from 0 to d, and the seam erasure field flags the d seam
  qubits.
* In round E the seam field holds the d seam qubit readouts in the split
  basis, k from 0 to d - 1, and the seam erasure field flags those readouts.

Seam qubit k lies in lattice row k of a ZZ seam, which is a column between
horizontal neighbours, and in lattice column k of an XX seam, which is a row
between vertical neighbours. Seam stabilizer k of a ZZ merge is the Z corner
in lattice row k that lies on the east edge of the west tile when k is even
and on the west edge of the east tile when k is odd. Seam stabilizer k of an
XX merge is the X corner in lattice column k that lies on the south edge of
the north tile when k is odd and on the north edge of the south tile when k is
even. Each seam stabilizer acts on the seam qubits k - 1 and k that exist and
on the data qubits of its own tile at the corner.

READOUT payload
~~~~~~~~~~~~~~~

.. list-table:: READOUT payload
   :header-rows: 1

   * - Payload bits
     - Field
     - Content
   * - 168:0
     - READOUT
     - readout of data qubit (i, j) in the MEASURE basis at bit 13 i + j
   * - 337:169
     - READOUT_ERASURE
     - erasure flag of data qubit (i, j) at bit 169 + 13 i + j
   * - 415:338
     - RESERVED
     - zero

A readout bit is 1 for the outcome -1.

CRC-32
~~~~~~

.. list-table:: CRC-32 parameters
   :header-rows: 1

   * - Parameter
     - Value
   * - polynomial, reflected
     - 0xEDB88320 (IEEE 802.3)
   * - initial value
     - 0xFFFFFFFF
   * - final XOR
     - 0xFFFFFFFF
   * - bit order
     - each byte least significant bit first, result reflected
   * - coverage
     - packet bytes 0 to 59 in ascending order (header and payload)
   * - position
     - packet bits 511:480, CRC bit n at packet bit 480 + n

This is the CRC of zlib's ``crc32`` function over the 60 bytes. For example, a
SYNDROME packet for tile 2, round 0x0123, with only Z-graph node (1, 0) set,
has these beats (beat 0 first, TDATA written most significant digit first)::

   00000000000000400000000001230012
   00000000000000000000000000000000
   00000000000000000000000000000000
   d1422785000000000000000000000000

Packet checks
~~~~~~~~~~~~~

The link receiver checks each packet in this order and drops it at the first
failure:

1. Framing. A packet whose TLAST is not on its fourth beat is malformed. When
   TLAST comes early, the beats up to and including it are dropped. When the
   fourth beat has no TLAST, the receiver drops beats up to and including the
   next beat with TLAST. Either way it counts one ``PKT_CRC`` and takes the
   beat after TLAST as the first beat of a new packet.
2. CRC. A wrong CRC drops the packet and counts ``PKT_CRC``.
3. Header. A tile field of 8 or more or an unknown kind drops the packet and
   counts ``PKT_STRAY``.
4. Round and state. The round must lie in the receive window, the tile must be
   live in that round, the kind must match the round, and the round must still
   be waiting for its packet. Section Link protocol gives these rules and their
   counters, and section Live rounds states which rounds are live. A packet
   whose round lies outside the receive window counts ``PKT_LATE``, whatever
   the state of its tile.

A packet that passes every check counts ``PKT_GOOD``.

Replay requests
---------------

The block asks the front end to send a tile-round again with one 32-bit word
on the replay stream. The front end answers with the same packet, its REPLAY
bit set. Section Link protocol states when requests are made.

.. list-table:: Replay request word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - ROUND
     - the 24-bit round
   * - 27:24
     - RESERVED
     - zero
   * - 31:28
     - TILE
     - tile number, 0 to 7

Link protocol
-------------

The link receiver keeps, for every tile, a record of which rounds it holds,
asks the readout front end to resend the rounds that are missing, and erases
a round whose replay does not arrive in time. Rounds are counted by the
current-round timer. This section states the rules that you can observe at
the syndrome and replay ports and in the counters.

Registers
~~~~~~~~~

The rules below use these registers. The reset values are the reference
configuration.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Meaning
   * - ``ROUND_PERIOD``
     - 480
     - Cycles per round while the timer runs freely
   * - ``MISS_ROUNDS``
     - 2
     - Rounds after round r at which round r is first requested
   * - ``RETRY_ROUNDS``
     - 2
     - Rounds between two requests for the same round
   * - ``REPLAY_DEADLINE``
     - 6
     - Rounds after round r at which round r is erased
   * - ``LATE_ROUNDS``
     - equal to ``REPLAY_DEADLINE``
     - Oldest round accepted, counted back from the current round
   * - ``AHEAD_ROUNDS``
     - 2
     - Newest round accepted, counted forward from the current round

Current-round timer
~~~~~~~~~~~~~~~~~~~

Round numbers are 24 bits inside the chip. A packet carries the low 16 bits
of its round, which the receiver extends against the current round ``cur``.
Every comparison below is made modulo 2^16 within the acceptance window.

Once software starts the timer, a phase counter counts cycles and ``cur``
advances by one when the counter reaches ``ROUND_PERIOD``. The timer is also
anchored to the stream. A first transmission is a packet that has a good
CRC, belongs to a live round (see Live rounds) and does not carry the
replay flag. A first
transmission anchors the timer when it lies in the acceptance window, is
after the tile's release point, and its round r satisfies r + 1 newer than
or equal to ``cur``. The anchor sets ``cur`` to r + 1 and restarts the
phase counter at zero, at the fourth edge after the edge that takes the
packet's last beat. Only the first such packet for each value of ``cur``
anchors. If the anchor sets ``cur`` to a new value, that value counts as
anchored.

A packet anchors even if it is then dropped as a duplicate, because its
replay arrived first. A packet of a round that is not live, and a packet
with the replay flag, never anchor and never hold the timer.

With the anchor, a chip clock that runs fast is held back every round, and
one that runs slow is pulled forward, so the timer stays within one round of
the stream whatever the frequency offset. While no anchoring packet arrives
the timer runs freely.

After two ticks in a row without an anchor the timer coasts: it no longer
trusts its own phase, and every first transmission realigns it, whatever
its round (the 16-bit round is extended to the round nearest to ``cur``):

* If r + 1 is newer than ``cur``, the packet anchors as above even when it
  lies ahead of the acceptance window or at or before the release point.
  ``cur`` moves forward to r + 1 at once. The packet itself is still judged
  against the window of its header and dropped if it lies outside, so its
  round is requested and erased like any other missing round.
* If r + 1 equals ``cur``, it anchors as above.
* If r + 1 is older than ``cur``, the packet holds the timer: the phase
  counter restarts at zero and the next ``cur`` − (r + 1) period ends do
  not advance ``cur``, which is the time the stream needs to reach
  ``cur``. A later hold replaces the count with its own, and an anchor ends
  it. A hold does not change ``cur`` and does not end coasting.

So after a gap in the stream long enough for a drifting clock to run two or
more rounds ahead (at 20 ppm about 50,000 rounds without an anchoring
packet), the first packet after the gap makes ``cur`` wait while the
resumed stream catches up, even if the packets after it are lost, and the
first packet with r + 1 equal to ``cur`` anchors it again. A timer that
fell behind by more than ``AHEAD_ROUNDS`` + 1 jumps
forward with the first packet after the gap. ``cur`` never moves back: the
rounds that the timer erased while it ran ahead stay erased, and a packet
of such a round is dropped as a late copy. While the timer is anchored, an
older first transmission (a stale copy of a round) does not affect it, and
a packet beyond the acceptance window is dropped without moving it. A
coasting timer can be held by a stale copy, which delays its next tick by
``cur`` − (r + 1) round periods at most, and only until the next packet of
the stream.

When ``cur`` changes, by a tick or by an anchor, the receiver applies the
request and erasure rules below to the new value. An anchor can move ``cur``
forward by up to ``AHEAD_ROUNDS`` + 1 at once, and further only while the
timer coasts. A request due at a value of ``cur`` that was skipped is not
sent, but erasure uses "reached or passed" and is never skipped.

Acceptance
~~~~~~~~~~

A packet of tile t and round r is accepted only if all of these hold:

* its CRC is good,
* r lies in [``cur`` − ``LATE_ROUNDS``, ``cur`` + ``AHEAD_ROUNDS``],
* round r of tile t is live (see Live rounds),
* r is after the tile's release point (see Slot reuse),
* the tile's ring slot for r is empty.

Any other packet is dropped and counted in one counter per reason. The CRC
is the last beat of a packet, so the receiver reserves the slot when it
checks the header and writes the payload as it arrives. A bad CRC returns the
slot to empty.

Live rounds
~~~~~~~~~~~

A patch is live from the round of its ALLOC up to and including the round
of its MEASURE, or without end while no MEASURE is queued. The receiver takes
the live ranges of a tile from the patch that the builder is in and from the
tile's timed queue, so it accepts the rounds of a new patch while the rounds
of the old one are still being received or replayed. A tile has these
ranges:

* The first range begins at the ALLOC round of the patch that the builder is
  in, unless the builder has started that patch's readout round, and
  otherwise at the round of the first queued ALLOC. It ends at the round of
  the first queued MEASURE.
* Each later range begins at the first queued ALLOC after a queued MEASURE
  and ends at the next queued MEASURE. The timed queue holds four commands,
  so a tile has at most two later ranges.

Round r of tile t is live when it lies in one of these ranges. The packet of
a live round must have kind READOUT when r is the MEASURE round that ends its
range and kind SYNDROME otherwise. Every rule of section Link protocol applies to each
live round in the same way, whatever its range: acceptance, anchoring,
requests, erasure and the abort for a ring slot. A packet of a round that is
not live is stray. It is dropped, counted in ``PKT_STRAY``, never anchors the
timer, and its round is never requested or erased.

A range appears a few cycles after its command is accepted. Because a
command must name a round more than ``CMD_LEAD`` rounds ahead (section
Command lead), the range is known before its first round can be received.
A range ends when the builder starts the round of the MEASURE that
ends it, which it does only once that round is Valid or Erased. From then
on, a copy of any round of that patch is stray rather than late or a
duplicate.

For example, take a tile whose patch was allocated at A, with MEASURE at M and
ALLOC at M + 1 in its queue:

* Rounds A to M are live (M as READOUT) and so is every round from M + 1.
  When packet M is lost or corrupted, the packets from M + 1 on are accepted
  as they arrive. Round M is requested, and erased if no copy arrives by its
  deadline, as any other round. Once the builder has started round M, the
  rounds from M + 1 on form the first range.
* Without the ALLOC (a freed tile), rounds after M are stray. Once the
  builder has started round M, no round of the tile is live.
* With MEASURE at M, ALLOC at N and MEASURE at P queued, rounds A to M and N
  to P are live, and the rounds between M and N are stray.
* A free tile with ALLOC at A, MEASURE at M and ALLOC at N queued has live
  rounds A to M and every round from N. Rounds before A and between M and
  N are stray.

Slot states
~~~~~~~~~~~

Each tile has a ring of 64 slots indexed by round[5:0], and the valid bitmap
holds one state per slot.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - Empty
     - No packet of the slot's round has been accepted
   * - Filling
     - A packet passed the header checks and its payload is being written
   * - Valid
     - A good packet of the round is stored
   * - Erased
     - The round missed its deadline

A good packet for a Valid slot of the same round is a duplicate. It is
dropped and counted. A packet for an Erased round, or for a round at or
before the release point, is a late copy. It is dropped and counted. Once
erased, a round stays erased.

Replay requests and erasure
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A live round r that is Empty when ``cur`` − r reaches
``MISS_ROUNDS`` is requested on the replay channel with {tile, round}. It is
requested again each time ``cur`` − r reaches ``MISS_ROUNDS`` + k ×
``RETRY_ROUNDS`` below ``REPLAY_DEADLINE``. With the reset values a round is
requested at r + 2 and r + 4 and erased at r + 6. Replayed packets
carry the replay flag and pass the same acceptance checks.

When ``cur`` − r reaches or passes ``REPLAY_DEADLINE`` and the slot is still
Empty, the round is erased. A slot that is Filling is not erased at that
moment. When its CRC arrives, a good packet is kept as Valid, and a bad
one erases the round.

The replay queue holds 16 requests. Requests leave in the order in which they
entered the queue, and the requests due at one round boundary enter it in a
free order. If the queue is full, a new request is dropped and counted. The
deadline still erases the round.

The timer may reach r + ``MISS_ROUNDS`` before packet r arrives, because
the tick and the packet can meet in either order. A request can therefore
reach the front end before the first transmission has left it, or while
it is in flight. The front end must ignore a request for a round that it
has not sent yet, and must be able to resend any of the last
``REPLAY_DEADLINE`` rounds.

The reset value of ``MISS_ROUNDS`` is 2 for this reason. The first packet of
round r anchors the timer to r + 1 while the packets of the other tiles for
round r are still on the link, so a value of 1 would request most of them at
once, and a chip clock that runs slightly fast would request every tile's
round r each round. With 2, the first request comes a full round period after
the anchor.

Slot reuse
~~~~~~~~~~

A slot stays held from the moment its round is accepted or erased until
every window that uses the round has committed or been aborted. The tile's
release point is the newest round that nothing will read again. It advances
when the builder builds a round and when a window commits, and the round at
the release point and every round before it count as consumed.

If a packet or an erasure needs a slot that still holds an older round, the
receiver aborts the oldest window of the tile, as often as needed, rather
than overwrite the slot. The aborted window commits nothing and marks the
tile's frame untrusted, as for a hard-deadline abort.

The ring never needs this while the following occupancy rule holds. A
window of up to 32 layers, the round before it and its hard deadline of
2d rounds span at most 1 + 32 + 26 = 59 rounds at d = 13. The newest
round accepted lies ``AHEAD_ROUNDS`` beyond ``cur``, and an anchor can add
one more round before the deadline is applied, so 59 + 3 = 62 slots of the
64 are needed. The ring must also hold at least ``REPLAY_DEADLINE`` +
``AHEAD_ROUNDS`` + 1 rounds (9 with the reset values), so that no slot is
claimed while the builder has not yet consumed its round.

Erased rounds in the builder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The builder consumes each tile's rounds strictly in order and waits for a
round until it is Valid or Erased. For an Erased round it uses the last good
raw row of the tile, which it keeps in its own state, in place of the
missing data, and writes that row into the erased round's raw log slot. The
slot stays Erased, so a late copy is still dropped. The detector of the
erased round is zero and its timelike edges get zero weight, and the
detector of the next round compares with the last real measurement.

Model-checking results
~~~~~~~~~~~~~~~~~~~~~~

The protocol was model-checked with the Murphi model checker rumur before
the receiver's replay logic was written. ``make model`` runs the models and
fails if any model finds a violation, runs past five minutes or cannot run.
The figures below come from two runs of its script on 8 threads, except
those of the messages and drift models, which come from runs after the
coasting rule of the timer was added, on a machine shared with other jobs.
The messages model's figures come from ``make model`` after the state
reduction described below, on a machine with a load average of about 40 on
8 cores. Before that reduction it had 5,661,066 states and took 140 s in a
lightly loaded run and 304 s under a heavy load, past the limit.
Most of its time goes to its liveness check.

.. list-table::
   :header-rows: 1

   * - Model
     - Covers
     - Size
     - States
     - Time
   * - Messages
     - Packets with corruption, loss, duplication and delay, in any order,
       replay requests with loss and a full queue, retries, the deadline,
       the timer with the anchor, coasting, holds and clock drift, ring
       slots and reuse
     - 2 tiles, 5 rounds, ring of 4, at most 2 faults
     - 1,475,718
     - 127 s
   * - Pipeline
     - Cycle by cycle: header and payload stages, valid bitmap, raw log,
       detector ring, builder with substitution, windows, engine reads,
       hard deadline, release and abort, one single-port bank
     - 1 tile, 7 rounds, ring of 5, 6 cycles per round
     - 4,909,294
     - 97 to 103 s
   * - Drift
     - The timer against an unbounded stream with a drifting clock
     - 1 tile, unbounded rounds
     - 10
     - under 1 s
   * - Drift with gaps
     - The same with gaps of up to 9 lost rounds, each long enough for up
       to three slips, and the realignment after each gap
     - 1 tile, unbounded rounds
     - 285
     - under 1 s

The messages model proves that every live tile-round ends received exactly
once or erased, never both and never neither (the last as a liveness
property, which also rules out deadlock), that no live round is unresolved
past its deadline, and that every non-empty slot belongs to its own round
within the ring. It also proves that a good first transmission arriving
within one round period is never erased and never dropped by the window,
with the chip's timer ticking before or after each packet and drifting by
up to one round. The pipeline model proves the same outcome properties
cycle by cycle, and also that a slot is never written while an older round
still holds it, that the builder consumes rounds in order and only once
they are resolved, that each built round's raw row holds its own data or
its substitute, that the engine reads the expected detector rows, and that
every window ends. Cover points check that duplicates, late copies, full-queue drops, slot
reuse, drift slips and anchors all occur, and that a coasting timer is held by
an older first transmission and jumps to a packet beyond the window. The
drift model with gaps proves that the timer never drifts by more than the
slips of one gap plus one round, so it realigns after every gap, and that
no good first transmission after a gap is erased or dropped by the window.

The models are scaled down. In the messages model ``REPLAY_DEADLINE`` and
``LATE_ROUNDS`` are 3, ``RETRY_ROUNDS`` is 1 (requests at r + 1 and r + 2,
so one retry remains), ``AHEAD_ROUNDS`` is 1 and ``MISS_ROUNDS`` is 1. The
ring of 4 is ``REPLAY_DEADLINE`` + ``AHEAD_ROUNDS``, the smallest size at
which a reuse meets a held slot without meeting an unresolved round. The
pipeline model uses the same values, a hard deadline of 4 rounds and
windows of one commit and one buffer round. The drift model keeps the
reset values.

The messages model merges states that differ only in values that no rule
reads again. A released round's received, erased and good-first marks are
cleared, a received round's good-first mark is cleared, a corrupted packet
in flight keeps only its CRC flag, and once the front end has idled to its
last step the drift and the free ticks stay at zero. Because none of these
values is read again, the merge leaves no behaviour out and the list below
is unchanged by it. The check that a live round is resolved past its
deadline, and the liveness property, now apply to the rounds not yet
released. A release of a live round that is neither received nor erased is
an error, so a released round was resolved when it left.

What the models leave out:

* Messages model: more than two faults in a run, more than three packets in
  flight, a replay queue deeper than one, the window commit (a resolved
  round is released at any time, in order), the data, the 16-bit wrap,
  allocation and freeing in mid-stream (tile 1 is allocated from round 1
  only), and a drift of more than one round. The phase counter is abstract:
  a tick happens at most one round ahead of the front end plus the drift,
  and after the front end's last round the timer runs freely, so that a hold
  by an old copy never waits past the model's horizon. A hold sets the
  drift as an anchor does and keeps ``cur``; the count of skipped period
  ends is not modelled.
* Pipeline model: more than one tile, drift and the anchor (the stream stays
  aligned with the timer), replay requests (the link is an adversary that
  may send any round already sent, good or bad, at most twice and at most
  two packets per round), multi-word rows, SECDED, the scrubber, restarts,
  seam windows and the decode time of the engine beyond its two reads.
* Drift model: replays and tiles other than one. A slip of one round is
  allowed only after three free ticks without an anchor, which stands for
  the 50,000 rounds that 20 ppm needs. With gaps, a gap longer than 9 lost
  rounds (more than three slips). One of 12 on a fast clock puts the timer
  so far ahead that the first packet after the gap is erased before it
  arrives, which is kept as an expected failure. On a slow clock the same
  gap leaves the first packet after it beyond the window: it is dropped and
  moves the timer forward, and its round is then requested, which the
  model cannot show because it has no replays.

Decisions taken while modelling:

* A duplicate first transmission anchors the timer. Without this, a replay
  that overtook the first transmission left the timer free-running, and
  after a slip it requested rounds not yet sent.
* The front end ignores a request for a round that it has not sent yet.
* Erasure applies when ``cur`` − r reaches or passes ``REPLAY_DEADLINE``,
  so an anchor that moves ``cur`` by more than one never skips it.
* A packet reserves its slot at the header (state Filling). The deadline
  does not erase a Filling slot. A good CRC keeps the round, a bad CRC
  after the deadline erases it.
* Each tile keeps a release point, and a packet older than it is a late
  copy. A slot freed by a commit is otherwise Empty, and a late copy of a
  consumed round would be accepted a second time.
* A packet or an erasure that needs a held slot aborts the oldest windows
  first. The ring must hold at least ``REPLAY_DEADLINE`` +
  ``AHEAD_ROUNDS`` + 1 rounds (see Slot reuse). In the pipeline model a
  ring of 4 passed and a ring of 3 failed.
* Packets of a tile that is not live never anchor the timer.
* After two ticks without an anchor the timer coasts and realigns to any
  first transmission, forward at once or by waiting, and never moves back
  (see Current-round timer). Holding for one period per packet was tried
  first: the drift model with gaps then failed, because a single packet
  between two long gaps took only one round of the lead away.

Counterexamples found:

.. list-table::
   :header-rows: 1

   * - Case
     - Model
     - Result
   * - A free-running timer on a fast clock, without the anchor
     - Drift, kept as an expected failure
     - After repeated slips, a good first transmission is erased
   * - The anchored timer after a gap long enough to slip twice
     - Drift with gaps, before the coasting rule
     - The timer ran two rounds ahead, never re-anchored, and erased good
       rounds. Fixed by the coasting rule in Current-round timer; now a
       passing check
   * - A hold that cancels one period end, with single packets between
       long gaps
     - Drift with gaps, during development
     - The lead grew by a slip per gap and shrank by one round per packet,
       until a good first transmission was erased; fixed by waiting
       cur − (r + 1) periods
   * - A gap of four slips of a fast clock
     - Drift with gaps of 12 rounds, kept as an expected failure
     - The timer is five rounds ahead when the stream resumes, and the
       first packet after the gap is erased before it arrives
   * - A replay overtakes the first transmission, which becomes a duplicate
     - Messages, during development
     - The timer stopped anchoring; fixed by the first decision above
   * - A fast timer requests a round that the front end has not sent
     - Messages, during development
     - The front end saw a request it did not expect; fixed by the second
       decision above
   * - A ring of 3 slots: a round erased at its deadline, then a packet
       that reuses its slot before the builder has consumed it
     - Pipeline, ring of 3
     - The abort released a round that the builder had not built; gives
       the ring size rule in Slot reuse

Each counterexample is a directed test of the link receiver, listed with its
stimulus and expected behaviour in the test plan.

Timing
------

Current-round timer
~~~~~~~~~~~~~~~~~~~

The current round is a 24-bit counter that you read in ``CURRENT_ROUND``. It
is 0 after reset and holds until you set ``CTRL.START`` and the
initialization sweep has finished. From then on a phase counter counts
cycles, and the current round advances by one at the end of every
``ROUND_PERIOD`` cycles. The phase counter compares with the register value
in force in each cycle. A round ends in the first cycle in which the cycles
counted since its start reach or pass ``ROUND_PERIOD``, so a value written
below that count ends the round at once. A ``ROUND_PERIOD`` of 0 or 1 acts
as 2. After a write that sets START while ``INIT_DONE`` is 1, the current
round first advances ``ROUND_PERIOD`` + 1 cycles after the edge of that
write. If START was set during the sweep, it first advances
``ROUND_PERIOD`` cycles after the edge at which ``INIT_DONE`` becomes 1.
``CURRENT_ROUND`` shows each new round one cycle after it changes. The timer
is anchored to the syndrome stream as section Link protocol states: an
anchor restarts the phase counter and may move the current round forward.
After two ticks in a row without an anchor the timer coasts. Then any first
transmission of a live round realigns it, one of a newer round r by moving
the current round forward to r + 1 at once, and one of an older round by
restarting the phase counter and skipping the next current − (r + 1) ticks,
so that the current round waits for the stream. The current round never decreases. Replayed packets never
affect the timer.

Each rule below that depends on the current round is evaluated at each round
boundary with the new current round and with the register values in force in
that cycle.

Command lead
~~~~~~~~~~~~

A timed command (ALLOC, MERGE, SPLIT, MEASURE) must name a round r that is
after current + ``CMD_LEAD`` and less than 2^22 rounds ahead of current, that
is CMD_LEAD < (r - current) mod 2^24 < 2^22, where current is the current round
in the cycle in which the command is taken from the command port. A
``CMD_LEAD`` below ``AHEAD_ROUNDS`` + 2 acts as ``AHEAD_ROUNDS`` + 2 in this
rule, because a packet may lead the current round by ``AHEAD_ROUNDS``, an
anchor may add one round, and the builder must not have started the round that
a command names. The horizon
of 2^22 rounds (about 4 s at one round per microsecond) keeps every queued
round within 2^23 of every other one, so the modulo compare between them stays
unambiguous. Section Commands gives the
exact rule, which also involves the last command round of each tile.

Receive window and replay timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive window reaches from current - LATE to current +
``AHEAD_ROUNDS``, where LATE equals ``REPLAY_DEADLINE``. A round r of a live
tile that has no good packet is requested on the replay stream when the
current round reaches r + ``MISS_ROUNDS``, and again each time the current
round reaches r + ``MISS_ROUNDS`` + n ``RETRY_ROUNDS`` for n of 1 and above,
while that is before r + ``REPLAY_DEADLINE``. When the current round reaches r
+ ``REPLAY_DEADLINE``, the round is erased. With the reset values a missing
round is requested at r + 2 and r + 4 and erased at r + 6. A value of 0
in ``MISS_ROUNDS``, ``RETRY_ROUNDS`` or ``REPLAY_DEADLINE`` acts as 1. Section
Link protocol states the remaining rules.

Window deadlines
~~~~~~~~~~~~~~~~

Each decoding window, of a tile or of a seam, has a last layer, whose round is
L. The window is late when the current round reaches L + SOFT and the window
has neither committed nor been aborted. It is aborted when the current round
reaches L + HARD. SOFT is ``DEADLINES.SOFT_DEADLINE`` and HARD is
``DEADLINES.HARD_DEADLINE``. A field value of 0 selects the default, which is
d for SOFT and the larger of 2d and REPLAY_DEADLINE + 2 for HARD, with d
the distance of the tile or merge. The second term keeps a window whose last
round waits out its whole replay deadline from being aborted in the round in
which that round is erased. The
deadlines count from L, not from the round in which the window became ready,
so a window whose rounds never arrive still times out. They also hold while
the extent of a tile window is still open, because a readout round inside its
span would make it the final window. Such a window is settled once no readout
round can fall into its span, which is when no queued MEASURE names a round in
it and its last round is not after current + ``CMD_LEAD``, so that every
MEASURE accepted from then on names a later round. A window at its hard
deadline is always settled, because L is then before the current round, so it
is aborted at L + HARD whether or not its rounds have arrived. Each window
keeps its own deadlines, also while a window ahead of it waits. The decode
time of a window with erased rounds is not bounded, so such a window can reach
its hard deadline after its last round is erased and be aborted. A seam window
cannot be ready before both tiles have committed its rounds, so its L is taken
from the tiles. For each tile of the merge, take the tile window whose commit
region holds the seam window's last layer. L is the later of the last layers
of these two tile windows. Each seam window of a merge has its own L, also
one that waits for an earlier window of the same merge.

``hold_logical_clock_o`` and ``STATUS.HOLD`` are high while at least one
window is late. The output rises at most 4 cycles after the round boundary at
which a window becomes late, and falls at most 4 cycles after the last late
window has committed or been aborted. An aborted window commits nothing,
clears its tile's carry row and marks the frame of its tile untrusted, or of
both tiles for a seam window. Its rounds still count as committed, so every
tile-round commits once and in order. The seam windows of two merges, also of
two merges with the same seam owner, can commit in either order, because the
two seam decoders run them independently. Either seam decoder can run any
seam window, and the windows of one merge commit in order.

The 64-round rings of the window store must hold a window of up to 32 layers,
the round before it, the hard deadline after it and the rounds ahead of the
current round. Keep 33 + HARD + ``AHEAD_ROUNDS`` at or below 64. Beyond that
the link receiver aborts the oldest window of a tile to free a ring slot.

Commands
--------

The control processor sends one 64-bit command word per transfer. The block
takes at most one command per cycle and checks each command against the
projected state of the tiles, which is the state that all accepted commands
will leave. An accepted timed command enters the timed queue of every tile
that it names, in the same cycle, and takes effect at the round boundary of
its round in the data, whatever the time on the wall clock. FRAME and FENCE
take effect at once. A rejected command changes no state and produces one
ERROR word.

.. list-table:: Command word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - ROUND
     - round at which the command takes effect
   * - 31:24
     - RESERVED
     - zero
   * - 37:32
     - LENGTH
     - MERGE length L in rounds
   * - 41:38
     - DISTANCE
     - ALLOC code distance d
   * - 43:42
     - BASIS
     - basis
   * - 47:44
     - TILE_B
     - second tile
   * - 51:48
     - TILE_A
     - first tile
   * - 59:52
     - ID
     - command id, echoed in every reply
   * - 63:60
     - OPCODE
     - opcode

.. list-table:: Opcodes
   :header-rows: 1

   * - Value
     - Opcode
     - Fields used
     - Reply when accepted
   * - 1
     - ALLOC
     - TILE_A, BASIS, DISTANCE, ROUND (A)
     - none
   * - 2
     - MERGE
     - TILE_A, TILE_B, BASIS, LENGTH, ROUND (S)
     - OUTCOME
   * - 3
     - SPLIT
     - TILE_A, TILE_B, BASIS, ROUND (E)
     - none
   * - 4
     - MEASURE
     - TILE_A, BASIS, ROUND (M)
     - OUTCOME
   * - 5
     - FRAME
     - TILE_A, ROUND (any value, not echoed)
     - FRAME
   * - 6
     - FENCE
     - TILE_A, TILE_B, ROUND (echoed, any value)
     - FENCE

Every field that an opcode does not use must be zero, and ID may hold any
value. The BASIS of a MERGE is Z for a ZZ merge and X for an XX merge. The
BASIS of a SPLIT is the basis in which the seam qubits are read out. The
tiles of a MERGE or SPLIT may come in either order. A FENCE names two tiles,
or one tile when TILE_B equals TILE_A.

.. list-table:: Basis values
   :header-rows: 1

   * - Value
     - Basis
   * - 0
     - Z
   * - 1
     - X

Projected state
~~~~~~~~~~~~~~~

For each tile the command controller keeps the projected state that the
checks use: live or free, the distance d, the open merge (partner tile, S and
L of an accepted MERGE whose SPLIT has not been accepted yet), the last
closed merge (partner tile and E) and the last command round, which is the
round of the last accepted timed command that names the tile. An accepted
command updates it as follows.

* ALLOC at A makes the tile live with distance d.
* MERGE at S opens a merge on both tiles.
* SPLIT at E closes the merge on both tiles.
* MEASURE at M makes the tile free.
* Each timed command sets the last command round of every tile that it names
  to its round.

A merge ends at E = S + L whether or not its SPLIT is accepted. A MERGE or
MEASURE whose round is after E of an open merge of a tile that it names
therefore closes that merge on both tiles before its own checks, as its SPLIT
would have done: both tiles' last command round becomes E, and the merge
becomes their last closed merge. A rejected command closes nothing. A SPLIT
that arrives after such a close is rejected with ``NOT_MERGED``, or with
``NOT_ALLOCATED`` when a MEASURE closed the merge and freed the tile, because
the rounds of a tile's commands must increase.

The same-pair check of ``TILE_BUSY`` matches when either tile's last closed
merge names the other tile with E = S - 1. An ALLOC does not clear the last
closed merge. The controller forgets an open or closed merge once its E lies
between 2^21 and 5 x 2^21 rounds behind the current round, so that the 24-bit
round comparisons never wrap. Commands about such old rounds are rejected
anyway, and only their error code can differ.

FRAME and FENCE change no projected state. A command that names a tile with
queued commands is checked against the state that those commands will leave,
and it is queued behind them. Because the rounds of one tile's commands must
increase, the commands of a tile take effect in the order in which they were
accepted.

Rejections
~~~~~~~~~~

The checks run in the order of the table below, and the first that fails
gives the error code. The ERROR word carries that code.

.. list-table:: Error codes
   :header-rows: 1

   * - Value
     - Code
     - Raised when
   * - 1
     - BAD_OPCODE
     - OPCODE is not 1 to 6.
   * - 11
     - UNSUPPORTED
     - The opcode is MERGE or SPLIT in variant B.
   * - 2
     - BAD_FIELD
     - A tile field that the opcode uses is 8 or more, RESERVED is not zero, a
       field that the opcode does not use is not zero, BASIS is 2 or 3, or
       TILE_A equals TILE_B in a MERGE or SPLIT.
   * - 3
     - BAD_DISTANCE
     - An ALLOC names a distance that is not odd or lies outside 3 to 13, or
       a MERGE names two tiles that are both live in the projected state with
       different distances.
   * - 2
     - BAD_FIELD
     - A MERGE length is below the distance of TILE_A in the projected state,
       or below 3 when TILE_A is free. This check follows the distance check.
   * - 4
     - NOT_ADJACENT
     - The tiles of a MERGE or SPLIT are not neighbours.
   * - 5
     - BAD_BASIS
     - A MERGE is ZZ between vertical neighbours or XX between horizontal
       neighbours, or a SPLIT between horizontal neighbours has basis Z or
       one between vertical neighbours has basis X.
   * - 7
     - NOT_ALLOCATED
     - A MERGE, SPLIT or MEASURE names a tile that is free in the projected
       state.
   * - 6
     - TILE_BUSY
     - An ALLOC names a live tile; a MERGE or MEASURE names a tile with an
       open merge whose E is not before the command's round; or a MERGE at S
       names the same two tiles as a merge that closed with E = S - 1, whose
       timelike seam edges between E and S would belong to neither merge.
   * - 8
     - NOT_MERGED
     - A SPLIT names two tiles whose open merges are not with each other, or
       its round is not S + L of that merge.
   * - 9
     - PAST_ROUND
     - A timed command's round is not after current + ``CMD_LEAD``, or is
       2^22 or more rounds ahead of current, or, for a
       tile that it names, not after the tile's last command round while the
       current round has not yet reached that round.
   * - 10
     - QUEUE_FULL
     - A tile that the command names already holds 4 timed commands whose
       rounds the builder has not started to build.
   * - 0
     - NONE
     - Never raised, and never seen in an ERROR word.

FRAME and FENCE can fail only with ``BAD_FIELD``, and they may name a free
tile.

The last-command-round part of ``PAST_ROUND`` applies only while that round
has not been reached. Once the current round has reached a tile's last
command round, only the ``CMD_LEAD`` check applies, so a tile that has been
idle for longer than 2^23 rounds never rejects a valid command because of a
stale round.

A timed command leaves its tile's count of 4 when the builder starts to build
its round, which depends on the arrival of packets. To provoke ``QUEUE_FULL``
deterministically, name rounds far enough ahead that the builder cannot reach
them during the test.

Results
-------

The block answers with one 64-bit result word per transfer.

.. list-table:: Result word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - ROUND
     - round, per kind
   * - 43:24
     - INFO
     - information, per kind
   * - 47:44
     - TILE_B
     - second tile, per kind
   * - 51:48
     - TILE_A
     - first tile, per kind
   * - 59:52
     - ID
     - id of the command that the word answers
   * - 63:60
     - KIND
     - result kind

.. list-table:: Result kinds
   :header-rows: 1

   * - Value
     - Kind
     - TILE_A, TILE_B
     - ROUND
   * - 1
     - OUTCOME
     - tiles of the MERGE as in the command, or the MEASURE tile and 0
     - S of the merge, or M of the readout
   * - 2
     - FRAME
     - the tile and 0
     - committed-through round of the tile
   * - 3
     - FENCE
     - as in the command
     - as in the command
   * - 4
     - ERROR
     - as in the command
     - as in the command

.. list-table:: Outcome info
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 38:24
     - RESERVED
     - zero
   * - 40:39
     - BASIS
     - basis of the merge or readout
   * - 41
     - READOUT
     - 1 for a MEASURE outcome, 0 for a merge outcome
   * - 42
     - UNTRUSTED
     - the outcome may be wrong (section Frames and outcomes)
   * - 43
     - VALUE
     - the outcome, 1 for -1

.. list-table:: Frame info
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:24
     - RESERVED
     - zero
   * - 40
     - LIVE
     - the tile holds a patch
   * - 41
     - UNTRUSTED
     - the tile's frame is untrusted
   * - 42
     - Z
     - Z frame bit
   * - 43
     - X
     - X frame bit

.. list-table:: Error info
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:24
     - RESERVED
     - zero
   * - 43:40
     - CODE
     - error code

A FENCE word has INFO zero. The ERROR, FENCE and FRAME words echo the
command's 4-bit tile fields as they were received, also when a tile field was
out of range.

Result slots
~~~~~~~~~~~~

The result FIFO has 32 slots. Each command reserves one slot when it is taken
from the command port, because any command may be rejected. An ALLOC or SPLIT
that is accepted gives its slot back, and every other command keeps it until
its word has been transferred on the result stream. ``cmd_tready_o`` is low
while no slot is free, so no result word is ever dropped. A result stream
that is never drained therefore stops the command stream once 32 commands
hold a slot.

Result order
~~~~~~~~~~~~

ERROR and FRAME words, and FENCE tokens that are ready at once, become ready
in the cycle in which their command is checked, in command order and at most
one per cycle. OUTCOME words become ready when their value is final. The
result stream keeps these orders:

* ERROR and FRAME words leave in command order with respect to each other.
* The OUTCOME words of one tile leave in the order of their commands. A merge
  outcome belongs to both of its tiles.
* A FENCE token leaves after every OUTCOME word of its tiles whose command
  was accepted before the FENCE, and after the byproduct of every SPLIT of
  its tiles accepted before it has been folded into the frames. The same
  holds for the byproduct of a merge of its tiles that a MERGE or MEASURE
  accepted before the FENCE closed without a SPLIT. A FENCE whose tiles have
  nothing outstanding is ready at once.
* Words that become ready in the same cycle leave in this order: the words of
  the command being checked, then FENCE tokens whose wait ended, in command
  order, then OUTCOME words in ascending order of tile, where a merge outcome
  counts as its lower tile. A FENCE's wait ends in a cycle after the last
  OUTCOME word that it waits for has become ready, so the two never become
  ready in the same cycle.

Any other order between words, for example between the OUTCOME words of
different tiles that become ready in different cycles, or between an OUTCOME
and an ERROR, is free, and a test must not rely on it.

One tile's wait never delays another tile. A tile may complete further
patches while the final window of an earlier patch still decodes, and the
frame unit then keeps that tile's allocation and readout events until each
can take effect, without holding back the raw events, windows or OUTCOME
words of any other tile, at every register setting.

Frames and outcomes
-------------------

Frames
~~~~~~

For each tile the frame unit keeps the X frame bit, which records the X
corrections that flip Z_L on the west column, and the Z frame bit, which
records the Z corrections that flip X_L on the north row. The cut parity of
each committed window of the Z graph is XORed into the X frame bit and that of
the X graph into the Z frame bit, as the chapter "Lattice and decoding rules",
section Commit rules, states. A window releases its corrections, carry row
and cut parities only after the whole window has decoded without an
uncorrectable error, so a restart or an abort never applies them twice or in
part.

The frame unit also keeps an offset bit per graph, the decoder-corrected
product of all stabilizers of that graph in the allocation round A. The offset
is 0 for the graph of the allocation basis. For the other graph it is the XOR
of the raw values of its stabilizers at A and the committed corrections of
its bottom time-boundary edges at A + 1. The offsets relate the logical
operators on the opposite edges: the product of all Z stabilizers equals Z_L
on the west column times Z_L on the east column, and the product of all X
stabilizers equals X_L on the north row times X_L on the south row.

An ALLOC takes effect in the frame unit when the builder sends its allocation
event: when it starts to build round A, or, when round A is erased, when it
builds the first later round of the patch that is not erased, or its first
merge start or readout round if that comes first (chapter "Lattice and
decoding rules", section Offsets). If the readout outcome of the tile's
previous patch has not been formed by then, the ALLOC takes effect as soon as
it has. It then clears the tile's frame bits, offsets and untrusted flag and
sets the committed-through round to A - 1. The windows of the patch that
commit before the ALLOC takes effect, as when its first rounds are erased, do
not wait for it: the frame unit holds their parities and applies them, in
order, as the ALLOC takes effect, so the frame bits, offsets and
committed-through round are those that the windows would give if they had
committed after it. This holds for every window of the patch, also one that
holds a merge start or the readout round, whose frame sample or readout
outcome is taken once the ALLOC has taken effect, and for the windows of the
patches after it, which are applied after their own ALLOC. The allocation
event always names round A. When its erased flag is set, no stabilizer
product of the other graph is known, so the offset
stays 0, the frame is marked untrusted and ``FAULT_ALLOC_ERASED`` is logged
with the tile and A. A FRAME reply gives the frame bits through the
committed-through round c in its ROUND field, which is the last round of the
commit region of the tile's last committed or aborted window, or A - 1 while no
window of the patch has ended. The frame bits include the byproduct of a split at E of c or
earlier only once its seam window has finished. To read a frame that a test
can predict exactly, wait for the token of a FENCE on the tile, sent after the
SPLIT, before you send FRAME. LIVE is 1 from the moment the ALLOC takes effect
until the readout outcome of the tile has been produced. While LIVE is 0 the
frame bits and the round keep the values of the last patch, or 0 after reset.

Merge outcomes
~~~~~~~~~~~~~~

A merge that starts at S measures the joint parity of its two patches, Z_L Z_L
for a ZZ merge and X_L X_L for an XX merge. Its OUTCOME value is the XOR of:

* the raw product of the seam stabilizers at S;
* the outcome-cut parity of the seam window;
* the committed parity of both tiles' facing edges at layer S in the measured
  graph;
* the frame term of each tile, sampled through round S - 1.

The frame term of a tile in a ZZ merge is its X frame bit when the merge is
on its west edge, and its east X frame bit XOR its Z-graph offset when the
merge is on its east edge. The frame term of a tile in an XX merge is its Z
frame bit when the merge is on its north edge, and its south Z frame bit XOR
its X-graph offset when the merge is on its south edge. The east X frame bit
and the south Z frame bit are kept like the frame bits from the high cut
parities of the commit records (chapter "Lattice and decoding rules", section
Tile windows during a merge), cleared at ALLOC, and they take the byproducts of
the tile's splits as the X and Z frame bits do. The offset in the frame term
includes the closure parities of the same splits whose byproducts the sample
includes, those of the tile with E before S. The tile's measured logical
on its east column or south row differs from the one on its west column or
north row by the product of that graph's stabilizers, which the offset holds,
and by the corrections that cross one column and not the other, which the two
frame bits hold.

Split byproducts
~~~~~~~~~~~~~~~~

A split at E folds its byproduct, the seam readout parity XOR the byproduct
parity of the seam windows, into the frame of the seam owner. The seam readout
parity is the readout of seam qubit 0 in round E, where the seam crosses the
logical that the split basis reads. The byproduct parity and the outcome-cut
parity are defined in the chapter "Lattice and decoding rules", section Seam
windows. The byproduct goes into the frame of the seam owner: its Z frame bit
and south Z frame bit after a ZZ merge, its X frame bit and east X frame bit
after an XX merge.

The seam readouts also close the facing stabilizers of the merge's other graph
in both tiles, which changes the product of that graph's stabilizers. The
frame unit adds each tile's closure parity to its offset of that graph. The
closure parity is the XOR of the seam readouts of round E at the tile's chain
nodes, readouts 0 to d - 2 for the west tile of a ZZ merge and the south tile
of an XX merge and readouts 1 to d - 1 for the other tile, and the tile's
closure flip parity from the seam windows (chapter "Lattice and decoding
rules", section Offsets). The byproduct and the closure parities take effect
together. Until then the split is pending on both tiles. A frame sample for a merge that starts at S waits
only for the pending splits of the tile with E before S and includes only
their byproducts. A readout outcome at M waits only for the pending splits
with E before M. A seam window that is aborted completes its pending split
with a byproduct and closure parities of 0 and marks both tiles' frames
untrusted.

Readout outcomes
~~~~~~~~~~~~~~~~

A MEASURE at M in basis Z reads Z_L, the parity of the readouts of the data
qubits (i, 0), XOR the tile's X frame bit after its final window. In basis X
it reads X_L, the parity of the readouts of the data qubits (0, j), XOR the Z
frame bit. The final window of the tile commits through M.

Untrusted results
~~~~~~~~~~~~~~~~~

A tile's frame becomes untrusted when one of its windows is aborted, when a
seam window of one of its merges is aborted, or when the split round E is
erased in the seam owner's stream, which marks both tiles and logs
``FAULT_SPLIT_ERASED``, or when every round of a patch before its first merge
start or readout round is erased, which logs ``FAULT_ALLOC_ERASED``. The flag stays set until the tile's next ALLOC takes
effect (section Frames), and ``UNTRUSTED`` shows it. An OUTCOME is
untrusted when the frame of one of its tiles is untrusted when the outcome is
formed. A readout outcome is also untrusted when its round M is erased, which
logs ``FAULT_READOUT_ERASED`` and gives the outcome the value 0, without
marking the frame.

Rebuilt windows
~~~~~~~~~~~~~~~

A tile window that reads an uncorrectable detector-ring word has its rows
rebuilt from the raw ring (``FAULT_RING_UNCORRECTABLE``). An uncorrectable raw
log word that the rebuild reads erases its round as in the first build. The
rebuild logs ``FAULT_LOG_UNCORRECTABLE`` with the tile and round, writes the
last good row and the erased tag into the raw row, and completes, so the
window is decoded again. The rules below apply.

* A lost raw header erases the round, and its tag is taken from the detector
  header of the same round, which holds the same tag.
* When the detector header is lost as well, the round is erased and counts
  as newly erased. Its round number is that of the slot. Its tag is derived
  from the round before it and, when the lane has finished the next round,
  from that round's raw header, which the rebuild then reads as well. The
  tag of the round before is copied with the erased flag set and the TOP,
  BOTTOM and READOUT flags clear, and the fields below are set from the
  rounds around it.

  * After a TOP flag the round is the readout round M, so READOUT is set and
    the graphs with that TOP flag become absent.
  * If the next round is merged or split, the round is S after a round
    without merge, or a merged round otherwise, and takes the seam fields of
    the next round. If it is not, the round is E after a merged round and a
    round without merge otherwise.
  * Round A of a patch has no round before it. It is written with the other
    type absent, which the next round names by its absent or BOTTOM flag.

  The rebuild derives the tag only in the cases of the table below, where
  the rounds around the lost round fix its layout. Every other lost pair
  ends the rebuild as failed before the round's rows are written, and the
  scheduler aborts the window as for any failed rebuild
  (``FAULT_WINDOW_ABORT`` for a tile window, ``FAULT_SEAM_ABORT`` for a seam
  window). No ``FAULT_LOG_UNCORRECTABLE`` record is logged for that round.

  .. list-table::
     :header-rows: 1

     * - Lost round
       - Rebuilt when
       - Aborted when
     * - A
       - the next round's raw header is read and it is not M
       - the next round's header is lost or not yet built, or it is M
     * - M, announced by a TOP flag
       - the round before has its header read, has no absent graph and is
         not merged, and the next round, if read, is not merged
       - the round before is merged, has an absent graph or has lost both
         headers too, or the next round is merged
     * - any other round
       - the round before has its header read and has no absent graph, and
         the next round's raw header is read and it is not M
       - the next round's header is lost or not yet built, the next round
         is M, the round before has an absent graph (A, the rounds after an
         erased A, or M), or the round before has lost both headers too

  The round before the window's first round is the row before the window,
  and counts as read only when one of its headers is read. A lost pair on
  the last round of a window, other than an announced M, aborts whenever the
  lane has not yet built the next round. A round after an absent graph is not derived, because the lane
  masks a TOP flag on an absent graph and the tag cannot show whether the
  lost round is M.
* When a payload word of the row before the window is lost, the window's
  first round that is not erased serves as the reference of the rounds after
  it. Its raw row stands, and its detector row is written with the erased flag
  and zero detectors, so its time-like edges weigh zero. Rounds of the window
  before it are erased already. The lost round is logged.
* In the first window of a patch, the rebuild derives the other type's absent
  and BOTTOM flags again from the erased flags, with the rule for an erased
  allocation round (chapter "Lattice and decoding rules", section Detectors
  and defects), and writes the raw tag of every round whose tag changed.
* A newly erased round that carried a raw event sends it again with the
  erased flag: the readout event at M, and the seam owner's events at S and
  E. A seam event sent again carries basis Z, which the frame unit does not
  read.
* When a newly erased round moves the first round of the patch that is not
  erased, the rebuild sends the allocation event again, named A, with the
  products of the new first round, or erased when it reaches the first merge
  start or the readout round first. When every round of the window from A on
  is now erased, the event is sent erased when the rebuild ends (chapter
  "Lattice and decoding rules", section Offsets).
* A rebuild stops before it writes a row whose slot may already hold the
  round 64 later, and then answers failed. This can happen only to a seam
  window near its ring limit, which the scheduler then aborts with
  ``FAULT_SEAM_ABORT`` as at that limit. The rows that the rebuild wrote
  before it stopped belong to that window's rounds only.

A repeated raw event of the same tile, kind and round replaces the earlier
one in the frame unit. A rebuild sends one only for rounds that no committed
window has passed, so the earlier one has not been used. The frame unit finds
the earlier event where it is held and replaces the values below. A parked
event keeps its place in the tile's park queue.

.. list-table:: Repeated raw events
   :header-rows: 1
   :widths: 18 30 22 30

   * - Kind
     - Earlier event held as
     - Values replaced
     - Effect of the erased flag
   * - ``RAW_ALLOC``
     - parked allocation, or the allocation of the live patch
     - erased flag, products
     - offset 0, frame untrusted, ``FAULT_ALLOC_ERASED`` with the tile and A
   * - ``RAW_READOUT``
     - parked readout, or the readout that the tile holds
     - erased flag, parity
     - outcome 0 and untrusted, ``FAULT_READOUT_ERASED`` with the tile and M
       when the outcome is formed
   * - ``RAW_SEAM_START``
     - merge record of the owner and S
     - erased flag, seam product
     - seam product 0
   * - ``RAW_SEAM_SPLIT``
     - merge record of the owner and E
     - erased flag, seam readout parity, closure readouts
     - both frames untrusted, ``FAULT_SPLIT_ERASED`` with the owner and E

The replaced values take effect as if the repeated event had come in place of
the earlier one. When the allocation of the live patch is replaced with new
products, the offset of the other graph takes the new products in place of
the old ones, and the corrections that commit records have added stay in it.
When it is replaced with the erased flag, the frame is marked untrusted and
``FAULT_ALLOC_ERASED`` is logged at once.

An erased flag is never cleared, because a rebuild erases rounds and never
restores them. A repeated event whose earlier event was erased changes
nothing and logs no fault, so the fault record of the earlier event is the
only one for its round. A fault record is logged for the repeated event only
when it erases an event that was not erased. No fault record is logged for an
event that was not erased, so no record has to be withdrawn.

Registers
---------

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - read only; a write returns SLVERR and changes nothing
   * - RW
     - read and write
   * - W1S
     - writing 1 sets the bit, writing 0 has no effect
   * - W1C
     - writing 1 clears the bit, writing 0 has no effect
   * - WO
     - write only; reads return 0
   * - POP
     - a read returns the oldest entry and removes it; a write returns SLVERR

Reserved bits read as 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Register
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - block identifier
   * - 0x004
     - CONFIG
     - RO
     - build parameters
   * - 0x008
     - CTRL
     - RW
     - start and scrubber enable
   * - 0x00C
     - STATUS
     - RO
     - initialization, hold and timer state
   * - 0x010
     - ROUND_PERIOD
     - RW
     - cycles per round
   * - 0x014
     - CURRENT_ROUND
     - RO
     - current round
   * - 0x018
     - CMD_LEAD
     - RW
     - command lead in rounds
   * - 0x01C
     - LINK_TIMING
     - RW
     - replay and receive window timing
   * - 0x020
     - DEADLINES
     - RW
     - window deadlines
   * - 0x024
     - SCRUB_INTERVAL
     - RW
     - cycles between scrub reads of a bank
   * - 0x03C
     - COUNTER_CLEAR
     - WO
     - clears every counter
   * - 0x040
     - COUNTER_BASE
     - RO
     - first of 16 counters, one word each
   * - 0x080
     - FAULT_STATUS
     - RW
     - fault log level and overflow
   * - 0x084
     - FAULT_DATA
     - POP
     - oldest fault record
   * - 0x088
     - UNTRUSTED
     - RO
     - untrusted frame flags
   * - 0x08C
     - ENGINE_CYCLES_MAX
     - RO
     - largest engine time

Every other address from 0x000 to 0xFFC is unmapped.

.. list-table:: Fields of ID
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:0
     - ID
     - RO
     - 0x50534351
     - "PSCQ" in ASCII

.. list-table:: Fields of CONFIG
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - SURGERY_EN
     - RO
     - A: 1, B: 0
     - the ``SURGERY_EN`` parameter
   * - 7:4
     - GRID_ROWS
     - RO
     - 2
     - the ``GRID_ROWS`` parameter
   * - 11:8
     - GRID_COLS
     - RO
     - 4
     - the ``GRID_COLS`` parameter
   * - 15:12
     - MAX_DISTANCE
     - RO
     - 13
     - the ``MAX_DISTANCE`` parameter

.. list-table:: Fields of CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - START
     - W1S
     - 0
     - starts the current-round timer; only a reset clears it
   * - 1
     - SCRUB_EN
     - RW
     - 1
     - enables the scrubber of every bank

.. list-table:: Fields of STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - INIT_DONE
     - RO
     - 0
     - the RAM initialization sweep has finished
   * - 1
     - HOLD
     - RO
     - 0
     - the value of ``hold_logical_clock_o``
   * - 2
     - RUNNING
     - RO
     - 0
     - the timer advances (START and INIT_DONE are both 1)

.. list-table:: Fields of ROUND_PERIOD
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - ROUND_PERIOD
     - RW
     - 480
     - clock cycles per round

.. list-table:: Fields of CURRENT_ROUND
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - CURRENT_ROUND
     - RO
     - 0
     - the current round

.. list-table:: Fields of CMD_LEAD
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - CMD_LEAD
     - RW
     - 4
     - rounds by which a timed command must lead the current round

.. list-table:: Fields of LINK_TIMING
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - MISS_ROUNDS
     - RW
     - 2
     - rounds from a round to its first replay request
   * - 7:4
     - RETRY_ROUNDS
     - RW
     - 2
     - rounds between replay requests for one round
   * - 15:8
     - REPLAY_DEADLINE
     - RW
     - 6
     - rounds from a round to its erasure, and LATE of the receive window
   * - 19:16
     - AHEAD_ROUNDS
     - RW
     - 2
     - rounds by which a packet may lead the current round

.. list-table:: Fields of DEADLINES
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - SOFT_DEADLINE
     - RW
     - 0
     - rounds after a window's last layer at which it is late, 0 for d
   * - 15:8
     - HARD_DEADLINE
     - RW
     - 0
     - rounds after a window's last layer at which it is aborted, 0 for the
       larger of 2d and REPLAY_DEADLINE + 2

.. list-table:: Fields of SCRUB_INTERVAL
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - SCRUB_INTERVAL
     - RW
     - 64
     - cycles between scrub reads of each bank, 0 acts as 1

.. list-table:: Fields of COUNTER_CLEAR
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - COUNTER_CLEAR
     - WO
     - 0
     - writing 1 clears every counter and ``ENGINE_CYCLES_MAX``

.. list-table:: Fields of FAULT_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - LEVEL
     - RO
     - 0
     - records in the fault log, 0 to 16
   * - 8
     - OVERFLOW
     - W1C
     - 0
     - a fault record was lost because the log was full

.. list-table:: Fields of FAULT_DATA
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 23:0
     - ROUND
     - POP
     - 0
     - round of the fault
   * - 27:24
     - TILE
     - POP
     - 0
     - tile of the fault
   * - 31:28
     - KIND
     - POP
     - 0
     - fault kind

.. list-table:: Fields of UNTRUSTED
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - UNTRUSTED
     - RO
     - 0
     - bit t is the untrusted flag of the frame of tile t

.. list-table:: Fields of ENGINE_CYCLES_MAX
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - ENGINE_CYCLES_MAX
     - RO
     - 0
     - largest engine time of one graph, saturating at 65535

``ENGINE_CYCLES_MAX`` is the largest engine time, from dispatch to the end of
peeling, of one graph in any decode of a tile or seam engine that ended
without an uncorrectable error or abort.

Counters
~~~~~~~~

Counter i is a read-only register at 0x040 + 4 i. Each counter is 32 bits
wide, 0 after reset, and saturates at 0xFFFFFFFF. Writing 1 to
``COUNTER_CLEAR`` clears every counter and ``ENGINE_CYCLES_MAX`` at the edge of
the write, and an event at that edge is not counted. Events reach the counters
one cycle after the unit that raises them, so this edge is the one after the
event in that unit. Events of several units, or of several RAMs, in one cycle
are all counted, although some reach their counter a few cycles later. A
command's ``CMD_ACCEPT`` or ``CMD_REJECT`` event reaches its counter at the
fourth edge after the command's handshake.

.. list-table:: Counters
   :header-rows: 1

   * - Index
     - Counter
     - Counts
   * - 0
     - PKT_GOOD
     - packets that passed every check
   * - 1
     - PKT_CRC
     - packets with a wrong CRC and malformed packets
   * - 2
     - PKT_STRAY
     - packets dropped for their tile, kind or tile state
   * - 3
     - PKT_DUPLICATE
     - packets for a round that already holds a good packet
   * - 4
     - PKT_LATE
     - packets dropped for their round (section Link protocol)
   * - 5
     - REPLAY_REQUEST
     - replay requests placed in the replay queue
   * - 6
     - REPLAY_DROP
     - replay requests dropped because the replay queue was full
   * - 7
     - ROUND_ERASED
     - tile-rounds erased at the replay deadline or for an uncorrectable raw
       log word
   * - 8
     - ECC_CORRECTED
     - single-bit errors corrected on a RAM read, scrub reads included
   * - 9
     - ECC_UNCORRECTABLE
     - uncorrectable errors detected on a RAM read
   * - 10
     - WINDOW_DONE
     - windows committed, of tiles and seams
   * - 11
     - WINDOW_LATE
     - windows that became late, once per window
   * - 12
     - WINDOW_ABORT
     - windows aborted, of tiles and seams
   * - 13
     - CMD_ACCEPT
     - commands accepted, FRAME and FENCE included
   * - 14
     - CMD_REJECT
     - commands rejected
   * - 15
     - WINDOW_RESTART
     - windows decoded again after an uncorrectable word, of tiles and seams

Fault log
~~~~~~~~~

The fault log is a FIFO of 16 records. Reading ``FAULT_DATA`` returns the
oldest record and removes it, and reading an empty log returns 0, which is
kind ``NONE``. A record that arrives while the log holds 16 records is lost
and sets ``FAULT_STATUS.OVERFLOW``, unless a read removes a record at the same
edge, in which case the record is kept. When a fault sets the overflow bit at
the same edge as a write that clears it, the bit stays set.

The log keeps the order in which faults are found. Records of one tile and
one kind appear in round order. The order between records of different tiles
or kinds is free.

.. list-table:: Fault kinds
   :header-rows: 1

   * - Value
     - Kind
     - Tile and round of the record
   * - 0
     - NONE
     - an empty log
   * - 1
     - WINDOW_ABORT
     - tile window aborted at its hard deadline or to free a ring slot; the
       tile and the window's first round
   * - 2
     - LOG_UNCORRECTABLE
     - uncorrectable raw log word, the round is erased, also when a rebuild
       reads the word; the tile and round
   * - 3
     - RING_UNCORRECTABLE
     - uncorrectable detector ring word, the window's rows are rebuilt from
       the raw ring and the window restarts; the tile and the window's first
       round. For a seam window, the seam owner if the owner's rows are
       rebuilt, else the partner, and the seam window's first round
   * - 4
     - ENGINE_UNCORRECTABLE
     - uncorrectable node table, peeling queue or detector word of a
       decoder, the window restarts; the tile, or the seam owner for a seam
       engine, and the window's first round
   * - 5
     - SEAM_ABORT
     - seam window aborted at its hard deadline, at its ring limit, after an
       uncorrectable seam store word, or because a tile's rebuild stopped at
       a slot that may hold the round 64 later; the seam owner and S of the
       merge
   * - 6
     - READOUT_ERASED
     - the readout round of a MEASURE was erased; the tile and M
   * - 7
     - SPLIT_ERASED
     - the split round was erased in the seam owner's stream; the seam owner
       and E
   * - 8
     - ALLOC_ERASED
     - every round of a patch before its first merge start or readout round
       was erased, so its offset is not known; the tile and A

Ordering and races
------------------

Wherever requests meet on one resource, the section that owns the resource
states the outcome:

* result words, in section Result order;
* a command that names a tile with queued commands, in section Projected
  state;
* a read and a write of one register, in section Register port rules;
* a counter event and a counter clear, in section Counters;
* a new fault record, a read of the log and a clear of the overflow bit, in
  section Fault log.

A command is checked with the register values of the cycle in which it is
taken from the command port, and a packet with the current round and the
register values of the cycle in which its first beat is taken, because the
receiver checks the header and reserves the slot at that beat. A register write
whose handshake is at the same edge is not yet seen by either.

Layer tag
---------

Every round of a tile has a 16-bit layer tag, which the builder writes into
the round's raw and detector rows and which the decoding rules read. It is not
visible at the ports, but the windows' commit records and corrections that
the testbench compares with the model depend on it.

.. list-table:: Layer tag
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ERASED
     - the round is erased
   * - 2:1
     - ABSENT
     - bit g: the graph has no detector in this round
   * - 4:3
     - BOTTOM
     - bit g: the graph's TD edges end on a time boundary
   * - 6:5
     - TOP
     - bit g: the graph's TU edges end on a time boundary
   * - 7
     - READOUT
     - the round is the readout round M
   * - 9:8
     - SEAM_PHASE
     - 0 no merge, 1 first merged round S, 2 later merged round, 3 split
       round E
   * - 11:10
     - SEAM_SLOT
     - merge slot of the seam
   * - 13:12
     - MERGED_SIDE
     - side of the tile that faces the seam: 0 west, 1 east, 2 north, 3 south
   * - 14
     - SEAM_OWNER
     - the tile is the seam owner
   * - 15
     - RESERVED
     - zero

In ABSENT, BOTTOM and TOP, bit 0 is the Z graph and bit 1 the X graph.
