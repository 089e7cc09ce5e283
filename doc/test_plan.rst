Test plan
=========

The top-level tests drive ``cqf_top`` from a C O-DU generator through
SystemVerilog models of the MAC, servo and beamformer, and compare every
decision, counter, register read and released beat with the C reference
model, which is written from ``interface.rst`` alone. Each generated frame
is written to a pcap and decoded by tshark, whose fields must match what
the generator meant to send. Every test starts the design from a random
initial state, has a cycle watchdog, and runs with the bound checkers of
every unit. The list with its seeds is ``dv/tests/tests.list``; ``make
test-top`` runs it.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``end_to_end``
     - one stream uncompressed over several slots, every symbol's content
       and first-beat cycle
   * - ``up_window``, ``cp_window``
     - arrivals one cycle before, on and after every edge of the DL
       U-plane and DL C-plane windows
   * - ``frame_wrap``
     - frameId 255 to 0 with a ToD second rollover inside a window
   * - ``tod_step``, ``tod_step_traffic``
     - ToD steps at 1PPS, alone and 1 us forward and back under traffic,
       with ``REL_MISSED`` read exactly 1,024 cycles after the release cycle
       of the last symbol passed over
   * - ``seq_id``
     - SEQ_ID duplicates, gaps, reordering and missing values per DU_port
   * - ``filters``
     - every filter drop and its counter, with a delay message of action
       type 6 as the delay drop
   * - ``abort``
     - bad FCS and MAC abort in the middle of U-plane traffic
   * - ``resets``, ``reset_edges``
     - each domain's reset alone under traffic and at eight MAC phases of
       a frame, then a frame and an APB access right after
   * - ``sections``, ``many_sections``
     - several sections per packet in any order, a 273-PRB section split by
       MTU 1500, one message of 64 sections
   * - ``up_before_cp``
     - U-plane before its C-plane, released as zeros
   * - ``overlap``
     - overlapping and duplicated fragments in both orders
   * - ``cp_burst``
     - back-to-back minimum-size C-plane frames for one slot, then
       U-plane for every section
   * - ``cp_late_abort``
     - late, aborted and corrupt C-plane followed at once by U-plane
   * - ``jumbo_late``
     - 9,000-byte frames whose SOF is on the late edge, released in full
   * - ``streams``
     - streams of three numerologies released back to back
   * - ``carrier_273``
     - the 273-PRB 30 kHz carrier of the fronthaul modelling reference
       (section 3.2.1) in 9-bit BFP at MTU 1500 and 9000
   * - ``mixed_150``
     - the 150-PRB grid at 15, 30 and 60 kHz on one eAxC ID (section
       3.2.2 of the same reference)
   * - ``full_load``
     - 8 streams of 273 PRBs in 9-bit BFP at 30 kHz, back to back up to
       the late edge of T2a
   * - ``exhaust``, ``overflow``
     - buffer exhaustion with every drop predicted, and the ingress cut
       when the beamformer is held off far past the stated bound
   * - ``overflow_read``
     - as ``overflow``, with ``OVERFLOW`` and ``ABORT`` read 1,024 cycles
       after the first cut while the beamformer is still held off. The cut
       is taken as the cycle before ``irq`` rises, with only
       ``IRQ_OVERFLOW`` enabled.
   * - ``buf_time``
     - buffer occupancy and local time across a low-word wrap
   * - ``rows``, ``csections``, ``cmsg_errors``
     - section table checks, section and whole-message errors, the length
       check order, the descriptor limit
   * - ``win_switch``
     - a window commit taking effect at a frame boundary with messages on
       both sides of it
   * - ``registers``
     - reset values, read and write, every ``pslverr`` case (the unmapped
       probe past ``DM_RESULT`` is at 0x5000), window commits accepted and
       refused
   * - ``dl_random``
     - constrained-random downlink on fixed seeds. Entries (1 to 16),
       numerology masks, carriers, back-to-back latencies and windows within
       the limits are drawn from the seed. Messages carry several sections
       with splits, overlaps, repeated sectionIds, ``numPrbu`` 0 and
       out-of-range sections, and arrive across each window and up to 3,000
       cycles outside it, a tenth of them on an edge or one cycle off. Bad
       FCS, MAC aborts and duplicated, skipped or swapped SEQ_IDs are mixed
       in, and the beamformer is ready on 70 to 100 percent of cycles in
       random phases. Random counter, ``IRQ_STATUS`` and ``BUF_STATUS``
       reads are placed where no event falls inside the read bound, and
       every counter is read at the end.
   * - ``dl_16_entries``
     - all 16 downlink entries, the 150-PRB grid of 50 PRBs at 15, 30 and
       60 kHz on entry 5 and one 30 kHz stream on each other entry (18
       streams), every symbol's content with the beamformer at 90 percent
   * - ``win_edges``
     - one message a symbol from 3 cycles before to 3 cycles after every
       edge of the DL U-plane, DL C-plane (with ``Tcp_adv_dl``) and UL
       C-plane windows at 15, 30 and 60 kHz, stamped alternately with the
       first and the last nanosecond of its cycle. It runs under a
       non-default set and again in the first frame after a switch to
       another set. The verdict counters are read after each message, and
       a DL symbol carries data exactly when both its planes were on time.
       UL C-plane messages are checked by their ``ONTIME``, ``EARLY`` and
       ``LATE`` counters only.

Uplink tests
------------

The uplink tests add an FFT and a PRACH source, a section command monitor
and a MAC TX model with random backpressure. The sources send one packet
per (stream, symbol) with scripted PRBs and random gaps. Every section
command is compared with the model in order. Every emitted frame is
matched to the model's next packet of its stream by ecpriPcid and its
symbol fields, compared byte for byte, and decoded by tshark from a
second pcap. We also check on every frame:

- the frames of one entry carry consecutive SEQ_IDs in emission order;
- the egress timestamp is not before the job's air time plus Ta3_min;
- no idle cycle between the first and last beat while ``mac_tx_tready``
  is high, tags counting from 0, ``mac_tx_tuser`` only on a frame cut by
  a radio reset;
- the deadline rule, with the capture landing cycles the testbench sees.

The MAC returns each timestamp in order within 1,000 radio cycles of the
frame's last beat, so ``UL_SENT``, ``UL_LATE``, ``TX_LOST`` and
``TX_TS_UNKNOWN`` are exact counter reads. ``UL_BUF_STATUS`` is printed and
only checked for consistency, because the model does not yet keep the
capture buffer's reservations.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``ul_end_to_end``
     - one 273-PRB stream with type 1 sections, uncompressed and 9-bit
       BFP with ``UP_COMP``, reMask, two runs of PRBs in one section
   * - ``ul_streams``
     - five streams at 15, 30 and 60 kHz, a second numerology of one entry
       selected by type 3 frameStructure, static 9-bit compression
   * - ``ul_prach``
     - type 3 PRACH with frameStructure, cpLength, timeOffset and
       freqOffset in the command, PRACH and FFT ports waiting together
   * - ``ul_mtu_split``
     - ``UL_MTU`` range and the egress address registers, 273 PRBs at
       11-bit BFP at MTU 9000 and 1500, the 255-PRB rule and ``numPrbu`` 0
   * - ``ul_cp_window``
     - UL C-plane one and two cycles around both window edges with capture
       data for every symbol, type 3 PRACH and type 0
   * - ``ul_ta3``
     - the Ta3_min hold, and late packets counted with the MAC held back
   * - ``ul_edf``
     - four streams of three numerologies queued behind a held MAC, sent
       in deadline order
   * - ``ul_backpressure``
     - random ready on the MAC, the section commands and gaps on both
       sources
   * - ``ul_capture_errors``
     - disabled streams, ids out of range, PRBs out of order or past the
       carrier, a packet ending inside a PRB, repeated and older symbols,
       capture with no section, faulty uplink sections, ``ROW_OVERLAP``
       and ``ROW_FULL`` in an uplink row
   * - ``ul_resets``
     - a MAC reset and a radio reset alone with a frame in flight, frames
       lost in the crossing with their SEQ_IDs skipped and ``TX_LOST`` read
       exactly, timestamps of frames sent before the radio reset returned
       after it, no frame started in the quiet time after a reopen, a UL
       C-plane message judged late with no timeline, then traffic on a new
       alignment
   * - ``ul_full_load``
     - 8 streams of 273 PRBs at 9-bit BFP and 30 kHz for one slot with
       Ta3_max - Ta3_min = 30 us, every packet inside Ta3, the peak of
       ``UL_BUF_STATUS``
   * - ``ul_row_stale``
     - ``ROW_STALE`` in an uplink row from a message for slot n + 4 while
       row n is live, at 60 kHz with a wide UL C-plane window
   * - ``ul_stream_reenable``
     - a stream disabled and enabled again, which forgets its last
       captured symbol and its rows
   * - ``ul_ts_stale``
     - ``ul_mtu_split`` with every second timestamp returned with the tag
       of the frame before, which must count ``TX_TS_UNKNOWN`` and
       ``TX_LOST``

``make test-model`` also runs a self-test of the packet model on worked
split cases, decoded by tshark.

Delay measurement tests
-----------------------

The O-DU generator sends delay messages of every action type, and
malformed ones, with the dissector's encodings. Egress frames of message
type 5 are taken out of the uplink matching and compared byte for byte
with the delay frames the model expects, in any order, each no earlier
than the event that causes it. Both pcaps are decoded by tshark, and the
measurement id, action type, timestamp and compensation value must match.
We also check:

- a Response's ``t2`` against the SOF time that the MAC model put on
  ``mac_rx_sof_ts`` plus ``DM_RX_DELAY``;
- a one-step Request's ``t1`` names a cycle on the 1,536-cycle grid that
  is the launch cycle of its start, its first beat is presented within 64
  cycles of it, and no other frame starts in the 4,096 cycles before;
- a Follow_Up carries the egress timestamp that the MAC model returned;
- every delay in ``DM_RESULT`` from that egress timestamp, with
  ``DM_RX``, ``DM_TX``, ``DM_UNMATCHED`` and ``DELAY_DROP`` exact.

The model applies Responses and Remote Requests at the end of their frame,
in time order with the egress timestamps. A Remote Request may start its
measurement up to 1,536 cycles after its frame ends, so its launch cycle
is one of two. The tests keep a Response and the timestamp of its Request,
and a Response and a ``DM_RESULT`` read, at least 1,024 cycles apart, and
the model flags a scenario that does not.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``dm_responder``
     - Requests and Requests with Follow_Up at several SOF times, one
       with dummy bytes, ``t2`` carried into the next second and, with a
       negative ``DM_RX_DELAY``, borrowed from it, a negative
       compensation, the egress VLAN tag, Follow_Up counted and ignored
   * - ``dm_initiator``
     - one-step and two-step ``DM_START``, the O-DU answering with ``t2``
       and a compensation value, last, minimum, maximum and count of two
       ids over several measurements, a clear, a start that replaces a
       waiting measurement, an O-DU Request whose Response falls in the
       quiet time before a launch
   * - ``dm_remote``
     - Remote Request and Remote Request with Follow_Up, and a Request
       right behind a Remote Request
   * - ``dm_errors``
     - short payload, action types 6 and 255, nanoseconds of 10^9 and
       above (``DELAY_DROP``), and Responses for an id never started,
       before the Request's egress timestamp and after the match
       (``DM_UNMATCHED``)
   * - ``dm_registers``
     - reset values and every bit of the ``DM_*`` registers, ``DM_START``
       reading 0, the read-only words and clear of ``DM_RESULT``,
       ``pslverr`` on unmapped addresses around them and partial strobes

``make test-model`` runs a self-test of the delay model on worked cases:
carry and borrow of ``t2``, the launch cycle and its 64-cycle bound, the
delay formula and the Follow_Up.

Unit benches run for the buffer (``dv/unit/buf``) and the release unit
(``dv/unit/rel``), from a random initial state of the unit as at the top
level. Every bound checker is disabled by the reset of its domain, except
the checks that ports are closed in reset. Those start at the second clock
edge in reset, because the state is arbitrary until the first edge has
applied the reset. Formal proofs (``make formal``) cover frameId resolution
and the buffer free lists.

Planned
-------

These cases are in the plan and not yet written, because the part they
test is not built or the test is still to come:

- disabling a downlink stream under traffic and enabling it again;
- the capture buffer filled to refusal (``UL_EXHAUST``), with every refusal
  and ``UL_BUF_STATUS`` predicted by the model;
- delay measurement with lost egress timestamps, with resets and beside
  uplink load.
