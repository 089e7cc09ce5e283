Microarchitecture
=================

These notes describe how the block is built inside. What is seen at the
ports and registers is specified in ``interface.rst``; where the two
differ, ``interface.rst`` decides.

Units and clocks
----------------

Everything runs on ``clk_radio`` except the MAC side of the ingress and
egress crossings, which runs on ``clk_mac``. Shared constants, field
offsets and encodings are in ``rtl/include/cqf_defs.vh`` and register
offsets in ``rtl/include/cqf_regs.vh``. Both are included inside module
bodies.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Built
   * - time
     - ``cqf_time``, ``cqf_ns2cyc``
     - yes
   * - rx
     - ``cqf_rx``
     - yes
   * - win
     - ``cqf_win``
     - yes
   * - cpl
     - ``cqf_cpl``
     - yes
   * - upl
     - ``cqf_upl``
     - yes
   * - buf
     - ``cqf_buf``
     - downlink instance
   * - rel
     - ``cqf_rel``
     - yes
   * - csr
     - ``cqf_csr``
     - yes
   * - ulc
     - ``cqf_ulc``
     - yes
   * - ulp
     - ``cqf_ulp_cap`` (capture), ``cqf_ulp_bld`` (packet build)
     - yes
   * - buf
     - ``cqf_buf``
     - capture buffer instance (5,120 blocks)
   * - tx
     - ``cqf_tx``
     - yes
   * - owd
     - ``cqf_owd``
     - yes

Conventions
-----------

- Signals carry their unit's prefix (``rx_``, ``win_``, ``cpl_``...).
  Flops end in ``_q``, pipeline stages in ``_s1``, ``_s2`` and so on.
- Every interface between units is valid/ready unless stated. A source
  never drops valid or changes data while valid is high and ready low.
- Resets are active low and asynchronous (``rst_n``), released by
  ``cqf_rst_sync`` in their own domain at the top level.
- RAMs are instanced through ``cqf_ram_sp`` and ``cqf_ram_1r1w``, FIFOs
  through ``cqf_fifo`` and ``cqf_afifo``, synchronizers through
  ``cqf_sync``, ``cqf_rst_sync`` and ``cqf_xrst``.
- Counter events go to csr on a per-unit port ``<unit>_ev_valid``,
  ``<unit>_ev_ready``, ``<unit>_ev_id[10:0]`` (the counter index of
  ``cqf_defs.vh``) and ``<unit>_ev_inc[7:0]``, the amount added (1 for
  almost every event; time merges steps that wait for csr). A unit queues its events in a small FIFO and stalls
  when it is full. csr takes every port through a two-entry skid register,
  so a unit's ready is a register and never waits for the arbiter's grant.
- Interrupt causes are one-cycle pulses into csr.
- Synthesis often builds adders and compares as ripple chains of about
  60 ps a bit at the slow corner, because its own estimate gives them more
  time than the timing report does. A 32-bit chain with anything in front
  of it then misses the clock. The wide sums and compares of csr and owd
  go through ``cqf_add_cs``, which forms them in 16-bit carry-select
  slices, and a compare is taken from the carry out of a subtraction.
  Synthesis may still merge the slices, so a sum that has a select in
  front of it gets a register stage instead.

Memories
--------

Every array of more than 4,096 bits sits behind ``cqf_ram_sp`` or
``cqf_ram_1r1w``, which synthesis maps to the platform's SRAM and
register-file macros. Smaller arrays stay in flops. The row tags of cpl and
ulc (256 rows of 16 bits) are exactly at that size. They stay in flops
because they are read at up to four rows in one cycle and cleared at reset.

One larger array is kept in flops:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Reason
   * - ingress crossing FIFO in rx (``cqf_afifo``, 64 entries of 155 bits)
     - 9,920
     - It is written on ``clk_mac`` and read on ``clk_radio``, while the
       RAM wrappers run on one clock. The read side also takes its head
       entry straight from the array, without a read cycle.

Clock crossings
---------------

Every signal that crosses between ``clk_mac`` and ``clk_radio`` goes through
a ``cqf_afifo`` with Gray-coded pointers, a Gray-coded count or a level
into a synchronizer. Each unit with crossings (rx and tx) resets the flops
of the crossings on each side with a ``cqf_xrst`` on that side's clock
(``u_xrst_mac`` and ``u_xrst_radio``). A side is reset asynchronously only
by its own domain's pin. The other domain's reset reaches it through a
synchronizer, so every signal that a running register takes from a
crossing changes only at an edge of its own clock.

.. list-table::
   :header-rows: 1

   * - Signal
     - Flop
     - Meaning
   * - ``xrst_req_n``
     - ``req_q``
     - request to the other side, low from the own pin until the other side
       has been seen in reset
   * - ``xrst_state_n``
     - ``state_q``
     - the other side's request through two flops (``req_sync_q``,
       ``state_q``), low while either domain holds this side
   * - ``xrst_n``
     - ``out_q``
     - reset of this side of every crossing of the unit

When the pin of one domain falls, its own side clears at once and its Gray
pointers jump to zero. The other side closes as follows:

- ``req_sync_q`` takes the falling request at the first rising edge after
  it. If it goes metastable and resolves to the old level, it takes it at
  the second. ``state_q`` and ``out_q`` both load from ``req_sync_q``, so
  the side is reset at the second or the third edge.
- The pointer synchronizers and the synchronizer of the overflow count
  have three flops. A pointer bit that the first
  flop takes at the first edge, whichever way it resolves, leaves the third
  flop at the third edge, and one taken at the second edge leaves at the
  fourth. The third edge is therefore the first at which a mixed or cleared
  pointer can reach the logic of this side.
- The reset falls at that edge at the latest and clears the synchronizers,
  the pointers and the open flag in the same cycle. No register of this
  side takes a cleared pointer, a stale beat, false room or false
  fullness. This needs the crossing reset to reach its flops within one
  cycle, which the reset-tree timing checks once the trees are built.
- The side that was reset by its own pin sees the other side's pointers
  jump only when that side is reset, and it is held in reset itself until
  long after.

``out_q`` takes ``req_sync_q`` through a gate so that it falls at the same
edge as ``state_q``. This costs a few picoseconds of resolution time.

The release is a handshake. A domain's own pin clears ``req_q``, which
rises only once ``u_sync_state`` shows the other side's state low, so a
pulse of any length resets the other side. ``u_sync_state`` resets to the
other side's state high, so after a short pulse ``req_q`` cannot rise before
the other side's state has really been seen low. ``out_q`` rises one edge after
the other side's request is high again, the own request is high and the
other side's state is seen high. Each side thus leaves reset only after the
other side has been reset and released, and its pointer synchronizers
start from pointers that are zero or count from zero. A FIFO side opens at
the edge after its reset is released.

With every synchronizer resolving at the edge that samples it,
``mac_rx_tready`` rises at most 10 MAC cycles after a MAC reset is
released and 7 after a radio reset. A synchronizer that resolves late adds
one cycle, three in all, so the rise stays inside the 16 cycles of
``interface.rst``.

The side of the other domain runs on for up to three of its cycles after a
pin falls:

- In rx, the radio side may still take beats written before the reset.
  They belong to the frame that the reset cut, which the parser ends with
  an abort. The parser takes the open flag through ``u_sync_open``, two
  more flops, before it cuts the frame.
- In tx, the MAC side may present beats of the frame in flight up to the
  closing edge, and the store may push beats or start a frame into the
  frame crossing. A frame started there has a tag and counts ``TX_LOST``.
- The head word of each FIFO is masked while it is not valid, because the
  writer fills the head entry of an empty FIFO on its own clock.
- The writer loads the entry at its pointer in every cycle in which the
  FIFO has room, and a push only moves the pointer. The late write valid
  then drives the pointers alone, not the enables of the whole array. The
  entry is still not seen by the reader before the pointer passes it.

The request and the state are levels that hold until the other side has
answered, so the constraints give one radio period from ``req_q`` and
``state_q`` into the first synchronizer flops, as for the pointers, and
check no hold between the clocks. The ``reset_between_edges`` test asserts
each reset alone between clock edges under traffic, and samples every
crossing signal that a register of the other domain takes at both edges of
that domain's clock.

Configuration buses
-------------------

csr drives these from its registers (``interface.rst``), all on
``clk_radio``. A write takes effect on the bus one cycle after the APB
access phase.

.. list-table::
   :header-rows: 1

   * - Bus
     - Contents
   * - ``cfg_promisc``, ``cfg_bcast``
     - ``CTRL`` bits
   * - ``cfg_mac_da[47:0]``, ``cfg_ethertype[15:0]``
     - filters
   * - ``cfg_vlan_untagged``, ``cfg_vlan_tagged``, ``cfg_vlan_vid_en[3:0]``,
       ``cfg_vlan_vid[47:0]``
     - VLAN filter, VID ``n`` at ``[12n +: 12]``
   * - ``cfg_eaxc_fields[15:0]``
     - ``EAXC_FIELDS``
   * - ``cfg_eaxc_dl[511:0]``, ``cfg_eaxc_ul[511:0]``
     - the 16 ``EAXC_*`` registers, entry ``n`` at ``[32n +: 32]``
   * - ``cfg_stream_dl_en[63:0]``
     - stream enabled: ``STREAM_DL`` enable, entry enable and ``MU_MASK``
       bit all set, and not yet disabled by an epoch hold (see Downlink
       flush)
   * - ``cfg_stream_dl_nprb[575:0]``
     - ``NUM_PRB`` of stream ``s`` at ``[9s +: 9]``
   * - ``cfg_latency_dl[1279:0]``
     - ``L_e`` of stream ``s`` at ``[20s +: 20]``
   * - ``cfg_epoch[63:0]``, ``cfg_epoch_stb``
     - epoch, and a pulse when it is written
   * - ``cfg_wset_active[223:0]``, ``cfg_wset_prev[223:0]``,
       ``cfg_wset_switch[63:0]``
     - window sets in cycles (``CQF_WP_*`` order, 32 bits each) and the
       cycle at which the active set took effect
   * - ``cfg_stream_ul_en[63:0]``, ``cfg_stream_ul_nprb[575:0]``
     - as the downlink buses, from ``STREAM_UL`` and ``EAXC_UL``
   * - ``cfg_mac_sa[47:0]``, ``cfg_ul_da[47:0]``
     - egress addresses
   * - ``cfg_ul_vlan_en``, ``cfg_ul_vlan_tci[15:0]``
     - egress tag enable and ``{PCP, 0, VID}``
   * - ``cfg_ul_mtu[13:0]``
     - ``UL_MTU``

Local streams
-------------

A local stream is an (eAxC entry, numerology) pair. Its index is
``{entry[3:0], mu[1:0]}``, so there are 64 codes per direction of which
48 can be enabled (``mu`` = 3 is never used). Section rows, buffer
contexts, release timelines and counters are indexed by it. SEQ_ID
counters of an entry sit at stream code ``{entry, 2'b11}``.

Time base (``cqf_time``)
------------------------

Ports: ``clk``, ``rst_n``, ``tod_valid``, ``tod_sec[47:0]``,
``tod_ns[31:0]``, ``pps``, ``cfg_epoch[63:0]``, and out
``time_now[63:0]``, ``time_valid``, ``time_frame_stb``,
``time_frame_id[7:0]``, ``time_frame_cnt[31:0]``,
``time_frame_start[63:0]``, per numerology ``mu`` (flattened, entry
``mu`` at ``[mu*W +: W]``) ``time_sym_stb[2:0]``, ``time_sym_abs[47:0]``
(16 bits each), ``time_sym_aslot[47:0]`` (16 bits each, absolute slot),
``time_sym_air[95:0]`` (low 32 bits of the symbol's start),
``time_sym_pos[17:0]`` (6 bits, symbol index within the subframe),
``time_sym_subframe[11:0]``, ``time_sym_slot[11:0]``,
``time_sym_symbol[11:0]`` (4 bits each), and ``time_step_stb``,
``time_step_size[63:0]`` (signed), ``time_ev_*``.

- ``time_now`` counts every cycle. In the cycle after ``pps`` is sampled
  high it equals ``cqf_ns2cyc`` of the ToD word last captured with
  ``tod_valid``. A difference from ``time_now + 1`` is a step, except at
  the first alignment after reset.
- ``time_next`` is a choice of two registers: the captured word, and a
  copy of ``time_now + 1`` that is kept beside local time and incremented
  in 16-bit carry-select slices. The step compare is registered one cycle
  ahead (``tod_differs_q``, always ``tod_cyc_q != now_inc_q``) from the
  values both registers take next, with and without a ``pps``, so the
  ``pps`` input only selects that flag and gates the start of a derivation.
  Each next value of ``now_inc_q`` is a register plus one, so the flag
  tests ``x + 1 == y`` without a carry chain: ``x ^ y`` must equal
  ``((x & ~y) << 1) | 1`` over the 64 bits. ``formal/cqf_time_step.sby``
  proves on the whole unit, by k-induction of depth 2, that the flag
  equals the direct compare and that the step and the derivation start
  are those of the direct compare in every cycle.
- ``time_sym_*`` describe the symbol whose start is the latest start not
  after ``time_now``; ``time_sym_stb[mu]`` is high in the cycle when
  ``time_now`` equals that start. ``time_frame_*`` likewise for frames.
- After any load of ``time_now`` that changes it, or a write of the
  epoch, frame and symbol counters are derived again by a sequential
  shift-subtract divider in ``cqf_time_derive``. ``time_valid`` is low
  while they are derived.
- The load of the derived counters is flagged one cycle ahead by a
  register of the sequencer (``load_q``), so neither ``pps`` nor
  ``cfg_epoch_stb`` reaches the select of the timeline registers. A
  derivation that restarts in the load cycle therefore does not cancel
  that load. ``time_valid`` still falls, and the restarted derivation or
  the epoch reset writes every timeline register again before
  ``time_valid`` rises. The strobes and ``time_valid`` are those of a
  cancelled load in every cycle, and the fields differ from it only while
  ``time_valid`` is low.
- ``time_hold_egress`` holds the egress ahead of a step.
  ``cqf_time_hold`` takes ``time_now + 129`` at the ``tod_valid`` cycle
  (two 32-bit stages) and compares it with the converted word in 16-bit
  quarters when the converter delivers it. A mismatch, or no alignment
  yet, sets the hold 8 cycles after the capture. The ``pps`` clears it,
  and so does a counter 144 cycles after the capture if no ``pps`` came.
  The egress treats the hold like the MAC quiet time, so neither uplink
  packets nor delay frames enter the crossing. A frame that entered just
  before the hold has presented its first beat by 72 cycles after the
  capture, well before the ``pps`` at 128.

``cqf_ns2cyc`` converts ``{sec[47:0], ns[31:0]}`` to
``sec * 491,520,000 + floor(ns * 1536 / 3125)`` modulo 2^64, in a pipeline
of fixed latency ``CQF_NS2CYC_LAT`` (5 cycles), with a valid bit carried along.
It accepts any 32-bit ``ns``.

Ingress (``cqf_rx``)
--------------------

Ports: ``clk_mac``, ``rst_mac_n``, ``clk_radio``, ``rst_radio_n`` (both
already synchronized in their own domain, and each also given raw to the
crossing), the MAC RX port of ``interface.rst``, configuration from csr,
the message bus ``rx_msg_*`` to win, ``rx_ev_*``, and the pulses
``rx_irq_overflow`` and ``rx_irq_abort``.

The message bus carries a frame's eCPRI payload from the first byte after
the common header and, for types 0 and 2, after ``ecpriPcid`` and
``ecpriSeqid``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rx_msg_valid``, ``rx_msg_ready``
     - beat handshake
   * - ``rx_msg_data[63:0]``
     - payload bytes, first byte in ``[63:56]``
   * - ``rx_msg_keep[7:0]``
     - valid bytes, ``keep[7]`` is byte 0 of the beat; only the last beat
       may be partial, and its valid bytes are the leading ones
   * - ``rx_msg_first``, ``rx_msg_last``
     - first and last beat of a message
   * - ``rx_msg_ok``
     - with ``last``: 1 commits the message, 0 aborts it
   * - ``rx_msg_hdr[249:0]``
     - header record, stable for the whole message (``CQF_MH_*``)

- The ticket field of a C-plane message is its own C-plane ticket, a
  16-bit count of C-plane messages (either direction) that rx forwarded.
  A U-plane message carries the number of C-plane tickets issued before
  it. A message that rx drops gets no ticket.
- rx counts the U-plane messages it forwards in the same way. A C-plane
  message carries the number issued before it in ``CQF_MH_UTICKET``,
  which takes the low 16 bits of the PTP field. Only delay messages use
  that field, so the header keeps its width.
- Every message rx forwards reaches cpl, upl or the delay path, so no
  drop token is needed beyond this point (see win).

The parser (``cqf_rx_parse``) takes its beats from a one-entry register
on the head of the ingress FIFO (``head_valid_q`` and ``head_data_q`` in
``cqf_rx``), so its pop decision and beat counts start from flops and not
from the FIFO's read mux. The register loads in every cycle in which it is
empty or popped, so the parser still takes one beat per cycle, and every
frame reaches the checks one radio cycle later. It is reset with the read
side of the crossing (``xrst_radio_n``) and empties with the FIFO.

The header checks sit in ``cqf_rx_check``, which holds the frame in a
six-stage pipeline from the captured header to the decision. Two parts
are kept in modules of their own:

- ``cqf_rx_seq`` holds the SEQ_ID history per plane, eAxC and DU port,
  with its RAM, the known bits and the forward of the last commit. It
  reads in stage 3, takes the distance in stage 4 and the case (first,
  ahead, duplicate, reorder) in stage 5, and writes at the commit.
- ``cqf_rx_event`` turns a committed frame into at most one counter
  event and the abort interrupt.

A frame cut or lost because the ingress FIFO is full is counted by the
writer on the MAC side (``cqf_rx_wr``). The 8-bit count crosses in Gray
code through a three-flop ``cqf_sync``, and ``cqf_rx_ovf`` sends each batch of new
cuts as one ``OVERFLOW`` and one ``ABORT`` event, with the batch size as
the increment, and pulses both interrupts. The cut marker that later
leaves the FIFO only ends the frame in the parser and counts nothing. The
batch takes the event queue only while at least six entries are free, so
the two frames that the parser may already have taken still fit. From the
cut to the event queue takes about ten radio cycles, far below the
1,024-cycle counter bound, whatever the FIFO and the message bus do. The
count and its receiver are reset by the crossing reset, so a reset of
either domain within those cycles loses a batch, as it loses the FIFO.

Windows (``cqf_win``)
---------------------

Ports: the ``rx_msg_*`` bus in, ``cfg_wset_active[223:0]``,
``cfg_wset_prev[223:0]``, ``cfg_wset_switch[63:0]``, ``cfg_epoch_stb``,
``time_now[31:0]``, ``time_frame_start``, ``time_frame_id``,
``time_frame_cnt``, ``time_valid``, and three buses out
with the same beat signals and a header of ``CQF_WH_W`` bits:
``win_cp_*`` (C-plane, both directions), ``win_up_*`` (DL U-plane) and
``win_dl_*`` (delay messages).

- win drops nothing. It appends, for each numerology of the message's
  ``mu_mask``, the verdict, absolute symbol, absolute slot and air time of
  the reference symbol. Other numerologies get ``CQF_VERDICT_NONE``.
  Consumers count verdicts and discard early and late messages, so every
  C-plane ticket reaches cpl and is resolved there in order.
- A U-plane message whose ``dataDirection`` is 0 is passed with all
  verdicts ``NONE`` and upl drops it.

The resolver ``cqf_win_resolve`` has six pipeline stages and no
backpressure. It takes the numerology, plane, arrival cycle, frameId,
subframeId, slotId and symbolId, both window sets and the switch cycle,
and the current frame's start, id and count, and returns one
``CQF_WR_*`` result. win keeps the beats, headers and results in three
queues of eight and resolves only first beats.

A registered stage ahead of the resolvers picks the frame reference, so
that the verdict depends on the arrival cycle and never on the cycle the
message is taken:

- win copies the time base's frame start, id and count in every cycle in
  which ``time_valid`` is high, and uses the copy while it is low. A step
  leaves the frame grid where it was, so the copy stays right for arrivals
  on either side of it. The time base's own counters run on during the
  derivation and are not used then.
- ``cfg_epoch_stb`` comes one cycle after the access phase of the
  ``EPOCH_HI`` write. In that cycle win keeps the frame of the old epoch
  and the cut ``time_now + 255``. For one frame after it, a message whose
  arrival is before the cut is resolved on the kept frame. The time base
  is valid again 193 cycles after the write, and a frame that arrives at
  the cut reaches win later, so it always finds the new epoch's frame.
- The resolvers take the time as valid once any cycle since reset has
  been valid, so only messages taken before the first alignment are late
  for want of a timeline.

The stage compares the arrival with the cut and drives a three-way mux,
which is one 32-bit compare. It adds one cycle to the result, which the
result queue absorbs because every message keeps a beat queued until its
result is taken.

C-plane (``cqf_cpl``)
---------------------

Ports: ``win_cp_*`` in, configuration (``cfg_latency_dl`` included), the
lookup port, the retire port, ``cpl_resolved_ticket[15:0]``,
``upl_looked_up[15:0]`` in, ``time_next[63:0]`` in, ``cpl_ev_*``.
``time_next`` is registered at the unit's boundary, so the unit sees the
local time of the current cycle. Only the enable stamps use its high word.

The parser picks a message's stream, verdict, slot and size from the window
header before its input skid (``cqf_cpl_start``), and the skid carries that
decision with the beat, so the two word steps behind it start from flops. The stream
configuration is therefore sampled when the first beat enters the skid.
Each stream lookup ahead of the skid (size, latency, enable stamp and class)
reads the entry's four streams first and picks the numerology last, and the
message kind is formed for every numerology before that pick. The
numerology waits for the entry's default numerology, so it drives only the
last four-way mux of each lookup.

Behind the skid the two word steps are built twice, once for a first beat
from the header and once for a later beat from the parse registers, and the
first-beat flag picks the result last. Ahead of the steps, that flag's fan-out
to every parse register made the extension count miss timing. A later beat's
word presence comes from two flags (at least 4 and at least 8 bytes left)
registered with the remaining length. The extension count is kept as a base
and the number of extension headers in the last beat (0 to 2), and the two are
added a cycle later, both for the running count and for the item register.
The headers of a beat are known too late in the cycle for a 16-bit add.

An item register that holds an uplink section waits for the uplink queue's
ready even when the section fails its checks and is not sent. The section
checks then stay out of the item register's pop and load enable, which they
would not fit in one cycle. A failed section that ends its message costs one
extra cycle before the end item goes out.

Ahead of the skid the start also picks the air time of the reference
symbol (startSymbolId) at the chosen numerology, the stream's ``LATENCY_DL``,
and a 20-bit signed span: the distance from the reference symbol to symbol 13
of the same slot, less the lead of 512 cycles. The skid carries the span and
the latency apart, because their difference does not fit in the cycle behind
the window FIFO's read, the stream select and the latency mux. The span comes
from a constant table written out per numerology and startSymbolId:

.. list-table::
   :header-rows: 1

   * - Numerology
     - Span in cycles (``s`` = startSymbolId, ``L = 35,072 / 2^mu``)
   * - 0
     - ``(13 - s) * L + 256 * ([s = 0] + [s <= 7])``
   * - 1
     - ``(13 - s) * L + 256 * [s = 0]``
   * - 2, slotId even
     - ``(13 - s) * L + 256 * [s = 0]``
   * - 2, slotId odd
     - ``(13 - s) * L``

The row's seal cycle is ``air + span - LATENCY_DL`` on 32 bits. The first
beat of every message waits one cycle behind the skid, in which the enable
check below and the low 16 bits of the seal, with their carry of -1, 0 or 1,
are registered. The parser's item register adds the high 16 bits as it loads
the first beat. A whole 32-bit add in either cycle missed or barely met
timing at the slow corner, so the add is split. The wait costs one cycle per
message, which the parser has to spare at line rate.

Enable stamps
~~~~~~~~~~~~~

Each downlink stream keeps a stamp, the 64-bit local time of the cycle in
which its bit of ``cfg_stream_dl_en`` rose, and a class that says how far
the stamp lies from local time. A downlink C-plane message whose arrival is
before the stamp of its stream is taken as for a disabled stream: it counts
``CORRUPT`` and stores nothing. An enable held off by an epoch write rises
on the bus only when the hold ends, so its stamp is the first cycle after
the hold, which is the stream's first enabled cycle. A message that meets
the skid in the very cycle of a rise is taken as disabled, because its
stamp is written only at the end of that cycle and the message arrived
before it.

With ``d`` the distance of local time from the stamp (``time_now - stamp``,
signed 64-bit), the classes are:

.. list-table::
   :header-rows: 1

   * - Class
     - Distance
     - On-time downlink message
   * - near
     - ``-2^30 <= d < 2^30``
     - disabled if ``a - stamp`` is negative as a signed 32-bit number
   * - past (``past_q``)
     - ``d >= 2^30``
     - enabled
   * - ahead (``ahead_q``)
     - ``d < -2^30``
     - disabled

The class is read with the stamp's low word ahead of the skid. An ahead
class clears the stream's enable there, and a near class lets the check
stage behind the skid make the 32-bit compare, so that stage still holds a
single compare. A rise writes the stamp and sets the class to near.

A scan visits one stream per cycle in four stages: it reads the stamp,
subtracts the low words, subtracts the middle halves (bits 47 to 32) with
the borrow, and subtracts the top halves with the borrow and writes the
class. The middle stage keeps only whether its half of the distance is all
zeros or all ones, which is all that the near test needs of it. Every
class is therefore formed again at most 68 cycles after any change of
local time. A rise of the stream while its result is in the pipeline
cancels that result, and in the class stage the rise's own write wins.

The classes give the 64-bit verdict for every message with a defined
verdict, whose arrival is within one frame (4,915,200 cycles, under 2^23)
of local time at its check:

- Between steps a class is at most 68 cycles old, which the margins of
  2^30 cover many times over.
- A step of less than 2^29 cycles either way, taken before the class is
  formed again, leaves a near stamp within 2^30 + 2^29 + 2^23 cycles of
  the arrival, so the low-word compare cannot wrap, and leaves a past or
  ahead stamp more than a frame from every such arrival.
- Across a step of 2^29 cycles or more, a message that arrived before the
  step is more than a frame from local time at its check, and one that
  arrives within 1,024 cycles after it has no defined verdict. A later
  arrival meets classes formed after the step.
- The first alignment after reset moves local time from the count since
  reset to the loaded ToD time. A message that reaches the window check
  before the timeline is first valid is late, and the derivation takes
  longer than one round of the scan.

``cqf_cpl_start_chk`` in ``cqf_cpl_chk.sv`` checks the class of every
downlink first beat taken by the skid against the 64-bit distance: within
one scan round of its bounds once local time has counted by one for 128
cycles, and within a frame of a settled verdict once no step of 2^29 cycles
or more has come for 128 cycles.

The U-plane binding takes no stamp. It reads the enables as they stand when
the message is parsed, and its lookups read the rows as they stand then.
Without a step back, a U-plane message that arrived before the enable sees
only the C-plane messages before it in ticket order, which arrived before
the enable too and stored nothing, and the rows of the stream were cleared
when it was last disabled, so every lookup on that stream misses. After a
step back it can find sections stored by C-plane messages that arrived
after the enable on the old timeline, and it matches them.

Lookup port (upl to cpl):

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``upl_lk_valid``, ``upl_lk_ready``
     - request handshake
   * - ``upl_lk_stream[5:0]``, ``upl_lk_slot[15:0]``
     - stream and absolute slot; the row is ``{stream, slot[1:0]}``
   * - ``upl_lk_section_id[11:0]``, ``upl_lk_symbol[3:0]``
     - the section's sectionId and the U-plane symbolId
   * - ``upl_lk_arrival[31:0]``
     - the U-plane message's arrival, low 32 bits of local time
   * - ``cpl_lk_rsp_valid``
     - one response per request, in request order, no backpressure
   * - ``cpl_lk_rsp_hit``
     - the row is live for this arrival and has this slot tag, and an
       entry has the sectionId and covers the symbol
   * - ``cpl_lk_rsp_entry[89:0]``
     - the entry (``CQF_EN_*``)

Retire port (rel to cpl): ``rel_retire_valid``, ``rel_retire_stream[5:0]``,
``rel_retire_slot[15:0]``, no backpressure. The row's live flag is
cleared if its tag equals the slot.

Row liveness
~~~~~~~~~~~~

A row word in the RAM holds the 32 entries and, above them, the row's seal
cycle: the release cycle of symbol 13 of its slot minus 512, low 32 bits.
Beside the RAM every row keeps a live flag and a 16-bit slot tag in flops.
A row is live for a message of arrival ``a`` when its flag is set and
``a - seal`` is negative as a signed 32-bit number. An insert arrives with
the arrival from its own header, a lookup with ``upl_lk_arrival``.

- An insert into a row that is not live starts it afresh: its entries are
  dropped and it takes the message's seal and slot.
- An insert into a row that is live for another slot counts ``ROW_STALE``
  for each section.
- A lookup hits only in a row that is live and has the slot's tag.

The seal compare of a lookup runs beside the entry match, in the cycle after
the RAM read, so the answer still comes two cycles after the grant.

The retire port still clears the flag when the release unit seals the
last symbol of the slot, which is the seal cycle itself, and a disabled
stream still has the flags of its rows cleared. The flag matters for rows
that nothing retires, because their seal compare turns after 2^31 cycles.
A sweep visits one row per cycle and clears the flag once the top 8 bits of
local time less the top 8 bits of the seal, kept in flops, are 64 to 127.
The seal is then between about 2^30 and 2^31 cycles past, so such a row is
cleared long before it could look live again. A row written in the
cycle of its visit keeps its flag.

The table registers every parser item before it acts on it. A section
then passes two stages: a compare cycle builds the clash vector against the
32 entries of the working row and takes the free vector from their valid
bits, and a reduce cycle writes the entry to the lowest free slot. The
compare cycle already picks that slot and registers it as a one-hot,
because the pick is a 32-bit ripple and the slot enables reach every entry
bit of the row.
The stages overlap, so the table takes one section per cycle. The section
in the reduce reaches the working row only at the end of that cycle, so the
compare beside it takes it from a bypass:

- the reduce's own store decision gates the bypass, so a rejected section
  has no effect on the next one;
- a compare of the new section against the stored one (sectionId repeat,
  or shared PRB and symbol) is registered as one more clash bit;
- the stored slot is cleared from the free vector, so the next section
  sees the row one entry fuller, and finds it full after the 32nd entry.
  The lowest free slot is picked both with and without the stored slot, and
  the store decision selects one of them.

The reduce therefore decides exactly as if each section had waited for the
one before it. ``a_reduce_as_serial`` in ``cqf_cpl_chk.sv`` recomputes every
decision and slot from the working row of the reduce cycle. The end item of
a message pops in the cycle of its last section's reduce, and the write
decision takes that section's store into account.

A downlink message costs one cycle per section plus seven while the RAM
port is free: the start item, the row read, load and check, the end item,
the write and the summary. The load registers the liveness compare of the
seal read from the RAM, and the check cycle then clears the working row
and takes the message's seal if the row is not live, so the compare has a
stage of its own. When the working row already holds the message's row,
the read and load are skipped and the start compares the arrival with the
held row's seal, and a write that waits for U-plane lookups (below) adds
its wait. A message starts only once the previous one has
finished, its write included, so its first compare finds no reduce in
flight and its row read never meets a pending write. A type 1 message of ``n`` sections takes at least
``74 + 8n`` bytes of line time with preamble and gap, which is
11.6 + 1.26 n cycles at 25 Gb/s, so the table keeps up with the wire for
every section count. A message of 32 sections takes 39 cycles against
about 52 on the wire.

``cpl_resolved_ticket`` is the number of C-plane messages whose fate is
final: row written, rejected, discarded as early or late, or aborted. A
U-plane message may look up once ``cpl_resolved_ticket - ticket`` is
non-negative as a 16-bit signed number.

The other way round, ``upl_looked_up`` is the number of U-plane messages
whose lookups have all been granted. A downlink message in the write
state raises its write request only once ``upl_looked_up - uticket`` is
non-negative, with ``uticket`` taken from the message's first item. The
port is left to lookups while the write waits, so the U-plane messages
ahead of it drain through it. They need nothing else from cpl, because
their own ticket waits ended before this message reached the table. A
lookup granted in cycle ``n`` reads the RAM in that cycle. The count
rises in ``n + 1`` at the earliest and the table registers its compare,
so the write is granted in ``n + 2`` at the earliest and never lands
under a lookup of an earlier U-plane message.

The wait is bounded, because the U-plane messages ahead have all left win
before the C-plane message can leave it. Their unparsed bytes fit the
parser's 32-byte window, and the data behind their last lookups fits the
32-beat beat queue and the record, op and flight queues behind it, so the
mover and the buffer drain them in well under the 512 cycles of the
specification. ``a_wait_bound`` in ``cqf_cpl_chk.sv`` checks the bound in
every test.

The wait costs the C-plane path little under load. By the time a
C-plane message reaches the table, the U-plane messages ahead of it have
left win, and upl walks their section headers at least as fast as they
arrive. C-plane
messages with no U-plane message between them share one wait, so
back-to-back C-plane frames are still taken at line rate.

U-plane (``cqf_upl``)
---------------------

Ports: ``win_up_*`` in, the lookup port, ``cpl_resolved_ticket``,
``upl_looked_up``, configuration, the buffer writer port, ``upl_ev_*``.

The unit is a parser (``cqf_upl_parse``), a resolver (``cqf_upl_resolve``)
and a mover (``cqf_upl_move``) joined by queues. Every beat taken from win
enters the parser's byte window and, in the same cycle, the 32-beat beat
queue to the mover. The parser therefore only walks section headers, and the
bytes stream on to the mover while the records of their sections go through
the record queue (8 entries) and the resolver. We aim at one section every 4
cycles and 8 bytes of PRB data per cycle with no idle cycle at a section
boundary, which covers the shortest legal section (29 bytes, 4.56 cycles at
25 Gb/s). The parser and the resolver are faster than that, so the mover's
``ceil(D / 8)`` beats per fragment set the rate, together with the 8
cycles it idles at the boundary between two messages that store data.
The costs are stated under Rate in ``interface.rst``.

The parser decides late in its cycle whether a beat goes in, so the beat
queue (``cqf_fifo_wide``) writes its free entry in every cycle and the
decision reaches only its pointers. For the same reason the parser loads
its message header registers when a first beat is offered, the beat queue
has room and the window is empty or drains in that cycle, which is exactly
when the beat is taken. The op queue (``cqf_upl_opq``) holds its head entry
in a register, because the mover drives the buffer writer port from it.

Parser
~~~~~~

The parser's window (``cqf_upl_window``) holds up to 32 bytes in a 64-byte
ring and shows 8 bytes from any ring position. It takes a beat while at
most 24 bytes are left after the cycle's take. Every offered beat is written
at the tail whether it is taken or not, which the spare half of the ring
allows, so the late take only moves the positions and the count. The room
after the take is worked out by the window's user from its own state.
``remain_q`` counts the bytes of the current section still ahead of the
head.

- While ``remain_q`` is at least the window count, the whole window is
  skipped.
- Once the section ends inside the window and the next header is whole in
  it, one cycle takes the end of the section and the header, reading the
  header at offset ``remain_q``.
- The next cycle works out the section's byte count (``numPrb * size``, one
  small multiply) and skips up to 24 bytes of its data, because a section
  with a PRB holds at least 25.

The ring position of the byte at ``remain_q`` is kept in registers of its
own, in binary and one-hot. A skip moves the head and ``remain_q`` by the
same amount, so that position only changes where ``remain_q`` is set anew.
The window shows its bytes through an AND-OR of the ring under the one-hot
position, so the header is read with neither an adder nor a decoder in
front of the ring.

A section thus costs the parser two cycles at least, and the rest of its
data goes as fast as the window fills. The header cycle registers the
fields, so the multiply and the byte count start from flops. The size
cycle builds the section record in a holding register, from which it is
pushed while the next header is read. The next size cycle waits only if
that record has not left yet.

Once the first section header is in the window and
``cpl_resolved_ticket`` has reached the message's ticket, the parser
looks up the first section's sectionId on each candidate stream, one per
cycle, and binds the message in the cycle of the last answer, pushing the
message record in that same cycle. If the ticket has not been reached,
it waits in ``S_TICKET``. Neither beats nor records of the message go on
meanwhile, so a ticket wait holds the whole path. The resolver and the
mover drain what they hold during the wait, and after it the path runs at
its full rate, which is faster than the wire, so it catches up.

After the end record, the drain cycle releases the window, and the next
message's first beat enters the window in that cycle. A message of one
section thus costs the parser 9 cycles plus one per candidate stream,
from the cycle its first beat is in the window to the cycle the next
one's is.

Every message record carries the release cycle of the message's symbol
at its bound stream, which the mover passes to the buffer with each open
(``wr_open_release``). The parser registers the air time of the symbol at
each numerology with the message header. The next cycle picks each
numerology's ``LATENCY_DL`` of the message's entry (16 to 1 per
numerology, the 64 to 1 stream mux split by the entry register), and the
cycle after subtracts it, so the three release cycles are ready two cycles
after the first beat. The record push then picks the bound numerology's
release as it does the symbol. The earliest record of a message that has
sections is pushed in the third cycle (``S_APP``, ``S_FIRST``, then
``S_COLLECT``), so the release is always in time. A message without
sections may push its record earlier with a stale release, which no open
uses.

The parser counts a message into ``upl_looked_up`` when it pushes the
message's end record and no lookup request is left waiting for the port.
Every message passes that point once, whether it was on time or not, so
the count follows the U-plane tickets that rx gave.

Lookups
~~~~~~~

Lookups are pipelined through cpl's table. The parser loads its lookup
register with a section's request when it pushes the section's record, one
per cycle at most, and cpl answers each granted request two cycles later,
in order and without backpressure. Every request carries the message's
arrival (``upl_lk_arrival``, the low 32 bits, the same value as
``wr_open_sof``), which the lookup register loads with the request and cpl
uses to judge the row's liveness. Up to 8 lookups are in flight or
answered and not yet used, the room of the answer queue, which the parser
counts before it issues. The resolver pops a section record together with
its answer, so records and answers pair by order alone. The first section
uses the binding answer of its stream instead of a lookup of its own. The
table reads a whole row of 32 entries and matches the sectionId in
parallel, so no lookup searches.

Resolver
~~~~~~~~

The resolver takes a section in three cycles:

#. Take: the record and its answer are registered.
#. Check: hit, range and emptiness are decided, and the section's 273-bit
   PRB mask is decoded and registered.
#. Mask: the section waits while any of its PRBs is pending (opened by an
   earlier fragment of the message and not yet answered). A section whose
   PRBs are all new leaves as one fragment op, and one whose PRBs are all
   stored leaves as one skip op and counts ``UP_DUP_PRB``.

A fragment op carries the section's header length as a lead, so the header
costs the mover no cycle of its own. A dropped section (no match, out of
range, empty, or a message that is not on time) leaves as one skip op of
header and data.

A section with both new and stored PRBs counts ``UP_DUP_PRB`` and is
walked. The mask cycle sends a skip op for the header, marks the section's
run starts (the PRBs whose stored state differs from the one below) and
each walk step emits the run up to the lowest start left, so no step reads
the occupancy map at a moving position. Each run costs two cycles.

The occupancy map of a message's context is read when its message record
is taken and written when the mover has ended the message. Fragment
answers and message ends from the mover are registered before they are
applied to the pending and stored maps, because the answer queue's read
mux and the PRB mask decode do not fit one cycle. Both are delayed by the
same cycle, so every answer still lands before its message's end writes
the map.

Each entry of the occupancy RAM is keyed by the low 32 bits of the
release cycle of the symbol it records, and a read whose key differs gives
an empty map. The 16-bit absolute symbol is not used as the key, because
after a step back of just over 2^16 symbols the entry of a held symbol
would be taken for a new one with the same number. Two symbols of one
context with the same key are a multiple of 2^32 cycles (8.7 s) apart.
The reset sweep writes key 0 with an empty map, which reads as empty for
any key.

A message leaves the resolver with its end op but stays open until the
mover has ended it, and the resolver takes the next message meanwhile. The
open message's context, symbol and map move to a second set of registers
at its end op, where its remaining answers still land and from which its
end writes the RAM. At most one message is open in this way, so the end op
of the next message waits until the open one has ended. The next message
is taken as follows:

- Another context: its map is read from the RAM as usual. The open
  message writes a different row.
- The same context and release key: the RAM does not hold the open
  message's PRBs yet, so the next message goes on from the live maps,
  which keep following the open message's answers. The PRBs that the open message
  opened are held, and a section that covers one waits until that message
  has ended. If it ends without storing (aborted, or its stream fell),
  the held PRBs are taken out of the stored map, as a read of the RAM
  after its end would have given.
- The same context and another key: the message waits for the open
  one to end, because the RAM row is about to change symbol.

A message whose stream fell before the take starts from an empty map, as
a read of the stale row would give.

Mover
~~~~~

The mover has an open stage and a data stage. The open stage takes ops
from the op queue, opens each fragment on the buffer writer port as soon
as it reaches the head, and passes every op to the data stage through an
8-entry queue. Up to 8 fragments may be opened and not yet moved, so opens
run several fragments ahead of the data and the buffer's answer latency is
hidden. The answers come back in open order into a queue beside it. The
bytes of fragments still waiting for their answers stay in the beat queue,
which holds 32 beats, far more than the buffer's latency of a few cycles
needs at 8 bytes per cycle.

The data stage has its own window, built as the parser's. Past 24 bytes
in the window a data beat always has its bytes, so the mover works out the
room after the take per state from registers, and only the skid's ready
and the buffer's answer come late into it. It loads the next op in the
cycle the current one finishes. A fragment's first beat is read at the
op's lead, so that cycle takes the header and up to 8 bytes of data, and
every later beat takes 8 bytes until the last. A fragment of ``D`` bytes
therefore takes ``ceil(D / 8)`` cycles, and the beats of consecutive
fragments follow each other on ``wr_data`` without a gap. A refused
fragment is skipped at 8 bytes per cycle. The write beats go through a
skid register, so the buffer's ready never reaches the window.

The open stage has its own context registers, loaded from the begin op,
so it takes the next message's ops while the data stage still moves the
previous one. Its first open waits until the previous message's
``wr_end`` has been taken, because an end closes every fragment opened
since the end before. The end op's counts and the stream and kind of the
message go to the data stage through a 4-entry message queue, and
refusals are counted where the data stage takes the verdict, so no count
mixes two messages.

The data stage loads a fragment op whether or not its answer has come.
If the answer is there, the fragment goes straight to data or skip, and
if not, it waits in ``D_WAIT``, where an answer that arrives is taken
directly from the port and the first beat goes to the skid in that cycle.
The end waits for the skid to drain and is taken by the buffer once the
last beat is in. The message's counter events then go to
``cqf_upl_event``, and the window takes the next message's first beat in
the cycle it is released.

The write port therefore idles at each boundary between messages that
store data for the end, the next open and its answer. With the buffer's
stated open latency of 5 cycles and an end ahead of the open, that is 8
cycles, so a message that stores ``D`` bytes in its fragments costs the
mover ``8 + ceil(D / 8)`` cycles. A message that stores nothing needs no
end and costs only its skips.

Checks
~~~~~~

``cqf_upl_chk.sv`` checks the handshakes of the lookup, writer and event
ports, the order of answers and data beats, that an end comes only with
no open or beat outstanding, the room of the answer queue, and that no PRB
is both pending and stored. Inside the unit it checks that both windows
are never taken past their count, that the parser window and the beat
queue take the same beats, that the record and op queues and the pending
record hold until taken, the limit of 8 fragments in flight, that a lead
is skipped only with a fragment's first beat, that the mover's room, the
parser's header load and its read position agree with the take, the
accepted first beat and the head, that a message record with
a section is pushed no earlier than the third cycle after its first beat
(when its release is ready), that no open of a message is sent while the
end of the one before is owed, and that a section never leaves while it
covers a PRB held for the open message.

The checker also counts the cycles in which win offers a beat that the
unit does not take, and prints them at the end of the run by cause: a
ticket wait, a full record queue (the resolver), the binding lookups, the
parser itself, the buffer holding a write, a fragment waiting for its
answer, the mover's own rate, and a message boundary.

Buffer (``cqf_buf``)
--------------------

Parameters ``BLOCKS`` (6,144 downlink, 5,120 for the capture buffer) and
``END_CREDIT`` (0 downlink, 1 for the capture buffer). The unit testbench
runs with 512 blocks and, from ``files_ul.f``, with 5,120 blocks and
``END_CREDIT`` set. Ports on ``clk_radio``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``wr_open_valid``, ``wr_open_ready``
     - opens one fragment
   * - ``wr_open_ctx[9:0]``, ``wr_open_tag[15:0]``
     - context ``{stream, abs_sym[3:0]}`` and absolute symbol
   * - ``wr_open_desc[52:0]``
     - ``{beamId[14:0], reMask[11:0], udCompHdr[7:0], numPrb[8:0], startPrb[8:0]}``
   * - ``wr_open_bytes[13:0]``
     - fragment length in bytes
   * - ``wr_open_sof[31:0]``
     - arrival cycle of the message, for admission
   * - ``wr_open_release[31:0]``
     - release cycle of the fragment's symbol (tied to 0 on the capture
       buffer)
   * - ``time_next_lo[31:0]``
     - low word of local time one cycle ahead, registered at the boundary,
       for overdue credits and the sweep
   * - ``wr_rsp_valid``, ``wr_rsp_code[2:0]``
     - one per open, in order: 0 admitted, 1 blocks exhausted, 2
       descriptor pool empty, 3 context descriptor limit or 512 fragments
       waiting for an end, 4 context held by another symbol, 5 stream
       disabled, the open at or after its own symbol's seal, or on the
       capture buffer context sealed
   * - ``wr_data_valid``, ``wr_data_ready``, ``wr_data[63:0]``, ``wr_data_last``
     - the admitted fragment's bytes, first byte in ``[63:56]``
   * - ``wr_end_valid``, ``wr_end_ready``, ``wr_end_commit``
     - ends every fragment opened since the last end, committing or
       returning them
   * - ``wr_end_due[31:0]``
     - with ``END_CREDIT``, the time after which the end's credit falls due
   * - ``rd_seal_valid``, ``rd_seal_ready``, ``rd_seal_ctx[9:0]``,
       ``rd_seal_tag[15:0]``, ``rd_seal_release[31:0]``
     - seals a context for reading; without ``END_CREDIT`` the release
       cycle sets its credit time
   * - ``rd_seal_again``
     - with a seal request, walks the descriptors of a context sealed with
       ``rd_seal_tag`` again, those it took since its seal included. The
       beats are those of a seal with ``rd_desc_credit`` 0, and any other
       context gives one empty beat. The capture buffer ties it to 0
   * - ``rd_desc_valid``, ``rd_desc_ready``, ``rd_desc_data[79:0]``,
       ``rd_desc_last``, ``rd_desc_empty``
     - the context's descriptors in arrival order,
       ``{bytes[13:0], first_block[12:0], desc[52:0]}``; an empty context
       gives one beat with ``empty`` set
   * - ``rd_desc_credit[11:0]``
     - with every descriptor beat, ``{queued, slot[10:0]}`` of the seal's
       credit in the seal credit queue; 0 if the seal queued none, and
       always 0 on the capture buffer
   * - ``rd_blk_req_valid``, ``rd_blk_req_ready``, ``rd_blk_req_addr[12:0]``
     - block read request
   * - ``rd_blk_valid``, ``rd_blk_ready``, ``rd_blk_data[511:0]``,
       ``rd_blk_next[12:0]``
     - block word, byte 0 in ``[511:504]``, and its link
   * - ``rd_free_valid``, ``rd_free_ready``, ``rd_free_ctx[9:0]``
     - frees the sealed context, its blocks and descriptors
   * - ``rd_void_valid``, ``rd_void_ready``, ``rd_void_slot[10:0]``,
       ``rd_void_stream[5:0]``
     - a sealed symbol of the stream that a disable dropped unreleased,
       named by its credit slot (see Downlink flush); the capture buffer
       never takes one
   * - ``buf_used_blocks``, ``buf_peak_blocks``
     - status, 13 bits each
   * - ``flush_stream_en[63:0]``, ``flush_rel_busy[63:0]``,
       ``buf_flush_busy``
     - stream enables, streams the release unit has still to seal or void,
       and the flush in progress (see Downlink flush); the capture buffer
       ties them to all ones, zero and nothing

Requests are taken at most one per cycle, in the order seal, free, end,
open, and take effect in that order. A flush pass operation is taken only
in a cycle in which none of them is (see Downlink flush). An end is taken
once every open before it has been answered and every admitted fragment
has had its last beat. A fragment carries 1 to 16,383 bytes, sent only if
admitted, as ``ceil(bytes / 8)`` beats, and the writer takes one beat per
cycle with no gap between fragments. At most 512 admitted fragments may
wait for an end, and an open beyond that is refused with code 3. A seal
succeeds only on an open context with the same tag, and seals come in
release order. An again request is taken and ordered as a seal, but it is
not one. It leaves the context sealed and the totals as they were, and it
does not count in the release order. Only data that the context took since
its seal moves, into a credit, and ``rd_seal_release`` (the symbol's
release cycle) is used only for the due time of such a credit (see Held
symbols). A free acts only on a sealed context and
follows its last descriptor beat and block read, those of an again walk
included. The descriptor stream and block reads each give at most one
result every two cycles.

Opens are pipelined. The command queue holds six requests (a queue of
four and the two-entry skid in front of the engine), and the engine can
start an open in every cycle. ``wr_rsp_valid`` comes 5 cycles after the
cycle in which the open is taken, in order, unless one of these is ahead
of it:

- a seal, free or flush pass operation, or an end, which each cost one
  or two cycles;
- a credit that falls due for the open, or an overdue one, which costs
  two cycles each;
- an open that finds its context open for another symbol, which goes back
  to be judged and costs four cycles, or about eight when the context is
  dropped;
- with ``END_CREDIT``, the credit of the end before it, which costs up to
  three cycles when the credit queue was empty.

Opens that are sent back to back keep any such delay, because the queue
then stays full. The writer must not rely on more than the order and a
latency of at least 3 cycles.

Context engine
~~~~~~~~~~~~~~

The context engine (in ``cqf_buf``) has two stages. Stage 0 picks one
operation and reads its context record, and stage 1 updates the record
and writes it back. An operation may follow the one in stage 1 directly.
When both use one context, the RAM would return the old word, so stage 1
takes the record just written from a holding register instead. The
choice is made in stage 0, and stage 1 sees a registered select. Each
address that stage 0 can read is compared with stage 1, and its stream is
decoded, before the pick between a link and the rest, so that the last
decision only selects a result. Stage 0 takes, in order of priority:

#. an overdue credit, or a credit due for the open at the head, in a
   cycle with stage 1 empty, because credits change the totals in stage 0;
#. a drop of a stale context (see Stale contexts). No command is taken
   while a drop waits;
#. the command at the head, or a command being replayed. An open does not
   follow a seal, an end or a drop in stage 1, whose credit it may need. A
   seal, free, flush pass operation, drop or end does not follow another
   of these;
#. the next fragment to be linked;
#. a sweep read, in any cycle that nothing above takes, and ahead of the
   links and of every command but an open once it has waited three
   cycles.

Ends do not hold up the next message. The end itself is one engine
operation, and the committed fragments are linked into their contexts in
the background, one record per cycle in the cycles that opens leave free.
At line rate with one-PRB sections an open comes every 4 to 5 cycles, so
linking keeps three of four cycles. A message for one context has at most
64 admitted fragments, which are linked within about 90 cycles, well
before the next message ends.

The fragments admitted since the last end form the end's group. The end
operation reads the record of the group's context, and when the group
lies in one context and its fragments were admitted under one count of
seals and flushes, the end settles the group at once:

- The group is an orphan as a whole if its context was sealed or flushed
  since the admissions, or if its stream is disabled at the end. Its
  blocks and descriptors go back to the free lists, and its reservation
  stays with the seal or flush that met it.
- An abort that is not an orphan gives back its blocks and descriptors in
  the same way, and takes its block and descriptor counts off the context
  record and the totals in the same operation. Nothing but the group's own
  admissions changes the record's counts in between, so they are restored
  from a copy taken at the group's first admission, and no subtraction
  follows the context RAM.
- A commit that is not an orphan is linked in the background.

The downlink and capture writers send every message to one context, so
their ends are settled this way, unless the context is sealed and freed
during a message and then admits more of it. The writer chains the
fragments of a group as their data arrives: each fragment's first block
and descriptor are linked behind the last block and descriptor of the
fragment before it, through the link port that it uses inside a fragment. A settled group
therefore goes back as one chain of blocks and one of descriptors, from
the group's first fragment to its last. Linking fragments into contexts
overwrites these links later. The return reaches the free lists in the
cycle after the end operation's stage 1, before an open behind the end can
be admitted, so the free lists stay ahead of the reservations and a fragment
admitted after an abort finds its blocks at once.

A group over several contexts is linked in the background when it commits
and no seal, flush or disable has come since its first admission. Any
other end over several contexts is held in front of the commands: no
command is taken until its last fragment is done, and each fragment is
checked for being an orphan and returned or linked as before, an abort
giving back its reservation one fragment at a time. Such an end first
waits for the link work ahead of it, so it holds the commands for at most
one cycle per fragment in the ring, about 1,030 cycles with the ring full.
Only the unit testbench sends these groups.

In every case an open after the end is judged as if the end's work were
already done. The reservation totals are final when the end operation is
done, or for a held end before the next command is taken.

A seal or flush pass operation reads the committed lists of its context,
so it waits while an end that is still linking may link into that
context. Each end notes the context of its fragments, or that they span
several contexts. A free waits in the same way, because a sealed context
can take data again after a backward step. A
message of the downlink path is for one symbol of one stream, so this
wait only follows data that arrives just before its seal.

An again request is a seal operation in the engine and costs the same
cycles. Its bit travels in the command's commit field, which a seal does
not otherwise use, and in stage 1 it is a registered term beside the state
and tag compares, so the walk start and the record write keep their depth.
The bound checker asserts that an again walk reads only a context sealed
with its tag, and that it writes a record or queues a credit only for data
that came after the seal.

Held symbols
~~~~~~~~~~~~

A symbol that the release unit parks across a backward step keeps its
context sealed, and its seal cycle comes again on the new timeline. An
open for that symbol before the seal cycle is judged by time, as any
other, so the downlink buffer admits it into the sealed context, subject to
the context limit of 64 descriptors (held ones included) and the totals.
The context stays sealed and the fragment is linked behind the held ones.
The again walk then gives the release unit every descriptor of the
context in arrival order, the same order a symbol has that took all of its
data before one seal.

A symbol that had no data at its seal leaves its context free, and data for
it that comes again opens the context as usual. Its again walk then finds
the context open with its tag and seals it as a seal does. The credit is
due at the release cycle that the again request carries plus 8,192, but the
release unit keeps the tag of the empty seal, so the credit is marked as
the buffer's own (``OWN`` below) and ``rd_desc_credit`` reads 0.

The record keeps two counts for this:

- ``RES`` holds the reserved blocks that no queued credit covers yet. A
  seal queues them in its credit and clears the field.
- ``SCNT`` holds the descriptors already in a queued credit. A seal sets it
  to ``CNT``, so ``CNT - SCNT`` are the new descriptors. It is 0 in an open
  context.

The new data goes to a credit at one of the operations below, and never
leaves the totals in any other way. Each sets ``SCNT`` to ``CNT``, clears
``RES`` and advances the count of seals, flushes and drops, so fragments
of the context that are admitted but not yet linked become orphans whose
reservation is in that credit.

.. list-table::
   :header-rows: 1

   * - Operation
     - Where the new blocks and descriptors go
   * - again walk, seal credit queued
     - added to the seal credit where it waits in the queue, so they come
       back at the symbol's release cycle plus 8,192
   * - again walk, no seal credit (the context was empty at its seal)
     - a new seal credit, due at the release cycle plus 8,192
   * - flush pass operation on the sealed context
     - the event's sum, so they come back with the flush credit
   * - free of a disabled stream before either of these
     - kept in the free record, which the stream's pass then adds to the
       event's sum
   * - free of an enabled stream before either of these
     - a new seal credit, due 8,192 cycles after the held release cycle

A held release cycle 2^28 cycles or more ahead of local time at the free
can only be left from before a backward step of 2^29 cycles or more, whose
drops are due at the local time loaded plus 16,383. The buffer does not
know that time, so such a credit is due 16,383 cycles after the free,
which is never early.

The tag of the credit that a seal or an again walk queued is kept in a RAM
of its own beside the context record and is read and bypassed with it. It
holds ``{queued, slot}`` as the release unit gets it on ``rd_desc_credit``,
and two bits of the buffer's own:

- ``OWN`` is set when an again walk queues a new credit, because the
  context was empty or free at its seal. The release unit never learns
  that slot, so it cannot void the credit at a disable.
- ``LEFT`` is set by a free of a disabled stream that comes before the held
  release cycle and before the stream's pass has visited the context, if
  ``OWN`` is set. Such a free drops the symbol unreleased. The pass then
  voids the credit as the release unit's void notices do (see Downlink
  flush), and its blocks and all but one descriptor go to the flush credit.
  The void starts ahead of the next notice, its counts go straight into
  the event's sum and not into the table, and the pass waits for it before
  its next operation.

A free after the held release cycle is of a released symbol and leaves the
credit where it is. A pass clears the tag when it voids the credit and
when it frees an open context, so no stale ``LEFT`` meets a later pass. The
tag RAM is read in every cycle, because only stage 1 uses the word and the
issue is too late to drive one more read enable. Flush ``BUSY`` keeps the
stream disabled until its pass, so no open can take a free record that
still holds new data or ``LEFT``, and the bound checker asserts this.

The add to a queued credit uses the read, place and write steps of a void
(see Downlink flush). In the RAM the entry is rewritten with the counts
added, and at the head the head register is changed, because the RAM copy
of the head is not read again. An add and a void never start in one cycle.
The add waits for a void under way, and the next void notice waits for a
pending add. Seals, frees and drops wait until the add is done. The credit
is normally still queued, because it is due 8,192 cycles after the
symbol's release cycle, which lies after the again walk. A forward step
can let it fall due first, and an add that misses it queues its counts as
a credit of their own, due as the one it missed (the again request carries
the symbol's release cycle). If the symbol's stream is disabled later, the
void of that credit takes the old and the new counts together.

A flush pass operation adds its counts to the event's sum a cycle after
its stage 1, because they come from the record behind the bank select of
the context RAM. The sum is not read as final while such an add is
pending.

Stale contexts
~~~~~~~~~~~~~~

The downlink buffer (``END_CREDIT`` = 0) drops a context that is open for
a symbol whose release cycle has passed. The release unit seals every
symbol it releases at ``r - 512``, so in normal operation only symbols that
are never released meet this (before a stream's first release, passed over
by a step, or released before a backward step). The capture buffer has none
of it and does not instance ``cqf_buf_stale``.

The release cycle of the held symbol comes with the symbol's first
admitted fragment and is kept in a RAM of 1,024 words of 32 bits beside
the context record, written at each admission to a free context. It is
read and bypassed with the record. Two words share a macro row, so the RAM
takes four 128x64 register files, where widening the record from 124 to 156
bits would have added a third slice to each of its eight banks. The credit
tags of Held symbols take a third RAM of 1,024 words of 14 bits, four to a
row, in two more register files.

A drop is one engine operation, like a flush pass operation on an open
context. It checks in stage 1 that the context is still open under the
count of seals, flushes and drops that it was judged with, and that its
stream is enabled. It then writes the record free with the count advanced,
returns the committed chains to the free lists, and queues the context's
reservation in the seal credit queue, due 8,192 cycles after the held
symbol's release cycle. Fragments of the symbol still waiting for their end
find the count changed and become orphans whose reservation is in that
credit. A drop waits, as a seal does, while an end that is still linking
may link into its context. Its credit can be due before credits already
queued and then waits behind them, which returns it later and never early.

Drops come from two places:

- Admission. An open whose context is open for another symbol is not
  answered in its stage 1. It goes to ``cqf_buf_stale`` with the command
  issued behind it, which is cancelled in stage 1. One cycle later the
  open's arrival is compared with the held release cycle, because the
  record arrives in stage 1 and the 32-bit compare needs a stage of its
  own. If ``a - r_t >= 0`` the context is dropped. The open is then
  replayed ahead of the command queue, marked as judged, so that it is
  answered from whatever it finds (``CTX_BUSY`` if the context is still
  held), and the cancelled command follows it. No other command is taken
  meanwhile, so the answers stay in order.
- Sweep. ``cqf_buf_stale`` reads the 768 contexts of the stream codes in use
  (numerology 3 is skipped) in turn. The record's state, stream enable and
  release cycle are registered in stage 2, where the release cycle is
  compared with local time less 2,048 (a register loaded from
  ``time_next_lo``). A stale hit loads the drop register. A hit while the
  register is busy sends the sweep back to that context and cancels the
  reads behind it by a one-bit pass id.

An open at or after its own symbol's seal (``a - (r_s - 512) >= 0``) is
refused with code 5 whatever its context holds. This compare is made in
stage 0 on the head of the command queue and carried to stage 1 in a
register. A replayed open carries its result in its entry. The credit due
compares are also made on both heads, so no adder waits for the replay
select.

The sweep takes every free engine cycle and, after three cycles without a
read, one cycle ahead of links and of every command but an open, so
opens are never delayed by it. A pass therefore takes at most 3,072
cycles while the engine is otherwise busy. A context that goes stale is
read within one pass, and the drop issues within a few cycles unless an end
still links into the context, which the downlink writer's messages never
do by then. The drop is thus done by ``r_t`` + 2,048 + 3,072 + about 12
cycles, about 1,000 cycles inside the bound of ``r_t`` + 6,144, and its
credit enters the queue two cycles later. Contexts that go stale together
cost about four cycles each on an idle engine, because the sweep goes back
after each drop. After a forward step that makes all 768 stale at once,
the last one is dropped about 3,100 cycles after the step when the engine
is idle, and later under full load.

The bound checker asserts that every context opened for a symbol of an
enabled stream is sealed, flushed or dropped by ``r_t`` + 6,144 while local
time runs without a step (``a_stale_dropped``), that a drop acts only after
the held release cycle and queues its credit due 8,192 cycles after it, and
it counts drops in the reservation totals. The unit testbench drops a
context at admission and by the sweep, with a fragment left waiting for its
end, and checks both credits at their due cycle.

Pending ring
~~~~~~~~~~~~

``cqf_buf_pend`` holds the fragments from admission until they are
linked, in a ring of 1,024 slots: up to 512 waiting for their end and the
rest ended and not yet linked. An open is not started while fewer than
three slots are free, so the ring never overflows. That flag is
registered, from the pointers of the next cycle with and without an
admission, because the admission is decided late in stage 1. The downlink and
capture writers never come near the limit of 512. Their messages are for
one context, and the context limit of 64 descriptors refuses every
fragment of a message after its first 64 admitted ones. The limit serves
writers whose messages span contexts. How far the linking has got can
delay an answer but never change it. Each slot has two RAMs behind
``cqf_ram_1r1w``: the admission fields (context, seal count of the
context, blocks, bytes and descriptor) are written by the engine, and the
data fields (first and last block and descriptor index) with the
fragment's last beat.

Each end that ended fragments leaves a mark with the ring position after
its last one, its kind and the context of its fragments. There are eight
marks, and an end waits for a free one. The fetch reads both RAMs a
cycle ahead into a queue of four records, and the engine takes the head.
A mark stays live until its last record has been linked, and seals and
flushes compare their context with the live marks. The mark of a settled
end has nothing to link and is fetched as one record, which moves the
ring past the whole group. The ring also keeps the group's context, its
count of seals, flushes and drops, its block total and the two ends of its
chains.

An orphan is a fragment whose context was sealed, flushed or dropped after
its admission, or whose stream is disabled at its end. The context record
counts the seals, flushes and drops of the context in 11 bits, which the
ring keeps with each fragment, so an end finds an orphan by a changed state
or count, without searching the ring. The count cannot come back to a
fragment's value while the fragment is in the ring. A seal, flush or drop
leaves the context sealed or free, and an again walk, a flush pass
operation or a free of a sealed context advances the count only when the
context took data since its seal, so every count after the first needs
another admission to the context, and the ring holds at most 1,024
fragments.

Storage
~~~~~~~

``cqf_buf_store`` holds the data RAM, the block and descriptor lists,
the descriptor records, the writer data path and the reader. The engine's
links and returns are registered at its boundary, because they come from
the context record behind the bank select of the context RAM. The engine
sends either a link or a return in one cycle, so the registered pair never
meets. The writer's own links, of blocks inside a fragment and of blocks
and descriptors from one fragment of a group to the next, take the link
ports in every cycle the engine leaves free. The engine starts no linking,
end, free or flush while a writer link waits, so a writer link waits at
most two cycles and the writer never stops at a block boundary.

The prefetch queue of each list writes the next free item in place at
its write pointer in every cycle it has room, from registers, so the pop
decision only moves the pointer and the count. The credit queues of
``cqf_buf_admit`` show their head from a register loaded a cycle after the
RAM read, and a seal or drop credit is registered before it enters its queue.

Admission is kept apart from the context table in ``cqf_buf_admit``. It
holds the block and descriptor reservation totals, the peak, and the
credit queue of sealed contexts, and answers the open code from the
context record that the engine read in stage 0. The request intake and
command queue are in ``cqf_buf_cmd``.

Capture credits
~~~~~~~~~~~~~~~

A capture context is sealed when the egress starts the job's first
packet, and the model cannot see when that is. The capture buffer
(``END_CREDIT`` = 1) therefore credits at the end of each packet instead
of at the seal:

- The capture writer puts the job's deadline on ``wr_end_due``. It is the
  same register that goes into the job (``air + Ta3_max`` with the window
  set in force when the end is loaded), so the credit and the job never
  disagree.
- ``cqf_buf_admit`` adds up the blocks and the count of the group's
  fragments that keep their reservation (committed or orphaned) and queues
  a single credit, due 8,192 cycles after ``wr_end_due``. An end that is
  settled or linked in the background keeps all of its group or none, so
  the credit is the ring's sum over the group and is queued by the end
  operation. An end held in front of the commands sums its fragments as
  they are done and queues the credit after the last one. A group that
  kept nothing queues nothing, and a seal queues nothing in this mode. The
  credit field holds up to 1,023 descriptors, because one end may hold
  every waiting fragment.
- The credit is queued before any fragment of the next packet is judged.
  The end operation's credit enters the queue one cycle after its stage 1,
  and the next packet's first open sits behind the end in the command
  queue. It does not follow the end in stage 1, and then waits while the
  credit is on its way into an empty queue, so it is judged as if the
  credit were queued. The link work behind the end does not touch the
  credit.

Credits enter the queue in capture order, which is not deadline order
across streams: a PRACH packet may land after FFT packets of later
symbols. We keep the head-only return, so a credit behind a later one
waits for it. This only returns reservations later, never earlier, and the
specification describes the same queue.

The free lists must still run ahead of the reservations. A packet's blocks
and descriptors are reserved from its opens until its credit leaves the
queue, which is never before deadline + 8,192. Physically they are private
to the writer until the end, then held by the context until the builder
frees it. The builder queues the free right after the last block read of
the job's last packet, before that packet's last word reaches the egress,
and the buffer takes it within a few tens of cycles (seal and free go
ahead of ends and opens, and the command queue is four deep). The MAC sees
the last beat later still. If the MAC accepts the last beat of every job
within 7,680 cycles after its deadline, the bound that the specification
states, each context is therefore freed with more than 400 cycles to spare
before its credit can return, and the blocks and descriptors held never
exceed those reserved. An admitted fragment then always finds its blocks on
the free list, and a packet taken after the credit of the symbol 16 before
it is due finds the context free.

The bound checker asserts that the capture buffer never holds more blocks
or descriptors than it has reserved (``a_blocks_reserved``,
``a_descs_reserved``). It notes, for every context, the earliest due time
of the credits that cover it. A context still held at that time is late,
which can only happen past the bound, and the two checks wait while any
context is late. ``ul_edf`` holds the MAC for seven symbols and goes past
the bound in this way, as does the unit testbench, which reads contexts at
random times.

Reservations last until the deadline, not until the job is sent. At
full load a symbol reserves 960 blocks from its capture, which starts at
least a symbol length after its air time, until ``Ta3_max`` + 8,192 cycles
after its air time. With ``Ta3_max`` at 150 us that is at most five
symbols, or 4,800 of the 5,120 blocks, and ``ul_full_load`` (``Ta3_max`` =
60 us) peaks at 2,160.

With ``END_CREDIT`` = 0 the downlink buffer credits at the seal. The end's
time is ignored there, and the seal queues the context's credit. The builder
still passes its seal cycle to the capture buffer, which ignores it.

Release (``cqf_rel``)
---------------------

Ports: configuration (stream enables, ``numPrb`` and ``L_e`` per stream),
the time base, the reader side of ``cqf_buf``, the retire port, the
beamformer port of ``interface.rst``, ``rel_ev_*`` and
``rel_irq_missed``.

The unit has three stages, each with one child module, and the last two
stages are built as two lanes:

.. list-table::
   :header-rows: 1

   * - Module
     - Contains
   * - ``cqf_rel_sched``
     - the stream timelines and their sweep, with ``cqf_rel_edges`` (the
       enable and timeline edges and the class of the last step),
       ``cqf_rel_pub`` (the published symbol of the stream's numerology),
       ``cqf_rel_prev`` (the position of the symbol before a position),
       ``cqf_rel_region`` (the slot ends after a floor and the compares of
       a walk drain) and ``cqf_rel_next`` (the next state of a visited
       timeline)
   * - ``cqf_rel_jobq``
     - the job slots, the job RAM, the earliest-slot tree (``cqf_rel_tree``),
       the flush countdowns and the pop of a parked release
   * - ``cqf_rel_fetch``
     - the loader, the match banks and the walker, with a segment queue and
       a block request queue per lane
   * - ``cqf_rel_blocks``
     - the block request chain of each lane, the requests in flight, the
       frees waiting for the port and the held bit of each context
   * - ``cqf_rel_dec``
     - the step window, the symbol entries and the port
   * - ``cqf_rel_unpack``
     - one lane: the block window, the segment walk, the three decode stages
       and the output queue (instanced twice)

The scheduler (``cqf_rel_sched``) sweeps the 64 stream timelines round
robin, one per cycle, and never stalls. A visit decides its action in
stage 2. The next state is formed from registers in stage 3 and written
to the state RAM at its end. The sweep comes back to the stream only 64
cycles later, so the RAM needs no bypass. A visit emits the stream's next
symbol once its seal is less than 96 cycles ahead. Every stream has one
job slot, so we never hold more than 64 jobs:

- The slot's seal cycle and flags are kept in flops, and the job record
  in a 64-entry RAM indexed by stream.
- A visit that finds its slot full leaves the timeline where it is. The
  job in the slot is earlier than the one that waits.
- A registered tournament tree, one level per cycle, gives the earliest
  slot. Its root is 7 cycles behind the slots, so a pop, or a job that is
  due at once, holds the next pop for that long. The loader takes one
  job in about six cycles, so this costs nothing in normal operation.
- The visit's emit and the pop are registered before they reach the 64
  slots, so each slot compares a registered index and the slot keys are
  written a cycle after the decision. The root shows a pop's effect just
  as the hold ends.
- A job from the RAM is popped a cycle before its seal is due. The loader
  does not take it in the cycle of the read, in which the end of its
  window is summed into a register, so the ticket flags see no adder
  behind the RAM. The seal keeps its cycle. A parked release is held in
  flops and is popped when due.
- A popped slot keeps ``seal + 8,192`` as a lower bound until the sweep
  visits it again, because the stream's next symbol is at least one
  symbol length (8,768 cycles or more) later. A bound at the root holds
  every pop. This keeps seals in release order when the loader has been
  held up for a long time.

The bound is dropped when a stream restarts. A skip job of a drop or of a
backward step whose seal has passed is keyed with the local time of its
visit instead of its seal, so it leaves at once and the bound it leaves
behind holds no other job. It is sealed after any job with a later seal
that left the tree before it. Only a release that is due at once holds the
next pop for the tree's latency, because a skip job carries the release of
a later seal anyway (see below). The tree then pops one job every 8 cycles,
which sets the rate of every drain described below.

After a step, a stream that was running keeps its place and seeks from its
first symbol not yet emitted (the floor), whichever the sign of the step.
The step takes the published symbol of the restart visit as the seek's
origin. Data arrives at most ``14 * S`` before air time and C-plane rows
are kept for four slots, so only the 16 symbols from the floor on can hold
data and only the rows of the floor's slot and the three slots after it can
be live. The seek emits a skip job for each of the 16 symbols whose seal is
still ahead, which seals and frees its context. Where it would then pass
several symbols at once (a leap or a subframe jump), it first moves to
symbol 13 of each of the three slots after the floor's slot and emits it in
the same way, so that its row retires, and counts the symbols between as
passed over. ``cqf_rel_region`` forms the position of symbol 13 of the
visited slot: a table gives the span from the numerology, the symbol and
the slot's parity in stage 0, from the state RAM's output, and stage 1 adds
it to the air time. The seek then leaps once to the origin and emits skip
jobs from there to the restart symbol, with whole subframes far from the
target counted at once. A backward step leaves the floor at or after the
target, so the seek ends at once, and a step back of 2^30 cycles or more
ends it without the compare, which could wrap. An enable and the first
valid timeline start from the published symbol.

The restarts of a valid edge are pending from the cycle after the edge. The
stream visited in the edge's own cycle is therefore taken as having no
valid timeline and restarts at its next visit. Otherwise it would release
its floor on the new timeline, although the step may have passed its seal.

A symbol or slot end whose seal a forward step has passed gets no skip job.
The buffer drops the data of such a symbol by its release cycle, and the
section table ends its rows at the seal of symbol 13, both by time, so a
seal would only hold the tree and the loader. The symbol is counted in
``REL_MISSED`` at once through the skip count, one visit each, unless it is
quiet. The stream state keeps the sign of the step whose pass runs, so this
holds up to the end of the pass even when a later backward step waits for
it. After a backward step the few symbols passed over keep their skip
jobs, keyed at once if their seals have passed, and the seals that a step
back of 2^29 cycles or more drops (below) are taken as well, because they
carry the step's own release.

A symbol that a stream does not release still gets a skip job if data can
reach it and its seal is still ahead, so that its context is sealed and
freed. The job carries a quiet
flag, and the loader counts no ``REL_MISSED`` for it. There are two cases:

- A seek that starts from the published symbol (enable, first valid
  timeline) steps over the symbols before the target and emits a skip job
  for each whose release cycle is at least 2,048 cycles after the start. Data for an earlier one arrives no later
  than ``T_proc`` before its release cycle, so before the start.
- After a backward step the symbols from the published one up to the floor
  were emitted before the step and come again. The restart keeps the floor
  in the origin field (the place), sets the replay flag and walks from the
  published symbol with the same rule. When the walk reaches the place it
  goes back to the seek from the floor, which ends at once or passes over
  the symbols up to the target as before. The walk ends on a compare of
  the 32-bit air times, so a step back of 2^16 symbols or more does not
  end it at a symbol with the place's 16-bit number.

The start that sets this rule is an enable, the first valid timeline, or a
restart of a stream that was running. A stream that is enabled but not yet
running can already hold data from its start on, so a later restart keeps
the rule of that start. The start's target stays in the state field that a
pass uses for the target of a later step. The first released symbol is
still the first one at least 4,096 cycles after the restart. At every step
such a stream also keeps its floor:

- After a forward step it seeks from the floor. The 16 symbols from the
  floor on and symbol 13 of each of the three slots after the floor's slot
  get a quiet skip job only if their seals are still ahead, which the step
  has passed for most of them. It then leaps to the published symbol as a
  running stream does, with nothing counted.
- After a backward step it walks from the published symbol up to the floor
  as a running stream does, and a job of the stream still in its slot is
  withdrawn with the same rule. The walk ends early when it reaches the
  target, and the symbols from there on are released.

Every skip job of these cases is emitted only while its seal is less
than 96 cycles ahead, as for a release, so the stream still emits one job
per symbol and each seal is presented on its cycle. A symbol whose seal has
passed by its visit is stepped over, because its context can be sealed
already by the release before a step and still be read.

A job can still be in its slot at a backward step, because it was emitted
before the step and its seal now lies ahead by the size of the step. Such a
job has not been sealed, so the restart withdraws it and the walk starts at
once:

- The queue keeps the seal key of the visited slot two cycles ahead of the
  visit and flags it when it is at least 32 cycles ahead of local time. Only
  a flagged job is withdrawn, so neither the pop nor the tree, whose root
  shows the empty slot 7 cycles later, can still reach it.
- When the job is the release before the position, the symbol before the
  position (``cqf_rel_prev``) becomes the place and the floor, and the walk
  emits it again when it gets there. A job of a walk that is restarted lies
  before the place anyway.
- The withdrawn symbol is then released, or passed over and counted, by the
  seek from the floor, so the step does not count it as dropped behind the
  scheduler.

After a backward step of a few thousand cycles, a symbol that comes again
can reach its seal before its first release has been read out, when the
beamformer holds that symbol. Its context is then still sealed,
so data for it is refused as ``CTX_SEALED``. A seal would fail there, and
the free after it would return blocks that the first release still reads.
The block reader therefore keeps a held bit per context, set when the loader
seals a release and cleared when that release's own free leaves, which
comes after its last read and after the symbol starts or is dropped. No
other free names a held context, so every free clears the bit. The loader
looks the bit up as it takes a skip
job and, for a held context, neither seals nor frees it. The release's own
free then returns the context. A free taken in the cycle of the look-up is
compared directly, because the bit shows it a cycle later.

A walk of 2^16 symbols or more meets the absolute numbers of the symbols
from the place again, and their contexts and tags, so a step back of 2^29
cycles or more (a class that ``cqf_rel_edges`` keeps with the others, with
exactly 2^29 among it) drops the place's data first. The restart sets the drop and drain flags
and emits the 16 symbols from the place as quiet skip jobs, keyed to leave
at once, and then symbol 13 of each slot up to the third after the slot of
the 16th symbol, with the slot-end jumps of a seek. ``cqf_rel_region``
tells that range from the floor's slot and a state bit that marks a floor
at symbol 13, whose 16 symbols reach two slots on. Each of these jobs
carries its own symbol, so the loader retires every row of the slots of the
16 symbols and of the three slots after each. Each carries
the release that ``cqf_rel_edges`` forms at the step, the 1PPS cycle on
the new timeline (the last valid time plus the step, one before the local
time loaded at it) plus 8,192, so that its credit is due at the loaded
time plus 16,383. The walk then starts
from the symbol published at the drain's end, and while the drop flag
stays up it seals at once a symbol whose seal has passed if the start's
rule covers it. The loader lets such a seal go back, because it lies
2^28 cycles or more behind the seals of the old timeline, and orders the
seals after it from there.

A release is popped 513 cycles before its release cycle, so at the step
each stream can have one release sealed and on its way to the port whose
release cycle now lies 2^29 cycles or more ahead. Its data is dropped with
the others:

- The scheduler sees it as the released symbol before the position whose
  release cycle falls after the step's local time. The place goes back to
  it, as for a job withdrawn from its slot, so the walk releases it again
  when it gets there. The drain's skip job finds its context held and
  leaves it to the release.
- The decoder drops it at the port, not counted, through the step window
  below, and the block reader frees its context when the walk of its
  blocks ends.

A step back of 2^29 cycles or more during a replay walk drops the data of
the walk's symbols as well, because the new walk would meet them in the
same way. The drain then starts at the walk position (a walk job withdrawn
from its slot included) with the place kept, seals the walk's 16 symbols
and slot ends in the same way, and moves to the place when it has done so,
reaches the place or enters its slot. It then drains the place's set
before the new walk starts, so every seal stays in symbol order.

Such a step that comes while a stream still passes over the symbols of an
earlier forward step waits for that pass, as any later step does, and the
state keeps its drop class with its target. The pass's seals now lie 2^29
cycles or more ahead, so the job still in the stream's slot is keyed again
with local time, and every skip job left in the pass is keyed at once. They
keep their own release cycles and are counted, since the earlier step
passed them over. At the end of the pass the drop drain starts from the
restart symbol of that step, which is its first unreleased symbol.

A restart during a replay walk depends on the sign of the step. A backward
step starts a new walk from the published symbol up to the same place. A
forward step keeps the walk position and drains it first: the 16 symbols
from the walk position and the slot ends after them are visited in turn.
One whose seal the step passed over gets no job, as in a seek. One whose
seal is still ahead gets a quiet skip job, which keeps its seal as its key
and waits in the stream's slot, so the context is sealed on its cycle and
on-time data for it is admitted until then. A walk symbol whose seal is
still ahead can still receive data, so the drain ends at the first such
symbol after the 16 and the walk goes on from there. Otherwise the drain
ends past the third slot end, and
the walk goes on from the symbol published then, or, when that symbol is
at or past the place, the stream goes to the place and seeks from it as
after any forward step, with the leap to the symbol published then.

An epoch write reaches the unit as a flush of every enabled stream (see
Downlink flush), those of entry ``e`` disabled three cycles after those of
entry ``e - 1``. The timeline falls and rises while the streams are
disabled, which restarts none of them, and each stream starts again at its
enable 12,336 cycles after the write by the start rule. The scheduler
therefore keeps nothing of the previous grid but the pass of a step that
is still open, which ends while the stream is disabled and sends its
count.

A seek from a floor or a walk drain visits its symbols in symbol order,
one per visit, and the sweep comes back to a stream every 64 cycles. After
a forward step the 16 symbols, the slot jumps and the three slot ends of a
stream take about 25 visits, or 1,600 cycles, with no job where the step
passed the seal. The skip jobs that are left have seals ahead, and the tree
takes them in seal order with the releases, so the first restart symbol of
each of the 48 streams that can be enabled (the streams of numerology code
3 never are) is sealed on its cycle, at least 3,584 cycles after the
timeline is valid again.

A drop after a step back of 2^29 cycles or more still keys its 16 symbols
and slot ends at once, and the tree pops one every 8 cycles. With all 48
streams these are 912 jobs, or 7,296 cycles. A skip job of an empty context
takes the loader 8 cycles from job to job, and each descriptor of a context
that holds data adds 2, because the buffer gives one descriptor every two
cycles. The specification's 12,288 cycles (20,480 after a walk, whose drain
adds a second set) therefore hold while the sealed contexts hold fewer than
about 2,400 descriptors, and the buffer has 2,048.

The count of a step is limited per stream, so the seek keeps its own count
in the stream state:

- the symbols counted one by one (skip jobs, whole subframes, and the
  symbol emitted before the step that the decoder or loader drops, when its
  release cycle falls after the step's local time);
- the leap's count, held back until the seek ends and then sent limited to
  65,535 less the count above.

A disable does not cancel the count of a step. A stream disabled during its
pass is still visited as enabled until the pass ends, with the same
actions, but emits no job and takes no restart. Each skip it would have
emitted is counted at once through the skip count, as a skip whose seal
has passed is, and the held count is sent when the pass ends, one visit per action, so the whole count leaves
within a few thousand cycles. A skip job of the pass still in its slot is
kept by the flush, since a skip job releases nothing, and is counted when
the loader takes it.

A leap's count is the difference of two 16-bit absolute symbols, which is
exact below 2^16 symbols. The leap's 32-bit air difference decides the rest.
2^16 symbols span at least ``2^16 * L`` cycles, and fewer than 2^16 symbols
span less than 1.5 times that, because the long cyclic prefix adds 0.1 %.
So a leap is 2^16 symbols or more if its span is at least 1.5 times
``2^16 * L``, or at least ``2^16 * L`` with a difference below 2^15. A
forward step of 3 * 2^30 cycles or more passes over more than 65,535
symbols at every numerology, and one of 2^30 or more always allows the leap,
whose 32-bit compare would wrap.

A step that comes while a stream still passes over the symbols of an
earlier step is kept in the stream state (its target, class and sign) until that
pass reaches its own target. The earlier step's count is then sent, and the
later step's pass begins there, with the symbol published at that visit as
its origin. A third step before then replaces the second, so the two share
one limit.

The missed-symbol accumulator is 32 bits wide so that the counts of every
stream at once cannot saturate it, and its events are summed a cycle ahead
of it. It is kept as two 16-bit halves, and the low half hands its carry or
borrow to the high half a cycle later. The part loaded into the port is
taken off the low half in the next cycle, together with the events of that
cycle, so the load decision reaches no add. The port register is full in
that cycle, so no load reads the sum before the part is off, and the
increments sent are the same as with one 32-bit sum updated at once. The late and missed
accumulators load an increment only into an empty port register, so the
counter port's ready, which arrives late, only clears that register and
never reaches the sums.

Skip jobs of streams of different numerologies interleave in the sweep,
so a passed-over symbol can reach the loader after a seal with a later
release cycle. A stream enabled just after a step back of 2^29 cycles or
more is released up to about 3,800 cycles before the drop's seals, whose
release is the loaded time plus 8,191, so its releases can come behind them
as well. The loader then seals such a job, skip or release, with that later
release, because the buffer returns seal credits in queue order and would hold its credit
behind the earlier seal anyway. A seal of a context that holds no data has
no credit and holds back none, so the loader takes the release that later
seals keep to only from a seal whose context returns a descriptor. It
keeps the release of each seal until the descriptors answer. Seals
therefore never go back behind the last seal that found data, except for a
symbol dropped at a step back of 2^29 cycles or more, which both bound
checkers allow as a step back of 2^28 cycles or more.

The restart after a step starts from the stream's first symbol not yet
emitted, so the scheduler alone cannot pass over symbols that were
emitted before the step. Those can be anywhere between the job slots and
the port, and the decoder drops them. It keeps a step window:

- the low end is local time in the last cycle before the timeline fell,
  so every symbol due up to then counts as released and is sent, late if
  need be;
- the high end is local time plus 4,096 in the cycle the timeline becomes
  valid again, the same cycle from which the scheduler restarts;
- a symbol whose release cycle lies strictly between them is flagged like
  one too late to start, as the head or as the entry behind it, and
  dropped and counted ``REL_MISSED``.

After a step back of 2^29 cycles or more the high end is instead the low
end plus 4,096, so the window holds exactly the releases popped before the
step. Their data is what the step drops and the walk releases them again,
so the port drops them without a count. The window closes 65,536 cycles
after local time plus 4,096 at the valid edge, as any other.

A backward step of less than 2^29 cycles that is longer than the window
leaves the releases popped before the step with their release cycles far
ahead on the new timeline. These are the first unreleased symbols' own
cycles, so the symbols are released then with their data, and their seal
credits lie just as far ahead. If a stream is disabled meanwhile by a write
at ``W``, its symbols whose release cycles are after ``W + 514`` are not
released, and the unit hands their seal credits back to the buffer, which
returns them with the flush credit.

Every release therefore holds a ticket from the loader to the port. The 64
tickets are kept in ``cqf_rel`` in flops, each with its stream, its release
cycle and the credit tag that the buffer gives with the seal's descriptors.
The loader takes the lowest free ticket with the bank, and the ticket
travels in the record and the symbol FIFO. It is given back when the
symbol starts, or when the walker or the decoder drops it. The lowest
free ticket is registered for the loader ahead of its take. It is picked
both with and without the ticket on offer, and the take selects one, so
the take does not reach the pick. The take itself is formed from the job
RAM's read and not from the select of the parked record, because a parked
release takes no ticket. The stream of a ticket is written at the take. Its
release, context and job record are written for every job that waits at
the loader while a ticket is offered, because they are read only while the
ticket is held.

Held releases
~~~~~~~~~~~~~

The decoder presents only from its head, so a release held for its cycle
far ahead would hold up every symbol loaded behind it. It is parked
instead:

- The decoder registers, for each entry that can become the head and for
  the entry behind it, whether its release cycle is at least 513 cycles
  ahead. No release popped on time is ever that far ahead of its port.
- Once the step window is known, such an entry that is neither void nor in
  the window leaves the entries like a dropped symbol, without a count, and
  its lane removes its beats. A symbol already on the port is never parked.
- Its ticket is kept, marked parked. The job record was written into a
  64-entry RAM under the ticket when the loader took it.
- Its context stays sealed and its held bit set, because the free of a walk
  waits for the port (below).

A second ``cqf_rel_tree`` over the tickets, one level per cycle, gives
the parked ticket with the earliest release cycle that is neither void nor
dropped nor on offer. Once that release is at most 520 cycles ahead, the
ticket is offered to the scheduler's queue, with its job record read from
the RAM and a key of its release minus 513, as the scheduler keys a job.
The key is formed from the tree's root and registered with the offer, so the
queue's compares start from a flop. The offer's fields follow the root in
every cycle in which no offer is held, so the due compare only sets the
offer's valid bit.
The queue compares the offer with its own root beside the root's due
compare and pops the offer first when its key is earlier, once it is due as
a job would be. Every job therefore leaves in seal order, and a parked
release is loaded 514 cycles ahead of its release. The next offer waits
for the tree's latency. An offer whose ticket turns void or dropped, or
whose release a later backward step moves ahead again, is withdrawn.

The loader takes a parked release like any release, with these
differences:

- it keeps the parked ticket and takes no new one;
- it seals with ``rd_seal_again`` set, so the buffer walks the descriptors
  of the sealed context again and changes nothing;
- it leaves the held bit, the ticket's credit tag, the retire and the seal
  order bookkeeping as they are;
- it never drops the job, because the context is held. The walker or the
  decoder drops it when its window has passed, and its walk then frees the
  context as for any release.

The replay walk's skip job for the parked symbol finds its context held
and neither seals nor frees it.

The free of a walk is kept by walk tag in the block reader until the
decoder decides the symbol. It leaves when the symbol starts or is dropped,
and is cancelled when the symbol is parked. A short symbol is read out long
before its release, so without this its context would be gone by the time
it comes back. A tag comes back only after 32 more walks of its lane, by
when its symbol has left the port. The free of a symbol that the walker
skips leaves at once. The blocks of a release thus stay in use up to its
start, and while the beamformer takes every symbol within 7,680 cycles of its
release cycle, its free leaves before its credit falls due 8,192 cycles after
that cycle.

A parked ticket is judged at a disable as a ticket in flight. A void one is
not offered. Its context is freed through the loader's free queue, its
ticket is given back once its notice and free have gone, and
``rel_stream_busy`` of the stream stays high until the free is taken. One
whose release is at or before ``W + 514`` is offered as usual and released
in full.

After any step but a drop a parked ticket stays parked. Once it is due it
is offered, and the decoder judges it by that step's window like any symbol
in flight.

At a step back of 2^29 cycles or more every parked ticket is marked at the
valid edge and freed in the same way, without a count or a notice, and so
is a release parked while that step's window is open. The parked symbol is
the stream's first unreleased symbol, so the scheduler moves the stream's
place back to it, as it does for a release popped just before the step:

- ``cqf_rel`` gives the scheduler a registered bit per stream
  (``park_stream``), set while a ticket of the stream is parked, or has been
  loaded again from its park and has neither started nor been dropped.
  While the beamformer keeps its limit, a stream has at most one release in
  flight at a step and takes no other ticket until its walk has passed the
  parked symbol, so it holds at most one such ticket. Past the limit two
  releases of a stream can be parked, and the place then goes back only to
  the later one.
- The free of a parked ticket follows the valid edge within a few cycles,
  which can be before the stream's restart visit. The scheduler therefore
  holds each stream's bit from the fall of the timeline until that visit,
  and ORs in any park meanwhile.
- A stream still in its walk has the parked symbol right before its place.
  The restart moves the place back by one through a second ``cqf_rel_prev``,
  whose air time stage 1 forms from the place's, and moves the position with
  it when the walk stands on the place. The drain then seals the walk's
  symbols and the 16 from the parked symbol, as for any drop in a walk.
- A stream whose walk has reached the place has its position right after
  the parked symbol, which may be on its way to the port again. The position
  goes back by one as for the release popped before the step, when the
  parked symbol's release cycle is after local time at the step. A skip job
  of the walk still in the stream's slot is withdrawn first.

The drain's skip job for the parked symbol seals its context if the
symbol's free has already left, and otherwise finds it held and leaves it
to that free. The walk then releases the symbol on its cycle with the data
that arrives for it after the step. A release popped before an earlier
backward step that reaches the decoder's head only after the stream's
restart visit is parked too late for its bit to count, and is then not
released. This needs the drop step to come while that release still waits
behind the symbols ahead of it, shortly after the earlier step.

At most 21 tickets are held by releases in flight at once (two in the
loader and the records, one per bank, 16 in the symbol FIFO, one in the
head register and two in the decoder's entries). A step parks at most the
releases in flight at it, so one step's parks and the releases after it
hold at most 42, and the rest cover void notices. Parks of two steps meet
only when a step back of more than 491,520,000 cycles is followed by
another at the next 1PPS edge. The loader then waits for a free ticket.

A disable is judged against the write, wherever its symbols are:

- each ticket registers the compare of its release cycle with local time
  plus 514 in every cycle;
- the fall of the enable at ``W + 1`` is registered, and at ``W + 2``, when
  the compares hold local time ``W + 1``, every ticket of the stream whose
  release cycle is after ``W + 514`` is marked void;
- the job waiting at the loader's input is judged in the same way, and if it
  is after ``W + 514`` it is marked and dropped as soon as the loader is
  idle, without a seal, a ticket, a count or a notice, so its context is
  left to the buffer's flush pass;
- a job in the cycle of its RAM read is judged by its slot's countdown, as
  in the queue, and dropped there;
- the loader takes no job at ``W + 1`` and ``W + 2``, so every release it
  took by ``W`` has its compare registered at ``W + 2`` and every other
  popped job is still at its input;
- a void ticket whose seal queued a credit gets one notice on the
  ``rd_void`` port;
- ``rel_stream_busy`` of the stream is high from ``W + 3`` until its last
  notice has been taken.

The decoder registers the void bit of each entry that can become the head,
beside its release flags, and drops a void head like a late one and a void
second entry like a missed one, both without a count. A void symbol further
back in the FIFO is dropped when it reaches the entries. The block reader
frees its context when the walk of its blocks ends, as for any dropped
symbol.

Void tickets can belong to up to 21 streams at once, for example when an
epoch write follows a step that left 21 releases of different streams held.
The notices leave in the order of the disables, so a notice for a later
flush never waits ahead of one for an earlier flush. Each ticket keeps a
registered flag that its disable is the one being served, formed for both
outcomes of the served disable's move. The lowest due ticket is picked
into a register, and its credit tag and stream are read from that pick in
the next cycle. No pick is made in the cycle of a load, because the loaded
ticket is still due then. The buffer takes a notice at most every five
cycles, so the extra cycle does not slow the notices.

Every job is emitted less than 610 cycles before its release cycle, so
after any forward step, and any backward step of less than about 3,600
cycles, every job emitted before the step and not yet due falls in the
window. The records ahead of the port are in release order and a dropped
second entry leaves in a cycle or two, so a symbol in the window is
counted before its release cycle unless a late symbol ahead of it still
holds the port or the cycle came before the window was known. It is
counted at the latest when it reaches the decoder's entries, well before
the window closes, which is the specification's bound of 65,536 cycles
after the timeline is valid again. No symbol starts from the step until two cycles after
the timeline is valid, when the window flags have been registered. The
window is closed 65,536 cycles after its high end, by when anything still
in it is missed anyway. A second step replaces the window. Steps come only
on a 1PPS edge, so this cannot meet a symbol of the first window.

Output lanes
~~~~~~~~~~~~

Symbols are fetched and decoded in two lanes, used in turn: each walk
starts on the lane that the walk before it did not take. Each lane has its own
segment queue and block request queue of eight entries, its own block
request chain, block window and decode stages, and an output queue of 64
beats. The port sends the head symbol from its lane while the next symbol
is walked and decoded into the other lane. The symbol after that goes into
the first lane behind the tail of the head symbol, once the last beat of
the head symbol has been decoded.

The lanes are needed for a symbol dropped as missed behind one that is
still being sent. Whether it is missed is known only once the beats left of
the symbol on the port can no longer end inside its window, which can be
two cycles before the port frees. With one lane the symbol after it would be
fetched and decoded only after the drop, about 13 cycles. With two lanes
its first beats already wait in the lane of the symbol on the port, so it
starts in the cycle after the last beat ahead of it, or on its release
cycle if that is later, whatever happened to the symbol before it.

A lane queue of 32 beats would cover the fetch and decode latency. It holds
64 so that a long symbol finishes its walk as early as it did with one
queue: the lane's segment queue holds that symbol's segments until its last
beats are decoded, and the symbol after it in the same lane cannot start its
walk, nor free its bank for the loader, before then. With 32 beats, runs of
1-PRB symbols behind a 273-PRB symbol start a few cycles late.

What the lanes share:

- The walker has one walk stage. Each lane keeps its own walk state, and
  the lanes take turns at the stage when both have room. A symbol needs
  about one segment every three cycles, so each lane still walks faster
  than its decoder takes segments.
- Records leave the loader in order and each names its bank, which the
  walk of its lane then matches against. A walk starts once its lane has
  ended the walk before, so walks start in release order. A record dropped
  by the walker because its window has passed takes no lane, so the
  symbols that reach the lanes take them in turn. The two records stay
  where the loader writes them, and each has its own compare against its
  window, so no read multiplexer sits ahead of the compare.
- Walk tags carry the lane in bit 0 and count per lane in the upper bits,
  so the drop masks of the two lanes never meet.
- The buffer's block read port takes one request per cycle. The two
  request chains take turns, and a lane issues a read only while a place in
  its block window is reserved for it. Reads in flight sit in one queue of
  eight in request order, each with its lane, so a returned word goes to its
  lane's window and its link to its lane's chain. A context free goes into
  the same queue behind the last read of its context.
- A request stays at the head of its lane's queue until the chain is done
  with it. The chain takes the request's tag, context and flags when it
  loads it, and keeps the drop mask bit of the tag beside them, so the turn
  between the chains starts from registers and not from the queue's read
  multiplexer.

The symbol records (two entries in the decoder, and a head register with a
FIFO of 16 ahead of them) stay in release order and carry the walk tag, so
the port knows the lane of its head symbol. The symbols behind a long
symbol are walked and the banks loaded again well before the long symbol
ends.

This depth keeps short symbols on time. The scheduler pops a job every
eight cycles and the loader needs about six, so a carrier of 3 PRBs (nine
beats) is the smallest that a run of any length can follow, and
``STREAM_DL`` refuses fewer. The decoder waits a cycle at each symbol's
first segment, which the lane queue absorbs. The unit bench runs the
longest run the streams allow (``short_limit`` and ``short_limit_late``):
47 symbols of 3 PRBs behind a 273-PRB symbol, each released as the one
before it ends, on time and late. With 2 PRBs the same runs start symbols a
few cycles late. Walk tags are kept at 32 per lane.

Every drop decision of the unit uses the symbol's window, which ends at
the release cycle plus the nominal symbol length (``35,072 / 2^mu``) with
no long cyclic prefix. A symbol is dropped only when it cannot start by
the window's end. The head, the entry behind it and the walker's records
each compare against it, and the loader and the walker drop a symbol early
only when its first beat cannot reach the port in time.

The loader forms the local time from which a symbol is dropped (release
cycle plus window minus 3) and passes it with the symbol's record. A
segment decoded two cycles after that time puts its first beat on the port
three cycles later at best, past the window.
The walker puts it in every segment, so the decoder only compares it with
local time. This compare is registered, and the decoder
starts a symbol no earlier than one cycle after its first segment reaches
it. The release flags of the head symbol are registered for each of the
two records and for the head register in front of the FIFO, and the
record that becomes the head picks among them in the next cycle. The head
register keeps the FIFO's read multiplexer out of the flag compares, and
costs a symbol one cycle on its way to the decoder, long before its first
beat. The bit that marks an entry already dropped by its lane is registered
and picked in the same way, so the port's drop decision looks up no walk
tag.

Each lane's output queue holds 64 beats in a ``cqf_ram_1r1w``. The RAM is
read in every cycle at the place that will be the head in the next cycle,
so its output register holds the head beat. A beat written to that place in
the same cycle reads back old from the RAM, so the head is then taken from
a copy of the write. ``bf_tdata`` and the beat sideband come from the head
of the lane named by the head record, a two-way select on a registered
lane bit.

The port handshake reaches the read address of both RAMs in the same cycle,
so we keep it last on that path:

- The head's valid and its first and last flags are picked by a one-hot
  register of the head lane, updated with the entries, and the wide beat
  select uses a lane register of its own.
- Each lane forms its next read place, and the compare of that place with
  the write place, for every outcome first: with and without a pop, and
  with no drop, a drop of the head entry or a drop of the entry behind it.
  The pop and the drop pick one last.
- Whether a decoded beat is written to the queue is decided by a drop mask
  bit registered with the last decode stage, so the write is known early.
- The decision to start a segment-level drop uses the head segment's late
  flag, start compare and drop mask bit, all registered off the segment
  queue, so only the drop bus arbitration is left in front of the decode
  stage's fire.
- The first decode stage loads in every cycle, because the next stage takes
  it only in the cycle after a fire.

The symbol ahead of a symbol in release order is in the other lane, unless
that one was dropped too. A symbol dropped at the port is therefore either
the oldest symbol of its lane or follows the oldest with only dropped
symbols between them, and the lane removes its beats in one of three ways:

- The oldest moves the read pointer past its beats, to its end place if a
  later symbol has beats, otherwise to the write place of that cycle.
- A newest symbol behind the oldest moves the write pointer back to its
  first place, and the next symbol is decoded over it.
- Any other is skipped when the oldest leaves. The symbols skipped so are
  consecutive, so the lane keeps one place to skip to.

The decoder writes no beat of a dropped symbol from the next cycle on, skips
its segments and drops its block words, and the block chain stops reading
it. The drop masks of the lanes and of the block reader take one drop a
cycle as a one-hot vector of walk tags. Each source (the head entry, the
entry behind it and each lane's segment drop) decodes its own tag, and
only its drop decision gates the decode. The end place of a symbol is written to a table a cycle after its last
beat so that the write pointer does not drive the table's entries. A drop
reads the table only once a later symbol has a beat in place, by when the
end has been written.

An entry whose drop is decided leaves the decoder's entries in that cycle.
If the head symbol sends its last beat in the same cycle as the entry behind
it is dropped, the record after that entry goes straight to the head place,
with the release flags registered for the incoming record. The next symbol
can thus start in the cycle after the last beat.

The block window of a lane holds four 512-bit words. A word is written in
place at the write pointer and never moves, and the decoder reads the head
word and the next one at the read pointer. The word count and valid state
are kept in registers apart from the words, so the pop of the decode stage
reaches only the pointers and the count. The beat's width is compared with
the room left in the head word for both values of the exponent byte, and
each outcome of the count is formed before the pop picks one, so no adder
sits between the head segment and the pop. A head segment that has not been
in place for a cycle and does not start a symbol continues the symbol of the
head before it, so the decode stage takes the drop mask bit registered for
that head instead of looking the tag up behind the queue's read select.

The release compares of the unit are each a single split subtract: the
low 16 bits pick between the two sums of the high half. Where a symbol
length or a beat count is a third operand, a carry-save level adds it
first. The head flags and the late flag of the second entry are therefore
formed as the sign of, for example, local time less the release cycle
less the window. They differ from a compare of the signed
difference only for release cycles about 2^31 cycles (4.4 s) from local
time, which no queued symbol reaches. The missed-symbol accumulator
saturates when its high half would carry out.

Downlink flush
--------------

A downlink stream is flushed when its bit of ``cfg_stream_dl_en`` falls,
whatever register write caused it. Every unit watches the bus itself and
acts from the first cycle the bit is low, so there is no flush command
between units. The units and what each one does:

.. list-table::
   :header-rows: 1

   * - Unit
     - Action
     - Done
   * - cpl
     - keeps every row of the stream not live, and drops an insert still
       waiting for the stream as if its slot had been sealed
     - at once
   * - upl
     - marks the 16 occupancy entries of the stream stale, and writes
       nothing back for a message whose stream fell while it was with the
       mover
     - at once
   * - rel
     - emits no job for the stream, and drops the job in its slot unless
       its seal key had been reached
     - reports ``rel_stream_busy`` per stream
   * - buf
     - refuses opens of the stream, ends its pending fragments as orphans,
       and frees its open contexts in a pass
     - ``buf_flush_busy`` low
   * - csr
     - sets ``DL_FLUSH.BUSY`` from the fall
     - clears it when buf is done

Release
~~~~~~~

The scheduler keeps a 7-bit count per stream slot of the cycles left until
the job's seal key, loaded when the job is emitted and counted down to
zero. When the stream's enable falls, a job whose count is not zero is
marked and later popped without being passed to the loader, so it is
neither sealed nor counted. A job already due is kept and released
normally. The key is the release cycle minus ``LEAD + 1`` and the fall is
seen one cycle after the write, which gives the specification's limit of
``W + LEAD + 2``. A job that pops in the very cycle of the fall is checked
against the count directly, because the mark is not yet registered.

``rel_stream_busy`` is set for a stream while its slot holds a job that is
not marked, or while the job just popped for it waits for the loader and is
not dropped by a disable, and
from ``W + 3`` until the stream's void notices have been taken. The buffer
also treats a seal request of the stream that is still presented as
pending.

Buffer
~~~~~~

``cqf_buf_flush`` queues one event per cycle in which enables fall, with
the entry, its numerology mask and the due cycle of the credit. The event
is registered for one cycle before it enters the queue, and the unit counts
as busy meanwhile. One APB
write changes the streams of one entry at most, so an event never needs
more than that. The due cycle is the write cycle plus 16,384, taken from a
register that adds the delay to local time one cycle ahead, or the due
cycle of the previous event if that is later. The previous due cycle is
forgotten once local time is 65,536 cycles past it, so the 32-bit compare
never turns. Due cycles therefore rise along the queue even across a
backward step, and the head alone decides when a flush credit is due.

For each stream of the head event the unit waits until the release unit
has nothing left to seal for it, then puts 16 pass operations into the
command queue, one per context. The head event is held in a skid register
and each operation is offered from registers, because the command queue
writes it in the cycle it is taken. An operation is offered only when no
other operation of the pass is in the queue or the engine, and the queue
takes it only in a cycle in which it takes no seal, free, end or open. It
goes behind every seal already taken, so the pass never frees a context
whose seal is still to come. A pass therefore delays an open or an end by
a cycle or two at most, and only while the queue was idle when the
operation was taken. The engine is idle most of the time at
full load, so the three passes of an entry end within a few hundred cycles.

Each operation acts on its context as follows:

- an open context is written free, its committed lists go back to the free
  lists, pending fragments of it become orphans, and its reserved blocks
  and descriptors are added to the event's sum;
- a sealed context belongs to the release unit, which reads and frees it as
  usual, and the pass counts it as held. Data that the context took since
  its seal (see Held symbols) is added to the event's sum;
- a free context is left alone, unless a free left data or a credit to
  void in its record for the pass (see Held symbols).

When every stream of the event has been passed, the sum goes as one credit
into a second credit queue of 64 entries in ``cqf_buf_admit``. Its due
cycles rise with the events, so it needs no merge with the seal credits.
An open takes every due head of both queues before it is judged, and an
overdue head of either leaves after the usual margin. The flush is done
when no event waits, no pass runs and every held context has been freed,
which the flush unit sees from the free commands of flushed streams.
Frees of the release unit interleave with the pass, so a free counts
against the held contexts only if the pass has already visited its context.

An end of a fragment whose stream is disabled, or whose context a pass or
seal has freed, is an orphan. Its blocks go back to the free list, but its
reservation stays in the context record or in the sum of the pass, so it
comes back with the flush credit whether the message ended good or bad.

If the credit queue is full, the event waits with its sum and ``BUSY``
stays set until a flush credit has been returned.

A symbol that the release unit sealed and freed before a backward step can
still be held there when its stream is disabled, and is then dropped
unreleased. Its reservation sits in its seal credit, due far ahead on the
old timeline, so the release unit hands back the credit's slot from
``rd_desc_credit`` on the void port and the buffer moves the counts into
the flush credit:

- ``cqf_buf_credq`` takes one notice at a time. It reads the slot while
  fetches wait, registers the data, and then takes the credit's blocks
  and all but one of its descriptors where the credit is: in the RAM if
  the slot's distance from the read pointer is below the stored count, or
  in the head register. The entry stays in the queue with no blocks and one
  descriptor, which comes back when it is popped at its own due time. Every
  queued credit thus still holds a reserved descriptor, which is the bound
  that sizes the queue at 2,048 slots. A credit already popped, including
  one popped in the cycle the counts are taken, is left alone and adds
  nothing.
- A notice's slot cannot have been reused by a later seal, because its
  credit is due 8,192 cycles after a release cycle that lies after
  ``W + 514``, so it is still queued when the notice comes.
- The counts go into a table of ``CQF_VOID_SLOTS`` (4) entries in
  ``cqf_buf_flush``, one per stream, where notices of one stream merge.
  The stream's pass takes them into its sum at its first operation, so
  the event's credit is pushed even when the pass finds no open context
  and the counts hold blocks only.
- Four entries are enough. The release unit presents the notices in the
  order of the disabling writes, which is also the order of the flush
  events, and one write disables at most the three streams of one eAxC
  entry (an epoch write counts as one write per entry), so the head
  event's notices always find room and are taken before any later write's.
  A notice that waits on a full table therefore waits only for passes that
  can run.
- ``rd_void_ready`` is low only while a notice is under way (the four
  cycles after it is taken, more if pushes hold the RAM write) or the
  table is full. The release unit holds ``rel_stream_busy`` until
  its notices are taken, and no pass starts while a notice is on its way,
  so the table entry of a stream is complete when its pass begins.

The void holds the credit queue's fetch through one flop and writes the
RAM only in a cycle with no push, so the pop and fetch decisions behind the
head keep their depth.

U-plane records
~~~~~~~~~~~~~~~

upl keeps a stale flag per context, 1,024 flops beside the occupancy RAM.
The flags of a stream are set in the cycle its enable falls, and the flag
of a context is cleared by the next message end that writes its entry. A
read of a stale entry gives an empty map, so the record is cleared without
a RAM sweep and no message waits for it. A message whose stream falls
while it is with the mover writes nothing at its end, because its map was
read before the fall.

Registers
~~~~~~~~~

csr keeps a registered copy of ``cfg_stream_dl_en`` and treats a fall as
busy in the same cycle, so a write judged right after the disabling write
already sees ``BUSY``. ``BUSY`` is held for three more cycles before the
units' busy flags are trusted, because they are registered one cycle after
the fall.

An ``EPOCH_HI`` write flushes the downlink streams through the same bus.
``cqf_csr_tables`` gives the enables as the registers set them
(``tab_stream_dl_en``), and csr forms ``cfg_stream_dl_en`` from them with
an epoch hold flag. The registers are not written, so ``STREAM_DL`` and
``EAXC_DL`` read back as written.

The buffer's flush queue takes the streams of one entry per fall, and
its due-time compare expects falls at least three cycles apart, as APB
writes come. So the hold disables the entries in turn, one every three
cycles. A 16-bit thermometer register marks the entries already disabled,
and a 2-bit count paces it. The write in its access phase ``W`` sets the
flag and the first bit, and every third cycle of the hold sets one more.
Entry ``e`` is therefore disabled from ``W + 3e + 1``, as after a disabling
write at ``W + 3e``, and every entry is disabled from ``W + 46``. The first
fall sets ``BUSY``. The flush of an entry takes at least 48 cycles (16 pass
operations per stream, each at least three cycles), which outlasts the 45
cycles from the first fall to the last, so ``BUSY`` falls once, with one
``IRQ_FLUSH_DONE``. Each entry with open contexts makes its own flush
credit, due at ``W + 3e + 16,384`` as for a disabling write at ``W + 3e``.

While the flag is set, an entry not yet reached shows the enables that the
units saw in the cycle before (the registered copy used for the flush
detection), not the registers. Without this, a disabling write that
completes at ``W + 2``, ``W + 5``, ... to an entry not yet reached would
make its streams fall in the same cycle as those of the entry whose turn
it is, and the buffer would flush only one of the two. Such a write starts
no flush of its own, and the entry's streams are flushed at its turn. An
enabling write to such an entry does not show either.

The hold is a 14-bit down counter and the flag. The write loads the counter
with 12,334, so it reaches zero at ``W + 12,335``. The flag and the
thermometer are cleared at the end of a cycle in which the counter is zero
and ``BUSY`` is either low or falls at that edge (the flush is done in that
cycle). The first cycle enabled again is therefore ``W + 12,336``, or, if
``BUSY`` is still set then, the first cycle in which it reads clear. The
count is of ``clk_radio`` cycles, so a step of local time does not move
it. The count covers the last entry's disable at ``W + 45`` and the
12,288 cycles within which the specification has ``BUSY`` fall after it,
so within the beamformer limit the streams come back at ``W + 12,336``
exactly. Every stream whose registers enable it rises in that cycle, and
the release unit starts each on the new grid by the start rule.

We settled these cases:

- A write before the timeline is first valid after reset starts no hold,
  because no stream can hold data for a grid that was never valid. Neither
  does a write that finds no downlink stream enabled in the registers and
  no hold running. Streams enabled after such a write start at once, as
  after any enable. The enables are ORed and registered for this, which is
  exact because no other write can complete in the cycle before ``W``.
- A second write during the hold reloads the counter, so the hold lasts
  until ``W2 + 12,336`` at least. It causes no fall and no new flush,
  because the streams are already disabled or keep their turn, and it does
  not restart the stagger.
- A write that enables a stream during the hold is refused while ``BUSY``
  is set, as before. Once ``BUSY`` is clear it is taken, and the stream
  waits for the end of the hold with the others. The flag covers every
  stream, not only those enabled at ``W``.
- A write that disables a stream during the hold clears its register, so
  the stream stays off when the hold ends. It starts no flush of its own,
  because the enable that the units see does not fall then.

The hold never waits for a flush that was not started. The flag waits for
``BUSY`` to be clear, not for it to fall, so a hold whose last write
flushed nothing ends on the counter alone.

The buffer holds at most 64 flush credits. An epoch write that finds data
in the open contexts of every entry makes 16 of them, so at most four such
writes can have credits outstanding at once. A credit leaves when a
fragment is judged after its due time, or 65,536 cycles after it is due.
Under downlink traffic the credits of a write leave soon after
``W + 16,399``, so at most two writes have credits outstanding. Without
traffic they stay until about ``W + 81,935``, while the next write that
flushes can come at ``W + 12,336``, so writes at every end of the hold
with data in every entry would pass the limit at the fifth write. The
flush queue then waits and ``BUSY`` stays set until a credit leaves.

Every check against the enabled streams uses the register view: the test
for an enabling write and the ``NUM_PRB`` guard in ``cqf_csr_tables``, and
the stream scan of a window commit in ``cqf_csr_wset``. A stream held by an
epoch write therefore still counts for the window-set limits, and a
``STREAM_DL`` write that keeps its enable set is not an enabling write. The
flush detection in csr and the downlink units (cpl, upl, buf and rel) use
``cfg_stream_dl_en``, so they see the hold as a disable.

Every write waits one cycle. The range checks, which depend only on the
address and data, are made in the setup phase. The guards on
``STREAM_DL``, ``LATENCY_DL``, ``EAXC_DL``, ``STREAM_UL``, ``EAXC_UL`` and
``DM_START`` are judged in the wait cycle. Their table operands (the
latencies of the addressed entry, the enables and ``NUM_PRB``) are picked
by the address and registered in the setup phase, since only APB writes
change them. ``BUSY``, the window-set limits and the room in the start
queue change on their own and are used as they stand in the wait cycle.
The write strobes are registered in the wait cycle, one per register
group, so no strobe to the tables comes from the APB ports.

A write enables a stream when the stream's enable in the registers is low
and the written value, with the other two enable bits as they stand, sets
it.
A ``STREAM_DL`` write checks its own stream and an ``EAXC_DL`` write the
three streams of its entry. Such a write is refused while ``BUSY`` is set
or when the window sets do not take the stream. ``cqf_csr_wset`` gives
the limit as two values, the largest latency that fits (``T2a_min_up``
less ``T_proc``, saturated to 20 bits) and a mask of the numerologies
whose ``T2a_max_up`` and ``Tcp_adv_dl`` limits hold. Both are worked out
for a set in its limit state, copied to the active values when it takes
effect, and merged with the active values while it is armed. Before the
first switch the active values let every stream in. While a commit is
being checked the mask is zero, because the scan of enabled streams could
miss a stream enabled behind it. A write that changes ``NUM_PRB`` is
refused while the stream is on or ``BUSY`` is set, so a kept symbol is
released with the size it was sealed with.

Uplink streams are guarded the same way by a second mask,
``wset_ul_mu_ok``, of the numerologies whose ``T2a_max_cp_ul`` and
``Ta3_max`` limits hold. The commit scan takes the highest numerology of
the enabled uplink streams in the same pass as the downlink ones, and the
limit state compares both uplink values with constants picked by it
(``CSR_LIM_CP_UL_MU*``, ``CSR_LIM_TA3_MU*``, the latter with the 8,192
cycles of credit delay taken off), one compare per value.

Uplink sections (``cpl`` to ``cqf_ulc``)
----------------------------------------

cpl parses uplink messages with the downlink section checks and passes
every section that passes them, then one end item per message, on a
valid/ready port. Messages that are early, late, for a disabled stream or
corrupt as a whole pass nothing. A message found corrupt as a whole only after some of
its sections passed (payload ending inside a section or an extension,
``extLen`` 0), or aborted, ends with ``commit`` clear. The parser's item
register feeds both the table's item queue and a queue of four uplink
items; an item holding a section and its message's end gives two uplink
items.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``cpl_ul_valid``, ``cpl_ul_ready``
     - item handshake
   * - ``cpl_ul_end``, ``cpl_ul_commit``
     - 1: the message's end item, with ``commit`` set if it ended good; 0:
       a section item
   * - ``cpl_ul_stream[5:0]``, ``cpl_ul_aslot[15:0]``
     - uplink stream and absolute slot (both items)
   * - ``cpl_ul_frame[7:0]``, ``cpl_ul_subframe[3:0]``, ``cpl_ul_slot[3:0]``
     - the message's frameId, subframeId and slotId
   * - ``cpl_ul_sec[161:0]``
     - the section, ``CQF_UI_*`` of ``cqf_ul.vh``

ulc checks each section against its row (``ROW_*``), keeps the stored ones
of the message pending, and at a committing end writes the row and sends
them on ``ulcmd_*``, counting ``UL_SECTION``. A row's liveness is computed
from the time base's current absolute slot at its numerology
(``time_sym_aslot``), see below. Lookup port (capture to ulc):

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``cap_lk_valid``, ``cap_lk_ready``
     - request handshake
   * - ``cap_lk_stream[5:0]``, ``cap_lk_aslot[15:0]``, ``cap_lk_symbol[3:0]``
     - uplink stream, absolute slot and symbolId
   * - ``ulc_lk_rsp_valid``
     - one response per request, in order, no backpressure
   * - ``ulc_lk_rsp_mask[31:0]``
     - entries of the live row with this slot tag whose symbols include
       the symbol
   * - ``ulc_lk_rsp_sec[1599:0]``
     - entry ``i`` at ``[50i +: 50]``, ``CQF_US_*``

Section table (``cqf_ulc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The insert pipeline, the RAM and the command move sit in ``cqf_ulc``. The
row flags with their sweep and the lookup pipeline are in ``cqf_ulc_rows``,
and the counter events in ``cqf_ulc_event``.

- Layout: 256 rows ``{stream, absolute slot mod 4}`` of 32 entries in one
  ``cqf_ram_sp`` word per row. An entry is ``ULC_EN_*`` of ``cqf_ulc.vh``
  (59 bits): the ``CQF_US_*`` fields (udCompHdr, reMask, resolved PRB
  count, startPrbc, sectionId), start symbol, numSymbol and a valid bit.
  Each row also has a slot tag and a valid flag in flops. beamId and
  freqOffset are only needed by the commands and stay in the working copy.
- Insert: at a message's first section item the row is read into a working
  copy in flops (entries not live are cleared) and the message is judged
  stale there. Each section is compared with all 32 entries and with the
  section one stage ahead (compare stage, clash vector registered), then
  the reduce stage picks ``ROW_STALE``, ``ROW_FULL``, ``ROW_OVERLAP`` or
  stores it in the lowest free entry as pending; one section per cycle. At
  a committing end with stored sections the copy is written back in one RAM
  write that also sets the tag and valid flag; the pending entries then go
  into the command queue lowest first, which is message order because a
  live row fills from entry 0 and never loses an entry. An end that does
  not commit drops the pending marks and counts nothing. The row counts and
  ``UL_SECTION`` of a committed message go to ``ulc_ev_*`` as one event
  each. The next message waits until its pending entries have been moved,
  one per cycle, so at most 32 cycles.
- Command queue (``cqf_ulc_cmd``): a ``cqf_fifo`` of 16 commands of 152
  bits (2,432 bits of flops), whose head drives ``ulcmd_*`` directly. The
  section type is kept as one bit. A move that finds the queue full drops
  the command, adds one to a drop count and pulses ``ulc_irq_cmd_drop`` to
  the interrupt register. The drop count goes out as a ``UL_CMD_DROP``
  event after the message's other events, and the next message's end waits
  for it as for the other counts, so it never exceeds 32. The table never
  waits for ``ulcmd_tready``, so the C-plane path of neither direction
  can be held up by the radio side.
- filterIndex: cpl takes it from the low four bits of the first payload
  byte of an uplink message and passes it with each section item. Each row
  keeps it in flops beside its tag (256 rows of 4 bits), written in the row
  write from the committing message, so the tag, the entries and the
  filterIndex change together. The lookup returns it with the answer
  (``ulc_lk_rsp_filter``), the capture carries it with the packet to its
  job (``CQF_JB_FILT``), and the builder puts it into the low nibble of
  the first byte of the U-plane header.
- Liveness: a row of absolute slot ``n`` is live while its valid flag is
  set, its stream is enabled in ``cfg_stream_ul_en``, and the current slot
  of its numerology is before its end slot ``n + 2 + k`` (signed 16-bit
  distance; no row dies while ``time_valid`` is low). The life ``2 + k``
  is kept in flops beside the tag (256 rows of 6 bits) and written with
  it. The liveness test subtracts the tag from the current slot as before
  and compares the distance with the life, so the lookup still needs only
  the row's flags through its mux, not a sum.
- Epoch write: ``cfg_epoch_stb`` of the registers is high in the cycle
  after the access phase of an ``EPOCH_HI`` write, ``W + 1``, which is also
  the first cycle in which a disabling write's enable is low. The rows take
  it as a disable of every stream: the strobe and a hold flag behind it
  mask ``cfg_stream_ul_en`` for liveness and for the clear of disabled
  rows, so no row is live from ``W + 1`` to ``W + 1,024``
  (``ULC_EPOCH_HOLD``) and every valid flag is clear from ``W + 2``.
  ``STREAM_UL`` and ``EAXC_UL`` are not touched. The hold is there because
  a message that arrived before ``W + 256`` is judged on the previous
  epoch and can reach the table after the strobe with a slot of the old
  grid. An insert whose row read, row write or any cycle between falls in
  the hold writes its row with the valid flag clear. Its RAM word, tag and
  life are written as usual, its sections count ``UL_SECTION`` and its
  commands are queued, as for a message whose stream is disabled while it
  is in the table.
- Work in flight at an epoch write: a lookup taken up to ``W`` is answered
  from the row as it was, and one taken in the hold gets an empty mask and
  offset 0, so its packet keeps no PRB and counts nothing, as when the
  stream is disabled between the first beat and the lookup. Answers already
  given, and the fragments and jobs built from them, are not touched.
  Commands already queued are presented as usual. Tests keep uplink C-plane
  messages and capture packets 1,024 cycles clear of the write, so none of
  this is seen by them.
- Extension: each section item of a type 3 message gets two partial sums
  in the input stage, ``timeOffset + cpLength`` and ``numSymbol * N``
  (a shift and at most one add, because ``N`` is a power of two or three
  times one). The compare stage adds them, the reduce stage compares the
  sum with the 31 slot multiples of the stream's numerology in parallel,
  and a stored section raises the message's extension to the count of
  multiples it passes one cycle later. The message starts from the row's
  extension when the row is live for its slot, else from 0, and its end
  waits for the extension stage to drain. Each row also has an occasion
  flag, set by the write of a type 3 message and kept while the message
  starts from the row's extension. The lookup returns ``k + 1`` slots for a
  row with the flag, 0 otherwise (``ulc_lk_rsp_offset``, 24 bits), which
  the capture adds to the packet's air time before it forms the job
  times. An extension above 0 implies the flag, because only type 3
  sections have timing fields. A background sweep clears the flag of
  one dead row per cycle so that the 16-bit distance cannot wrap back.
- Insert and lookup on one row: they share the RAM port, and an insert
  (row read or row write, one cycle each) wins; a lookup in that cycle is
  taken the next cycle, so ``cap_lk_ready`` is low for at most one cycle at
  a time. Because the RAM word, the tag and the valid flag change together
  in the write cycle, a lookup sees the row either without the message's
  sections (taken before the write) or with all of them (taken after).
- Lookup: the RAM row, its tag and its liveness are read in the request's
  cycle, the symbol range of each entry is checked in the next, and the
  response is registered: ``ulc_lk_rsp_valid`` two cycles after the request. Entries
  outside the mask are returned as zero.

Capture (``cqf_ulp_cap``)
-------------------------

Ports: ``fft_*`` and ``prach_*`` of ``interface.rst``, the time base,
``cfg_stream_ul_en``, ``cfg_stream_ul_nprb``, ``cfg_wset_active``, the
lookup port, the writer port of the capture buffer (``cap_wr_*``, as
upl's on the downlink buffer, with the descriptor of ``cqf_ul.vh``), the
job port and ``cap_ev_*``.

Job port (capture to tx): ``cap_job_valid``, ``cap_job_ready``,
``cap_job_stream[5:0]`` and ``cap_job_data[99:0]`` (``CQF_JB_*``). A job is
offered after the end of its packet has been committed to the buffer.

The capture is a pipeline of five parts, each behind a valid/ready queue:

- The front end (``cqf_ulp_cap_in``) holds the input port for a whole
  packet and queues up to 16 beats. The first beat of a packet goes into a
  second ``cqf_win_resolve`` in the cycle it is taken, with no window plane,
  so only the absolute slot, absolute symbol and air time are used. Its
  result meets the whole-packet checks and the table of each stream's last
  captured symbol, and every packet that is kept then asks ulc for its
  sections. The table keeps the low 32 bits of the symbol's air time, and
  the order check is a signed 32-bit difference with it. A sweep reads one
  stream's entry a cycle, subtracts it from local time in the next, and
  clears the entry's valid bit in the third when the difference is 2^28 or
  more either way. Each entry is thus seen every 64 cycles, long before the
  signed compare could wrap, so no idle time or forward step leaves a stale
  entry behind. A capture of the stream while its entry is in the sweep
  cancels the clear. The air time is kept rather than the 16-bit absolute
  symbol, which wraps after 2^15 symbols. The check's verdict is
  registered before it sets the entry's valid bit, and the air time reaches
  the table a cycle after that, because the check and 64 write enables do
  not fit one cycle. The check takes these two writes from their registers,
  with their stream matches found a cycle ahead. At most four packets are between the port and the lookup, and
  at most two lookup answers are in flight or held, because ulc cannot be
  backpressured. The lookup is made some ten cycles after the first beat is
  taken. This cannot change its answer, because an uplink row stays live
  for more than a slot after its symbols, and a C-plane message for the
  slot that arrives after its air time is late.
- The selector (``cqf_ulp_cap_sel``) takes beats in three stages. Stage 0
  checks the PRB order and compares the PRB with all 32 entries of the
  answer, stage 1 picks the section and decides whether the PRB continues
  the current run (next PRB number, same sectionId), and stage 2 feeds the
  compressor. The order check compares with the last PRB that passed it. A
  packet starts only after the previous one has left stage 2, which costs
  about three cycles per packet and lets the packet record and its answer
  stay at their queue heads.
- The compressor (``cqf_ulp_comp``) is described below.
- The packer (``cqf_ulp_cap_pack``) appends each compressed PRB to the
  current run in the staging RAM, 16 bytes a cycle, and closes the run when
  the next PRB does not continue it or the packet ends. A closed run goes to
  the writer with its byte count and descriptor.
- The writer (``cqf_ulp_cap_wr``) opens each closed run in the capture
  buffer, up to four ahead of its data, reads the run back from the staging
  RAM and sends it if it was admitted, or skips it. It never opens past a
  packet end, because the buffer takes an end only after every open before
  it has been answered and fed. Every packet that was taken at a port,
  dropped ones included, gets one end with commit set. The job follows the
  end if the packet kept a fragment, with ``air + Ta3_min`` and
  ``air + Ta3_max`` from ``cfg_wset_active`` in the cycle before the end is
  taken. The air time with the row's PRACH offset is summed from
  registered copies, and the job sums are registered in 16-bit halves
  behind it, so an end waits two cycles in the writer before it is
  offered. The end carries the same
  deadline on ``cap_wr_end_due`` for the credit.

A PRB record travels beside the compressor in an 8-entry queue. It carries
the section fields, the run start flag and the packet end, and the drop and
order flags of the packet. A kept PRB cut short by ``tlast`` is filled up
to three beats with zeros, so the compressor never sees a partial PRB, and
its record marks it for discard.

Staging
~~~~~~~

A fragment's byte count must be known when it is opened, but a run's
length is known only when the next PRB or the packet end arrives. We
therefore stage every run in a RAM of 1,024 words of 16 bytes (16 KiB,
``cqf_ram_1r1w``) before opening it. Each run starts on a word boundary
and its bytes are packed without gaps, first byte highest. The largest run,
273 PRBs of 16-bit BFP, is 13,377 bytes or 837 words, so the RAM always
holds one whole run and part of the next. The packer waits while the RAM is
full. Space is freed as the writer reads, so a run that is being filled can
always grow into space left by the runs ahead of it, and no run waits for
another that cannot close.

The buffer's writer port takes 8 bytes a cycle, less than the compressor
gives at 9-bit BFP (28 bytes every three cycles) and wider. Bursts
are absorbed by the staging RAM and beyond that by ``tready``. At full load
(8 streams of 273 PRBs at 9-bit BFP and 30 kHz) the port moves 61,152
bytes per symbol, in 7,644 of its 17,536 cycles. One such run is 478
words, so two fit in the RAM and a run fills while the previous one
drains.

Counter events come from the writer through one output register:
``UL_CAP_DROP`` and ``UL_CAP_ORDER`` at the packet's end, and
``UL_EXHAUST`` for every refused open, whatever its response code, merged
with ``cap_ev_inc`` up to 255.

Compressor (``cqf_ulp_comp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compressor takes one beat a cycle and gives one PRB every three cycles
while ``comp_out_ready`` is high. It applies reMask, forms the bitwise OR
of the magnitudes as the beats arrive, and then takes four stages for the
exponent, the rounding add with the saturation test, the shift, and the
packing. The stages never stall. A PRB enters them only while it holds one
of four credits, each a place in the four-entry output queue, and the
credit returns when the PRB leaves the queue. At one PRB every three cycles
two credits are in use, so the credits hold nothing back while
``comp_out_ready`` stays high, and no enable fans out to the stage flops.
The saturation test of a rounded value ``v`` looks at its bits from
``w - 1 + e`` up, since ``v >> e`` leaves the ``w``-bit range exactly where
``v`` reaches ``2^(w-1+e)`` or falls below its negative.
Each width from 8 to 16 has its own fixed packing wiring, and the PRB's
width selects one. The rule it implements is that of Compression in
``interface.rst``. A udCompHdr other than 0x00 and BFP of widths 8 to 16 is
packed as uncompressed.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``comp_in_valid``, ``comp_in_ready``
     - in, out
     - beat handshake
   * - ``comp_in_data[127:0]``
     - in
     - 4 REs, RE ``k`` at ``[32k+31:32k]``, I low, Q high
   * - ``comp_in_last``
     - in
     - third beat of the PRB
   * - ``comp_in_comp[7:0]``, ``comp_in_remask[11:0]``
     - in
     - udCompHdr and reMask (bit 11 is RE 0), the same on all three beats
   * - ``comp_out_valid``, ``comp_out_ready``
     - out, in
     - PRB handshake
   * - ``comp_out_data[391:0]``
     - out
     - the PRB's bytes, first byte in ``[391:384]``, unused low bytes zero
   * - ``comp_out_bytes[5:0]``
     - out
     - 48 uncompressed, ``3w + 1`` for BFP of width ``w``

Packet build (``cqf_ulp_bld``)
------------------------------

The builder makes one packet per request from tx and keeps the progress of
up to ``CQF_TX_INPROG`` jobs, one per stream. On a job's first packet it
seals the context, loads the descriptors, and after the job's last block
read frees the context. The seal carries no time, because capture credits
follow the job's deadline (``rd_seal_release`` of the capture buffer is
tied to zero).

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``tx_pkt_valid``, ``tx_pkt_ready``
     - packet request
   * - ``tx_pkt_stream[5:0]``, ``tx_pkt_first``, ``tx_pkt_job[99:0]``
     - stream, first packet of the job, and the job (``CQF_JB_*``)
   * - ``bld_eg_valid``, ``bld_eg_ready``, ``bld_eg_data[63:0]``,
       ``bld_eg_keep[7:0]``, ``bld_eg_last``
     - the frame from the destination address on, padded to 60 bytes, as
       on ``mac_tx_*``
   * - ``bld_eg_job_last``
     - with ``bld_eg_last``: this packet ends its job

Configuration: ``cfg_mac_sa``, ``cfg_ul_da``, ``cfg_ul_vlan_en``,
``cfg_ul_vlan_tci``, ``cfg_ethertype``, ``cfg_ul_mtu``, ``cfg_eaxc_ul``,
``cfg_stream_ul_nprb``.

The builder is a pipeline of four stages, so that the next packet is
planned and its blocks are read while the current one is still leaving:

- intake (``cqf_ulp_bld``) takes the request, allocates a progress slot on
  a first packet, seals the context and stores its descriptors;
- the planner (``cqf_ulp_bld_plan``) decides the packet's sections and
  writes one record per section into a 128-entry ring
  (``cqf_ulp_bld_ring``), then a packet record with the payload size;
- the reader (``cqf_ulp_bld_read``) follows each section's blocks and frees
  the context after a job's last block read;
- the emitter (``cqf_ulp_bld_emit``) writes the headers, realigns the PRB
  bytes and pads the frame.

Progress slots
~~~~~~~~~~~~~~

There are ``CQF_TX_INPROG`` slots. A slot is taken by a job's first request
and held until the reader frees the context, so a first request that finds
no free slot waits at the intake. Later requests find their slot by stream.
Every slot owns 64 entries of a 256-entry descriptor RAM, indexed by
``{slot, descriptor}``, with startPrb, numPrb, udCompHdr, sectionId (read
at ``CQF_UD_SECID_LO``) and the first block. A context holds at most 64
descriptors, so a longer list is cut. The planner keeps, per slot, the
descriptor count, the current descriptor and the PRBs and bytes of it
already sent. The reader keeps, per slot, the block that holds the next byte
of a fragment cut by the end of a packet, so the next packet reads that
block again instead of walking the chain from its start.

Planning
~~~~~~~~

A packet must be planned whole before its first beat, because the eCPRI
payload size comes early in the header. The planner starts with a budget of
``UL_MTU`` minus 12 bytes and works one section at a time:

- the room is the budget less the section header (4 bytes, or 6 with
  ``UP_COMP``);
- the PRBs that fit are ``(room * R) >> 20`` with ``R = ceil(2^20 / b)``
  from a table per PRB size ``b`` (48 uncompressed, ``3w + 1`` for BFP).
  Every room below 2^14 gives the exact quotient, so no correction step is
  needed;
- the section takes the rest of the fragment when it fits and has at most
  255 PRBs, or covers the whole carrier (sent with numPrbu 0), and
  otherwise the smallest of the quotient, the rest of the fragment and 255;
- a section that leaves no room for another header and one PRB ends the
  packet.

The steps are registered (subtract, four partial products of 4-bit slices
of the room, their sum, compare, multiply), so a section takes nine cycles.
This is well below the output time of a section of more than two PRBs.
Only packets made of many one-PRB fragments are planned more slowly than
they are sent.

A section record carries the header fields, its PRB bytes, and where its
bytes start: the fragment's first block, or the slot's resume block, or
straight after the previous section when a 255-PRB limit split the
fragment. A job's last packet adds a free record behind its sections. The
ring holds more than the 65 sections one packet can have (64 fragments and
one split), so the planner can always finish a packet while the previous
one drains.

Block reads
~~~~~~~~~~~

The reader has one block read in flight, because each link arrives with its
block, and reads a block about every three cycles. It reads only when the
four-word queue toward the emitter has room, so a returned block is always
taken. The words a section needs follow from its start offset and length. A
section that goes on in the block where the previous one ended does not
read that block again.

Realignment
~~~~~~~~~~~

The emitter cuts the frame into chunks of up to 8 bytes: the headers from a
30-byte vector, each section header, then the PRB bytes. A PRB chunk never
crosses the end of a block word or of a section. The realigner shifts the
512-bit word at the head of the queue by the chunk's byte offset, and a
packer merges the chunks into beats, carrying up to 7 bytes. The last chunk
may leave a second beat, which is sent in the idle cycle before the next
packet starts.

A beat leaves nearly every cycle. A short chunk at the end of a block word
costs one cycle, a section header one and the packet header five, so a
packet of 9-bit BFP PRBs runs at more than 8/9 of a beat per cycle. The MAC
drains at most 390.625/491.52 (0.79) of a beat per radio cycle. An
eight-beat queue holds the output, and the emitter stops cutting chunks
when it holds more than four beats.

Egress (``cqf_tx``)
-------------------

Ports: ``clk_mac``, ``rst_mac_n``, ``clk_radio``, ``rst_radio_n`` (and the
raw resets for the crossing), the job port, the packet request and frame
ports of the builder, the MAC TX and timestamp ports of ``interface.rst``,
``time_now``, ``time_step_stb``, ``tx_ev_*``, and the frame, hold and
timestamp ports of owd.

The unit is built from five modules. Everything but ``cqf_tx_mac`` runs on
``clk_radio``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cqf_tx_jobq``
     - job queues, head keys, candidates, request state machine
   * - ``cqf_tx_edf``
     - the deadline tree
   * - ``cqf_tx_store``
     - frame store, frames waiting for a start, writer of the crossing
   * - ``cqf_tx_mac``
     - prefetch and output beat, timeouts, records back to the radio side
   * - ``cqf_tx_ts``
     - outstanding-frame table, converter, counter events
   * - ``cqf_tx_dly``
     - delay-frame queue and launch timing
   * - ``cqf_tx_dts``
     - delay-frame timestamps back to owd

Job queues and pick
~~~~~~~~~~~~~~~~~~~

All 64 stream codes share one ``cqf_ram_1r1w`` of 1,024 jobs, 16 per
stream at ``{stream, slot}``, with a write pointer, read pointer and count
per stream in flops. Each stream also keeps the eligible time and deadline
of its head job in registers, loaded by the push that fills an empty queue
or by a read of the RAM one cycle after a pop. A push is refused while the
queue is full and in the cycle of a pop, so the pop's read never meets a
write of the same word.

The pick is a pipeline of seven stages:

- one stage forms a candidate bit per stream, the head valid, eligible
  (``time_now[31:0]`` minus the eligible time not negative) and allowed by
  the in-progress limit (the stream's job is partly sent, or fewer than
  ``CQF_TX_INPROG`` jobs are);
- six stages of ``cqf_tx_edf`` halve the field each, comparing deadlines as
  signed 32-bit differences with the lower stream code keeping a tie.

Local time is registered on entry, so candidates are judged on the time of
the cycle before. The tree runs every cycle. Its result is used only when
it has seen every head change since the last request or pop (``settle_q``
reaches 8), and the in-progress limit is checked once more on the winner.
The chosen stream's head is then read whole from the RAM and its eligible
time is checked again. The offer on ``tx_pkt_*`` is raised in the next
cycle and stays until taken, so it is always at least two cycles past the
eligible time while local time counts. A job that fails the second check,
which only a backward step of local time can cause, sends the pick round
again. These checks only steer the pick. The frame is built long after
them, so its start into the crossing is judged again on local time of that
cycle (see below).

Delay frames do not take part in the pick. They join the stored frames at
the writer of the crossing (see Delay frames below).

One packet is requested at a time. The next pick starts after the builder's
last beat of the frame, and when that beat carries ``bld_eg_job_last`` the
stream's head is popped and its in-progress flag cleared. A request is only
made while the frame store has room for the largest frame behind what it
holds, so the builder never waits for room inside a frame.

Frame store and crossing
~~~~~~~~~~~~~~~~~~~~~~~~

Frames are stored whole before they are sent. The store is a
``cqf_ram_1r1w`` of 2,048 beats (``{last, keep, data}``), which holds the
largest frame of 1,128 beats (9,018 bytes at ``UL_MTU`` 9,000 with the VLAN
tag) with a frame of up to 920 beats ahead of it. A request is made only
while at most 920 beats are stored, no frame is arriving and fewer than 8
requested frames wait for their start.

Only beats of whole frames are read, one per cycle, through a 4-entry skid
into the frame crossing, a ``cqf_afifo`` of 16 entries of
``{tag, last, keep, data}``. A frame is given its tag, and its entry in the
outstanding table, when its first beat enters the crossing. It starts only
with a free table entry.

Each request leaves its stream, deadline and eligible time less one in an
8-entry queue beside the store. The head's eligible time is compared with
local time in a register stage, so ``elig_q`` says that local time of the
cycle before was at or past the eligible time less one. In the next cycle
the head may start if local time has counted by one since. That flag
(``time_jump_q``) is registered at the unit's boundary by comparing
``time_next`` with ``time_now + 1``, so the start, whose valid fans out to
the tag table and the crossing, sees no 32-bit compare. ``cqf_tx_dly``
takes the same flag.
``elig_q`` is cleared in the cycle after a pop, because the head changes.
So an uplink frame enters the crossing only in a cycle whose own local time
is at or past its eligible time, and a step of either sign holds the start
for at least the cycle of the step. A stored frame also waits while a
launch hold is on and while the MAC side is quiet. The compare runs while
the frame ahead streams out, so it costs no cycle between frames.

On the MAC side beats go through a 16-beat prefetch ``cqf_fifo`` to a
registered output beat. A frame starts only once 8 of its beats, or all of
it, are in the prefetch. This is enough to keep ``mac_tx_tvalid`` high to
the last beat while ``mac_tx_tready`` is high, for the following reasons:

- the store writes a started frame into the crossing at one beat per radio
  cycle and only pauses when the crossing is full;
- a radio cycle (2.035 ns) is shorter than a MAC cycle (2.56 ns), so the
  writer gains on the reader;
- the reader sees a write at most 4 MAC cycles late through the gray-code
  synchronizers, so a lead of 6 beats would do, and 8 leave a margin of 2.

The margin depends on the clock ratio. The block must not be run with
``clk_mac`` faster than ``clk_radio``.

Timestamps
~~~~~~~~~~

Tags and frames are resolved in order, so the outstanding table on the
radio side is a ring of 32 entries (stream and deadline, indexed by the low
tag bits) from the oldest unresolved tag to the next tag. The entry at the
next tag is written in every cycle in which the ring has room, so a start
drives the next tag alone and not the enables of the ring. The room flag is
a register that never waits on the count after a hit. A hit always frees an
entry and a start is taken only with room, so the flag is set by a hit,
cleared by a start into the last free entry and otherwise kept. The MAC
side sends two kinds of record back through a second ``cqf_afifo`` of 16
entries:

- a timestamp, with its tag and a known bit, set when the tag belongs to a
  frame that the MAC side has started and that no earlier record has
  covered;
- a missing-timestamp record, sent for a frame whose last beat went out
  more than ``CQF_TX_TS_TIMEOUT`` (1,024) MAC cycles ago with no timestamp
  at or after its tag. The MAC side keeps a queue of 64 such frames with the
  MAC cycle of their last beat.

The radio side takes one record a cycle into a register, because the read
mux of the crossing and the first stage of the converter do not fit in one
cycle together. A known timestamp resolves its tag
and passes over every older one, which counts ``TX_LOST`` with the number
passed over as the increment. Its time goes through a ``cqf_ns2cyc``, the
low word of the egress time minus the deadline is registered, and in the
next cycle ``UL_SENT`` is counted, with ``UL_LATE`` when that difference is
positive. Any other timestamp
counts ``TX_TS_UNKNOWN``. A missing-timestamp record of a tag still in the
table resolves it and every older one as lost. Events are grouped per record
in a 16-entry queue and sent one per cycle on ``tx_ev_*`` in the order
``TX_LOST``, ``TX_TS_UNKNOWN``, ``UL_SENT``, ``UL_LATE``. A record is taken
only while that queue has room for every record in flight, so the
converter never needs backpressure.

Delay frames
~~~~~~~~~~~~

``cqf_tx_dly`` keeps delay frames in two lanes. Answers go into a beat
queue of 32 beats (four frames) in the order owd built them. A frame
flagged ``owd_eg_launch`` goes into the launch slot, an 8-beat queue that
holds one frame and takes a first beat only when empty, with
``owd_eg_at - 1`` beside it. Between frames the writer of the crossing
takes the launch frame once it is whole and due, and otherwise the head
answer once it is whole and no hold is on, so both lanes go ahead of every
stored uplink frame. ``dly_launch`` tells which lane is offered.

owd announces each launch on ``owd_hold_valid`` and ``owd_hold_at`` about
70 cycles after the start, long before the Request is built, and drops the
announcement the cycle after the Request's first beat is taken. The
announcement is registered, so it overlaps the slot by a cycle. A launch is
pending while it is announced or its frame waits in the slot. All launch
compares are registered, which is why the times are kept less one. Each
time is also kept plus 40, so every compare is the sign, zero or low bits
of one carry-select subtraction from local time:

- ``dly_hold`` is asserted from ``at - 2,048`` to ``at + 40`` while a
  launch is pending. It stops stored frames and answers alike, so the
  egress is idle at the launch. A 9,000-byte frame takes about 1,420 cycles
  at the MAC, so a frame started just before the hold has left by the
  launch.
- The slot frame is due from the cycle whose local time is ``at``, and a
  frame that arrives with its time already past goes at once.
- A slot frame that has not entered the crossing when local time passes
  ``at + 40`` is read out and dropped, since its ``t1`` no longer matches
  the cycle it would leave. The drop pushes a lost entry into the tag queue
  of ``cqf_tx_dts``, so owd gets its report, and adds one to the
  ``TX_LOST`` count in ``cqf_tx_ts``. No answer starts in the cycle of a
  drop, because the tag queue takes one entry a cycle.
- Neither lane starts while the MAC side keeps its quiet time after a
  reset. ``cqf_tx_mac`` registers its quiet flag, and a synchronizer that
  resets to quiet brings it over, together with the closed crossing on this
  side. A launch frame whose quiet time runs past ``at + 40`` therefore
  waits in the slot and is dropped there. Had it entered the crossing, it
  would have left with a ``t1`` of a cycle long gone.

A launch time belongs to the timeline on which it was computed, so a step
of local time drops the launch frame. ``cqf_tx_dly`` sees a step in the
cycle the low word of local time stops counting by one, before any launch
compare can act on the new value, and again on ``time_step_stb`` from the
time base three cycles later, which also covers a step of a whole multiple
of 2^32 cycles. A launch frame that waits in the slot or is being offered
at either point is marked and dropped once whole, like a late one, and an
announcement standing at the step stops holding the egress until owd
withdraws it. The hold therefore ends two cycles after the report.

A delay frame carries stream code 63 (mu 3, never a real stream) in the
outstanding table, so ``cqf_tx_ts`` counts no ``UL_SENT`` or ``UL_LATE``
for it and queues no event bundle when it has nothing else to count. Its
matched timestamp is pushed with its tag to ``cqf_tx_dts``, which also
keeps the tags of the delay frames started, each with its lane. The head
tag is resolved once it has left the outstanding table, and is reported on
``tx_owd_ts_*`` with its timestamp if the pushed head matches it, and as
lost otherwise, with ``tx_owd_ts_launch`` giving the lane. A crossing close
empties the table, so every delay tag in it is reported lost. Both queues
hold 8 entries, the most delay frames owd keeps out.

``formal/cqf_tx_dly.sby`` proves on ``cqf_tx_dly`` by k-induction of depth
12, with local time free to jump anywhere and each jump reported three
cycles later, that a launch frame waiting or offered at a jump or a report
never starts, and that any other launch frame is never offered before its
cycle or more than 40 cycles after it and is offered at that cycle when it
is whole by then. It also proves that, while local time counts by one, the
hold is on exactly from 2,048 cycles before a pending launch to 40 cycles
after it, that the hold is off two cycles after a report, that no answer
starts in a hold or in the cycle of a drop, and that nothing starts while
the MAC side is quiet. The quiet flag is left free, and the on-time
property is proved only while it is low. The proof assumes a
launch time within 2^23 cycles of local time when announced, an
announcement that holds its time until the launch frame's first beat or a
report, and no new announcement in the 8 cycles after a report. Its cover
task reaches a launch at its cycle, a launch passing a waiting answer, a
hold before the frame has come, the drop of a frame after a step, and the
drop of a frame held by the quiet time.

Resets
~~~~~~

Both crossings are reset by either domain (see Clock crossings), and the
store, queues and table live in the radio reset alone.

- A radio reset alone closes the crossing under the MAC side at the second
  or third MAC edge. If a frame was started and its last beat is not yet
  in the output register by then, the next beat sent is its last, with
  ``mac_tx_tuser`` set and zero data.
- A MAC reset alone drops the output beat, so the frame in flight is cut.
  The radio side sees the crossing close, counts every tag in the table as
  ``TX_LOST`` in one event, and empties the table. A frame that the store
  was writing into the crossing is read to its end and dropped, and the job
  goes on with its next packet. Frames still in the store are sent once the
  crossing reopens.
- Tags restart from 0 after either reset. For 1,040 MAC cycles after the
  crossing reopens no frame starts and every returned timestamp is dropped,
  because the MAC may still return timestamps of frames sent before a radio
  reset, and their tags would otherwise be taken for new frames. The frames
  themselves went out before the crossing closed, so their timestamps are
  all back by then.
  Delay frames wait for the quiet time in ``cqf_tx_dly``, as described
  above, and uplink frames wait in the store, so a second MAC reset in
  that time finds no tagged frame to lose.

Checks
~~~~~~

``dv/checkers/cqf_tx_chk.sv`` holds the concurrent assertions: the egress
hold, no uplink frame inside a delay launch hold, the end of that hold two
cycles after a step report, stability of ``tx_pkt_*``, ``tx_ev_*`` and ``mac_tx_*``, no idle cycle
inside a frame toward the MAC, tags in order, one pop per job, the
in-progress limit, and the room of every internal queue. It also checks
that a launch frame's first beat is presented to the MAC within 64 cycles
of local time after its launch cycle, unless the frame ahead of it ended at
the MAC port at or after that cycle. Every uplink frame enters the crossing
at or after its eligible time, on local time of that cycle, no frame enters
while the MAC side is quiet, and every first beat reaches the MAC port from
8 to 64 cycles of ``clk_radio`` after it entered the crossing unless the
MAC held a beat in between. The room flag of the outstanding table is held
to the table's count, and a start to the flag.
``formal/cqf_tx_hold.sby`` proves the hold on ``cqf_tx_jobq`` at 8 streams
of 4 jobs by k-induction of depth 12, with local time free to jump either
way: an offer first raised after two cycles in which local time counted by
one is eligible, and every offer stays unchanged until taken. It also
proves the in-progress limit. Its cover task reaches first and
later packets and a pop within 40 cycles. Its ``start`` task carries the
hold on to the crossing. It proves on ``cqf_tx_store`` (16 beats, frames
of up to 8) by k-induction of depth 12, with local time free to jump
either way in any cycle, that an uplink frame's first beat enters the
crossing only in a cycle whose local time is at or after the eligible time
of its request, and never while the MAC side is quiet or a launch hold is
on. Its cover task (``start_reach``) reaches a start at the eligible cycle
and a start held by a backward jump. With the queue proof this covers the
path from the time base to the first beat at the crossing.

``formal/cqf_tx_room.sby`` proves on ``cqf_tx_ts`` by k-induction of depth
4 that the outstanding table never holds more than 32 frames and that its
room flag is set whenever it holds fewer and only then. Records carry any
tag and flags, the converter is left out, and a start is assumed only with
room and an open crossing. Its cover task (``room_reach``, about four
minutes) reaches a full table, a start into the last free entry and a hit
on a full table.

Delay measurement (``cqf_owd``)
-------------------------------

Ports: ``win_dl_*`` in (the delay messages, whose header record carries
the SOF time as received), the time base with ``time_step_stb``, configuration (``cfg_mac_sa``,
``cfg_ul_da``, ``cfg_ul_vlan_en``, ``cfg_ul_vlan_tci``, ``cfg_ethertype``
and the ``DM_*`` registers), the frame port to tx, the timestamp port from
tx, the register side port, ``owd_ev_*``.

Frame port (owd to tx): ``owd_eg_valid``, ``owd_eg_ready``,
``owd_eg_data[63:0]``, ``owd_eg_keep[7:0]``, ``owd_eg_last`` (the whole
frame, padded to 60 bytes), with ``owd_eg_launch`` and ``owd_eg_at[31:0]``
on the first beat: when ``launch`` is set the frame must enter the egress
crossing at the cycle whose low 32 bits of local time equal ``at``. Hold
port (owd to tx): ``owd_hold_valid`` and ``owd_hold_at[31:0]`` announce
that launch until its first beat is taken, and tx starts no other frame
from ``at - 2,048`` to the launch. Timestamp port (tx to owd):
``tx_owd_ts_valid``, ``tx_owd_ts_lost``, ``tx_owd_ts[79:0]`` and
``tx_owd_ts_launch``, one per delay frame, in the order the frames started.

.. list-table:: Register side port
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``csr_dm_start_valid``, ``csr_dm_start[8:0]``
     - one-cycle pulse per ``DM_START`` write, ``{two step, id}``
   * - ``csr_dm_req_valid``, ``csr_dm_req_clear``, ``csr_dm_req_index[9:0]``
     - one-cycle pulse per ``DM_RESULT`` access, ``{id, word}``; clear for
       a write to the count word
   * - ``owd_dm_rsp_valid``, ``owd_dm_rsp_data[31:0]``
     - one-cycle answer, within 8 cycles of the request
   * - ``owd_dm_start_room``
     - the start queue can take one more ``DM_START``

We keep owd small because delay messages are rare. It handles one job at a
time in a state machine, and no job is longer than about 45 cycles (a
delay update, most of it the shift-add loop). Between jobs it takes, in
this order: a drop count, the drop of a one-step Request that a step
overtook, a one-step Request whose launch has been scheduled, a one-step
Remote Request, the head start, a returned egress timestamp, a parsed
message. A job starts only with room for two events. A job that builds a
frame (a Response, a Request with Follow_Up, a Follow_Up, a one-step
Request) also waits for the frame builder and for fewer than 8 frames out
in tx, and other jobs go ahead of it meanwhile. Answer builds also wait
while ``cqf_owd_launch`` prepares a Request, about 150 cycles, so the
builder is free for the Request when it is ready. The job's wide
registers (the time, ingress time, compensation value and start time) load
in every idle cycle from the sources that fill them, so the choice of the
next job enables none of them, and each job reads only what its own source
wrote.

The head start yields to the waiting message when that message took its
place before the start was pushed. owd counts, when a record first shows,
the starts already queued and counts them down as they are taken, and
while the count is zero the message goes first. A Request that waits for
room does not hold starts back. A Remote Request of either kind reserves
its place in the start queue when its record first shows, which ends the
race between it and ``DM_START`` writes that come while it waits.

``win_dl_ready`` is high from the cycle after reset, because win shares one
bus from rx with the U-plane and a stalled delay message would overflow the
ingress FIFO. The parser holds one record. A message whose last beat comes
while the record is taken (or before the RAMs are cleared) is dropped, and
the drops are summed in a 16-bit count. In an idle cycle with room in the
event queue the count leaves as one ``DELAY_DROP`` event of up to 255, ahead
of any job.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cqf_owd_parse``
     - the 20 bytes of fields, the format checks, one record per message
   * - ``cqf_owd_launch``
     - launch cycle, spacing and ``t1`` of one-step Requests, the hold
       announcement
   * - ``cqf_owd_queues``
     - the start queue, the timestamp queue, the frames out of each lane
       and the event queue
   * - ``cqf_owd_div``
     - restoring divider, 64 by 32 bits, one bit per cycle
   * - ``cqf_owd_frame``
     - the 60-byte frame, loaded between frames and sent a beat at a time
       by index
   * - ``cqf_owd_res``
     - results RAM, its update and the register side port
   * - ``cqf_owd_calc``
     - order of a Response and its Request, ``t2`` and the delay
   * - ``cqf_owd_pick``
     - choice of the next job in an idle cycle, the message and start
       order, the count of messages lost while busy
   * - ``cqf_owd_seq``
     - job state machine and job registers, with ``cqf_owd_calc``
   * - ``cqf_owd``
     - per-id state and kept Responses, and the wiring of the above

Starts
~~~~~~

``DM_START`` pulses and Remote Requests share one start queue. owd tells
csr whether it has room for a fourth start, counting a pulse not yet
pushed and a Remote Request that holds a place, and csr judges a write in
its wait cycle and gives it ``pslverr`` when full. A Remote Request is
judged when its record first shows and counts ``DELAY_DROP`` when four
wait. It is pushed after its message is taken, a cycle later if a pulse
takes the queue's write that cycle. Because a write is judged two cycles
before its pulse lands, a Remote Request judged in between can make a
fifth entry, so the queue has eight places.

The head start is taken when it may go. A two-step start needs room for
its Request. A one-step start needs ``cqf_owd_launch`` idle, which it is
once local time has passed the previous launch plus 64 cycles, by when that
Request has started or been dropped in tx. Taking a start writes the id's
new generation and waiting bit, and counts ``DM_UNMATCHED`` for a kept
Response of the measurement it replaces.

Launch schedule
~~~~~~~~~~~~~~~

``cqf_owd_launch`` schedules one launch at a time. It first forms the age
of the start, the take time less the start, in two 32-bit halves. The grid
step is ``q = (start + 5,631) div 1,536`` (the first grid cycle at least
4,096 cycles after the start), raised to ``m_prev + 11`` when it falls
short, and the launch cycle is ``m * 1,536``, formed as two shifted adds.
The base and the lead of the first division are picked in one cycle and
added a word a cycle in the next two, and the 64-bit compare with
``m_prev + 11`` is registered a cycle before the grid step is raised.
A Remote Request of 9,000 bytes, whose start is its SOF, reaches owd about
1,480 cycles after it, and since it goes ahead of timestamps and starts
its own start is taken about 100 cycles later, which leaves the
announcement about 350 cycles ahead of the hold. A start older than 1,792
cycles, held up behind starts that wait for room, is scheduled from the
take as ``(take + 3,839) div 1,536``, so the hold is always announced at
least 256 cycles before it begins. A start that a backward step has put
after the take is scheduled from the take with the usual lead.

A step of local time (``time_step_stb``) forgets ``m_prev`` and the last
launch, drops the announcement and marks a launch still being prepared.
A marked launch is never built: owd counts it ``TX_LOST`` and ends its
id's wait through the lost-timestamp path. A launch already handed to tx
is dropped there. The spacing of 11 grid steps
(16,896 cycles) keeps the holds of back-to-back measurements apart, so
the egress loses at most 2,089 cycles in any 16,384 to delay measurement.
``t1`` is ``m div 320,000`` seconds and ``(m mod 320,000) * 3,125``
nanoseconds, since 320,000 grid steps make one second. The divisions go
through its own ``cqf_owd_div`` and the product through a 12-step
shift-add loop, in about 150 cycles. The start is the cycle of the write's
access phase for ``DM_START``, and the SOF cycle (``CQF_MH_ARRIVAL``) for
a Remote Request. The Request is built as soon as ``t1`` is known, well
before the hold, and waits in the slot of ``cqf_tx_dly``.

Per-id state and matching
~~~~~~~~~~~~~~~~~~~~~~~~~

- Per-id state sits in a ``cqf_ram_sp`` of 256 by 87 bits (``t1``, a known
  bit, the waiting bit, a 4-bit generation and a kept bit). The generation
  goes up with every start and is kept with the frame in its lane's
  outstanding queue, so an egress timestamp of a replaced Request is
  ignored. A lost report for the current Request clears the waiting bit.
  Every start sends one Request and waits for room among the 8 frames out
  in both lanes, so at most 8 generations of an id are out and 4 bits never
  repeat one among them.
- A Response that comes before its Request's egress timestamp is kept in a
  second ``cqf_ram_sp`` of 256 by 224 bits (ingress time, ``t2`` and
  ``tCV2``), one per id, read together with the state. When the timestamp
  comes back the kept Response is judged, and when the report is lost or a
  new start is taken it counts ``DM_UNMATCHED``.
- A Response counts only when its ingress time and its ``t2`` are both
  later than ``t1`` (seconds as a 48-bit signed difference, then
  nanoseconds, two subtractions side by side). The times are
  registered in one cycle, the low halves of the seconds and nanoseconds
  are subtracted in the next, and the high halves in the one after, so the
  job reads the state RAM, registers, subtracts twice and then judges. A Response to a replaced
  Request that comes in before the new Request has left, or that the peer
  stamped before it left, therefore never records a delay against the new
  ``t1``. One that the peer stamped after it cannot be told from the new
  Request's own Response by the message alone.
- A Response that arrives while another is kept for its id replaces it,
  and the replaced one counts ``DM_UNMATCHED``. On a path that keeps
  order, a late Response to a replaced Request always comes before the
  new Request's own, so the one kept last is the one that can count.
- Results sit in a third ``cqf_ram_sp`` of 256 by 128 bits (last, minimum,
  maximum, count). The side port uses it in any cycle where the state
  machine does not, which is all but two cycles of a delay update.
- The state RAM and the results are cleared in 256 cycles after reset. No
  message is taken before that, and result reads answer 0.
- ``t2`` is the SOF time plus ``DM_RX_DELAY``, corrected by one second
  every second cycle until the nanoseconds are in range (at most three
  steps). The range is registered in the cycle between, because the
  Response frame is loaded as soon as it holds. The seconds are kept in
  24-bit halves, and a correction reaches the high half in that cycle.
- The delay is the seconds difference times 10^9, plus the nanoseconds
  difference, shifted up 16 bits, minus ``tCV2`` and ``DM_REQ_COMP``, of
  which the result keeps bits [47:16]. Minimum and maximum compare them as
  signed. Since no higher bit is kept, the product (a shift-add loop of 30
  cycles) and the nanoseconds are summed in 32 bits, and the low 16 bits of
  ``tCV2`` and ``DM_REQ_COMP`` only lend their borrows to the two 32-bit
  subtractions of the upper bits. The steps share one accumulator. Its
  addend is picked and registered a cycle ahead, and its low half hands
  its carry to the high half a cycle later, so every add is 16 bits wide
  from flops and the delay is whole two cycles after the last step.

Checks
~~~~~~

``dv/checkers/cqf_owd_chk.sv`` checks the handshakes, the frame length and
keep, one Response per Request within 8 cycles, and the side port bound.
It rebuilds every launch cycle in 64 bits and checks that it is the first
grid cycle at least 4,096 cycles after its start (or the take, after a
backward step), 2,304 after the take and 16,896 after the previous launch
since the last step, and that the frame and the announcement carry it. It
checks that a step withdraws the announcement, that no launch frame is
built for a start that a step overtook and every drop follows one, and
that no answer is built while a launch is prepared. It checks that no more
than five starts wait, that a start passes a waiting message only when
queued before it or when the message is a Request without room, and that
a one-step Remote Request goes ahead of starts and timestamps. It keeps a
shadow of the per-id state and checks that every delay is formed from the
``t1`` held for its id, of a Response whose ingress time and ``t2`` are
later, and that a ``t1`` is written only for the id's current generation.
Bound into tx, it checks that a launch frame enters the crossing between
its cycle and 40 cycles after, exactly at its cycle when the crossing is
free, that one waiting when local time jumps never starts, that the hold
is on exactly over its window and never longer than 2,089 cycles, and that
nothing but the launch frame starts in it.

Registers (``cqf_csr``)
-----------------------

Ports: APB4, every configuration output named above, the window sets,
event ports of every unit, interrupt pulses, ``irq``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cqf_csr``
     - APB protocol, address decode and range checks, the flush flag, the
       epoch hold, interrupts and the request path to owd
   * - ``cqf_csr_regs``
     - single-word registers, VLAN ids and the shadow window set
   * - ``cqf_csr_tables``
     - eAxC entries, stream registers and latencies, and the operands and
       judgement of their write guards
   * - ``cqf_csr_wset``
     - window set check, conversion and switch
   * - ``cqf_csr_cnt``
     - event port registers, their round-robin arbiter (the pointer kept as
       a mask of the ports from it on), the counter RAM and its
       read-modify-write pipeline

The window set check compares the armed values with every limit in each
cycle and registers the results, and the sum ``T2a_max_up + Tcp_adv_dl``
a cycle before its compare. The values land at least five cycles before
the limit state, because the stream scan takes longer than the seven
conversions, so the registered results are current there.

Converter (``cqf_ns2cyc``)
--------------------------

Ports: ``clk``, ``rst_n``, ``conv_in_valid``, ``conv_in_sec[47:0]``,
``conv_in_ns[31:0]``, ``conv_out_valid``, ``conv_out_cyc[63:0]``. One
conversion may start every cycle, and its result appears
``CQF_NS2CYC_LAT`` = 5 cycles later. Its inputs need no register in front.
