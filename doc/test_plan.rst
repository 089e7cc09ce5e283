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
test-top`` runs it. The servo model puts each ToD word on the bus exactly
128 cycles before its 1PPS.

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
   * - ``reset_between_edges``
     - each reset alone at points inside a cycle of the other clock, with
       ingress at line rate and an egress frame in flight, while every
       crossing signal and port of the other domain is sampled at both of
       its clock edges and must change only at a rising edge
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
       every counter is read at the end. From seed 5 on, about one symbol
       in sixteen also gets a U-plane message of two sections between a
       C-plane message of 32 type 0 sections and a C-plane message that
       stores the section its second section names, back to back.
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

Ordering, release corners and step edges
----------------------------------------

These tests aim at the places where two units meet on one table, where
releases come closer than the release unit's own rate, and where local time
or the frame grid moves under traffic. Each reads every counter at the end
and checks every released beat with the model, as above.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``cu_order``
     - a U-plane message whose lookups wait on an earlier C-plane ticket
       (a message of 64 sections stored in another stream, 64 type 0
       sections, 16 uplink sections behind a port ready on a quarter of
       cycles, or none), behind a message of 60 one-PRB fragments in one
       context, with a later C-plane message for the same row right behind
       it. The U-plane message binds in one section of 1 to 24 PRBs, in 8
       to 40 one-PRB sections, or in one followed by up to 39 sections that
       cover no PRB, and ends with sections that only the later message
       would match. That message adds a sectionId, moves one onto the
       U-plane symbol, stores one twice and repeats one the table holds,
       writing the one the U-plane message names first. The run begins
       with the first stored message of row 0 of stream 0 after reset,
       behind a U-plane message that only it would match (24 variants
       follow)
   * - ``rel_short_symbols``
     - 47 streams of the smallest carrier ``STREAM_DL`` takes (3 PRBs) at
       15, 30 and 60 kHz, each released as the one before it ends, behind
       a 273-PRB symbol, over one subframe, and a ``STREAM_DL`` write one
       PRB below that limit refused
   * - ``rel_missed_stall``
     - 32 beamformer stalls on a 273-PRB symbol at 60 kHz, whose second
       part falls 2 to 13 beats before its end and ends it from 3 cycles
       before to 13 after the next symbol's window closes; the symbol after
       the one missed must start in the cycle after the port frees
   * - ``rel_step_sizes``
     - forward ToD steps of 1 us, 1 ms and 1 s and a 1 us step back, with
       a stream at each numerology, data on the new timeline, every
       restart on its release cycle, and ``REL_MISSED`` and
       ``IRQ_REL_MISS`` read 65,536 cycles after the timeline is valid
       again
   * - ``rel_start_edge``
     - enabling writes placed so that one stream's candidate symbol has
       its release cycle exactly 4,096 cycles after the access phase, so
       the symbol after it is the first released, and another's 4,097
       after, so it is released with its data. Both carry on-time C- and
       U-plane data. Seed 1 enables by ``STREAM_DL`` at 30 kHz, seed 2 by
       the entry enable and a ``MU_MASK`` bit of ``EAXC_DL`` at 60 kHz
   * - ``up_short_sections``
     - MTU 9,000 frames of 1-PRB sections (4-byte headers, static
       udCompHdr) at BFP 8 to 16 and uncompressed, two symbols of every
       width back to back at line rate, with no ``OVERFLOW`` or ``ABORT``
   * - ``up_short_comp``
     - as ``up_short_sections`` with ``UP_COMP`` set, so every section
       header is 6 bytes and carries its udCompHdr, and with the frames
       taken in turn from every entry and both symbols
   * - ``up_short_pairs``
     - as ``up_short_comp`` with sections of 2 PRBs at 8-bit BFP, 4-byte
       headers on odd seeds and 6-byte headers on even ones
   * - ``up_short_cu_wait``
     - the burst of ``up_short_comp``, where each entry's symbol is stored
       by a C-plane message of its own sent right ahead of the symbol's
       first U-plane frame, so that frame's first lookup waits on the
       ticket just before it while other entries' frames run before and
       after. The U-plane sections name only the sectionId of that message
       (6-byte headers on even seeds)
   * - ``rel_stall_sweep``
     - a beamformer stall that ends at every cycle from 16 before to 16
       after the next symbol's release cycle, at 15, 30 and 60 kHz behind a
       273-PRB or 3-PRB carrier. Seeds 1 to 6 hold the carrier's last beat,
       or its last four, with a 24-PRB and a 3-PRB stream released right
       behind it, so these go on time or late. Seeds 7 to 12 hold the
       carrier's symbol through the whole window of the next one, which is
       then late or missed, and end the stall around the release of the
       symbol after it. At 15 kHz that sweep is split between seeds 7 and
       10, which end the stall up to the release cycle, and seeds 13 and
       14, which end it after. Every first beat is checked against the
       release rule and ``REL_LATE`` and ``REL_MISSED`` against the model
   * - ``rel_step_far``
     - a 2 s forward ToD step with two 60 kHz streams and one each at 30
       and 15 kHz running. Each 60 kHz stream passes over more than 65,535
       symbols and adds exactly 65,535, and the others add 56,000 and
       28,000. ``REL_MISSED`` and ``IRQ_REL_MISS`` are read at the bound,
       and data follows on the new timeline
   * - ``rel_step_twice``
     - two ToD steps 1,000 cycles apart with the streams of
       ``rel_step_far``: 1 ms forward twice (seed 1), 1 ms forward then
       0.5 ms back (seed 2), 1 us forward then 1.5 s forward (seed 3), and
       1 ms forward then 1.5 ms back (seed 4). The test counts what each
       step passes over by the rule, and the model must reach the same
       total. The read waits for the later of the last release cycle
       counted and 65,536 cycles after the timeline is valid again after
       the second step
   * - ``flush_all_mu``
     - one ``EAXC_DL`` write that flushes the three numerologies of an
       entry, with data kept and dropped, ``DL_FLUSH.BUSY``, the flush
       interrupt and the blocks back, then the entry enabled again with
       its old rows and PRB records gone
   * - ``flush_busy_step``
     - ``DL_FLUSH.BUSY`` read right after a step back taken past the
       12,288-cycle bound, after a 1 ms step forward and after a step back
       within the bound, with the stream enabled again after each
   * - ``flush_seal_edge``
     - three 20-PRB streams at 60 kHz, each disabled with its next release
       at ``W + 513``, then enabled and disabled again at ``W + 512`` to
       ``W + 515`` as the seed turns them, every kept symbol released in full
   * - ``cp_retire``
     - three U-plane messages of 64 sections that cover no PRB, right ahead
       of a C-plane message that stores one section over ten symbols of the
       same 60 kHz stream, so its row write waits for their lookups. The
       stream is disabled at 45 offsets from that message's last byte, one
       per slot: 40 cycles before it, on it, and 100, 200 and 300 cycles
       after, then every second cycle from 360 to 438 (seed 1) or 361 to 439
       (seed 2), across the end of the burst's header walk. The message may
       count ``ONTIME`` or ``CORRUPT``, so the two are checked by their sum.
       After the enable, data for its first two symbols finds no section and
       goes out as zeros, and a new message for the same row stores the same
       sectionId and PRBs with no ``ROW_OVERLAP``
   * - ``commit_enable``
     - enabling writes 60 to 75 cycles after a window commit, one stream
       each, and 67 to 70 cycles after a second commit that follows the
       first by 30 cycles, each refused or taken as the model says
   * - ``step_sweep``, ``epoch_sweep``
     - seven messages 18 cycles apart (alternately U-plane and C-plane, on
       entries with no enabled stream so only their verdicts count) around
       a ToD step of 1 ms (forward on odd seeds, back on even ones) or
       around the cut 256 cycles after an ``EPOCH_HI`` write that moves the
       frame grid back 10,000 cycles. Seeds 1 to 18 shift the arrivals by
       one cycle each, so together they cover every arrival from 63
       cycles before to 62 after the edge
   * - ``up_single_frames``
     - U-plane frames of one section each, back to back at line rate, two
       bursts of 768 frames over two symbols of 8 streams of 273 PRBs at
       30 kHz, taken in turn from every stream and then stream by stream.
       Odd seeds send 1-PRB sections at 8-bit BFP (60-byte frames), even
       seeds 3-PRB sections at 9-bit BFP, with static udCompHdr. No
       ``OVERFLOW``, ``ABORT`` or ``DL_DESC``, every PRB as the model says.
       Sections that carry no PRB get no rate test, because the Rate rule
       counts from the shortest section that carries one
   * - ``cp_full_rows``
     - eight C-plane messages of 32 type 1 sections each, one full row per
       entry, back to back at line rate, with the U-plane for two symbols
       of every entry right behind them, in two rounds with the sections
       in ascending and descending PRB order. Every section stored, no
       ``OVERFLOW`` and every PRB as the model says
   * - ``rel_missed_between``
     - a 273-PRB 60 kHz symbol A released at ``R`` behind a 15 kHz symbol
       X that the beamformer stops with 3 or 8 beats to go, until the port
       frees from 4 cycles before to 4 after ``R`` + 8,768. A 3-PRB 30 kHz
       symbol is released at ``R`` + 8,759 and the next 60 kHz symbol at
       ``R`` + 8,768, so A is sent late or skipped and both follow late.
       Each seed moves the stalls on by one 15 kHz symbol. Every first
       beat, ``REL_LATE`` and ``REL_MISSED`` against the model
   * - ``rel_stall_mixed``
     - a stall of about 20 us on a 273-PRB 15 kHz symbol, released 1,062
       cycles before a 273-PRB 60 kHz symbol Q and 912 before a 24-PRB
       30 kHz symbol, whose window closes after Q's and the next 60 kHz
       symbol's. The port frees around the last cycle at which Q can still
       follow the 30 kHz symbol, around the end of Q's window and 300
       cycles after it. Seeds move the stalls as in ``rel_missed_between``,
       and every first beat, ``REL_LATE`` and ``REL_MISSED`` are checked
       against the model
   * - ``dl_unrel_enable``
     - on-time data for a symbol that is not released because its stream was
       enabled 3,000 to 3,900 cycles (seeds 1 to 5) before its release cycle,
       or because of an ``EPOCH_HI`` write 3,500 cycles before it, then for the
       symbol 16 after, which must be released with its data, with no
       ``CTX_BUSY`` and every block back in ``BUF_STATUS``
   * - ``dl_unrel_step``
     - a released symbol whose data comes again on time, 12 PRBs of it new,
       after a step back of 34,000 cycles, then the symbol 16 after, with the
       checks of ``dl_unrel_enable``
   * - ``cp_enable_step``
     - a 12-PRB 60 kHz stream with ``STATIC_COMP`` 0x91 is enabled by a
       write whose access phase is ``W``, and C-plane for j, the first symbol
       whose air time is at least ``W + 16,000``, is stamped ``W - 5`` and
       presented to the MAC port just after a forward step of 600 (seed 1)
       or 12,000 (seed 2) cycles that takes effect at ``W + 30``. The
       on-time U-plane for j follows. The C-plane must count ``CORRUPT``,
       the U-plane ``UP_NOMATCH``, and j must be released as zeros with
       beamId 0
   * - ``cp_enable_step_back``
     - as ``cp_enable_step`` with a backward step of 1,000 (seed 1) or
       6,000 (seed 2) cycles
   * - ``cp_enable_no_step``
     - as ``cp_enable_step`` without a step, the first beat presented at
       ``W + 60`` and the C-plane stamped ``W - 5`` (seed 1) or ``W``
       (seed 2)
   * - ``cp_enable_after_step``
     - as ``cp_enable_step`` with the C-plane stamped ``W + 5`` (seed 1) or
       ``W + 1`` (seed 2), so it counts ``ONTIME`` and is stored, and j is
       released with its data and the section's beamId
   * - ``step_fwd_busy``
     - 16 streams at 60 kHz hold on-time data for symbol p, a forward step
       passes p's release (about 56,000 cycles on seed 1, and on seed 2 a
       pulse placed so that the step passes p's release or seal on 12
       streams), then C- and U-plane for p + 16 come back to back from 300
       cycles after the step; ``CTX_BUSY`` 0, p + 16 released with its
       data and p's blocks back, against the model
   * - ``step_fwd_rows``
     - four 30 kHz streams hold rows for three slots, a forward step passes
       the last seals of two of them (seed 1: about 396,000 cycles, seed 2:
       492 cycles with traffic around it), then C- and U-plane for the
       slots four later; no ``ROW_STALE`` or ``UP_NOMATCH`` and every
       symbol released with its data
   * - ``stale_no_reuse``
     - data admitted for a symbol that the stream does not release (enabled
       3,500 cycles before its release cycle on seed 1, released before a
       step back of about five symbols on seed 2) and no later data for its
       context; ``BUF_STATUS`` back to 0 once the latest due time of its
       credit is past the timeout, and the symbol 16 later released as
       zeros with no ``CTX_BUSY``
   * - ``step_small_traffic``
     - four 51-PRB streams at 9-bit BFP with U-plane back to back across a
       forward step of 492 (seed 1) or 983 (seed 2) cycles that passes a
       symbol's seal; every on-time PRB released once, no ``CTX_BUSY`` or
       ``ROW_STALE``, and ``REL_MISSED`` as the model counts
   * - ``held_two_streams_later``
     - two 60 kHz streams with latencies 200 cycles apart hold data for
       symbols p to p + 2 at a step back of about 200,000 (seed 1) or 60,000
       (seed 2) cycles that comes between both seals of p and both release
       cycles; the stream with the later release cycle is disabled during
       the walk and must never release p, its blocks come back with the
       flush credit (``BUF_STATUS`` read after a fragment judged past its due
       time and after its timeout), ``DL_FLUSH.BUSY`` and
       ``IRQ_FLUSH_DONE`` by the bound, and the other stream releases p with
       its data
   * - ``held_two_streams_earlier``
     - as ``held_two_streams_later`` with the stream of the earlier release
       cycle disabled
   * - ``held_no_data``
     - as ``held_two_streams_later`` with C-plane but no U-plane for the
       disabled stream's p to p + 2 (seed 1 disables the later stream, seed 2
       the earlier); nothing of it released and ``BUF_STATUS`` exact
   * - ``held_data_again``
     - as ``held_two_streams_later`` with PRBs 0 to 5 held for the disabled
       stream, and U-plane for p again on time on the new timeline before the
       write (seed 1 PRBs 6 to 11, seed 2 all, counting ``UP_DUP_PRB``
       once); old and new blocks come back with the flush credit
   * - ``held_again_released``
     - as ``held_data_again`` with both streams kept enabled, so p is
       released on its release cycle on the new timeline with all 12 PRBs;
       ``BUF_STATUS`` read before and after the timeout of the held credits
   * - ``held_again_desc_limit``
     - a 70-PRB carrier whose stream holds PRBs 0 to 39 of p to p + 2 as
       one-PRB fragments at the step back; PRBs 40 to 69 of p come again as
       one-PRB messages, the last 6 count ``DL_DESC`` (64 descriptors per
       context with the held ones), and p is released with PRBs 0 to 63
   * - ``held_again_abort``
     - as ``held_again_released`` seed 1 with the message for PRBs 6 to 11
       aborted (``ABORT`` 1); its blocks come back at its end and p is
       released with PRBs 0 to 5 alone
   * - ``held_again_forward``
     - PRBs 0 to 5 of p held and PRBs 6 to 11 again as in
       ``held_again_released`` seed 1, then a forward step before p's
       seal on the new timeline, landing past the due time of p's credit
       plus the 65,536-cycle timeout (seed 1) or 3,000 cycles past the due
       time (seed 2), and a fragment of the other stream judged after it;
       p is passed over, its old and new blocks come back and
       ``BUF_STATUS`` reads 0 at the end
   * - ``held_again_second_step``
     - both streams have C-plane alone for p to p + 2 at the step back,
       the whole carrier of p comes again, a second step back from the same
       local time parks p again and its stream is disabled in the second
       walk; p's blocks come back with the flush credit, read at the other
       stream's p + 4 (seed 1 steps 200,000 then 107,001 cycles, seed 2
       60,000 then 37,001)
   * - ``held_again_late_free``
     - symbol q holds PRBs 0 to 5 and is released with the beamformer
       stalled from one cycle after its release cycle to 6,500 cycles after
       it; a step back of 23,000 (seed 1) or 41,000 (seed 2) cycles comes
       2,000 cycles after that release cycle, and U-plane for q comes again
       while its last beats are held (seed 1 PRBs 6 to 11, seed 2 all,
       counting ``UP_DUP_PRB`` once); q is not released again and
       ``BUF_STATUS`` is read after the fragment, before its credit is due
       and after the timeout
   * - ``held_again_second_flush``
     - as ``held_again_second_step`` with PRBs 6 to 11 of p again and a
       second step back of 150,001 (seed 1) or 100,001 (seed 2) cycles;
       fragments of the running stream in the walk are judged 1,600 cycles
       before and 12 cycles after the flush credit's due time, so the
       ``BUF_STATUS`` reads after them tell that time from p's release cycle
       plus 8,192, and the credits of those walk symbols wait behind the
       credit of p's seal, which keeps one descriptor
   * - ``held_again_far_back``
     - after a forward step of 2.5 s, p holds PRBs 0 to 5 at a first step
       back and PRBs 6 to 11 come again; a second step back of 2^29 cycles
       and more from the same local time, with both streams enabled, drops
       it all with a credit due at the local time loaded plus 16,383, and
       ``BUF_STATUS`` is read after walk fragments judged 1,600 cycles before
       and 12 cycles after that due time and after the timeout
   * - ``held_again_late_due``
     - as ``held_again_late_free`` with fragments of the other stream judged
       3,200 cycles before and 12 cycles after q's release cycle plus 8,192;
       the read after the first, more than 8,192 cycles after the
       beamformer took q's last beat, still shows q's new blocks
   * - ``held_epoch_walk``
     - both streams, on eAxC entries 0 and 1, hold p to p + 2 at a step back
       of a frame and more, and an ``EPOCH_HI`` write (seed 1 the same
       epoch, seed 2 a symbol and 1,000 cycles later) comes during the walk;
       new-grid fragments judged after the due time p's credit had before
       the step, between the two entries' flush credit due times and after
       both, each followed by a ``BUF_STATUS`` read, and a slot of both
       streams after that
   * - ``held_blocks_start``
     - three 60 kHz streams of 6 PRBs on entries 0 to 2, with static 9-bit
       BFP, hold j at a step back of about 54,000 (seed 1) or 63,000 (seed
       2) cycles that comes between their seals of j and their release
       cycles; stream {8,2} of 12 PRBs is enabled right after the step
       (seed 1) or 2,000 cycles before it (seed 2) and takes data up to
       four symbols past j; each of its symbols from its first by the start
       rule leaves on its release cycle with its data, j of the others too,
       and ``REL_MISSED`` and ``REL_LATE`` read 0
   * - ``held_blocks_load``
     - as ``held_blocks_start`` with j and j + 1 held and a step of about
       54,000 (seed 1) or 47,000 (seed 2) cycles, then four streams of 200
       PRBs on entries 8 to 11 enabled right after the step, with on-time
       data at 85 % of line rate through the walk and ``bf_tready`` low
       half the time; the holders are disabled during the walk by writes
       up to 1,500 cycles apart, and every release, counter, ``BUF_STATUS``
       read, ``DL_FLUSH.BUSY`` and ``IRQ_FLUSH_DONE`` is checked against the
       model
   * - ``port_seal_busy``
     - six 30 kHz streams of 3 PRBs whose releases follow each other 9
       cycles apart; the fourth (seed 2) or last (seed 1) of them is
       disabled with its next release at ``W + 514``, which leaves in full
       with data, and after it is enabled again at ``W + 515``, which is not
       released; ``DL_FLUSH.BUSY`` reads set at ``W + 2`` and clear at
       ``W + 12,289`` with ``IRQ_FLUSH_DONE`` raised
   * - ``port_tproc_edge``
     - ``T2a_min_up`` exactly at the largest latency plus ``T_proc``, and
       9,018-byte U-plane frames of a 190-PRB stream with SOF on the late
       edge, released in full on their release cycles, and one cycle after
       it, counted late and released as zeros; the five 3-PRB streams
       release in the 45 cycles before each of its releases, and seed 2
       stamps each frame with the last nanosecond of its cycle

Registers, interrupts and the flush
-----------------------------------

These tests drive the register port, the interrupts and the downlink flush
at the top level with the same models. Where a check could pass with the
model and the design agreeing on nothing, the read carries an expectation
of its own: a bit that the model must predict set, or bits that the design
must return set or clear. Every ``irq`` check also compares the level the
test planned with the model.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``reg_map``
     - the reset value of every register and counter, write and read-back
       of every read-write register with all ones, zero and two
       alternating patterns, legal and refused values of the indexed
       registers (reserved bits, stream codes with mu = 3, ``DEF_MU``
       outside ``MU_MASK``, ``NUM_PRB`` 0 and 274, ``UL_MTU`` 255, 256,
       1,499, 9,001 and 1,500 with reserved bits set refused, and 1,500 and
       9,000 taken, each read back), reads and writes of every read-only register and of unmapped
       addresses between and after them, partial strobes on read-write,
       read-only, W1C and unmapped addresses, and every register again
   * - ``reset_access``
     - an access starting 0 to 3 cycles after each reset ends
       (``clk_radio`` alone, ``clk_mac`` alone, both): reads, a write, a
       counter read, a read-only write and a partial strobe, with at most 3
       wait cycles beyond an access's own after a radio reset and none after
       a MAC reset
   * - ``irq_causes``
     - ``IRQ_WIN_SWITCH``, ``IRQ_WIN_REFUSED``, ``IRQ_ABORT``,
       ``IRQ_TIME_STEP`` and ``IRQ_REL_MISS`` (a step forward over a
       release) on one stream. Each is read set, ``irq`` is checked with
       its enable clear, set, masked and set again, and the bit is cleared
       by writing 1
   * - ``irq_exhaust``, ``irq_overflow``
     - the same for ``IRQ_EXHAUST`` on the traffic of ``exhaust``, and for
       ``IRQ_OVERFLOW`` and ``IRQ_ABORT`` after ``overflow_read``, whose
       cuts the model cannot place, so the test holds the bits to their
       cause itself
   * - ``irq_same_cycle``
     - ``IRQ_TIME_STEP`` is read set from the fourth cycle after the
       pulse, and clears whose access phase is 2, 3 and 4 cycles after it
       leave the bit set, set and clear
   * - ``dl_flush``
     - six 273-PRB streams at 30 kHz in 9-bit BFP, three sections per
       message, with one stream's data sent 90 us ahead. That stream is
       disabled under traffic 300 cycles before a release, which must go
       out in full while no later symbol does. Its messages after the write
       find no section, an on-time C-plane message counts ``CORRUPT``,
       ``BUSY`` is read set, the guarded writes are refused, ``BUF_STATUS``
       is read before the flush credit is due, after it and once every
       credit has timed out (then 0), ``IRQ_FLUSH_DONE`` is checked as
       above, and the stream is enabled again with a new latency. Seed 2
       also disables a second stream by its ``EAXC_DL`` enable while
       ``BUSY`` is set
   * - ``flush_guards``
     - every guarded stream write, each checked refused or taken as the
       test expects and read back. While a set is pending and after it
       took effect, enables of a mu 2 stream and of a stream with too long
       a latency are refused, and one the set allows is taken. A running
       stream's ``LATENCY`` and ``NUM_PRB`` are refused, also in a write
       that disables it. Under ``BUSY`` after a ``MU_MASK`` clear, a
       ``NUM_PRB`` change of a disabled stream and every enabling write
       are refused, while a rewrite, a ``STATIC_COMP`` change and further
       disabling writes are taken. A second set that allows the refused
       streams is committed, local time is stepped to just before its
       boundary, and every one of them is then enabled and released
   * - ``flush_step``
     - two flushes around a 4,000-cycle backward ToD step, each stream
       holding up to 8 symbols of data. The second write falls 1,300
       cycles of local time before the first, so its credit is due with
       the first one. A fragment of a third stream judged between the two
       due times leaves both credits in ``BUF_STATUS``, a later one returns
       them, and a message of the second stream that starts before its
       write and ends bad after it is returned with the flush credit. Every
       credit has timed out at the end (``BUF_STATUS`` 0)
   * - ``flush_mixed``
     - an entry with mu 0, 1 and 2 streams, each holding data, is flushed
       by clearing its mu 2 ``MU_MASK`` bit and later its enable, each
       write inside a burst of 12 uncompressed frames of a 273-PRB stream
       of another entry sent back to back. The entry's messages between
       the bursts include mu 2 ones, which no longer find their stream. No
       frame is cut (``OVERFLOW`` 0), every beat is checked against the
       model, and ``BUF_STATUS`` is read between the bursts and after the
       credits
   * - ``win_switch_late``
     - a switch to a set whose late edge is 1,000 cycles later and whose
       early edge is 2,000 cycles later, with local time stepped to just
       before the boundary. Three U-plane frames sent back to back from the
       cycle before the boundary are late, on time and late (seed 1), or two
       C-plane frames late and on time (seed 2), so the first is judged by
       the set in force at its SOF although it ends under the new one. The
       rest of the slot arrives on the new late edge, after the old one,
       and must be released, and the next slot tests both early edges
   * - ``seq_planes``
     - SEQ_ID of the DL and UL C-planes on two DU_ports: duplicates, gaps,
       reordering, values far behind and missing values

Counters
~~~~~~~~

The table gives, for every counter kind of each plane and every global
counter, the tests whose traffic the model counts it in, from the model's
counter lines at the end of one run of each test (``win_edges`` is left
out, because its run did not finish in the time allowed). The counters
that no test provokes are those that the specification puts out of a
test's reach.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Provoked by
   * - DL C-plane ``ONTIME``
     - ``abort``, ``buf_time``, ``carrier_273``, ``cmsg_errors`` and 32 more
   * - DL C-plane ``EARLY``
     - ``cp_window``, ``csections``, ``dl_random``, ``seq_planes``
   * - DL C-plane ``LATE``
     - ``cp_late_abort``, ``cp_window``, ``csections``, ``dl_random`` and 1 more
   * - DL C-plane ``CORRUPT``
     - ``cmsg_errors``, ``cp_late_abort``, ``csections``, ``dl_flush`` and 2 more
   * - DL C-plane ``DUPLICATE``
     - ``cmsg_errors``, ``dl_random``, ``seq_id``, ``seq_planes``
   * - DL C-plane ``MISSING``
     - ``cmsg_errors``, ``seq_planes``
   * - DL C-plane ``REORDER``
     - ``cmsg_errors``, ``seq_planes``
   * - DL C-plane ``EXTENSION``
     - ``csections``, ``dl_random``, ``sections``
   * - DL U-plane ``ONTIME``
     - ``abort``, ``buf_time``, ``carrier_273``, ``cmsg_errors`` and 33 more
   * - DL U-plane ``EARLY``
     - ``dl_random``, ``frame_wrap``, ``up_window``, ``win_switch`` and 1 more
   * - DL U-plane ``LATE``
     - ``dl_random``, ``frame_wrap``, ``reset_edges``, ``up_window`` and 2 more
   * - DL U-plane ``CORRUPT``
     - ``cmsg_errors``, ``dl_random``, ``filters``
   * - DL U-plane ``DUPLICATE``
     - ``dl_random``, ``reset_edges``, ``seq_id``
   * - DL U-plane ``MISSING``
     - ``dl_flush``, ``seq_id``
   * - DL U-plane ``REORDER``
     - ``cmsg_errors``, ``seq_id``
   * - DL U-plane ``EXTENSION``
     - none: U-plane messages carry no extensions
   * - UL C-plane ``ONTIME``
     - ``ul_backpressure``, ``ul_capture_errors``, ``ul_cp_window``, ``ul_edf`` and 10 more
   * - UL C-plane ``EARLY``
     - ``seq_planes``, ``ul_cp_window``
   * - UL C-plane ``LATE``
     - ``ul_cp_window``, ``ul_resets``
   * - UL C-plane ``CORRUPT``
     - ``cmsg_errors``, ``ul_capture_errors``
   * - UL C-plane ``DUPLICATE``
     - ``cmsg_errors``, ``seq_planes``
   * - UL C-plane ``MISSING``
     - ``cmsg_errors``, ``seq_planes``
   * - UL C-plane ``REORDER``
     - ``cmsg_errors``, ``seq_planes``
   * - UL C-plane ``EXTENSION``
     - ``ul_capture_errors``
   * - UL C-plane ``UL_SENT``
     - ``ul_backpressure``, ``ul_capture_errors``, ``ul_cp_window``, ``ul_edf`` and 10 more
   * - UL C-plane ``UL_LATE``
     - ``ul_edf``, ``ul_ta3``
   * - ``FILTER_DA``
     - ``filters``, ``resets``
   * - ``FILTER_VLAN``
     - ``filters``
   * - ``FILTER_ETYPE``
     - ``filters``
   * - ``ECPRI_HDR``
     - ``filters``
   * - ``ECPRI_TYPE``
     - ``filters``
   * - ``UNKNOWN_EAXC``
     - ``csections``, ``dl_flush``, ``filters``
   * - ``ABORT``
     - ``abort``, ``cp_late_abort``, ``dl_random``, ``irq_causes``
   * - ``OVERFLOW``
     - ``overflow``, ``overflow_read``, ``irq_overflow``, read from the design because the model does not place the cuts
   * - ``LENGTH``
     - ``csections``, ``filters``
   * - ``DELAY_DROP``
     - ``dm_busy``, ``dm_errors``, ``filters``
   * - ``DL_EXHAUST``
     - ``exhaust``, ``irq_exhaust``, ``irq_overflow``, ``overflow`` and 1 more
   * - ``DL_DESC``
     - ``cmsg_errors``
   * - ``CTX_BUSY``
     - none: the window limits rule it out
   * - ``CTX_SEALED``
     - none: an on-time message never meets it, and a message a flush meets may count it or not
   * - ``ROW_FULL``
     - ``cp_burst``, ``ul_capture_errors``
   * - ``ROW_OVERLAP``
     - ``dl_random``, ``rows``, ``ul_capture_errors``
   * - ``ROW_STALE``
     - ``ul_row_stale``
   * - ``UP_NOMATCH``
     - ``abort``, ``cp_late_abort``, ``cp_window``, ``csections`` and 6 more
   * - ``UP_RANGE``
     - ``cmsg_errors``, ``dl_random``, ``up_before_cp``
   * - ``REL_LATE``
     - ``dl_16_entries``, ``dl_random``, ``irq_overflow``, ``mixed_150`` and 2 more
   * - ``REL_MISSED``
     - ``irq_causes``, ``irq_overflow``, ``overflow``, ``overflow_read``
   * - ``TIME_STEP``
     - ``dm_late_launch``, ``irq_causes``, ``irq_same_cycle``, ``tod_step`` and 2 more
   * - ``UP_DIR``
     - ``csections``, ``filters``
   * - ``UL_SECTION``
     - ``ul_backpressure``, ``ul_capture_errors``, ``ul_cp_window``, ``ul_edf`` and 10 more
   * - ``UP_DUP_PRB``
     - ``dl_random``, ``overlap``
   * - ``SEQ_SUBSEQ``
     - ``filters``
   * - ``UL_CAP_DROP``
     - ``ul_capture_errors``, ``ul_stream_reenable``
   * - ``UL_CAP_ORDER``
     - ``ul_capture_errors``
   * - ``UL_EXHAUST``
     - ``ul_exhaust``
   * - ``TX_LOST``
     - ``dm_late_launch``, ``ul_backpressure``, ``ul_ts_stale``,
       ``ul_ts_faults``, ``ul_step_egress``
   * - ``TX_TS_UNKNOWN``
     - ``ul_backpressure``, ``ul_ts_stale``, ``ul_ts_faults``, ``ul_ts_pull``
   * - ``DM_RX``
     - ``dm_busy``, ``dm_errors``, ``dm_generation``, ``dm_initiator`` and 4 more
   * - ``DM_TX``
     - ``dm_busy``, ``dm_errors``, ``dm_generation``, ``dm_initiator`` and 5 more
   * - ``DM_UNMATCHED``
     - ``dm_errors``, ``dm_late_launch``
   * - ``UL_CMD_DROP``
     - ``ul_cmd_stall``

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
- the first beat is presented at or after the job's eligible time on the
  timeline in force in that cycle, and no first beat of any frame is
  presented from 54 cycles before a step of local time to 5 after it
  (the 120-cycle hold less the crossing's 64 cycles, with 2 cycles for
  sampling on ``clk_mac``). Both hold unless ``mac_tx_tready`` was low in the 64 cycles before
  the beat, when the first may be early by the step less 8 cycles;
- no idle cycle between the first and last beat while ``mac_tx_tready``
  is high, tags counting from 0, ``mac_tx_tuser`` only on a frame cut by
  a radio reset;
- the deadline rule, with the capture landing cycles the testbench sees.

The MAC returns each timestamp in order within 1,000 radio cycles of the
frame's last beat, so ``UL_SENT``, ``UL_LATE``, ``TX_LOST`` and
``TX_TS_UNKNOWN`` are exact counter reads. After a MAC reset the model
cannot yet tell how many frames were queued in the crossing behind the cut
one, so a ``TX_LOST`` read before the next uplink packet leaves is bounded
at once and compared exactly when that packet's SEQ_ID shows how many were
passed over. The model keeps the capture
buffer's reservations and credit queue, so every ``UL_EXHAUST`` count is
exact. The specification fixes when a fragment is judged but not when its
blocks show in ``UL_BUF_STATUS``, and reads during full-load captures lag
the model by up to two packets. We therefore let a packet still arriving,
or one that ended less than 1,024 cycles before the read, count either
way, together with the credits its judge returned. Outside those packets
the blocks in use and the peak are compared exactly.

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
   * - ``ul_step_egress``
     - ToD steps of 1, 100 and 491 cycles (seeds 1 to 6, odd seeds
       backwards) landing at every cycle from 8 before to 26 after the
       cycle in which four jobs become eligible on an idle egress, with a
       one-step launch pending. Every first beat is checked against its
       eligible time on the timeline in force when it is presented. The
       start decision is not visible at the ports, and a 1 us backward
       step was seen to hold the first packet up to 9 cycles after the
       eligible time, so the range covers 8 cycles on either side of it
   * - ``ul_step_crossing``
     - the steps of ``ul_step_egress`` landing at every cycle from 216 to
       294 cycles after the jobs become eligible. The first 1,500-byte
       packet is built after the pick and was seen at the MAC port 238 to
       240 cycles after the eligible time, so the range runs from 8 cycles
       before it enters the egress crossing to 70 after. No first beat may
       be presented before its eligible time on the timeline in force at
       that cycle, with no allowance for the crossing
   * - ``ul_cmd_stall``
     - ``ulcmd_tready`` held low for 20,000 cycles at a time under the
       ``full_load`` downlink traffic, with uplink C-plane messages in the
       gaps. Four commands of each hold find the queue full and are
       dropped with ``UL_CMD_DROP`` and ``IRQ_UL_CMD_DROP``, with no
       overflow, abort, late or missed release
   * - ``ul_idle_wrap``
     - a stream idle across a 1.5 s ToD step, and another across an epoch
       write that moves the frame count by 150 frames, keep their next
       captures
   * - ``ul_quiet_reset``
     - jobs that become eligible in the quiet time after a MAC reset on an
       idle egress, then a second MAC reset 200, 600 or 1,000 cycles
       later, with no ``TX_LOST``
   * - ``ul_quiet_launch``
     - MAC resets whose quiet time ends from 32 cycles before to 96 after a
       one-step launch cycle, in steps of 4; every Request reaches the MAC
       inside its 64 cycles or is dropped
   * - ``ul_ts_faults``
     - a MAC that drops timestamps, returns tags of no frame and repeated
       tags, swaps the order of two frames' timestamps, and returns a run
       of 300 tags of no frame counting down from the last tag, then 40
       counting up, in gaps between symbols
   * - ``ul_ts_pull``
     - six small packets, each followed as soon as its timestamp is back
       by 253 tags of no frame, each one lower than the last, and by a
       Response whose timestamp comes back within the packet's 1,024 MAC
       cycles; the Response counts ``DM_TX`` and only the stray tags count
       ``TX_TS_UNKNOWN``
   * - ``ul_window_limits``
     - both uplink window limits at 15, 30 and 60 kHz at the last value in
       ns that converts inside them and one above, and uplink enables
       through ``STREAM_UL`` and ``MU_MASK`` refused against the pending
       set and taken against the active one
   * - ``ul_prach_formats``
     - PRACH formats 0 and 1 at 1.25 kHz, 3 at 5 kHz (rows extended by 1,
       4 and 1 slots, one with a timeOffset), and A1, B4 and C2 at 15 and
       30 kHz, each on a PRACH entry of its own with its own filterIndex,
       beside PUSCH on two streams; every command, captured PRB and
       egress frame against the model and tshark
   * - ``ul_filter_index``
     - type 1 and type 3 messages with nonzero filterIndex on two streams
       over three slots, and a second message for one row bringing another
       filterIndex that captures more than 1,024 cycles later must carry;
       every egress frame decoded by tshark
   * - ``ul_cmd_disable``
     - 20 sections stored while ``ulcmd_tready`` is held, so four commands
       are dropped, then one stream disabled through ``STREAM_UL`` and
       another through its entry's enable while their 16 commands wait.
       Messages for both then store nothing (``CORRUPT`` and
       ``UNKNOWN_EAXC``), the waiting commands come out when the port is
       released, and after both are enabled again a new message over
       PRBs of the first sections is stored, because the disable ended
       their rows, and its commands follow
   * - ``ul_type3_reach``
     - type 3 sections of frameStructure numerology 0, 1 and 2 at 15, 30
       and 60 kHz whose timeOffset, cpLength and numSymbol pass the slot
       by 2, 2 and 5 slots. Two symbols of each are captured after an
       unextended row would have ended, and a type 3 and a type 1 message
       for slot n + 4 that arrive while the row is live count
       ``ROW_STALE``
   * - ``ul_prach_reach``
     - type 3 PRACH at 3.75 and 7.5 kHz and a short format at 60 kHz,
       each passing its slot so that its row is extended by one slot, and
       one 60 kHz occasion inside its slot, whose packet counts from the
       end of its slot. A type 1 message for slot 4 of
       the 60 kHz stream inside the two-slot UL C-plane window counts
       ``ROW_STALE`` while row 0 is extended, and a second one is stored
       once the row has ended
   * - ``ul_row_reopen``
     - two 30 kHz rows extended by one slot, one by a type 3 section of
       numerology 1 with a timeOffset and one by PRACH format 0. A type 1
       message for slot n + 4 over the same PRBs and symbols counts
       ``ROW_STALE`` 20,000 cycles before the extended row ends and is
       stored 20,000 cycles after, with no ``ROW_OVERLAP``. Its captures
       leave inside Ta3 counted from their air time, and a message for slot
       n + 8 that arrives after slot n + 6 starts is stored, so the reopened
       row has extension 0
   * - ``ul_enable_bits``
     - stream ``{0, 1}`` of an entry whose default stream is ``{0, 0}``
       takes a type 3 message of numerology 1 and a capture packet on each
       port, with its ``STREAM_UL`` enable, the entry's enable and the
       entry's ``MU_MASK`` bit cleared in turn and all three set before and
       after. The cleared stream enable counts ``CORRUPT`` on the stream,
       the cleared entry ``UNKNOWN_EAXC`` and the cleared ``MU_MASK`` bit
       ``CORRUPT`` on the default stream, and each of the six packets counts
       ``UL_CAP_DROP``. No command or frame is made for them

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
  is the launch cycle of its start, with the spacing from the launch
  before, its first beat is presented within 64 cycles of it, and no other
  frame starts in the 2,048 cycles before;
- an answer is presented within 2,048 cycles of the event that causes it,
  or of the end of a hold that it meets, and 1,300 cycles later when it
  was made with eight delay frames out;
- a Follow_Up carries the egress timestamp that the MAC model returned;
- every delay in ``DM_RESULT`` from that egress timestamp, with
  ``DM_RX``, ``DM_TX``, ``DM_UNMATCHED`` and ``DELAY_DROP`` exact.

The model applies Responses and Remote Requests at the end of their frame,
in time order with the egress timestamps and with the starts it takes. It
places each start in the queue of four and takes it at the earliest cycle
the rules allow, which the design may pass by up to 128 cycles. A Response
goes ahead of a start of its id that joined the queue after the Response
ended, and behind one that joined before it and could be taken by then.
Because a message takes the waiting place some cycles after its end, the
tests keep a start of an id out of the 128 cycles after a Response of the
id ends. They also keep an egress timestamp of an id 256 cycles clear of
the take span of a start of the same id, a start that finds three or four
waiting clear of a take, and a Response and a ``DM_RESULT`` read at least
1,024 cycles apart, and the model flags a scenario that does not. Inside a hold
the model counts answers made (five fit), then lets the next Request wait
for room in the message place and drops later messages. Tests keep
messages 300 cycles clear of the edges of a hold that holds four or more
answers. The MAC model returns timestamps within 1,000 cycles of a frame's
last beat, or between 1,150 and 1,250 where a test asks for Responses
ahead of their timestamps.

At a step of local time the model drops every one-step Request whose
launch cycle has not come, counts ``TX_LOST`` and ends the wait of its id.
It forgets the spacing and the hold, moves the cycles it keeps by the
step, and schedules the starts still queued from their take after the
step. Tests keep launch cycles 400 cycles and takes 300 cycles clear of a
step.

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
       hold before a launch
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
   * - ``dm_busy``
     - nine Requests and a Response inside a hold: five Requests are
       answered at the launch and one after it, and the last three and the
       Response are dropped
   * - ``dm_start_full``
     - six one-step ``DM_START`` writes in a row, the sixth refused with
       ``pslverr``, then a start accepted once the launch has freed a place
   * - ``dm_back_to_back``
     - four one-step ``DM_START`` writes and four Remote Requests in a row,
       each launched 11 grid steps after the one before, two-step starts
       queued behind them, every ``t1``, launch cycle and result
   * - ``dm_early_response``
     - Responses that arrive before the egress timestamp of their Request
       in both modes, a second Response that replaces the kept one, and a
       Response that entered before its Request left
   * - ``dm_restart``
     - a second start of a waiting id in both modes, with the Response to
       the replaced Request after the restart, and a start queued behind
       one-step starts that leaves its id's measurement to complete first
   * - ``dm_answers_wait``
     - Requests, Requests with Follow_Up, a Follow_Up and a two-step start
       answered while a launch waits 11 grid steps, and three Requests
       inside the hold answered after the launch
   * - ``dm_queue_full``
     - a start queue of four filled by writes and Remote Requests, a
       Remote Request of each kind counted ``DELAY_DROP`` and two writes
       refused, then a place freed by the launch
   * - ``dm_min_max``
     - last, minimum, maximum and count of four ids over six rounds of
       one-step and two-step measurements with random delays and
       compensation values
   * - ``dm_ul_load``
     - ``ul_full_load`` with fifteen one-step measurements back to back,
       a two-step measurement and an O-DU Request between each pair of
       launches, every uplink packet inside Ta3 and every result read
   * - ``dm_dl_load``
     - ``full_load`` with twenty Requests answered between the symbol
       bursts and a one-step measurement across them
   * - ``dm_reset_radio``
     - a radio reset while a one-step Request waits for its launch and
       while its Response is outstanding, reads in the first cycle after
       each, the late Response counted ``DM_UNMATCHED`` and a new
       measurement of the id on a new alignment
   * - ``dm_reset_mac``
     - MAC resets before a launch, over a launch (``TX_LOST``), with a
       Response outstanding and with a Response kept for a timestamp that
       the reset loses, reads in the first cycle after, then a new
       measurement
   * - ``dm_step_launch``
     - ToD steps of +6,000 and -20,000 cycles before the hold of a pending
       launch, and of -10,000 and +7,000 cycles inside it with two answers
       held: each launch dropped (``TX_LOST``), the id's Response counted
       ``DM_UNMATCHED``, the held answers sent after the step, and the next
       start launched without the spacing
   * - ``dm_step_queued``
     - a one-step start queued behind a launch that a step of +6,000 or
       -20,000 cycles drops: taken after the forward step more than 1,792
       cycles after its start and launched 2,304 cycles after the take or
       later, and after the backward step scheduled from its take
   * - ``dm_matching``
     - a Response whose ``t2`` is before ``t1`` refused while the id goes on
       waiting, a restarted id whose late Response is kept and replaced by
       the new Request's own, a Response that goes ahead of a ``DM_START``
       of its id written 200 cycles after it, and a ``DM_START`` written 5
       cycles before a Response of its id, which is then kept for the new
       Request and refused
   * - ``dm_remote_place``
     - a one-step Remote Request that takes the fourth place of the start
       queue behind three waiting writes, so the next two writes get
       ``pslverr``, and all five launches with their delays

``make test-model`` runs a self-test of the delay model on worked cases:
carry and borrow of ``t2``, the launch cycle and its 64-cycle bound, the
delay formula and the Follow_Up, a ``t2`` before ``t1``, a replaced kept
Response, and a forward and a backward step over a pending launch with a
start queued behind it.

Unit benches run for the buffer (``dv/unit/buf``) and the release unit
(``dv/unit/rel``), from a random initial state of the unit as at the top
level. Every bound checker is disabled by the reset of its domain, except
the checks that ports are closed in reset. Those start at the second clock
edge in reset, because the state is arbitrary until the first edge has
applied the reset. Formal proofs (``make formal``) cover frameId resolution,
the buffer free lists, the egress hold from the job queue to the first beat
in the crossing, the step hold from the ToD capture to the crossing, and the
one-step launch timing. The step hold proof stops at the crossing: that the
first beat reaches the MAC port within 64 cycles is checked in simulation
only.

Load and corner tests
---------------------

These tests run the full load of the requirements at the edges of the
windows, and the corner cases under that load. The load tests use 8 streams
of 273 PRBs at 9-bit BFP and 30 kHz per direction, with downlink latencies
staggered by 819 cycles so that the releases of a symbol run back to back.
Downlink frames of each symbol go out back to back at line rate, the last
one starting on the late edge of the U-plane window. There, odd seeds use
MTU 9,000 and even seeds MTU 1,500. Each test also sets counts that the
model must reach (every message on time, no drop, the exact number of
refusals or passed-over symbols), so that it fails if the traffic it is
about was lost on the way.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``dl_load_window``
     - the downlink full load over two slots with ``T2a_min_up`` 150 us
       above its smallest legal value and ``T2a_max_up`` at 14 symbols, so
       the buffer holds 150 us of data. No drop and no late release.
       ``BUF_STATUS`` is read after every symbol's burst
   * - ``dl_exhaust_late``
     - as ``dl_load_window`` with 250 us held, so the buffer runs out, and
       the beamformer ready on 65 percent of cycles. Every refusal is
       predicted, and each symbol's last beat is checked to be within
       7,680 cycles of its release cycle
   * - ``ul_load_window``
     - the uplink full load over two slots with Ta3 from 130 to 160 us,
       so the last packet of a symbol leaves about 150 us after its
       capture, every packet inside Ta3, ``UL_BUF_STATUS`` read every 4,384 cycles.
       Seed 2 runs at ``UL_MTU`` 1,500, the smallest value the register
       takes, and seed 1 at 9,000
   * - ``ul_exhaust``
     - five uncompressed uplink streams of 273 PRBs over one slot at Ta3
       from 30 to 240 us, so the credits of a symbol are held through the
       captures of the next seven and fragments are refused. Each symbol
       has two sections. Even streams split them at PRB 100 and capture
       every PRB, so the second fragment can be refused after the first is
       kept. Odd streams split at PRB 173 and capture PRBs 0 to 174, so
       the first fragment can be refused and the second kept. Symbol 0 of
       one stream comes as 66 one-PRB runs, of which the context takes 64.
       ``UL_EXHAUST`` and ``UL_BUF_STATUS`` are read after every symbol's
       captures and once every credit has timed out
   * - ``ul_credit_edge``
     - 60-PRB uncompressed captures at 60 kHz and Ta3 from 2,000 to 6,000
       cycles landing around their own credit's due time, one stream on
       both ports and three behind C-plane messages at the late window edge
   * - ``desc_pool``
     - 64 one-PRB fragments in each of 32 contexts, the 65th fragment of a
       context (``DL_DESC``), a fragment refused with the descriptor pool
       full, a fragment one cycle before a credit is due (refused) and one
       on its due cycle (admitted), each frame sent in its own 3,000 cycles
   * - ``desc_pool_line_rate``
     - ``desc_pool`` with the frames of 64 one-PRB sections back to back at
       line rate
   * - ``frame_wrap_load``
     - both full loads across frameId 255 to 0, with the ToD second
       rollover inside the burst of the first symbol of frame 0, C-plane
       for frame 0 sent in frame 255 and half the captures of the last
       symbol of frame 255 taken in frame 0
   * - ``tod_step_load``
     - 1 us steps forward and back with 4 downlink and 2 uplink streams
       running. On odd seeds each pulse comes 700 cycles before a symbol's
       releases, so all four are passed over. On even seeds it comes 400
       cycles after the second release, so that symbol is sent across the
       step and the last two are passed over. The restart point is 450
       cycles or more from any release. Frames, captures and egress
       decisions are kept 1,024 cycles clear of both timelines, which also
       keeps the backward step clear of the two-cycle eligibility
       exception. The beamformer is ready on 90 percent of cycles, so late
       releases occur
   * - ``bfp_widths``
     - uncompressed and BFP at widths 8 to 16 (``0x01`` for 16) per
       section, three widths per downlink symbol with random exponents, and
       ten per uplink packet with PRBs of every bit length, saturating
       peaks and lone negative peaks, reMask in both directions

Coverage
--------

``make coverage`` runs two checks. ``make coverage-lines`` builds the
testbench once in Verilator with line coverage, which also counts the
branches of every ``if`` and ``case``, and runs the tests of
``dv/tests/coverage.list`` on it in parallel (``JOBS`` at a time). Beside
them it builds and runs each unit bench once from a random initial state:
the buffer in its downlink and uplink builds, the release unit and the
compressor. The coverage files are merged and reported per RTL folder and
over every file of ``rtl/cqf_top.f``. The target fails when:

- lines or branches over the whole RTL are under 90 %,
- a run fails, unless its test is in ``dv/tests/known_issues.list``,
- a run leaves no result or no coverage file.

Folders under 90 % are named in the report but do not fail the target,
because the target is set for the RTL as a whole. Files that hold only
instances and continuous assignments have no points and are named too.
No line or branch is excluded. An exclusion must be made with a
``coverage_off`` pragma whose comment gives the reason.

The list was chosen from a coverage run of every top-level test of up to
about a million cycles and four longer uplink tests. Runs were taken one at
a time by the lines and branches each added per second of run time, until
the next added little, and ``ul_prach_reach`` is kept for the PRACH
numerologies and ``ROW_STALE``. The full run reached 97.4 % of lines and
96.0 % of branches, and the runs of the list 96.3 % and 94.8 % of the same
RTL, so the list leaves about one point of each to ``make test``.

``make cover-points`` reads the cover reports of every run that ``make
test-top`` left in ``build/dv``. It fails when a cover point of the model,
or of the ports, is hit by no run, or when a run of ``dv/tests/tests.list``
left no report. CI runs ``make coverage-lines`` in the group of long
checks, where it takes the place of ``make formal`` when the proofs end,
and ``make cover-points`` after the top-level tests.

Two cover points of the model mark the step rules of ``REL_MISSED``:
``STEP_COUNT_LIMIT``, a step that passes over more than 65,535 symbols of
a stream, and ``STEP_COUNT_OPEN``, a step taken while the count of an
earlier one may still be coming.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row is a
one-line fault with its old text, its new text and the test that should
catch it. ``make mutants`` applies every row to its own copy of the tree
and runs that test on seed 1. A row is killed when its test has started
and then fails, the cycle watchdog included. A build error, a test that
never started and a run past the wall-clock limit of 900 s are no kill,
and each fails the target. A row that survives must be proved equivalent
to its unit from reset (``proved.tsv``, whose proofs the target runs
again through ``formal/equiv``), be waived with its reason
(``waived.tsv``, two at most), or be listed as a known survivor
(``known_survivors.tsv``). The target prints the counts of each.

The first 22 rows were drawn unit by unit by ``draw.py`` with seed 2026,
and m23 to m30 by the command in the comment above them. The tests of
both draws were set by hand. The delay unit's share, m32 and m33, came
later by the same script.

No row has ever left the table. When code moved, its rows followed it,
and these rows changed more than their line number:

- m01, m02, m05, m14, m15 and m22 moved into the files that their code was
  split into.
- m03's text was re-spaced, m16 takes the width parameter's new name
  ``BUF_RING_W``, and m26 takes ``lk_push``, which replaced ``lk_take`` on
  the same statement. Each keeps the operator change that was drawn.
- m02, m11 and m25 were pointed at other tests (``seq_id``, ``full_load``
  and ``ul_ts_pull``). m25 had survived its first one.
- m04 was drawn on the slot advance of the time base. A change to that
  code moved the row two lines up, to the same text on the absolute slot
  advance, and it has stayed there. m31 puts the drawn fault back on the
  slot advance line.

m08 sets the section table's held-row flag at reset. The first C-plane
message to row 0 after reset then skips its RAM read and builds the same
row two cycles sooner, which no port shows. It is caught by the checker
assertion ``a_held_coherent``, which requires that, between messages, the
held copy is the last word written to its row since reset. m16 and m21,
which were waived before, are proved equivalent in the same way as m03,
m05, m09 and m33, so no row is waived.

Planned
-------

These cases are in the plan and not yet written, because the part they
test is not built or the test is still to come:

- delay measurement with egress timestamps that the MAC never returns.
