Coquette-FHI interface specification
====================================

Coquette-FHI terminates one O-RAN 7.2x fronthaul port of an O-RU. Downlink
C- and U-plane messages arrive from the MAC, are judged against their
reception windows, and on-time U-plane data is held in a shared buffer until
its symbol's release cycle, when it is streamed to the beamformer. This
document specifies what is seen at the ports and registers. Field encodings
are those of the eCPRI and O-RAN dissectors of tshark.

Uplink IQ from the FFT and the PRACH extractor is compressed as it lands,
held in a capture buffer and sent as U-plane packets inside the Ta3 window.
The block answers and initiates eCPRI one-way delay measurements.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Ports
   * - ``clk_mac``
     - 390.625 MHz
     - MAC RX and TX
   * - ``clk_radio``
     - 491.52 MHz
     - everything else

- ``rst_mac_n`` and ``rst_radio_n`` are active low, asserted
  asynchronously and released inside the block through a two-flop
  synchronizer in their own domain.
- A reset of either domain resets both sides of every crossing. Its own
  side is reset asynchronously, and the other side from the second or
  third rising edge of the other clock after the assertion, never inside a
  cycle of that clock. Each side stays closed until the other side has
  been reset and released, so no beat written before a reset is read after
  it.
- While ``rst_radio_n`` is asserted alone, ``mac_rx_tready`` is low from
  the third rising edge of ``clk_mac`` after ``rst_radio_n`` falls. It
  changes only at rising edges of ``clk_mac``, except when ``rst_mac_n``
  asserts. A frame that was entering when either reset asserted is lost.
  If it had reached the core it is aborted, so nothing it did stays, and
  it is counted as an abort once the core is out of reset, unless the core
  itself was reset.
- A reset of ``clk_radio`` clears every register, counter, table and
  buffer. A reset of ``clk_mac`` alone clears only the MAC side.
- No port accepts a transfer while the logic behind it is in reset. After
  ``rst_radio_n`` is released, the registers stay in reset for two more
  cycles of ``clk_radio``. An APB access started in that time is held with
  ``pready`` low until they leave it, at most 3 wait cycles beyond its own,
  and then completes normally. ``mac_rx_tready`` rises within 16 cycles of
  ``clk_mac`` after the later of the two resets is released.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``mac_rx_tvalid``, ``mac_rx_tready``
     - in, out
     - 1
     - mac
     - ingress beat handshake
   * - ``mac_rx_tdata``
     - in
     - 64
     - mac
     - frame bytes from the destination address on, first byte in
       ``[63:56]``, no FCS
   * - ``mac_rx_tkeep``
     - in
     - 8
     - mac
     - valid bytes, ``[7]`` is the first; all ones except on the last beat,
       whose valid bytes are the leading ones
   * - ``mac_rx_tlast``
     - in
     - 1
     - mac
     - last beat of the frame
   * - ``mac_rx_tuser``
     - in
     - 1
     - mac
     - with ``tlast``: the frame is bad (FCS error or MAC abort)
   * - ``mac_rx_sof_ts``
     - in
     - 80
     - mac
     - with the first beat: PTP time of the start of frame,
       ``{seconds[47:0], nanoseconds[31:0]}``
   * - ``mac_tx_tvalid``, ``mac_tx_tready``
     - out, in
     - 1
     - mac
     - egress beat handshake
   * - ``mac_tx_tdata``, ``mac_tx_tkeep``, ``mac_tx_tlast``
     - out
     - 64, 8, 1
     - mac
     - egress frame bytes, as on ingress
   * - ``mac_tx_tuser``
     - out
     - 1
     - mac
     - with ``tlast``: drop the frame
   * - ``mac_tx_tag``
     - out
     - 8
     - mac
     - with the first beat: the frame's tag
   * - ``mac_txts_valid``, ``mac_txts_tag``, ``mac_txts_ts``
     - in
     - 1, 8, 80
     - mac
     - egress start-of-frame time of the frame with this tag, PTP format
       as ``mac_rx_sof_ts``
   * - ``bf_tvalid``, ``bf_tready``
     - out, in
     - 1
     - radio
     - beamformer beat handshake
   * - ``bf_tdata``
     - out
     - 128
     - radio
     - 4 REs, RE ``k`` of the beat in ``[32k+31:32k]`` with I in the low
       and Q in the high 16 bits
   * - ``bf_first``, ``bf_tlast``
     - out
     - 1
     - radio
     - first and last beat of a symbol
   * - ``bf_stream``
     - out
     - 6
     - radio
     - local stream
   * - ``bf_mu``, ``bf_frame``, ``bf_subframe``, ``bf_slot``, ``bf_symbol``
     - out
     - 2, 8, 4, 4, 4
     - radio
     - the symbol's numerology, frameId, subframeId, slotId and symbolId
   * - ``bf_prb``, ``bf_beam``
     - out
     - 9, 15
     - radio
     - PRB of the beat and its beamId
   * - ``fft_tvalid``, ``fft_tready``, ``fft_tdata[127:0]``, ``fft_tlast``
     - in, out, in, in
     -
     - radio
     - uplink IQ from the FFT, format of ``bf_tdata``
   * - ``fft_stream[5:0]``, ``fft_frame[7:0]``, ``fft_subframe[3:0]``,
       ``fft_slot[3:0]``, ``fft_symbol[3:0]``, ``fft_prb[8:0]``
     - in
     -
     - radio
     - uplink stream, symbol and PRB of the beat (see Capture)
   * - ``prach_*``
     - as ``fft_*``
     -
     - radio
     - PRACH IQ, same signals
   * - ``ulcmd_tvalid``, ``ulcmd_tready`` and the fields of Section
       commands
     - out, in, out
     -
     - radio
     - uplink section commands
   * - ``tod_valid``, ``tod_sec[47:0]``, ``tod_ns[31:0]``
     - in
     -
     - radio
     - time of the next 1PPS edge, captured when ``tod_valid`` is high
   * - ``pps``
     - in
     - 1
     - radio
     - one-cycle pulse, the 1PPS edge
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``,
       ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``, ``pready``,
       ``prdata[31:0]``, ``pslverr``
     -
     -
     - radio
     - APB4 register port
   * - ``irq``
     - out
     - 1
     - radio
     - level interrupt

Time base
---------

Local time is a 64-bit count of ``clk_radio`` cycles. It increments every
cycle. If ``pps`` is high in a cycle, local time in the next cycle is

    ``seconds * 491,520,000 + floor(nanoseconds * 1536 / 3125)`` (mod 2^64)

of the ToD word last captured. A word is captured in a cycle with
``tod_valid`` high, and it must be captured exactly 128 cycles before the
``pps`` it applies to (``tod_valid`` in cycle ``c``, ``pps`` in cycle
``c + 128``), with no other capture and no other ``pps`` in between. Any
other value than the one counting would give is a step: its size (new
minus expected, signed) is reported in ``TIME_STEP_LO/HI``, it is counted
and raises ``IRQ_TIME_STEP``. A read sees the size and the interrupt bit
from the fourth cycle after the ``pps`` cycle. The first alignment after
reset is not a step.

Because the lead is fixed, the block knows at the capture whether the
coming ``pps`` will step local time: it will unless the word equals local
time in cycle ``c`` plus 129. When it will, and also for the first
alignment after reset, the egress is held. No frame starts toward the MAC
from cycle ``c + 8`` up to and including the ``pps`` cycle (see Egress,
Scheduling). Frames may start again from cycle ``c + 129``. If no ``pps``
comes in cycle ``c + 128``, the hold ends in cycle ``c + 144``, and the
rules of this section are not kept for a later ``pps``.

Frames are counted from the epoch ``EPOCH`` (64-bit, in cycles): frame
count ``F = floor((t - EPOCH) / 4,915,200)``, taken on ``t - EPOCH`` modulo
2^64, and frameId is ``F`` mod 256. When local time is before the epoch, the
difference wraps, and frame 0 starts when local time reaches it. A subframe is 491,520 cycles. At
numerology ``mu`` a subframe holds ``14 * 2^mu`` symbols of
``L = 35,072 / 2^mu`` cycles, except that symbol 0 and symbol
``7 * 2^mu`` are 256 cycles longer. Symbol ``n`` of a subframe starts
``n * L + 256 * ([n >= 1] + [n >= 7 * 2^mu + 1])`` cycles after the
subframe. slotId is ``n div 14`` and symbolId ``n mod 14``.

The absolute slot of (frame count ``F``, subframe ``sf``, slot ``sl``) at
``mu`` is ``(F * 10 + sf) * 2^mu + sl`` modulo 2^16, and the absolute symbol
is ``absolute slot * 14 + symbolId`` modulo 2^16.

After a step or an epoch write the frame and symbol counters are derived
again, which takes at most 200 cycles. Until the first alignment after
reset, and while counters are derived, the timeline is invalid and nothing
is released. How messages are judged across these edges is given under
Windows (Steps and epoch writes).

Ingress
-------

Frames
~~~~~~

A frame is accepted in this order of checks. The first that fails drops
the frame and counts it once under the counter named.

.. list-table::
   :header-rows: 1

   * - Check
     - Counter
   * - destination address equals ``MAC_DA``, or is broadcast with
       ``CTRL.BCAST`` set, or ``CTRL.PROMISC`` is set
     - ``FILTER_DA``
   * - untagged with ``VLAN_CTRL.UNTAGGED`` set, or one 802.1Q tag
       (0x8100) whose VID is in an enabled ``VLAN_VIDn``, with
       ``VLAN_CTRL.TAGGED`` set
     - ``FILTER_VLAN``
   * - Ethertype equals ``ETHERTYPE`` (0xAEFE after reset)
     - ``FILTER_ETYPE``
   * - eCPRI revision 1 and C = 0 (the reserved bits are ignored)
     - ``ECPRI_HDR``
   * - message type 0, 2 or 5
     - ``ECPRI_TYPE``
   * - types 0 and 2: E = 1 and subsequence ID 0 in ``ecpriSeqid``
     - ``SEQ_SUBSEQ``
   * - types 0 and 2: the eAxC ID matches an entry (below)
     - ``UNKNOWN_EAXC``
   * - type 0: dataDirection = 1
     - ``UP_DIR``
   * - the eCPRI payload size does not exceed the bytes that follow the
       common header
     - ``LENGTH``
   * - SEQ_ID not a duplicate (below)
     - ``DUPLICATE`` of the entry

No other field is checked. payloadVersion, the filterIndex of downlink
messages and reserved fields have no effect.

The length is known only at the frame's end, so a message that fails it
has been passed on and is aborted there. Bytes after the payload are
padding and are ignored. A delay message with a length error counts under
``LENGTH`` and not ``DELAY_DROP``. A type 0 or 2 message that ends before
its application header is complete is passed on with the missing bytes
read as zero, and its payload size decides the rest as above.

Every frame that ends with ``mac_rx_tuser`` set, is cut by the ingress
FIFO filling, or is cut by a reset is counted once under ``ABORT``, and
only there, whatever checks it passed. Nothing it did stays. A frame cut by
the FIFO filling is also counted under ``OVERFLOW`` and raises
``IRQ_OVERFLOW``. The ingress FIFO holds 64 beats; the MAC is never
backpressured in operation, because the core drains it faster than
25 Gb/s except while a downstream unit stalls (see Downlink U-plane, Rate).
Downlink C-plane messages are taken back to back at 25 Gb/s whatever their
number of sections. The ``ABORT`` and ``OVERFLOW`` events of a frame cut or
lost by the FIFO filling are made when the MAC side cuts it, and
``IRQ_OVERFLOW`` and ``IRQ_ABORT`` rise with them, so the counter read
bound below holds for them while the FIFO stays full behind a stall.

Every counter event of a frame other than ``ABORT`` and ``OVERFLOW`` is
made only if the frame ends good.

eAxC entries and local streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The eAxC ID is split, from the top, into DU_port, BandSector, CC and
RU_port by the widths in ``EAXC_FIELDS``, which must add up to 16. The
DU_port width must be 2 or less. An ID matches entry ``n`` of the
direction's table (``EAXC_DL[n]`` or ``EAXC_UL[n]``) when it is enabled and
the ID equals the entry's ID with the DU_port bits ignored. The lowest
matching entry wins. U-plane messages use the downlink table and C-plane
messages the table of their dataDirection.

A local stream is an (entry, numerology) pair with index ``{n, mu}`` (6
bits). The streams of entry ``n`` are the numerologies set in its
``MU_MASK``. A C-plane message of section type 0 or 3 selects the stream
whose numerology equals the low four bits of frameStructure. If that stream
does not exist, the message is rejected as corrupt at the entry's default
stream, in either direction. An uplink type 3 with a PRACH value (12 to 15)
uses the default stream. Type 1 uses the default stream ``DEF_MU``. A
U-plane message is offered to every stream of its entry (see U-plane).

A stream ``{n, mu}`` is enabled when three bits are set: the enable of
its ``STREAM_DL`` or ``STREAM_UL`` register, the enable of entry ``n`` of
the same direction and the entry's ``MU_MASK`` bit ``mu``. Clearing any
one of them disables it. Every rule of this document that speaks of an
enabled or disabled stream, of either direction, means this, except that
the downlink streams held by an epoch write (see Release) are disabled for
everything but the register checks, which still read the three bits.

A downlink C-plane message is judged enabled or not at its arrival time
``a`` (see Windows). Its stream counts as enabled from the first cycle in
which it is enabled (``W + 1`` for an enabling write whose access phase is
``W``, and the cycle given in Release after an epoch write), so a message
that arrives before then is handled as for a disabled stream, however late
it is parsed. Both are local times, compared as every verdict taken from
``a`` is, so after a step back a C-plane message whose ``a`` is before that
cycle is handled as for a disabled stream even when it reaches the MAC
after the step.

A U-plane message is bound and matched with the enables and sections of its
streams as they are when it is parsed (see Ordering).

SEQ_ID
~~~~~~

SEQ_ID is checked per plane (downlink C-plane, uplink C-plane, U-plane),
entry and DU_port value, each with its own state: the expected next value
``E`` and the set of values received among the 32 below ``E``. Let
``d = (SEQ_ID - E)`` taken modulo 256 into [-128, 127].

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - first message of the state since reset
     - accepted, ``E = SEQ_ID + 1``; every value of the history (the 32
       values below ``E``) counts as received, so none of them is ever
       reordered or missing
   * - ``d >= 0``
     - accepted, ``E = SEQ_ID + 1``; the values skipped count as not
       received
   * - ``-32 <= d < 0``, value received before
     - dropped, counted ``DUPLICATE``
   * - ``-32 <= d < 0``, value not received
     - accepted, marked received, counted ``REORDER``
   * - ``d < -32``
     - accepted, counted ``REORDER``, state unchanged

When ``E`` moves from ``E0`` to ``E1``, the values ``E0 - 32`` up to
``E1 - 33`` leave the history. Each that was not received adds one to
``MISSING``. The state changes only when the message ends good. SEQ_ID
counters of entry ``n`` are at stream code ``{n, 3}`` of their plane.

Tickets
~~~~~~~

Each C-plane message that passes the checks above gets the next C-plane
ticket, and each U-plane message that passes them the next U-plane ticket.
C-plane tickets count both directions. A message also remembers how many
tickets of the other plane were given before it, and two waits follow:

- A U-plane message makes no lookup before every C-plane message that
  arrived before it has been resolved.
- A downlink C-plane message changes the section table only after every
  U-plane message that arrived before it has made all its lookups.

Every lookup of a U-plane message therefore sees the table with exactly
the C-plane messages that arrived before it applied, and never a later
one, however long its lookups take. A message that has a ticket and is
then aborted, rejected, found early or late, or matches nothing ends its
turn once it has been parsed past, so it holds up the other plane no
longer than that. A message dropped by the checks above gets no ticket
and holds up nothing. Uplink C-plane messages and C-plane messages that
store nothing do not wait for U-plane lookups.

The two waits cannot close a loop, because a C-plane message waits only
for U-plane messages that arrived before it, and those wait only for
C-plane messages that arrived before them. A downlink C-plane message that
waits holds up the C-plane messages behind it.

A downlink C-plane message waits at most 512 cycles for U-plane lookups.
This holds outside the first 1,024 cycles after a reset of ``clk_radio``
and while every symbol's last beat is accepted by the beamformer within
7,680 cycles of its release cycle. The wait therefore changes none of the
rules that depend on when an insert is made: an on-time message is never
dropped by a seal while it waits (see Section table), and the 1,024-cycle
rule of Disabling a stream holds as stated.

Windows
-------

Resolution
~~~~~~~~~~

The arrival time ``a`` of a message is its SOF timestamp converted like
ToD, to cycles. The reference frame is the frame containing ``a`` on the
current timeline. The MAC stamps frames on the timeline of ToD, and a
message whose ``a`` is more than one frame (4,915,200 cycles) from local
time when it is judged has no defined verdict. While the counters are
derived, local time here is that of the last valid cycle. The reference symbol is
symbolId for U-plane and startSymbolId for C-plane. With ``f`` the
message's frameId and ``f_r`` the reference frame's frameId, ``d = (f - f_r)`` taken modulo 256 into
[-128, 127] frames. The message's frame count is the reference frame's
count plus ``d``, and its air time is

    ``frame start + d * 4,915,200 + subframeId * 491,520 + symbol start``

where the symbol start is that of symbol ``n = slotId * 14 + symbolId`` of
the subframe at the stream's numerology. subframeId above 9, a slotId not
below ``2^mu``, or a symbolId above 13 makes the message corrupt, also
while the timeline is invalid. All
window arithmetic is modulo 2^32 with differences taken as signed.

Window edges
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plane
     - Early edge
     - Late edge
   * - DL U-plane
     - ``air - T2a_max_up``
     - ``air - T2a_min_up``
   * - DL C-plane
     - ``air - (T2a_max_up + Tcp_adv_dl)``
     - ``air - (T2a_min_up + Tcp_adv_dl)``
   * - UL C-plane
     - ``air - T2a_max_cp_ul``
     - ``air - T2a_min_cp_ul``

A message is early if ``a`` is before the early edge, late if after the
late edge, and on time otherwise; both edges are on time. Window values are
written in ns and used as ``floor(ns * 1536 / 3125)`` cycles. A message is
judged by the window set in force at ``a``: the active set if ``a`` is not
before the cycle at which it took effect, else the previous set. Early and
late messages are dropped and counted per stream.

Steps and epoch writes
~~~~~~~~~~~~~~~~~~~~~~

A message is judged from its arrival time ``a`` alone, on the frame grid of
the epoch in force at ``a``. The cycle in which it reaches the window check
never changes its verdict:

- A ToD step moves local time but not the frame grid, so it changes no
  verdict. A message stamped before the step and judged after it gets the
  verdict it would have had without the step. While the counters are
  derived, messages are judged on the frame of the last valid cycle.
- A write of ``EPOCH_HI`` whose access phase is at local time ``t_W``
  applies to every message with ``a >= t_W + 256``, compared as a signed
  difference of the low 32 bits. A message with an earlier ``a`` is judged
  on the previous epoch, however late it reaches the window check. The 256
  cycles cover the derivation, so no message waits for it.
- A message that reaches the window check before the timeline is first
  valid after reset is judged late.

The SOF timestamp is taken to be the local time at which the frame's first
byte reaches the MAC port, so ``a`` is never later than that. The reach
rule above still applies. Across a step of 4,800,000 cycles or more either
way, a message that arrives within 1,024 cycles of the step has no defined
verdict, because one side of the step is then more than a frame from the
frame it is judged on. Steps and epoch writes less than one frame apart,
and epoch writes less than 1,024 cycles apart, leave undefined the
verdicts of messages that arrive between them and for one frame after the
later one.

Window sets
~~~~~~~~~~~

The window registers are a shadow set. Writing 1 to ``WIN_CTRL.COMMIT``
checks the set, which takes at most 100 cycles, with ``WIN_CTRL.PENDING``
set from the commit until the set is refused or takes effect. A commit
while another is pending drops the pending set and checks the new one; if
the pending set takes effect in the cycle of the commit, it does so first. If it breaks a limit below it is refused, ``WIN_CTRL.REFUSED``
is set and ``IRQ_WIN_REFUSED`` raised. Otherwise it takes effect at the
first frame boundary after the check, when the previous active set is kept as the previous
set, and ``IRQ_WIN_SWITCH`` is raised. Until the first commit both sets are
zero. Limits, with ``mu_max`` the highest numerology of an enabled
downlink stream, ``S = 35,072 / 2^mu_max`` and ``L_max`` the largest
downstream latency of an enabled downlink stream:

- ``T2a_min_up <= T2a_max_up``, ``T2a_min_cp_ul <= T2a_max_cp_ul``,
  ``Ta3_min <= Ta3_max``, compared in ns (the other limits are compared in
  cycles, with each value converted on its own);
- ``T2a_min_up >= L_max + T_proc`` (cycles, ``T_proc`` = 2,560);
- ``T2a_max_up <= 14 * S``;
- ``T2a_max_up + Tcp_adv_dl <= 42 * S``;
- ``T2a_max_cp_ul <= 983,040 / 2^mu_ul``;
- ``Ta3_max + 8,192 <= 16 * 35,072 / 2^mu_ul``.

With no enabled downlink stream, ``mu_max`` and ``L_max`` are 0. ``mu_ul``
is the highest numerology of an enabled uplink stream, 0 with none. The
first uplink limit is two slots, so an uplink C-plane message for slot
``n`` arrives no earlier than the start of slot ``n - 2``, when the row
that slot ``n`` shares with slot ``n - 4`` has ended. The second makes the
credit of a symbol's job due no later than the air time of the symbol 16
after it in its stream, which needs the same capture context. The capture
buffer sets no limit, because what it holds depends on the stored
sections. A fragment that finds it full is refused and counted (see
Capture buffer).

The same limits hold for a stream when it is enabled. A write that enables
a downlink stream (see Registers) completes with ``pslverr`` and changes
nothing if the stream's ``LATENCY`` or numerology breaks a limit of the
active set, or of the pending set while ``WIN_CTRL.PENDING`` is set. A
write that enables an uplink stream does the same if the stream's
numerology, taken as ``mu_ul``, breaks an uplink limit of either set. The
active set is checked only once a set has taken effect, because before
that the first commit checks every enabled stream. While a committed set
is being checked, every enabling write is refused: an enabling write whose
access phase is at most 68 cycles after the access phase of the
``WIN_CTRL.COMMIT`` write completes with ``pslverr``, whatever the limits.
From 69 cycles on it is judged against the sets as above. A commit during
the check starts the 68 cycles again.

Downlink C-plane
----------------

Parsing
~~~~~~~

Section types 0, 1 and 3 are accepted; any other type makes the message
corrupt. For every section ``startPrbc``, ``numPrbc`` (0 means every PRB
from ``startPrbc`` to the end of the stream's carrier of ``NUM_PRB`` PRBs),
``reMask``, ``numSymbol``, ``beamId`` and ``symInc`` are read. The start
symbol of the first section is startSymbolId; each section with
``symInc`` = 1 starts one symbol after the previous section's start. When
``ef`` is set, extensions follow, each skipped by its ``extLen`` (in 4-byte
words) and counted once per extension under ``EXTENSION``. An extension
with ``extLen`` 0 makes the message corrupt.

udCompHdr is taken from the section type's common header. It is only
checked here; U-plane data is decoded with the U-plane's own udCompHdr or
``STATIC_COMP``. The block
supports 0x00 (16-bit uncompressed) and BFP with widths 8 to 16
(``(w mod 16) << 4 | 1``). Sections are rejected as corrupt for: ``rb`` =
1, ``numSymbol`` = 0, a last symbol past 13, a PRB range past the carrier
(also ``numPrbc`` 0 with ``startPrbc`` at or past its end), an unsupported
udCompHdr. Only the faulty section is dropped; the message then counts
``CORRUPT`` instead of ``ONTIME`` and its other sections are stored. A
message whose payload ends inside its application header, the section
type's common header, a section or an extension, an extension with
``extLen`` 0, or an unsupported section type is corrupt as a whole and
stores nothing. Type 0 sections get the same checks.

Type 0 messages are checked and counted and store nothing; their
sections get every section check except udCompHdr. Uplink messages
are stored as in Uplink C-plane below. Early and
late messages and messages without a stream are not parsed. ``EXTENSION``
counts the extensions of on-time messages of either direction that are not
corrupt as a whole. ``extLen`` counts the whole extension, header included,
in 4-byte words. It is 16 bits wide for extension types 11, 19 and 20,
and 8 bits otherwise. symInc of the first section is ignored. A message
that is corrupt as a whole counts only ``CORRUPT``.

Section table
~~~~~~~~~~~~~

Each downlink stream has four rows, one per slot modulo 4, of 32 entries.
A row is live from its first insert until the seal of symbol 13 of its
slot, ``LEAD`` cycles before that symbol's release cycle, whether or not the
symbol is released. Every insert and lookup judges this at the arrival time
``a`` of its message, so a message that arrives at or after the seal finds
the row not live, and an insert into a row that is not live starts it
afresh for the message's slot. A message's sections go to the row of its
slot. Each section is checked against the row as it stands with the
message's earlier sections added:

.. list-table::
   :header-rows: 1

   * - Case
     - Action, counter
   * - the row is live for another slot
     - section rejected, ``ROW_STALE``
   * - the row holds 32 entries
     - section rejected, ``ROW_FULL``
   * - an entry has the same sectionId and shares a symbol
     - section rejected, ``ROW_OVERLAP``
   * - an entry shares a PRB and a symbol
     - section rejected, ``ROW_OVERLAP``
   * - otherwise
     - section stored

An on-time downlink message for a stream that is not enabled counts only
``CORRUPT`` and stores nothing, because its rows would never be released.
Stored sections take effect when the message ends good and are dropped
with it otherwise. A message is judged stale against the row as it stands
when its insert reads it. If the release of the row's last symbol seals the
slot while an insert to it is pending, the insert is dropped. A message counts once per stream under ``ONTIME``,
``EARLY``, ``LATE`` or ``CORRUPT`` of the DL C-plane, after which its
rejected sections count as above. Sections of two messages are checked in
ticket order, each message against the table with every earlier message
applied.

Downlink U-plane
----------------

Parsing
~~~~~~~

Each section header holds sectionId, ``rb``, ``symInc``, ``startPrbu`` and
``numPrbu`` (``rb`` and ``symInc`` have no effect), then udCompHdr and a reserved byte if the entry's
``UP_COMP`` bit is set. Otherwise the entry's ``STATIC_COMP`` is used. The
section's PRBs follow, ``3 * w + 1`` bytes per PRB for BFP of width ``w``
(one byte whose low four bits are the exponent, then 24 mantissas of ``w`` bits, I before Q, most
significant bit first) and 48 bytes uncompressed (I then Q, 16-bit big
endian, per RE). ``numPrbu`` 0 means every PRB from ``startPrbu`` to the
end of the carrier. A message whose payload ends inside a section, or
with an unsupported udCompHdr, is corrupt and stores nothing.

Matching
~~~~~~~~

The message is bound to one stream: the first of its entry's enabled
streams, in ascending numerology, whose table has an entry with the first section's
sectionId that covers the message's symbol in its resolved slot. If none
has, or the message has no section, it is bound to the default stream,
enabled or not. It counts once under ``ONTIME``, ``EARLY``, ``LATE`` or
``CORRUPT`` of that stream's U-plane. A corrupt message (including one
whose verdict is not defined) counts only ``CORRUPT``, whatever its
verdict. Early and late messages store nothing. A payload shorter than the
4-byte application header, or one that ends inside a section header, is
corrupt. ``numPrbu`` 0 with ``startPrbu`` at or past the carrier's end
covers no PRB and counts ``UP_RANGE``.

In an on-time message every section is matched in the bound stream's row.
A section without a matching entry is counted under ``UP_NOMATCH``, and
one whose PRBs are not all inside the entry's range under ``UP_RANGE``; both
are dropped. A U-plane message that comes before its C-plane is therefore
dropped, and its PRBs are released as zeros.

The first arrival of a PRB wins. Of a matched section, only PRBs of the
symbol not yet stored are stored, as one fragment per run of new PRBs; a
section with any PRB already stored counts once under ``UP_DUP_PRB``. Each
fragment carries startPrb, numPrb, the udCompHdr used, and reMask and
beamId of the C-plane entry.

Rate
~~~~

The core takes downlink U-plane frames back to back at 25 Gb/s without
an ingress overflow, whatever the size of their sections, except in the
cases listed at the end of this section. A frame of ``B`` bytes, preamble
and inter-frame gap included, takes ``B * 8 / 25`` ns on the wire, so the
shortest frame of 84 bytes takes 13.2 cycles of ``clk_radio``.

The U-plane path works on a message in three stages that overlap, and a
message occupies it for the largest of their costs below. A message has
``n`` sections, its entry has ``k`` enabled streams in ``MU_MASK`` (``k``
is taken as 1 when it has none), and a section has ``D`` bytes of PRB
data behind an ``h``-byte header (4, or 6 with ``UP_COMP``). Costs are in
cycles of ``clk_radio``, and ``(h + D) / 8`` is not rounded, because the
path takes 8 bytes of the message per cycle whatever the section bounds.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cost of a message
   * - header walk
     - ``9 + k`` for the application header and the first section, plus
       ``max(2, (h + D) / 8)`` for each further section
   * - matching
     - ``4 + 3 * n``
   * - data
     - the sum of ``max(ceil(D / 8), (h + D) / 8)`` over the sections,
       plus 8 when the message stores at least one fragment

The 8 cycles of the data stage cover the end of the previous message and
the buffer's answer to the first open of this one. Every legal message
whose sections carry at least one PRB costs less than its frame takes on
the wire. The closest case is a 64-byte frame with one section of one
PRB at 11-bit BFP (``D`` = 34), which costs 13 cycles against 13.2.

These are not covered by the rate above:

- A section that covers no PRB (``numPrbu`` 0 with ``startPrbu`` at or
  past the carrier's end) is only its header on the wire, and it costs 3
  cycles of matching. Such sections are error traffic and count
  ``UP_RANGE``.
- A section whose PRBs are partly stored already is split into runs of
  new and stored PRBs. It costs matching 2 more cycles per run and the
  data stage one more cycle for its header, and it repeats data already
  sent.
- A wait for a C-plane ticket (see Tickets) holds the path, which then
  drains its backlog faster than 25 Gb/s brings new sections.

Buffer admission
~~~~~~~~~~~~~~~~

The buffer holds 6,144 blocks of 64 bytes and 2,048 fragment descriptors.
A fragment needs ``ceil(bytes / 64)`` blocks and one descriptor. Contexts
are (stream, absolute symbol modulo 16). Fragments are judged in arrival
order, each as of its message's arrival time ``a``:

- First, every credit due at or before ``a`` is returned. When a symbol is
  released, the blocks and descriptors of its context come back as a credit
  due 8,192 cycles after its release cycle, and it is queued when the
  symbol is sealed. A symbol that is not released has a credit due 8,192
  cycles after its release cycle as well, but it is queued when its data is
  dropped, at the latest 6,144 cycles after the release cycle or, when a
  forward step passes that time, at a time after the step that is free (see
  Release). Credits are returned in the order they were queued, so such a
  credit can wait behind credits queued before it and is then due with the
  latest of them. A symbol whose context holds no data when it is sealed or
  dropped has no credit and holds back no later one.
- The fragment is then checked in the order below. The first check that
  fails refuses it, and only that one is counted.

  #. The context holds another symbol whose release cycle is after ``a``
     (``CTX_BUSY``). Only such a context is busy. Within the window
     limits this cannot happen, because a context is read out and freed
     well before the next symbol that maps to it can arrive. A backward
     step is the exception. Data held for a symbol that was not released
     before a backward step keeps its context, and data for an earlier
     symbol that maps to it and comes again is refused. A context held
     for a symbol whose release cycle is not after ``a`` is taken over.
     That symbol's data is dropped, its blocks and descriptors come back
     as its credit (see Release), and the fragment is judged on as for a
     free context.
  #. The fragment's symbol is sealed at ``a``, that is ``a`` is not before
     its release cycle minus ``LEAD`` (``CTX_SEALED``).
  #. The context already has 64 descriptors (``DL_DESC``).
  #. The blocks in use plus the fragment's exceed 6,144, or all 2,048
     descriptors are in use (``DL_EXHAUST``, which raises
     ``IRQ_EXHAUST``).

- A refused fragment is dropped whole and nothing is overwritten. An
  admitted fragment whose message ends bad returns its blocks at once,
  unless its stream was disabled before the message ended (see Disabling
  a stream).

A flush returns the blocks of a disabled stream as a credit of the same
kind (see Disabling a stream).

A credit that no fragment has taken is also returned once the low 32 bits
of local time are at least 65,536 cycles past its due time, compared
modulo 2^32 as a signed difference. The blocks in use of ``BUF_STATUS``
are the blocks reserved, so a credit comes off them when a fragment is
judged after its due time, or at the latest 65,536 cycles after it is due.

A fragment whose context is sealed, or taken over by another symbol,
while its message is still arriving is dropped at the message's end, and its
blocks come back with the credit of that seal or drop. An on-time frame of
up to 9,018 bytes never meets this,
because its late edge is at least ``T_proc`` before the release cycle. A
longer one that arrives near its late edge can be cut by the seal. The buffer clears its context
records for 1,024 cycles after a reset of ``clk_radio`` and takes no
fragment meanwhile.

This holds while every symbol's last beat is accepted by the beamformer
within 7,680 cycles of its release cycle. Beyond that, the ingress may
overflow, which is counted.

Release
-------

Every enabled downlink stream releases every symbol of its numerology.
The release cycle of a symbol is its air time minus the stream's
``LATENCY``. The stream's first released symbol after it is enabled, or
after the timeline becomes valid, is the first whose release cycle is at
least 4,096 cycles after the first cycle in which it is enabled with the
timeline valid (``W + 1`` for an enabling write whose access phase is
``W``).

After a step, each running stream restarts by this rule, but never before
its first unreleased symbol, whatever the size of the step. The symbols
from its first unreleased symbol up to the restart symbol are passed over.
The step adds one to ``REL_MISSED`` per symbol it passes over, but at most
65,535 per stream, so a step that passes over more symbols of a stream adds
exactly 65,535 for it. A stream is running if its
first release cycle after it was enabled, or after the timeline last became
valid, is not after local time at the step, or if a step has restarted it
since. Symbols whose release cycles are not after local time at the step
count as released. A backward step passes over only the symbols whose
release cycles fall less than 4,096 cycles after the timeline is valid
again, which only a step back of a few thousand cycles leaves. Otherwise the
stream waits for its first unreleased symbol on the new timeline, however
far ahead that is.

The count of a step and ``IRQ_REL_MISS`` come at the latest on the release
cycle of the last symbol counted or 65,536 cycles after the timeline is
valid again, whichever is later. The symbols passed over are known only
once the timeline is valid again, and a symbol queued behind a late one is
dropped when it reaches the port, so the count can trail a release cycle
that falls soon after the step.

A second step that comes before the count of the first is complete does
not cancel it. Every symbol passed over by either step is counted once,
each step's count is limited to 65,535 per stream on its own, and the bound
above runs from the last step, 65,536 cycles after the timeline is valid
again after it. The symbols passed over by the first step do not count as
unreleased at the second.

An enabled stream does not release the symbols passed over by a step, the
missed ones, the symbols before its first released symbol after it is
enabled, after the timeline becomes valid or after an epoch write, and after
a backward step the symbols that were released before the step. U-plane data
for such a symbol is admitted by the rules of Buffer admission until the
symbol's seal, ``LEAD`` cycles before its release cycle. The data is
dropped at the latest 6,144 cycles after the release cycle or, when a
forward step passes that time, at a time after the step that is free. A
context still
open for such a symbol is dropped by the buffer no earlier than 2,048 cycles
after the release cycle, unless a fragment of another symbol has taken it
over (see Buffer admission). Its blocks come back as a credit due 8,192
cycles after the release cycle, queued when the drop is done, so it can
wait behind credits queued before it. The symbols before the first released
symbol and those released before a backward step are not counted.

Data can be held only for the 16 symbols from a stream's first unreleased
symbol on and, during the walk after a backward step, for the 16 symbols
from the walk's next symbol. For a stream that has not released its first
symbol yet, and for the walk, these are the first symbols whose release
cycles are after local time at the step. Rows can be live only for the
slot of each of these two first symbols and the three slots after it. A
forward step passes over the seals of some of these symbols. They are not
released, so their data and credits follow the rule above, and a row of a
slot passed over is not live for any message that arrives after the step,
because its seal is then past. This holds for a stream that has not
released its first symbol yet as well.

A backward step of 2^29 cycles or more drops all the data that the stream
can hold, in the 16 symbols from its first unreleased symbol (a symbol
sealed before the step among them) and, during a walk, in the 16 from the
walk's next symbol, because absolute symbols are 16 bits and a walk of
2^16 symbols or more would meet them again. They are sealed in symbol order
within 12,288 cycles after the timeline is valid again (20,480 when the
step ends a walk), each with a credit due at the local time loaded at the
step plus 16,383, and every row of their slots and of the three slots
after each stops being live by then. Until then a downlink message can
meet a context or a row of such a symbol (``CTX_BUSY``, ``ROW_STALE``).

A disabling write or an epoch write does not cancel the count of an
earlier step.

A write of ``EPOCH_HI`` whose access phase is at ``W`` disables the enabled
downlink streams of every eAxC entry, those of entry ``e`` as a write that
disables them at ``W + 3e`` does (see Disabling a stream), without changing
``STREAM_DL`` or ``EAXC_DL``. What the streams held for the previous grid
is flushed. Each entry's flush makes its own credit. The streams are
enabled again together, the first cycle enabled being 12,336 cycles of
``clk_radio`` after ``W``, whatever a step does to local time meanwhile, or
the first cycle in which ``DL_FLUSH.BUSY`` reads clear if that is later
(which happens only beyond the beamformer limit of Disabling a stream), and
then
start on the new grid by the start rule. An epoch write before the timeline
is first valid after reset disables nothing, because nothing can be stored
before then. Nor does a write that finds no downlink stream enabled and no
earlier epoch write's hold running, and a stream enabled after it starts at
once by the start rule.

While the streams are held this way, a write that enables a stream is
refused while ``DL_FLUSH.BUSY`` is set, as always, and one accepted after
``BUSY`` falls leaves the stream disabled until they are all enabled again.
A second ``EPOCH_HI`` write, or a write that clears an enable, starts no
flush, sets no ``BUSY`` and raises no ``IRQ_FLUSH_DONE``. The second write
moves the end of the hold to 12,336 cycles after it, and a stream whose
enable was cleared stays disabled after the hold.

A downlink message that arrives in the 4,096 cycles before the streams are
enabled again can be handled either as for a disabled stream or as usual,
so tests keep downlink messages out of those 4,096 cycles. A symbol kept by
the rule of Disabling a stream whose release cycle falls while the counters
are derived after the write, or in the 4,096 cycles after that, can be
dropped and counted ``REL_MISSED``, so tests keep release cycles out of the
1,024 cycles after ``W``.

Latencies must be set so that releases do not overlap: each release cycle is
no earlier than the previous release cycle plus the previous symbol's beat
count.

A downlink carrier has at least 3 PRBs, and ``STREAM_DL`` refuses a smaller
``NUM_PRB`` (see Registers). The release unit takes up to eight cycles to
load a symbol, and a symbol of 3 PRBs lasts nine beats, so symbols released
back to back never outrun it, however long the run.

A symbol is ``3 * NUM_PRB`` beats, PRB 0 first, REs ascending. A PRB that
was stored is sent with its data, decompressed, and beamId of its
fragment. Uncompressed data is sent as is. BFP is
``mantissa * 2^exponent`` with the mantissa sign-extended, as the low 16
bits. An RE whose reMask bit is 0 (bit 11 is RE 0) is sent as zero. Any
other PRB is sent as zeros with beamId 0.

The first beat's ``bf_tvalid`` rises exactly on the release cycle, and
there are no idle cycles within a symbol while ``bf_tready`` is high. The
symbol's context is sealed ``LEAD`` = 512 cycles before the release
cycle; U-plane data for it that arrives later is refused. A symbol that
cannot be presented on its release cycle because an earlier symbol is still
being sent is presented in the cycle after that symbol's last beat is
accepted, and counted ``REL_LATE``. A symbol with release cycle ``r`` at
numerology ``mu`` is presented at the latest at ``r + 35,072 / 2^mu``, the
nominal symbol length, which also applies to the first symbol of each half
subframe. If the port is not free by then, the symbol is skipped, its data
discarded and counted ``REL_MISSED``, raising ``IRQ_REL_MISS``, and the next
symbol is judged by the same rule.
The stream's row for a slot stops being live at the seal of symbol 13 of
the slot (see Section table).

Disabling a stream
~~~~~~~~~~~~~~~~~~

A downlink stream is disabled by clearing the enable of its ``STREAM_DL``
register, or the enable or the stream's ``MU_MASK`` bit of its ``EAXC_DL``
entry. A write that disables one or more streams starts a flush of each of
them at the cycle ``W`` of its access phase. From ``W + 1`` on, for every
such stream ``s``:

- no section is stored in the rows of ``s``, and its rows are not live
  while it stays disabled, so none of them is live again after a later
  enable;
- no fragment of ``s`` is admitted to the buffer;
- the record of which PRBs of its symbols were stored is cleared, so data
  for a symbol of ``s`` that arrives after a later enable is stored as new.

A message for ``s`` whose first byte arrives after ``W`` is handled as for
any disabled stream: an on-time C-plane message counts ``CORRUPT``, and a
U-plane message finds no section of ``s`` (see Matching). A message whose
last byte arrives at least 1,024 cycles before ``W`` is counted and stored
as usual, and what it stored is then flushed. A message in between may be
counted either way. Its sections are not stored, and each of its fragments
is either admitted and then flushed, or refused and counted
``CTX_SEALED``. Tests keep the messages of a stream out of that time when
they disable it, and keep disabling writes 1,024 cycles clear of a ToD
step or an epoch write.

Symbols of ``s`` whose release cycle is at most ``W + 514`` (``LEAD`` + 2)
are released in full as usual, and their blocks come back with their own
credits. No later symbol of ``s`` is released, and none of them counts
``REL_MISSED`` or ``REL_LATE``. The blocks and descriptors of every context
of ``s`` that is not released, and of the fragments of ``s`` still
arriving, come back as one credit under the credit rules of Buffer
admission. A symbol of ``s`` that was sealed before a backward step and is not
released is among them, except for one of its descriptors, which comes
back with the symbol's own credit, queued at its seal. A fragment of ``s`` whose message ends after ``W`` comes back
with this credit whether the message ends good or bad, and nothing of it
is returned at the message's end. The streams disabled by one write share
one credit.

The flush credit of a write at ``W`` is due at ``W + 16,384``, or at the
due time of the previous flush credit if that is later, so flush credits
fall due in the order of their writes even across a backward step. Due
times are compared as signed differences of their low 32 bits, and the
previous due time is compared only until local time is 65,536 cycles past
it. The due time is later than that of a released symbol because the
flush of a context waits for the release unit to seal the symbols of ``s``
it keeps, which can take up to the beamformer limit below. The block holds
at most 64 flush credits that have not been returned, and tests stay below
that.

``DL_FLUSH.BUSY`` is set from ``W`` until the flush is done, and stays set
until every flush started while it was set is done. A flush is done when
every context of its streams is free and their rows and PRB records are
cleared. ``BUSY`` falls at most 12,288 cycles after the last disabling
write, and raises ``IRQ_FLUSH_DONE`` when it falls. This holds while every
symbol's last beat is accepted by the beamformer within 7,680 cycles of its
release cycle. While ``BUSY`` is set, a stream cannot be enabled (see
Registers). A stream enabled after the flush starts by the start rule
above.

A flush holds up no message of another stream. It works in cycles that the
buffer and the U-plane unit have free, so a disable under line-rate
traffic causes no ``OVERFLOW``.

Uplink C-plane
--------------

Uplink C-plane messages are judged against the UL C-plane window like
downlink ones and parsed with the same section checks, against the carrier
of ``NUM_PRB`` PRBs of ``STREAM_UL`` for the selected uplink stream. Type 1
uses the entry's default stream. Type 3 selects the stream by the low four
bits of frameStructure, except that a PRACH value (12 to 15) selects the
default stream. A type 3 message reads frameStructure, cpLength and
timeOffset from its common header and freqOffset from each section.
An on-time uplink message for a stream that is not enabled (see eAxC
entries and local streams) counts only ``CORRUPT`` and stores nothing. Type 0
messages are checked and counted like downlink ones and store nothing.

Each uplink stream has four rows, one per slot modulo 4, of 32 entries,
checked with the cases of the downlink section table (``ROW_STALE``,
``ROW_FULL``, ``ROW_OVERLAP``) against the row as it stands with the
message's earlier sections added. A section stored in a row that is not
live opens the row for the section's slot: the row is emptied and its
extension set to 0 before the section goes in, whatever it held before.
The row of slot ``n`` stays live until local time reaches the start of slot
``n + 2 + k``, at the stream's numerology, where ``k`` is the row's
extension. Any type 3 section can raise ``k`` through its timing fields,
whatever the numerology in its frameStructure, while a row of type 1
sections only has ``k`` = 0 (see PRACH occasions below). An entry is live
from its insert until its row ends. No row of a disabled stream is live.
Disabling a stream ends all its rows, so none of them is live again when
the stream is enabled. A write of ``EPOCH_HI`` whose access phase is at
``W`` ends every uplink row at ``W + 1``, without changing ``STREAM_UL`` or
``EAXC_UL``, because the rows hold slots of the previous grid, and no row
is live from then until ``W + 1,024``. A message whose sections are stored
in that time counts them and queues their commands, but leaves its row not
live, and a capture lookup in that time finds no section. Tests keep uplink
C-plane messages and capture packets 1,024 cycles clear of the write. Every stored section counts ``UL_SECTION`` once and
is queued for the section command port once the message has ended good, in
message order (see Section commands). A stored section is seen by capture packets whose first beat
is taken at least 1,024 cycles after the message's last beat; for a packet
taken earlier it may or may not be seen.

Each row also keeps the filterIndex of the last message that stored a
section in it, written with that message's sections and seen by capture
packets under the same 1,024-cycle rule. A capture packet takes the
filterIndex of its row as its lookup finds it, and every U-plane packet
of its job carries it (see Packet build).

PRACH and PUSCH
~~~~~~~~~~~~~~~

The block does not tell PRACH from PUSCH by anything but the stream that
the C-plane selects. Type 3 PRACH sections of an eAxC ID therefore share
the default stream of its entry with the entry's type 1 sections: they go
into the same rows, are checked against each other (``ROW_OVERLAP``,
``ROW_FULL``), are found by the same capture packets whichever port
delivers them, and go out in the same U-plane packets with one
filterIndex. Because a stream captures each symbol once, a symbol that the
FFT and the PRACH extractor both deliver for one stream is kept from the
first packet only (``UL_CAP_DROP`` for the second).

To keep PRACH apart, the O-DU gives it an eAxC ID of its own, as O-RAN
deployments do, and the block gets an uplink entry for it. A PRACH stream
is configured as follows:

- ``EAXC_UL[n]`` holds the PRACH eAxC ID, is enabled, and has ``DEF_MU``
  set to the numerology in which slotId and startSymbolId of its type 3
  messages are counted (the carrier's), with that bit set in ``MU_MASK``;
- ``STREAM_UL[{n, DEF_MU}]`` is enabled with a ``NUM_PRB`` that covers
  every PRACH section (``startPrbc + numPrbc``);
- the PRACH extractor delivers on ``prach_*`` with stream code
  ``{n, DEF_MU}``, and with frameId, subframeId and slotId of the message
  and a symbolId inside the section's symbols.

Its U-plane packets then carry the PRACH eAxC ID, a SEQ_ID of their own
and the filterIndex of the PRACH messages.

PRACH occasions
~~~~~~~~~~~~~~~

A type 3 section keeps its row live until its occasion has been delivered.
With ``mu`` the numerology of the row's stream, the occasion of a type 3
section ends ``S`` samples of 1/30.72 MHz (16 cycles) after the start of
the message's slot, where

    ``S = timeOffset + cpLength + numSymbol * N``

and ``N`` is 24,576, 8,192, 6,144 or 4,096 samples for a frameStructure
numerology of 12, 13, 14 or 15, and ``2,048 / 2^m`` for a numerology ``m``
of 0 to 2. The section's extension is the number of whole slots
(``30,720 / 2^mu`` samples each) that ``S`` passes: the count of ``j >= 1``
with ``S > j * 30,720 / 2^mu``, at most 31. A row's extension is the
largest of the sections stored since the row was opened, 0 for a type 1
section, and is set in the same write as the sections of the message that
raised it. Every type 3 section counts, because it describes an occasion
whatever its numerology, and the short PRACH formats use numerologies 0
to 2.

The row then stays live until the start of slot ``n + 2 + k``. In that
time the slots ``n + 4``, ``n + 8`` and so on of the same stream map to
the same row, so a C-plane message for one of them is refused: every
section of it is rejected as the row-stale case of the section table and
counts ``ROW_STALE``. A PRACH stream of its own (see above) keeps these refusals away from
PUSCH, and the O-DU must space the occasions of one PRACH stream so that
each one's row has ended before the C-plane message of the next one that
maps to it arrives.

A capture packet finds its sections while the row is live, so the PRACH
extractor must deliver each occasion before the start of slot
``n + 2 + k``. The job of a packet whose row holds a type 3 section counts
its eligible time and deadline from

    ``D = air + (k + 1) * 491,520 / 2^mu``

with ``air`` the air time of the packet's symbol and ``k`` the row's
extension. This holds also for ``k`` = 0, an occasion that ends inside its
slot, however early the symbol it is delivered under. ``D`` is no earlier
than the end of the occasion, and the job's times are ``D + Ta3_min`` and
``D + Ta3_max``. Its capture buffer
credit follows that deadline (see Capture buffer). A row holds a type 3
section from the write that stores its first one until the row is opened
for a new slot. A job whose row holds no type 3 section counts from its
air time as any other.

Section commands
~~~~~~~~~~~~~~~~

The ``ulcmd_*`` port tells the radio side what each stored uplink section
asks for, ahead of its air time. It is a valid/ready port, one section per
transfer.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ulcmd_stream``
     - uplink local stream ``{n, mu}``
   * - ``ulcmd_section_type``
     - 1 or 3
   * - ``ulcmd_frame``, ``ulcmd_subframe``, ``ulcmd_slot``
     - frameId, subframeId and slotId of the message
   * - ``ulcmd_start_symbol``, ``ulcmd_num_symbol``
     - the section's first symbol (after symInc) and numSymbol
   * - ``ulcmd_section_id``, ``ulcmd_remask``, ``ulcmd_beam``
     - sectionId, reMask and beamId
   * - ``ulcmd_start_prb``, ``ulcmd_num_prb``
     - startPrbc and the resolved PRB count (1 to 273)
   * - ``ulcmd_freq_offset``, ``ulcmd_frame_structure``,
       ``ulcmd_time_offset``, ``ulcmd_cp_length``
     - type 3 fields as received, 0 for type 1

Commands wait in a queue of 16, the one presented on the port included,
and leave in the order their sections were stored. The C-plane path never
waits for the port, so ``ulcmd_tready`` may stay low for any time. A
command that finds 16 commands waiting is dropped, counts ``UL_CMD_DROP``
once and raises ``IRQ_UL_CMD_DROP``. A command queued in the cycle in
which the presented one is taken still finds it waiting. The dropped
command's section stays stored, counts ``UL_SECTION`` and is seen by
captures as any other. A queued command is presented whatever its age and
whatever has become of its stream or row since, and a reset of
``clk_radio`` empties the queue.

No command is dropped while fewer than 16 commands are queued, whatever
``ulcmd_tready`` does. The commands of a message are queued after its last
beat has been taken and within 1,024 cycles of it. A test that can fill
the queue therefore changes ``ulcmd_tready`` only at least 1,024 cycles
after the last beat of every earlier uplink C-plane message, so whether
each command is kept can be predicted.

Capture
-------

The FFT (``fft_*``) and the PRACH extractor (``prach_*``) deliver uplink
IQ as packets, one per (stream, symbol). A beat holds 4 REs in the format
of ``bf_tdata``. A PRB is three consecutive beats, REs ascending, and
``*_prb`` on its first beat names it. The stream code, frameId,
subframeId, slotId and symbolId are taken from the first beat of the
packet, and ``*_tlast`` marks its last beat. PRBs must ascend within a
packet. A packet may carry any subset of the carrier's PRBs. The two ports
are served a packet at a time, alternating when both wait.

A packet is resolved like a U-plane message at the cycle its first beat is
taken: ``d = (frameId - f_r)`` modulo 256 into [-128, 127] against the
frameId ``f_r`` of the frame containing that cycle, at the numerology of
its stream. This gives the symbol's absolute slot, absolute symbol and air
time. The packet is discarded whole and counted ``UL_CAP_DROP`` if its
stream is not enabled, if its subframeId, slotId or
symbolId is out of range, if the timeline is invalid, or if its symbol's
air time is not after that of the last symbol of the same stream that was
captured (low 32 bits, as a signed difference), so each stream's symbols
are captured once and in order. A packet that is not discarded whole
becomes its stream's last captured symbol, whether or not it keeps a PRB.
A stream forgets its last captured symbol while it is disabled, and when
local time is 2^28 cycles or more before or after that symbol's air time
(low 32 bits, as a signed difference). It forgets it at most 128 cycles
after local time first reaches that distance, so tests take no packet of
the stream in those cycles. A stream that has been idle for any time, or
that a step of local time has moved forward by less than 2^32 - 2^28
cycles, or whose frame numbers an epoch write has changed, therefore keeps
its next captures. Tests keep capture packets 1,024 cycles clear of a ToD
step or an epoch write. While a
packet is taken, its port's ``tready`` may go low at any beat.

The packet's sections are those of the stream's row for its absolute slot,
live when the packet's first beat is taken, whose symbols include its
symbolId. A PRB inside one of them is kept, anything else is discarded
without a count. A PRB whose number is not above the previous PRB of the
packet, or at or past the carrier's end, is discarded and the packet is
counted once under ``UL_CAP_ORDER``. The previous PRB is the last one of
the packet that passed this check. Beats at the end of a packet that do not
complete a PRB are discarded the same way.

Each kept PRB is compressed with the section's udCompHdr after the REs
whose reMask bit is 0 (bit 11 is RE 0) are set to zero. Consecutive kept
PRBs of one section form one fragment, so a section gives one fragment per
run of PRBs that arrived.

Compression
~~~~~~~~~~~

Uncompressed PRBs are 48 bytes, I then Q of each RE as 16-bit big-endian
values. BFP with mantissa width ``w`` (8 to 16) works on the 24 values
``v`` of a PRB:

- ``m(v) = v`` for ``v >= 0`` and ``-v - 1`` otherwise, ``M`` is the
  bitwise OR of the 24 ``m(v)``, and ``n`` the bit length of ``M`` (0 when
  ``M`` is 0);
- the exponent is ``e = max(0, n + 1 - w)``;
- each mantissa is ``(v + r) >> e`` with ``r = 2^(e-1)`` for ``e > 0`` and
  0 otherwise, the shift arithmetic, then saturated to
  [``-2^(w-1)``, ``2^(w-1) - 1``].

The PRB is one byte holding ``e`` in its low four bits, then the 24
mantissas, I before Q, RE 0 first, most significant bit first, in ``3w``
bytes.

Capture buffer
~~~~~~~~~~~~~~

The capture buffer holds 5,120 blocks of 64 bytes and 2,048 descriptors,
with contexts (stream, absolute symbol modulo 16). Fragments are judged in
capture order, each as of the cycle ``a`` in which its packet's first beat
was taken, by the rules of the downlink buffer with the differences below.

- Credits are queued in capture order. When a packet that kept a fragment
  ends, the blocks and descriptors of its admitted fragments are queued as
  one credit, due 8,192 cycles after the deadline of its job (see Jobs).
  This happens before any fragment of a later packet is judged.
- Before a fragment is checked, credits are returned from the head of the
  queue for as long as the head is due at or before ``a``. A credit behind
  one that falls due later therefore waits for it. The head is also
  returned 65,536 cycles after its due time, as in the downlink buffer.
- The checks and their order are those of the downlink buffer, with a total
  of 5,120 blocks. Every refusal, whatever the check, counts ``UL_EXHAUST``
  once and raises no interrupt. The symbol's other fragments are kept.
- A symbol has one packet, so the descriptor check refuses every fragment
  of a packet after its first 64 admitted ones.
- A context holds its symbol from the first admitted fragment until the
  egress has built the last packet of the job, and it is sealed when the
  job's first packet is started. A packet meets ``CTX_BUSY`` only while the
  job of the symbol 16 before it in its stream has not been built, and
  never when it is taken at or after the due time of that job's credit.
  Because the outcome before that time depends on the egress, tests take
  each capture packet no earlier than that due time. The limit on
  ``Ta3_max`` (see Window sets) makes it due no later than the packet's
  air time while the job's window set is the active one and neither job
  belongs to a row that holds a type 3 section (see PRACH occasions).
- A stream captures a symbol once, so a packet finds its own symbol's
  context sealed, or already holding fragments, only if its stream was
  disabled and enabled again while that symbol's job was still in the
  buffer. Tests avoid this.

``UL_BUF_STATUS`` gives the blocks reserved in the capture buffer and their
peak since reset, like ``BUF_STATUS``. A credit comes off them when it
leaves the queue, which is when a fragment judged at or after its due time
finds it at the head, or 65,536 cycles after it is due at the latest. A
read includes every fragment of a packet that ended at least 1,024 cycles
before the read began; those of a later packet may or may not be included.

This holds while the MAC accepts the last beat of every job within 7,680
cycles after the job's deadline. Beyond that, the capture may wait for
blocks and hold ``fft_tready`` and ``prach_tready`` low, and a packet may
meet ``CTX_BUSY`` after the credit of the symbol 16 before it is due.

Jobs
~~~~

When the last beat of a packet that kept at least one fragment has been
written, the symbol becomes a job of its stream, with eligible time
``air + Ta3_min`` and deadline ``air + Ta3_max`` (counted from later for
a row that holds a type 3 section, see PRACH occasions) of the window set active
when the job is queued, a few tens of cycles after that last beat. Tests
keep the ends of capture packets 2,048 cycles clear of a window switch. A
job whose fragments were all refused is dropped.

Egress
------

Packet build
~~~~~~~~~~~~

A job is sent as one or more U-plane packets. Each is an Ethernet frame
without FCS, in this order:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 6, 6
     - destination ``UL_DA``, source ``MAC_SA``
   * - 4
     - 0x8100 and the tag ``{PCP, 0, VID}`` of ``UL_VLAN``, only when its
       enable bit is set
   * - 2
     - ``ETHERTYPE``
   * - 4
     - eCPRI common header: 0x10, message type 0, payload size (bytes after
       this header, padding excluded)
   * - 2, 2
     - ``ecpriPcid``, the eAxC ID of ``EAXC_UL[n]`` for stream ``{n, mu}``;
       ``ecpriSeqid``, SEQ_ID then 0x80 (E = 1, subsequence 0)
   * - 4
     - dataDirection 0, payloadVersion 1, the job's filterIndex (see
       Uplink C-plane), then frameId, subframeId, slotId and symbolId of
       the captured symbol
   * - per section
     - sectionId, ``rb`` 0, ``symInc`` 0, startPrbu (10 bits), numPrbu
       (8 bits); udCompHdr and a reserved zero byte if the entry's
       ``UP_COMP`` bit is set; then the PRBs

A frame shorter than 60 bytes is padded with zero bytes to 60. SEQ_ID
counts per uplink entry from 0 after reset, one per packet in transmission
order, so the streams of one entry share it.

The fragments of the job are sent in capture order. Packets are filled in
PRB order: each takes whole PRBs while the eCPRI common header and payload
stay within ``UL_MTU`` bytes. A new section header, with the fragment's
sectionId and its next PRB as startPrbu, starts with each fragment, with
each packet, and after 255 PRBs of one section header. A section header
is only emitted if at least one PRB follows it. A fragment that covers the
whole carrier (startPrb 0, all ``NUM_PRB`` PRBs) and fits in one packet
is sent with ``numPrbu`` 0. A 273-PRB fragment at 11-bit BFP with
``UP_COMP`` set and ``UL_MTU`` 9,000, for example, goes out as sections of
255 and 9 PRBs in the first packet (exactly 9,000 bytes) and 9 PRBs in the
second.

Scheduling
~~~~~~~~~~

Each uplink stream's jobs are sent in capture order. Whenever the
egress is free to start a packet, it takes the job with the earliest
deadline among the eligible jobs at the heads of the streams, ties going
to the lower stream code. Deadlines are compared as signed 32-bit
differences. Between two packets of one job another job may go, but at
most four jobs are partly sent at a time, and while four are, only they
can be taken. When a packet's first beat is presented to the MAC, no job
with an earlier deadline has been eligible at the head of its stream, with
its capture landed, for 8,192 cycles or more, unless four other jobs were
partly sent. This holds, as does the full-load figure below, while
``mac_tx_tready`` is low only between frames. A frame is
sent to the MAC without idle cycles between its first and last beat while
``mac_tx_tready`` is high.

A frame starts toward the MAC when its first beat enters the egress
crossing. An uplink packet starts only in a cycle whose local time is at or
after its job's eligible time (low 32 bits, as a signed difference), and
never in a cycle whose local time is not one more than that of the cycle
before. This holds for a step of local time of either sign in any cycle. A
packet chosen before a backward step waits until local time reaches its
eligible time on the new timeline, and starts in that cycle if nothing else
holds it. The uplink packets behind it wait as well, while delay frames go
ahead of them as usual. A forward step holds no packet.

The first beat of a frame is presented to the MAC at least 8 cycles after
the frame starts toward the MAC, and at most 64 cycles after while
``mac_tx_tready`` stays high. A step of local time after the start does
not stop the frame, because the MAC port is on ``clk_mac``. Instead, no
frame starts in the 120 cycles before a step (see Time base), so every
frame that started before the step has presented its first beat before
local time moves. A packet's first beat is therefore presented at or
after its eligible time on the timeline in force in that cycle, for a step
of any size and sign, while ``mac_tx_tready`` stays high from the frame's
start until its first beat is taken. Uplink packets and delay frames wait
through the hold as they do through a quiet time (see Resets and the
egress).

Every frame carries an 8-bit tag on ``mac_tx_tag`` with its first beat,
counting up from 0 after a reset of either domain. The MAC returns the
frame's egress start-of-frame time with the same tag on ``mac_txts_*``,
in frame order, at most 1,024 MAC cycles after the frame's last beat. A
packet's egress time in cycles is that time converted like ToD. It
counts ``UL_SENT`` of its stream, and also ``UL_LATE`` when its egress
time is after its job's deadline (see Jobs). A frame whose timestamp does not come
back in that time, or is passed over by a later tag, counts ``TX_LOST``
instead. A returned tag that matches no frame counts ``TX_TS_UNKNOWN``.

No packet starts inside the hold of a one-step delay Request (see
Initiator). At full load (8 streams of 273 PRBs at 9-bit BFP and 30 kHz)
every packet leaves inside Ta3 when ``Ta3_max - Ta3_min`` is at least 30 us
and every capture packet has landed by ``air + Ta3_min``, also while
one-step measurements run back to back. The figure holds for every value
of ``UL_MTU`` that the register takes (1,500 to 9,000 bytes). The
register's lower limit comes from this figure, because a smaller packet
adds a section header and a frame gap to every few PRBs.

Resets and the egress
~~~~~~~~~~~~~~~~~~~~~

A reset of ``clk_radio`` alone ends a frame in flight toward the MAC with
``mac_tx_tuser`` set on its last beat, so the MAC drops it. The MAC side
sees the reset at the second or third rising edge of ``clk_mac`` after
``rst_radio_n`` falls, and beats presented up to that edge are the
frame's own. A frame whose last beat is presented by the second edge
therefore completes normally, without ``mac_tx_tuser``, and one whose last
beat is not presented by the third edge is cut. The beat that ends a cut
frame carries zero data and follows its last presented beat.

A reset of ``clk_mac`` alone cuts the frame in flight. Every frame that
has been given a tag and has no outcome yet counts ``TX_LOST`` once. These
are the cut frame, the frames queued in the crossing behind it and the
frames whose timestamps have not been matched. The jobs of lost packets go
on with their next packets, and a lost packet keeps its SEQ_ID, so the
entry's next packet shows the gap. A timestamp that comes back in the last
16 cycles of ``clk_mac`` before the reset may be dropped in the crossing,
and its frame then counts ``TX_LOST`` instead of ``UL_SENT``. Tests return
no timestamp in that time.

After a reset of either domain, once the egress crossings have reopened,
the MAC side keeps a quiet time of 1,040 cycles of ``clk_mac``. No frame
starts toward the MAC in that time, and every timestamp that comes back in
it is dropped. A MAC that was not reset may still return timestamps of
frames sent before the reset, and this keeps them from being matched to
new frames with the same tags. Uplink packets and delay frames wait on the
radio side, untagged, so a second reset of ``clk_mac`` inside the quiet
time counts no ``TX_LOST`` for them. They start when the quiet time is
over, by the rules above.

Delay measurement
-----------------

Messages
~~~~~~~~

An eCPRI one-way delay measurement message (type 5) carries
measurementId (1 byte), actionType (1 byte), timeStamp (10 bytes, seconds
in 6 and nanoseconds in 4), compensationValue (8 bytes, signed, ns x 2^16)
and dummy bytes, which are ignored. A message whose payload is shorter than
20 bytes, whose actionType is above 5, or whose timeStamp nanoseconds are
not below 10^9 is dropped and counted ``DELAY_DROP``. Every other message
counts ``DM_RX`` once.

Delay messages never hold up the ingress. The block keeps one message
waiting for processing, and a message that ends while that place is taken is
dropped and counted ``DELAY_DROP`` instead of ``DM_RX``. So is a message
that ends while the block clears its tables after a reset (256 cycles).
The block handles one job at a time (a message, a start or a returned
egress timestamp), and a job takes at most 64 cycles once it has started.
A message waits in that place while the jobs ahead of it run and, if it is
a Request, until there is room for its Response (see below). A message in
the waiting place is taken ahead of every start that joined the start
queue after the message took that place, unless it is a Request waiting
for room, which such starts pass. A Remote Request (0x03) in the waiting
place is taken ahead of returned egress timestamps and of every start.

The block sends its delay messages to ``UL_DA`` from ``MAC_SA``, with the
egress tag of ``UL_VLAN`` and ``ETHERTYPE``. Each carries the eCPRI common
header 0x10, type 5, payload size 20, then the 20 bytes above, and is
padded to 60 bytes. Each counts ``DM_TX`` when its egress timestamp comes
back, or ``TX_LOST`` as uplink frames do.

Responses, Requests with Follow_Up and Follow_Ups are answers. They leave
in the order they were made, each as soon as the egress is free to start a
frame, ahead of any uplink packet that has not started, and never inside a
launch hold (see Initiator). A one-step Request leaves at its launch cycle
and may pass answers or be passed by them. The egress keeps four answers
and the block builds a fifth, and at most 8 delay frames are out at a time
(sent or waiting, until their egress timestamps are back). A job that
makes a frame (a Request, a two-step start, the egress timestamp of a
Request with Follow_Up, or the build of a one-step Request) waits until
there is room for it, while jobs of other kinds go ahead. Room in the
egress comes when the uplink frame being sent ends, and room among the 8
frames out when the oldest one's egress timestamp comes back, up to 1,024
MAC cycles (1,289 cycles) after its last beat. Outside a hold the wait
therefore lasts at most the uplink frame being sent plus 1,300 cycles,
while ``mac_tx_tready`` is low only between frames. From the cycle a
one-step start is taken until its Request is built (at most 200 cycles),
no answer is built.

Responder
~~~~~~~~~

A Request (0x00) or Request with Follow_Up (0x01) is answered with a
Response (0x02) of the same measurementId. Its timeStamp is ``t2``, the
request's ingress start-of-frame time (``mac_rx_sof_ts``) plus
``DM_RX_DELAY`` nanoseconds (signed), carried into seconds so that the
nanoseconds stay below 10^9. Its compensationValue is ``DM_RESP_COMP``.
Follow_Up (0x05) messages are counted and otherwise ignored.

Initiator
~~~~~~~~~

A measurement of a measurementId is started by a write to ``DM_START`` or
by a Remote Request (0x03, one step) or Remote Request with Follow_Up (0x04,
two step) carrying that measurementId. The start time ``s`` is the cycle of
the write's access phase, or the arrival time of the Remote Request (see
Resolution).

Starts wait in one queue of four and are taken in order. A ``DM_START``
write that finds four waiting completes with ``pslverr`` and starts
nothing, and a Remote Request that does counts ``DELAY_DROP`` instead of
``DM_RX``. A Remote Request takes its place in the queue in the cycle it
reaches the waiting place, and a write is judged in its wait cycle. When
the two are less than 3 cycles apart, the order between them is free, and
tests keep them apart. The head of the queue is taken ahead of returned
egress timestamps, and of a waiting message as stated under Messages, when
the block finishes its current job, with two exceptions: a one-step start waits until local time has passed
``L`` + 64 of the previous one-step start, by when that Request has started
or been dropped, and a two-step start waits for room for its Request. It
is then taken within 64 cycles. Until a start is taken, a Response of its
id still counts toward the measurement it replaces. A start is taken at a
cycle ``T``, and its effective start time ``s'`` is ``s``, or ``T`` if a
step of local time backwards has put ``s`` after ``T``.

Taking a start for an id that is still waiting replaces the measurement.
The Requests it replaced may still be sent, but their egress timestamps
are never taken as ``t1``, even when all of the up to 8 delay frames out
belong to one id.

- One step: a Request carries ``t1`` in its timeStamp and ``DM_REQ_COMP``
  as compensationValue. Its launch cycle is ``L = 1,536 * m``, where ``m``
  is the smallest integer with ``1,536 * m >= s' + 4,096``,
  ``1,536 * m >= T + 2,304`` and, if a one-step start was taken before it
  since reset and since the last step of local time,
  ``m >= m_prev + 11`` for the previous one's ``m_prev``. Launch cycles
  are therefore at least 16,896 cycles apart between steps. The term in
  ``T`` decides only for a start taken more than 1,792 cycles after ``s'``,
  which needs two-step starts ahead of it that wait for room. It keeps the
  hold announced before it begins, and tests keep clear of it. ``t1`` is
  the PTP time of ``L``: seconds ``L div 491,520,000`` and nanoseconds
  ``(L mod 491,520,000) * 3,125 / 1,536``, which is whole. The frame's first
  beat is presented to the MAC between ``L`` and ``L`` + 64 cycles.
- Two step: a Request with Follow_Up carries a zero timeStamp and
  compensationValue and is sent as an answer. When its egress timestamp
  comes back, a Follow_Up with the same measurementId carries it as
  timeStamp and ``DM_REQ_COMP`` as compensationValue.

From ``L`` - 2,048 until the one-step Request has started toward the MAC,
and at most until ``L`` + 40, no other frame starts toward the MAC (a frame
starts toward the MAC when it enters the egress crossing, and this hold also
applies to answers). A hold therefore lasts at most 2,089 cycles, and at
most one hold starts in any 16,384 cycles of local time between steps. A
Request that has not started toward the MAC by ``L`` + 40 is dropped and
counts ``TX_LOST``, because its ``t1`` would be wrong. This can follow a
MAC reset whose quiet time ends after ``L`` + 40 (as seen at the crossing),
or ``mac_tx_tready`` held low. The limit is 40 rather than 64 because the
first beat reaches the MAC port up to 24 cycles after it enters the
crossing, and a Request that enters late, when a quiet time ends just after
``L``, must still be presented by ``L`` + 64.

``L`` is a local-time value, so a step of local time ends it. A one-step
Request that has not started toward the MAC when local time steps is
dropped, counts ``TX_LOST``, and its id stops waiting. Its hold ends with
the step, and the next one-step start is scheduled on the new timeline
without ``m_prev``. The drop takes effect within 4 cycles of the step. A
Request whose launch cycle falls in the hold before a step (see Time base)
does not start, and is dropped by the step or by the ``L`` + 40 limit,
whichever comes first. Tests keep every launch cycle more than 64 cycles
away from the capture of a ToD word whose ``pps`` steps, and from the
step.

The ``t1`` of a one-step Request is the time its first beat is presented
to the MAC only while ``mac_tx_tready`` stays high from ``L`` - 2,048 until
that beat is taken. A frame ahead of it that the MAC holds up can delay
it past ``L`` + 64 with nothing counted. The delay is computed from the
egress timestamp in any case.

A Response counts toward the current Request of its id only if the id is
waiting, and both the Response's ingress time (``mac_rx_sof_ts``) and its
timeStamp ``t2`` are later than that Request's egress timestamp ``t1``. A
Response and the egress timestamp can come back in either order:

- When the timestamp is already back, the Response is judged at once.
- When it is not, the Response is kept, one per id, and judged when the
  timestamp comes back. If the Request counts ``TX_LOST`` instead, or a new
  start of the id is taken first, the kept Response counts
  ``DM_UNMATCHED``. A Response that arrives while one is kept replaces it,
  and the replaced one counts ``DM_UNMATCHED``. A kept Response that fails
  the test above counts ``DM_UNMATCHED``, and the id goes on waiting.

A Response that counts toward its Request gives the delay
``floor(((t2 - t1) * 2^16 - tCV2 - DM_REQ_COMP) / 2^16)`` nanoseconds, with
``t1`` the egress timestamp of the Request in both modes and ``tCV2`` the
Response's compensationValue, and the id stops waiting. An id also stops
waiting when its Request counts ``TX_LOST``. ``DM_RESULT[id]`` keeps the
last delay, the minimum and maximum, and a count of delays. Any other
Response (for an id that is not waiting, or whose ingress time or ``t2`` is
not later than ``t1``) counts ``DM_UNMATCHED`` and is dropped.

A Response carries only the measurementId, so the block cannot tell a late
Response to a replaced Request from the new Request's own once its ``t2``
is later than the new ``t1``. That happens when the replaced Request
reached the peer after the new one left, and the late Response then counts
toward the new Request. Software avoids it by starting an id again only
after the longest expected round trip since its previous Request left.

Registers
---------

APB4 on ``clk_radio``. ``paddr[1:0]`` are ignored. A register read or
write completes after exactly one wait cycle. The read returns the value of its register in the setup
phase. A write is judged in its wait cycle and takes effect in the cycle it
completes, which is the cycle this document calls its access phase. Counter reads and ``DM_RESULT`` accesses complete within 16 cycles,
and an access right after a reset waits longer (see Clocks and resets). A write to an unmapped or read-only
address, or a read of an unmapped address, completes with ``pslverr`` and
changes nothing. ``pstrb`` must be all ones; a write with any other value
completes with ``pslverr``. Reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x43514601
   * - 0x0004
     - ``CTRL``
     - RW
     - [0] ``PROMISC``, [1] ``BCAST``
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] timeline valid, [1] window switch pending
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - causes, see Interrupts
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - one bit per cause
   * - 0x0020
     - ``MAC_DA_LO``
     - RW
     - destination address bits [31:0]
   * - 0x0024
     - ``MAC_DA_HI``
     - RW
     - [15:0] destination address bits [47:32]
   * - 0x0028
     - ``ETHERTYPE``
     - RW
     - [15:0], 0xAEFE after reset
   * - 0x002C
     - ``VLAN_CTRL``
     - RW
     - [0] ``UNTAGGED`` (1 after reset), [1] ``TAGGED``, [7:4] VID enables
   * - 0x0030 + 4n
     - ``VLAN_VIDn``, n = 0 to 3
     - RW
     - [11:0] VID
   * - 0x0040
     - ``EAXC_FIELDS``
     - RW
     - [3:0] DU_port, [7:4] BandSector, [11:8] CC, [15:12] RU_port widths;
       after reset 0x8440 (no DU_port)
   * - 0x0050, 0x0054
     - ``EPOCH_LO``, ``EPOCH_HI``
     - RW
     - 64-bit epoch in cycles; takes effect on the write of ``EPOCH_HI``
   * - 0x0060 to 0x0078
     - ``T2A_MIN_UP``, ``T2A_MAX_UP``, ``TCP_ADV_DL``, ``T2A_MIN_CP_UL``,
       ``T2A_MAX_CP_UL``, ``TA3_MIN``, ``TA3_MAX``
     - RW
     - shadow window set, ns
   * - 0x007C
     - ``WIN_CTRL``
     - RW
     - [0] ``COMMIT`` (write 1, reads 0), [1] ``PENDING`` (RO), [2]
       ``REFUSED`` (RO, cleared by the next commit)
   * - 0x0080, 0x0084
     - ``TIME_LO``, ``TIME_HI``
     - RO
     - local time; reading ``TIME_LO`` captures ``TIME_HI``
   * - 0x0088, 0x008C
     - ``TIME_STEP_LO``, ``TIME_STEP_HI``
     - RO
     - size of the last step, signed cycles
   * - 0x0090
     - ``BUF_STATUS``
     - RO
     - [12:0] blocks in use, [28:16] peak since reset
   * - 0x0094
     - ``UL_BUF_STATUS``
     - RO
     - [12:0] capture buffer blocks in use, [28:16] peak since reset
   * - 0x0098
     - ``DL_FLUSH``
     - RO
     - [0] ``BUSY``, a downlink flush is in progress (see Disabling a stream)
   * - 0x00A0, 0x00A4
     - ``MAC_SA_LO``, ``MAC_SA_HI``
     - RW
     - source address of egress frames, as ``MAC_DA``
   * - 0x00A8, 0x00AC
     - ``UL_DA_LO``, ``UL_DA_HI``
     - RW
     - destination address of uplink frames, as ``MAC_DA``
   * - 0x00B0
     - ``UL_VLAN``
     - RW
     - [11:0] VID, [15:13] PCP, [16] enable of the egress tag
   * - 0x00B4
     - ``UL_MTU``
     - RW
     - [13:0] bytes of eCPRI header and payload per packet, 1,500 after
       reset, 1,500 to 9,000
   * - 0x00C0
     - ``DM_START``
     - RW
     - write: [7:0] measurementId, [8] two step; reads 0. Up to four
       starts wait for the block, and a write that finds four waiting
       completes with ``pslverr`` and starts nothing
   * - 0x00C4
     - ``DM_RX_DELAY``
     - RW
     - signed ns added to the ingress time for ``t2``
   * - 0x00C8, 0x00CC
     - ``DM_RESP_COMP_LO``, ``DM_RESP_COMP_HI``
     - RW
     - compensationValue of Responses
   * - 0x00D0, 0x00D4
     - ``DM_REQ_COMP_LO``, ``DM_REQ_COMP_HI``
     - RW
     - compensationValue of Requests and Follow_Ups
   * - 0x0100 + 4n
     - ``EAXC_DL[n]``, n = 0 to 15
     - RW
     - [15:0] eAxC ID, [16] enable, [19:17] ``MU_MASK``, [21:20]
       ``DEF_MU``, [22] ``UP_COMP``, [31:24] ``STATIC_COMP``
   * - 0x0140 + 4n
     - ``EAXC_UL[n]``, n = 0 to 15
     - RW
     - as ``EAXC_DL``
   * - 0x0400 + 4s
     - ``STREAM_DL[s]``, s = 0 to 63
     - RW
     - [8:0] ``NUM_PRB`` (3 to 273), [31] enable; s = {n, mu}, mu = 3
       reserved
   * - 0x0500 + 4s
     - ``LATENCY_DL[s]``
     - RW
     - [19:0] downstream latency ``L_e`` in cycles
   * - 0x0600 + 4s
     - ``STREAM_UL[s]``
     - RW
     - as ``STREAM_DL``, for uplink stream ``s``, with ``NUM_PRB`` 1 to
       273
   * - 0x2000 + 4i
     - ``COUNTER[i]``, i = 0 to 2047
     - RO
     - 32-bit counter, wraps; index below
   * - 0x4000 + 16i
     - ``DM_RESULT[i]``, i = 0 to 255
     - RO, W
     - +0 last delay, +4 minimum, +8 maximum (signed ns), +12 count; a
       write to +12 clears the four, reads of a cleared id return 0

Window registers hold 32 bits. A write to ``EAXC_FIELDS`` whose widths do
not add up to 16 or whose DU_port width is above 2, a write to ``UL_MTU``
whose whole 32-bit value is outside 1,500 to 9,000 (so a write with a
reserved bit set is refused), or a write to a ``STREAM_DL``, ``STREAM_UL`` or ``EAXC_*`` register with a value out of range (``NUM_PRB`` above 273, below 3 in
``STREAM_DL`` or 0 in ``STREAM_UL``, mu 3 in ``MU_MASK`` or ``DEF_MU``, a
``DEF_MU`` not in ``MU_MASK``, whether or not the entry is enabled)
completes with ``pslverr`` and changes nothing. Writes to registers at
stream codes with mu = 3 do the same; reads there return 0.

The downlink stream registers are also guarded, and each of these writes
completes with ``pslverr`` and changes nothing:

- a write to ``LATENCY_DL[s]`` while the enable of ``STREAM_DL[s]`` is set;
- a write to ``STREAM_DL[s]`` that changes ``NUM_PRB`` while ``s`` is
  enabled or ``DL_FLUSH.BUSY`` is set;
- while ``DL_FLUSH.BUSY`` is set, a write to a ``STREAM_DL`` or
  ``EAXC_DL`` register that enables a stream;
- a write that enables a stream whose latency or numerology breaks a limit
  of the window sets (see Window sets).

The same holds for a write to a ``STREAM_UL`` or ``EAXC_UL`` register that
enables an uplink stream whose numerology breaks an uplink limit of the
window sets, or that enables an uplink stream while a committed set is
being checked. A write enables an uplink stream as for downlink, with
``STREAM_UL[s]`` and the ``EAXC_UL`` entry.

A write enables a stream ``s`` when ``s`` is not enabled before it and is
after it, that is, when it leaves the enable of ``STREAM_DL[s]``, the
enable of the ``EAXC_DL`` entry and the entry's ``MU_MASK`` bit of ``s``
all set where one of them was clear. Other writes to these registers, such
as one that only clears a ``MU_MASK`` bit or changes ``STATIC_COMP`` of an
enabled entry, are not refused by these rules. A stream's latency is
therefore written before it is enabled, and a symbol that is released
always has the ``NUM_PRB`` that was in force when it was sealed.

Counters
--------

Counter ``i`` is ``{plane[1:0], stream[5:0], kind[2:0]}`` for planes 0
(DL C-plane), 1 (DL U-plane) and 2 (UL C-plane), with kinds 0 ``ONTIME``,
1 ``EARLY``, 2 ``LATE``, 3 ``CORRUPT``, 4 ``DUPLICATE``, 5 ``MISSING``,
6 ``REORDER`` and 7 ``EXTENSION``. Kinds 4 to 6 sit at stream
``{entry, 3}``. In plane 2, kind 4 at an uplink stream with mu below 3
counts ``UL_SENT`` and kind 5 ``UL_LATE`` (see Scheduling). Plane 3 holds the global counters at ``0x600 + id``:

.. list-table::
   :header-rows: 1

   * - id
     - Name
   * - 0
     - ``FILTER_DA``
   * - 1
     - ``FILTER_VLAN``
   * - 2
     - ``FILTER_ETYPE``
   * - 3
     - ``ECPRI_HDR``
   * - 4
     - ``ECPRI_TYPE``
   * - 5
     - ``UNKNOWN_EAXC``
   * - 6
     - ``ABORT``
   * - 7
     - ``OVERFLOW``
   * - 8
     - ``LENGTH``
   * - 9
     - ``DELAY_DROP``, delay messages malformed or dropped while busy
   * - 10
     - reserved
   * - 11
     - ``DL_EXHAUST``
   * - 12
     - ``DL_DESC``
   * - 13
     - ``CTX_BUSY``
   * - 14
     - ``CTX_SEALED``
   * - 15
     - ``ROW_FULL``
   * - 16
     - ``ROW_OVERLAP``
   * - 17
     - ``ROW_STALE``
   * - 18
     - ``UP_NOMATCH``
   * - 19
     - ``UP_RANGE``
   * - 20
     - ``REL_LATE``
   * - 21
     - ``REL_MISSED``
   * - 22
     - ``TIME_STEP``
   * - 23
     - ``UP_DIR``
   * - 24
     - ``UL_SECTION``, uplink sections stored
   * - 25
     - ``UP_DUP_PRB``
   * - 26
     - ``SEQ_SUBSEQ``
   * - 27
     - ``UL_CAP_DROP``
   * - 28
     - ``UL_CAP_ORDER``
   * - 29
     - ``UL_EXHAUST``
   * - 30
     - ``TX_LOST``
   * - 31
     - ``TX_TS_UNKNOWN``
   * - 32
     - ``DM_RX``
   * - 33
     - ``DM_TX``
   * - 34
     - ``DM_UNMATCHED``
   * - 35
     - ``UL_CMD_DROP``, section commands dropped on a full queue

A counter read returns every event made at least 1,024 cycles before the
read began. Events made later may or may not be included.

The counter events of a C- or U-plane message, or of a frame dropped by
the checks of Frames, are made within 2,048 cycles after its last byte is
taken at the MAC port. This holds under the conditions of Tickets and
while the ingress FIFO does not overflow. The events of a delay message
are made within 5,120 cycles after its last byte, because it also waits
for the jobs ahead of it. A Request waits for room for its Response as
well, which adds the uplink frame being sent, and 2,089 cycles more if a
launch hold falls in that wait. These delay bounds hold while
``mac_tx_tready`` is low only between frames and no start joins the start
queue while a Request waits for room, because such starts pass it.

Interrupts
----------

``IRQ_STATUS`` bits are set by their cause, cleared by writing 1, and
``irq`` follows, one cycle later, whether any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. A cause in the same cycle as its clear stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``IRQ_TIME_STEP``, a step at 1PPS
   * - 1
     - ``IRQ_EXHAUST``, a fragment refused for lack of blocks or descriptors
   * - 2
     - ``IRQ_OVERFLOW``, a frame cut by the ingress FIFO
   * - 3
     - ``IRQ_REL_MISS``, a symbol skipped
   * - 4
     - ``IRQ_WIN_REFUSED``, a window commit refused
   * - 5
     - ``IRQ_WIN_SWITCH``, a window set took effect
   * - 6
     - ``IRQ_ABORT``, a frame aborted
   * - 7
     - ``IRQ_FLUSH_DONE``, ``DL_FLUSH.BUSY`` fell
   * - 8
     - ``IRQ_UL_CMD_DROP``, a section command dropped

Ordering
--------

- Messages take effect in arrival order. Every section of a U-plane
  message is matched against the table with every earlier C-plane message
  applied and no later one (see Tickets).
- Of two U-plane sections that carry the same PRB of one symbol, the
  earlier stored wins.
- Beamformer output follows release cycles. Within a symbol PRBs ascend
  from 0 and REs ascend within a PRB.
- An APB write and a unit's use of the register in the same cycle: the
  unit sees the new value from the next cycle on.
- A counter event and a read of that counter in the same cycle: the read
  may or may not include it.
