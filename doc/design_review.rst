Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case they showed failing on
the plan, the fix now in the design, and the test or run that covers it.
A covering entry of "not built" means the part is not in the design yet and
the rule is in ``interface.rst``; "planned" means the test is in the test
plan and not yet written.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A late or aborted DL C-plane message never resolves its ticket, so
       the next U-plane message waits forever and the ingress fills.
     - high
     - Every forwarded C-plane message reaches cpl, which resolves it
       whatever its fate; U-plane messages carry the count of earlier
       tickets.
     - ``cp_late_abort``
   * - A reset of one domain leaves the other side of a crossing with stale
       pointers, or shifts every later egress timestamp match by one.
     - high
     - Both sides of each crossing are reset by either domain and reopen
       after a reset handshake; egress frames carry a tag.
     - ``resets``, ``reset_edges`` (ingress side), ``ul_resets`` (egress
       side, every later timestamp matched by tag)
   * - Mixed numerology on one eAxC ID is rejected, so two thirds of the
       150-PRB grid goes out as zeros.
     - high
     - Local streams are (eAxC entry, numerology) pairs; type 3 selects by
       frameStructure, type 1 takes the default stream, U-plane binds to
       the stream whose section matches.
     - ``mixed_150``, ``dl_16_entries`` (the same grid beside 15 other
       entries)
   * - The UL capture buffer of 4,096 blocks is exceeded at full load.
     - high
     - 320 KiB (5,120 blocks).
     - ``ul_load_window`` holds 150 us from capture to the last packet over
       two slots and reads the peak of ``UL_BUF_STATUS``, with no
       ``UL_EXHAUST``; ``dl_load_window`` reads the peak of ``BUF_STATUS``
       with 150 us of data held
   * - A window switch retires rows that an on-time U-plane message under
       the new set still needs.
     - medium
     - A row stops being live when rel seals its slot's last symbol, which
       does not depend on the window set.
     - ``win_switch``, ``win_switch_late``
   * - Admission on exhaustion depends on beamformer backpressure, which the
       model cannot see.
     - medium
     - Admission by reservation in arrival order as of the arrival time,
       credited 8,192 cycles after each release cycle.
     - buffer unit bench, ``exhaust``, ``dl_exhaust_late`` (every stream at
       the late edge, beamformer ready 65 percent, each symbol's last beat
       checked within 7,680 cycles), ``desc_pool`` (credits taken on their
       due cycle, the descriptor pool and the 64 of one context)
   * - Overlapping U-plane fragments hide stored PRBs from the walker.
     - medium
     - First arrival wins per PRB; upl stores only new PRBs, one fragment
       per run, from a per-context occupancy map.
     - ``overlap``
   * - Back-to-back C-plane inserts to one row lose the first insert.
     - medium
     - A row read with a write pending takes the pending copy or waits.
     - ``cp_burst``
   * - Back-to-back releases share one match array.
     - medium
     - The match array and descriptor staging are double-buffered.
     - ``streams``, ``full_load``
   * - All 8 UL jobs of a symbol become eligible together, so a narrow Ta3
       makes packets late at full load.
     - medium
     - The specification states the narrowest Ta3 window for full load
       (30 us).
     - ``ul_full_load``, ``ul_load_window`` (Ta3 of 130 to 160 us over two
       slots), ``frame_wrap_load`` (50 to 80 us across the frameId wrap)
   * - T_proc was computed in the wrong clock and did not close with LEAD.
     - medium
     - T_proc is 2,560 cycles and LEAD 512, from the pipeline.
     - ``jumbo_late``
   * - A one-step delay Request cannot carry its own egress time.
     - medium
     - One-step Requests launch on a scheduled cycle on the 1,536-cycle
       grid.
     - ``dm_initiator``, ``dm_remote``, ``dm_late_launch``,
       ``dm_back_to_back`` (launches spaced from DM_START and Remote
       Requests), ``dm_ul_load`` (back to back beside the full uplink
       load), ``dm_reset_radio``, ``dm_reset_mac``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An uplink MTU split yields a section of 256 to 272 PRBs, which
       numPrbu cannot encode.
     - high
     - Every emitted section carries at most 255 PRBs unless it covers the
       whole carrier and is sent with numPrbu 0.
     - ``ul_mtu_split`` (11-bit BFP at MTU 9,000 and the whole-carrier
       case)
   * - Disabling a DL stream under traffic leaves rows and contexts that
       never retire.
     - high
     - Disable flushes the stream's rows, contexts and reservations.
     - buffer bench (flush case), the bound flush checkers, ``dl_flush``
       and ``flush_mixed``
   * - 16 local streams cannot carry 16 eAxCs when any has mixed
       numerology.
     - high
     - 16 eAxC entries per direction, each with up to three numerologies,
       and every per-stream structure sized for 64 stream codes.
     - ``mixed_150``
   * - SEQ_ID state shared between DU_ports drops valid messages as
       duplicates.
     - medium
     - SEQ_ID state per plane, entry and DU_port value (up to four).
     - ``seq_id``
   * - A reset of one domain lets the other side read a stale beat before
       it sees the reset.
     - high
     - Each side of a crossing is reset asynchronously only by its own
       domain. The other domain's reset arrives through two flops on the
       side's own clock, one fewer than the pointer synchronizers have, so
       the side closes no later than a cleared pointer can reach it and
       never inside its own cycle. A side reopens only after the other side
       has been reset and released.
     - ``reset_between_edges``, ``reset_edges``

Uplink review
-------------

The uplink plan departs from the first plan in a few places (jobs go from
the capture straight to tx, four jobs at most are partly sent, uplink rows
retire on a fixed time rule, egress is filled greedily per PRB), so it was
reviewed the same way, from the requirements, the plan and the uplink
sections of ``interface.rst`` and ``design.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``ulcmd_tready`` low for the 1,024 cycles that the plan allowed holds
       up a second UL C-plane message in cpl. Tickets cover both directions,
       so DL U-plane waits behind it and the ingress overflows under load.
     - high
     - The specification now states that a stall of more than 64 cycles
       can hold up the C-plane path and overflow the ingress under load;
       no command queue was added.
     - ``ul_backpressure``
   * - A long PRACH format (0 to 3) lasts longer than an uplink row, which
       retires at the start of the slot two after its own, so its capture
       finds no section.
     - high
     - None yet. PRACH is limited to formats whose capture ends before
       that, which the known-issues list states.
     - not covered
   * - filterIndex is not carried from the C-plane, so PRACH data goes out
       with filterIndex 0.
     - high
     - None yet; listed as a known issue.
     - not covered
   * - PRACH sections share the default stream with PUSCH, so a PRACH
       section overlapping a PUSCH one in PRB is rejected, and a PRACH
       packet after the FFT packet of the same symbol is dropped as not
       after the last captured symbol.
     - medium
     - None yet; listed as a known issue. PRACH must use an entry of its
       own.
     - not covered
   * - The EDF margin and the full-load Ta3 figure fail under long MAC
       backpressure, and four frames of 9,000 bytes ahead of a job take
       more than 4,096 cycles.
     - medium
     - Both are stated only while ``mac_tx_tready`` is low between frames,
       and the margin is 8,192 cycles.
     - ``ul_edf``, ``ul_full_load``
   * - The MTU example gave 255 + 8 and 10 PRBs where the rule gives 255 +
       9 and 9 (exactly 9,000 bytes).
     - medium
     - Example corrected; the rule is "at most ``UL_MTU``".
     - ``ul_mtu_split``
   * - A second job of a stream could match the progress slot of its
       earlier job, which is held until its context is freed.
     - medium
     - Not a fault in the design: a new job of a stream closes the
       earlier slot for matching, so requests find only the open one.
     - ``ul_streams``, ``ul_backpressure``
   * - A job's Ta3 is taken from the window set active at an internal
       cycle, which the model cannot see near a window switch.
     - medium
     - The specification names the cycle (job queued) and tests keep
       capture ends 2,048 cycles clear of a switch.
     - stated; no uplink test switches windows
   * - Uplink rows could miss retirement across a ToD step if retired on
       slot strobes.
     - medium
     - Liveness is computed at each lookup and insert from the current
       absolute slot, and a background sweep clears dead rows before the
       16-bit distance can wrap, so no strobe is needed.
     - stated; no uplink test steps the time
   * - The last captured symbol wraps at 2^16 and is never cleared, so a
       stream idle for more than 2^15 symbols drops captures for a while.
     - medium
     - Forgotten while the stream is disabled. A stream left enabled and
       idle that long still drops them; listed as a known issue.
     - ``ul_capture_errors`` (disabled stream)
   * - No window-set limit keeps T2a_max_cp_ul within the uplink row life
       or Ta3_min within the 16 capture contexts and the capture buffer.
     - medium
     - None yet; the limits are not refused, listed as a known issue.
     - not covered
   * - Capture refusals cannot be predicted while a capture credit falls
       due 8,192 cycles after the seal for the job's first packet, which
       waits for the egress.
     - medium
     - The credit is queued at the packet's end, due 8,192 cycles after the
       job's deadline, and the specification gives the order of the
       checks. The bound checker asserts that the free lists stay ahead of
       the reservations.
     - uplink tests (assertion), buffer unit testbench with ``files_ul.f``,
       ``ul_exhaust``

Delay measurement review
------------------------

Delay frames skip the deadline pick and join at the egress crossing, owd
runs one measurement job at a time, and a one-step launch holds the egress
before its cycle, so the delay measurement plan was reviewed the same way,
from the requirements, the plan and the delay sections of
``interface.rst`` and ``design.rst``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One-step launches started every 1,536 cycles chain their egress
       holds, so uplink frames wait past Ta3 and the EDF margin fails.
     - high
     - One-step launches are at least 11 grid steps (16,896 cycles) apart,
       and the hold runs only from 2,048 cycles before the launch until the
       Request starts or 64 cycles after the launch.
     - ``cqf_tx_dly.sby`` (hold window), launch assertions in
       ``cqf_owd_chk.sv``, ``dm_back_to_back``, ``dm_ul_load`` (launches
       back to back beside the full uplink load, every packet inside Ta3)
   * - A launch frame waiting for its cycle fills owd's frame queue, owd
       stops taking delay messages, the rx bus stalls and the ingress
       overflows under downlink load.
     - high
     - owd never holds up the delay message path, and a launch frame waits
       in a slot of its own in tx, so answers pass it outside the hold.
       Messages are dropped and counted ``DELAY_DROP`` only while the one
       waiting place is taken.
     - ``dm_busy``
   * - A launch frame that reaches tx after its launch cycle is sent late
       with the old t1.
     - high
     - tx drops a launch frame that has not entered the crossing by its
       launch cycle + 64, reports it lost and counts ``TX_LOST``; the id
       stops waiting.
     - ``dm_late_launch``
   * - The 2-bit generation of an id wraps with 8 frames out, so a
       returned timestamp is taken for the wrong Request.
     - medium
     - The generation is 4 bits, so none is reused while one of its 8
       frames is out.
     - ``dm_generation``
   * - A Response that comes back before its Request's egress timestamp
       is counted unmatched, which a short link can do every time.
     - medium
     - The Response is kept, one per id, and judged when the timestamp
       comes back.
     - ``dm_errors``, ``c_delay_from_kept`` in ``cqf_owd_chk.sv``
   * - ``DM_START`` writes that find the 4-entry queue full are lost
       without a trace.
     - medium
     - Such a write completes with ``pslverr``.
     - ``dm_start_full``
   * - A second start of a waiting id can match the first Request's
       Response and record a short delay.
     - medium
     - A Response counts only if it came in after its Request's egress
       time. One that comes in after the new Request has left still counts,
       which the known-issues list says.
     - ``a_delay_after_t1`` and ``a_delay_current_t1`` in
       ``cqf_owd_chk.sv``

Delay measurement launch review
-------------------------------

The spaced one-step launches, the short egress hold, the second delay lane
and Responses matched in either order were reviewed again from the
specification and the design notes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Id 5 is restarted 100 us after its one-step Request left. On a 20 km
       link the old Response comes in after the new Request left, counts
       toward it and records about -9 us as the minimum.
     - high
     - A Response also needs its ``t2`` later than ``t1``, which refuses
       every late Response whose Request reached the peer before the new
       one left. The remaining case, and the rule that software restarts an
       id only after the longest round trip, are in the specification and
       the known issues.
     - ``a_delay_after_t1`` in ``cqf_owd_chk.sv``, ``dm_matching`` (a
       ``t2`` before ``t1`` refused), ``dm_remote`` and ``dm_min_max``
   * - A backward ToD step of 37 s comes 3,000 cycles before a pending
       launch. The 32-bit launch compare wraps, the Request leaves 35 s
       early with the old ``t1``, and the spacing rule holds every later
       start for 37 s. A 1 us backward step inside a hold stretches it to
       2,604 cycles.
     - high
     - A step drops a launch that has not started (``TX_LOST``, the id
       stops waiting), ends its hold and forgets ``m_prev``. tx sees the
       step in the cycle the low word jumps, before any compare acts on
       it, and again on the time base's report. A start that a step put
       in the future is scheduled from its take.
     - ``cqf_tx_dly.sby`` (``a_step_no_launch``, ``a_step_ends_hold``),
       step assertions in ``cqf_owd_chk.sv`` and ``cqf_tx_chk.sv``,
       ``dm_step_launch`` (steps both ways before and inside a hold) and
       ``dm_late_launch``. ``dm_step_queued`` takes a start that a step put
       in the future
   * - A one-step Remote Request of 9,000 bytes reaches owd 1,480 cycles
       after its start, waits behind 8 timestamps and 4 starts, and is
       announced 330 cycles into its own hold. Its Request then needs a
       frame builder that a blocked answer holds.
     - medium
     - A one-step Remote Request goes ahead of timestamps and starts, no
       answer build starts while a Request is prepared, and a start older
       than 1,792 cycles is scheduled at least 2,304 cycles after its take,
       so the hold is always announced before it begins.
     - ``a_launch_earliest``, ``a_launch_smallest``,
       ``a_no_answer_while_preparing`` and ``a_remote_first`` in
       ``cqf_owd_chk.sv``, Remote Requests in ``dm_back_to_back``,
       ``dm_queue_full`` and ``dm_remote_place``. ``dm_step_queued`` takes
       a start more than 1,792 cycles late after a forward step. No test
       holds one up behind two-step starts that wait for room
   * - A 9,018-byte uplink frame enters the crossing at L - 2,049 and the
       MAC holds ``mac_tx_tready`` low for 700 cycles. The Request is
       presented near L + 95 with ``t1`` = L and nothing is counted.
     - medium
     - No change in the design. The specification states that ``t1`` is
       the presentation time only while ``mac_tx_tready`` stays high
       through the hold, and the delay itself uses the egress timestamp.
       Dropping such a Request on the MAC side would need a budget carried
       through the crossing for a case the MAC does not cause in operation.
     - none; the rule is in the specification
   * - Id 7 is restarted, the old Response is kept, and the genuine
       Response arrives before the egress timestamp, so it is dropped as a
       second one. The kept one then fails and the id never stops waiting.
     - medium
     - A Response that arrives while one is kept replaces it, and the
       replaced one counts ``DM_UNMATCHED``. A kept Response that fails
       leaves the id waiting for a later one.
     - ``dm_matching`` (the restarted id) and ``dm_early_response``
   * - Eight Responses leave back to back and each timestamp returns 1,289
       cycles after its last beat, so a Request waits about 1,200 cycles
       for room, not the one uplink frame the specification gave.
     - medium
     - The specification bounds the wait by the uplink frame being sent
       plus 1,300 cycles.
     - ``dm_dl_load``, whose answers are made with eight frames out, under
       the answer bound of the delay model, which allows 1,300 cycles more
       for such an answer
   * - A Response of waiting id 3 sits in the waiting place while owd is
       busy, and ``DM_START`` of id 3 comes 10 cycles later and goes first.
       With three starts waiting, a write and a Remote Request a few cycles
       apart can both be taken, so five wait.
     - medium
     - A waiting message goes ahead of starts queued after it took its
       place, unless it is a Request waiting for room. A Remote Request
       reserves its place in the start queue on arrival, and the order of
       one and a write less than 3 cycles apart is stated as free.
     - ``a_start_order`` and ``a_start_limit`` in ``cqf_owd_chk.sv``,
       ``dm_matching`` (a Response and a ``DM_START`` of its id in either
       order) and ``dm_remote_place`` (a Remote Request in the fourth
       place)
   * - At ``UL_MTU`` 256 a symbol's 280 packets take 29.6 us of the 30 us
       window with a hold, so the full-load Ta3 figure fails for small
       MTUs, and the figure names no ``UL_MTU``.
     - medium
     - The specification limits the figure to ``UL_MTU`` of 1,500 bytes
       and above, and the register refuses a smaller value.
     - ``ul_full_load`` at ``UL_MTU`` 9,000, ``ul_load_window`` seed 2 at
       1,500 (a 30 us window); no one-step launch runs beside either at
       1,500

Downlink flush review
---------------------

Disabling a downlink stream under traffic touches cpl, upl, buf, rel and
csr at once, so the flush was reviewed from the same documents as the
delay measurement. The review confirmed the kept-symbol limit of
``W + 514``, the credit and ``BUSY`` bounds, and the re-enable by the start
rule.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An ``EAXC_DL`` write disables three numerologies under line-rate
       traffic. The three passes hold the buffer's command queue for 96
       cycles and upl holds every message for its 48-entry clear, so the
       64-beat ingress FIFO overflows and a frame of another stream is cut.
     - medium
     - A pass is 16 single-context operations. The command queue takes one
       only in a cycle in which it takes no other request, and only one is
       out at a time, so an open or end waits two cycles at most. upl marks
       the stream's occupancy entries stale instead of writing them, and
       holds no message.
     - buffer bench case ``flush_entry`` (open answer times with and
       without three passes, 12 cycles in both where the single-command
       passes gave 38), ``a_pass_one_out`` and ``a_pass_idle_slot`` in
       ``cqf_buf_flush_chk.sv``; at the top level ``flush_mixed`` (one and
       then two numerologies of an entry flushed by ``EAXC_DL`` inside
       back-to-back 273-PRB frames of another entry, no ``OVERFLOW``)
   * - ``STREAM_DL[s]`` is written with enable 0 and ``NUM_PRB`` 100 while
       a kept symbol of 273 PRBs waits for release, and its beat count is
       not defined.
     - medium
     - A write that changes ``NUM_PRB`` is refused while the stream is
       enabled or ``DL_FLUSH.BUSY`` is set.
     - ``flush_guards``
   * - Two disabling writes straddle a 10 us backward ToD step. The second
       flush credit falls due 2,715 cycles before the first, but only the
       queue head is taken, so it returns late and admission differs from
       the model.
     - medium
     - A flush credit is due at ``W + 16,384`` or at the previous flush
       credit's due time if that is later, and the specification states
       the rule.
     - buffer bench case ``flush_order``, ``a_due_order`` in
       ``cqf_buf_flush_chk.sv``, ``flush_step`` (a 4,000-cycle step, with
       ``BUF_STATUS`` read between the two due times)
   * - A stream is enabled again with a latency the active window set does
       not allow, or a mu 2 stream under a set sized for mu 1, and on-time
       messages meet a seal or the context ring breaks.
     - medium
     - A write that enables a stream is refused if the stream's latency or
       numerology breaks a limit of the active set (once one has taken
       effect) or of the pending set, and while a commit is being checked.
     - ``flush_guards`` (the refusal while a commit is checked is not
       tested, because its end is not fixed)
   * - While ``BUSY`` is set, clearing one ``MU_MASK`` bit of a mixed entry
       or rewriting ``STATIC_COMP`` of another entry is refused.
     - low
     - Only a write that enables a stream that is not enabled is refused.
     - ``flush_guards``
   * - A message of the stream starts before ``W`` and ends bad after it,
       and its fragment falls under both the bad-end return and the flush
       credit.
     - low
     - Its blocks come back with the flush credit however the message
       ends, and the specification says so.
     - ``a_orphan_end_keeps`` in ``cqf_buf_flush_chk.sv``, the orphan ends
       of buffer bench case ``flush``, ``flush_step``

Section command queue review
----------------------------

Section commands now wait in a queue of their own, so the radio side can
no longer hold up the C-plane path. The changed part of the specification
and the design was reviewed from ``doc/`` and the requirements alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``ulcmd_tready`` low and a message of 20 stored sections: Section
       commands drops 4, while Uplink C-plane still said every stored
       section is sent on the port.
     - medium
     - Uplink C-plane says a stored section is queued for the port and
       points to Section commands.
     - ``ul_cmd_stall`` (20 commands a hold, 4 dropped, every section
       stored)
   * - Four commands are queued behind a low ``ulcmd_tready``, their
       stream is disabled, and ``tready`` rises seconds later. Nothing said
       whether they are still presented.
     - medium
     - A queued command is presented whatever its age and whatever has
       become of its stream or row.
     - not tested (no test disables a stream behind queued commands)
   * - The rule that ``ulcmd_tready`` changes only 1,024 cycles clear of
       every message puts ``ul_backpressure`` (30 % ready, at most 8
       commands outstanding) out of the specification.
     - low
     - No command is dropped while fewer than 16 are queued, whatever
       ``tready`` does. The 1,024-cycle rule applies only to tests that can
       fill the queue.
     - ``ul_backpressure``, ``a_keep_when_room`` in
       ``cqf_ulc_cmd_chk.sv``
   * - A command queued in the cycle in which the presented one is taken,
       with 16 waiting, was not stated to be kept or dropped.
     - low
     - It still finds the taken one waiting and is dropped.
     - ``a_drop_when_full`` in ``cqf_ulc_cmd_chk.sv`` (no test arranges
       the cycle)

PRACH review
------------

PRACH sections now extend the life of their row until the occasion has
been delivered, rows carry the filterIndex of their messages, and the
specification says how PRACH and PUSCH share or separate streams. The
changed part was reviewed from ``doc/`` and the requirements alone, with
formats 0 and 2, an extension of 31 at 60 kHz, a stream shared with PUSCH
and a capture context reused 16 symbols later worked through.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A type 3 section with frameStructure numerology 1 and a timeOffset
       past its slot extends the row, so a type 1 message for slot
       ``n + 4`` is refused as stale although no PRACH occasion exists.
     - low
     - None in the design. A type 3 section's timing fields describe its
       occasion whatever its numerology, and the short formats use
       numerologies 0 to 2, so the uplink row rules state that any type 3
       section extends its row, and the model does so.
     - ``ul_type3_reach`` (numerologies 0, 1 and 2 past their slots, then
       a type 3 and a type 1 message for slot ``n + 4`` refused as stale)
   * - "A row that holds no live entries starts again at 0" relied on a
       liveness of entries that the table does not define.
     - low
     - A section stored in a row that is not live opens it for its slot,
       emptied and with extension 0. An entry is live from its insert
       until its row ends. The model follows this.
     - ``ul_row_reopen``

The PRACH job times were also found wrong by a test written from the
specification, outside the review: counted from ``k`` slots after the
air time, a long format's deadline fell before its occasion had ended, so
every such packet was late. Jobs of an extended row now count from
``k + 1`` slots after the air time, which is past the end of the occasion.
``ul_prach_formats`` covers it once the model counts the same way.

Ordering review
---------------

Making a downlink C-plane write wait for the lookups of earlier U-plane
messages changes the ordering between rx, cpl and upl, so the change was
reviewed from the specification and the requirements alone. The review
worked a U-plane message held by an earlier C-plane ticket with a later
C-plane message for the same row behind it, the loop from a C-plane write
through U-plane lookups back to a C-plane ticket, aborted, early, late and
length-failed messages of both planes, uplink and storeless C-plane
messages, and back-to-back C-plane frames at line rate. It showed no
failing case. The two rows below are rules that came to depend on a wait
the specification did not bound.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A C-plane message for stream ``s`` ends 1,024 cycles before the
       write that disables ``s``, behind a 9,000-byte U-plane message of
       another stream. If its wait for U-plane lookups pushed its insert
       past the write, it would not be stored, against the rule that such
       a message is stored as usual and then flushed.
     - low
     - The specification bounds the wait at 512 cycles outside the first
       1,024 cycles after a reset, so the 1,024-cycle rule holds as
       stated.
     - ``a_wait_bound`` in ``cqf_cpl_chk.sv`` in every test; no directed
       test of a disable behind such a message yet
   * - An on-time C-plane message at its late edge behind a 9,000-byte
       U-plane message waits past the seal of its slot, and its insert is
       dropped without a counter while the message counts ``ONTIME``.
     - low
     - The same bound is far below the ``T_proc`` margin between the late
       edge and the seal, and the specification says that an on-time
       message is never dropped by a seal while it waits.
     - ``a_wait_bound``; no directed test at the late edge yet

Line-rate and release lane review
---------------------------------

The U-plane path that takes one section every 4 cycles, the buffer's
pipelined opens with the link work of an end queued behind it, the two
output lanes of the release unit and the egress hold ahead of a ToD step
were reviewed from the requirements, ``interface.rst`` and ``design.rst``
alone. We worked MTU 9,000 frames of 1-PRB sections at 8-bit BFP, with and
without ``UP_COMP``, for several streams and symbols, frames of a single
section, a U-plane message held by a C-plane ticket between such frames,
exhaustion and the 64 descriptors of a context, an abort and a stream flush
in such traffic while the link work of the previous end was still queued,
beamformer stalls ending from 16 cycles before to 16 after the next release
with the symbol ahead missed, late or finishing, runs of 3-PRB symbols
behind 273-PRB ones, and ToD steps of both signs whose 1PPS lands around a
frame's start into the crossing, with the MAC holding its ready low and a
one-step launch pending.

Several parts hold. An MTU 9,000 frame carries 309 sections of 29 bytes
(289 of 31 bytes with ``UP_COMP``), which the path takes in about 1,250
cycles (1,170) against 1,418 on the wire. A ticket wait behind a C-plane
message of 14 sections leaves a backlog of about 45 cycles, which drains
within about 80 sections. The limit of 512 waiting fragments cannot be
reached, because a message fills one context of at most 64 descriptors.
Without a stall, a 3-PRB symbol behind a 273-PRB one finds its lane filled
in time. We found no fault in the egress hold. A frame that starts toward
the MAC at ``c + 7`` presents its first beat by ``c + 71``, well before the
step at ``c + 129``, the first uplink start after the step comes a cycle
later on the new timeline, a launch cycle inside the hold is dropped by the
step or by ``L + 40``, and a MAC that holds its ready low is outside the
stated condition. The fixes below are those the design took after the
review, and each row names the test that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - U-plane frames of one section each arrive back to back. A 1-PRB
       section at 8-bit BFP makes a 60-byte frame, 13.2 cycles on the wire
       with preamble and gap, and a 3-PRB section at 9-bit BFP a 118-byte
       tagged frame of 22.3 cycles. The mover spends about 15 cycles at every
       message boundary and the resolver takes the next message only after
       it, so the frames cost at least 19 and 26 cycles. The ingress FIFO
       overflows after about 30 frames, although the Rate rule takes frames
       back to back whatever the size of their sections.
     - medium
     - The resolver takes the next message while the mover ends the open
       one, and carries on from the live PRB maps when both are on the same
       context and symbol. The Rate rule gives the cost of a message per
       stage.
     - ``up_single_frames`` (seeds 1 and 2), which failed before the fix
   * - A section with ``numPrbu`` 0 and ``startPrbu`` at or past the end of
       the carrier is legal, counts ``UP_RANGE`` and is only its 4-byte
       header, 0.63 cycles on the wire. The parser spends two cycles on
       every header and the path 4 cycles on every section, so a 9,000-byte
       frame of 2,247 such sections takes about 9,000 cycles against 1,422,
       and the ingress FIFO overflows. The Rate rule calls the 29-byte
       section the shortest legal one.
     - low
     - Sections that carry no PRB are named as an exception in the Rate
       rule. They are counted ``UP_RANGE`` and store nothing.
     - none (the specification promises no rate for them)
   * - C-plane messages of 32 type 1 sections (294-byte frames, 49 cycles on
       the wire) arrive back to back, one full row for each of 8 eAxCs. The
       table takes one section every two cycles, 65 cycles a message, so
       about 16 cycles are lost per frame. The ingress FIFO and the win
       queue hold about 90 cycles of line rate and overflow at the sixth or
       seventh frame, and U-plane frames behind them wait as well. The
       ingress rule now names only a downstream stall as a reason for the
       FIFO to fill.
     - medium
     - The compare of the next section takes the row from a bypass of the
       reduce, so the table takes one section per cycle, with six fixed
       cycles between messages (38 cycles for a 32-section message). This
       change itself has had no review.
     - ``cp_full_rows`` (seeds 1 and 2), which failed before the fix
   * - The Rate rule gives a section ``max(4, ceil(D / 8))`` cycles, but its
       header also passes the 8-byte beat path. A 1-PRB uncompressed
       section with ``UP_COMP`` is 54 bytes and takes 6.75 cycles, not 6.
       The path is still faster than the wire, so nothing overflows, but
       the formula is not a cost that a test can expect.
     - low
     - The Rate rule gives the cost per stage, with the header bytes in the
       8-byte path.
     - ``up_short_sections``, ``up_short_comp`` (throughput only)
   * - An end of 60 one-PRB fragments on context X is taken and its 60 link
       records are queued. The notes make a later open exact only through
       the reservation totals, while the context record that an open, a
       seal and a flush pass read is written by the link work, with no
       forward or ordering given. A second message for the same symbol
       opens within a few cycles and finds a descriptor count without the
       60, so it admits more than the 64 of ``DL_DESC``. A write that
       disables the stream two cycles after the end lets the pass free X
       before the link work reaches it. The 60 fragments are then linked
       into a free context, their blocks never return to the free list and
       their reservation misses the flush credit, where the specification
       says such a fragment is admitted and then flushed. An aborted
       message behind the link work returns its reservation at once, and at
       exact exhaustion the next message's admitted fragment finds no block
       on the free list until the queue reaches the return.
     - high
     - The context record counts a fragment from its admission, so an open
       reads the 60 whether or not they are linked yet. A seal or flush
       pass waits while an end that may link into its context is still
       linking, and an end that finds its stream disabled settles its
       fragments as orphans. The end of a group of fragments in one context
       returns all its blocks and descriptors as one chain before an open
       behind it can be admitted.
     - buffer bench cases ``end_open``, ``disable_end`` (disables 2, 12 and
       40 cycles after the end) and ``abort_exhaust``, and ``a_fast_link``
       in ``cqf_buf_chk.sv``
   * - The buffer's port table still gives code 3 as 64 fragments waiting
       for an end where the text gives 512, and the text bases 512 on the
       310 sections of a 9,000-byte message, although a message fills one
       context of at most 64 descriptors. Capture credits still say that
       the engine ends a group's fragments one by one and that the next
       packet's opens find the credit queued, which the background link
       work no longer ensures.
     - low
     - The notes give one limit of 512 waiting fragments, say that a
       message of upl or of the capture writer admits at most 64 fragments
       (the limit of its context), and say when a packet's credit is
       queued.
     - none needed (notes only)
   * - Three streams: 273 PRBs at 60 kHz (A released at ``R``, A' at
       ``R + 8,768``), 3 PRBs at 30 kHz (S at ``R + 8,759``), and a third
       whose symbol X is on the port with 2 beats left when the beamformer
       stops, from before ``R`` to ``R + 8,762``. X is in lane 0, A in lane
       1, S is walked into lane 0 behind X, and A' is due in lane 1. A is
       dropped at the port, X ends at ``R + 8,763`` and S, late, runs to
       ``R + 8,772``, so A' must start at ``R + 8,773``. Lane 1 takes A'
       only once A's walk has ended, which still has about 250 segments to
       skip while A's bank stays held, so A' starts about 250 cycles late.
       A walk cut at the drop would still leave 11 cycles against the 13 of
       a lane fetch.
     - medium
     - A lane removes the beats of a dropped symbol by moving its read or
       write pointer, or skips them when the oldest symbol leaves, so the
       next symbol is not held behind the drop. Every drop is judged on the
       nominal window of the specification.

       The review had proposed ending the walk of a symbol dropped at the
       port at once, freeing its bank and lane, and dropping its words in
       flight by walk tag, then either allowing the symbol after a skipped
       one to start late or adding a third lane.
     - ``rel_missed_between`` (seeds 1 and 2), which failed before the fix,
       and ``stall_span`` in the release-unit bench
   * - Windows close out of release order under mixed numerology. X is on
       the port in lane 0 and stalled, A at 15 kHz waits in lane 1, and B
       at 60 kHz, released right after A, is walked into lane 0 behind X.
       B's window closes 8,764 cycles after its release, long before A's,
       while X is still stalled (about 20 us). B must then be dropped while
       X is ahead of it in its lane, which the notes rule out because the
       symbol ahead is taken to be in the other lane. Moving lane 0's read
       pointer to B's end or to the write place would discard X's last
       beats, and no other way is given. After a drop at the port (row
       above), consecutive symbols at the port also share a lane, contrary
       to the notes.
     - medium
     - A symbol whose window closes behind the oldest of its lane is
       skipped when the oldest leaves. The design notes say how a lane
       removes a dropped symbol that is not its oldest.
     - ``rel_stall_mixed`` (seeds 1 and 2), which failed before the fix
   * - The Release rule skips a symbol that cannot start within one symbol
       length of its release cycle and presents late one held by the
       previous symbol. It does not say whether symbols 0 and ``7 * 2^mu``
       count their extra 256 cycles, nor whether a start exactly one length
       after the release is kept, while the design drops from the release
       cycle plus the length minus 4. In the two cases above the symbol held
       up is two or more behind the one being sent, and the previous one
       was skipped.
     - low
     - The Release rule now gives the last cycle at which a symbol is
       presented as ``r + 35,072 / 2^mu`` for every symbol, the longer ones
       included, and says "an earlier symbol".
     - ``rel_stall_sweep`` (seeds 7 to 13), ``rel_missed_between`` and
       ``rel_stall_mixed``, which failed before the design followed it

Crossing reset and unreleased symbol review
-------------------------------------------

The crossing resets taken on each side's own clock and the quiet skip jobs
for downlink symbols that a stream does not release were reviewed from the
requirements, ``interface.rst`` and ``design.rst`` alone. The review worked
each reset asserted at any point of the other clock's cycle, pulses of one
cycle of either clock, second resets during the handshake and the quiet
time, overlapping resets in both orders, metastability resolving either
way, and, for the release unit, enables and steps close to a release,
backward steps with a job in its slot or a symbol still being read, steps
during the replay walk, and epoch writes under traffic. The closing and
reopening of the crossings, the rise of ``mac_rx_tready``, the egress quiet
time, the release budgets and the quiet skip jobs after an enable held.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A ticket wait holds the U-plane path with six whole frames behind
       the parser in the ingress FIFO, and ``rst_mac_n`` falls. The radio
       side closes and the parser aborts its own frame, but the six frames
       taken whole at the port vanish with no count.
     - medium
     - None yet. The same frames were lost when both sides cleared at
       once. Listed in the known issues.
     - not covered
   * - A frame is cut by a full ingress FIFO and ``rst_mac_n`` falls two
       MAC cycles later, so the cut's batch is lost with the count. Or a
       9,000-byte frame at the parser is cut, its batch counts ``ABORT``,
       and a MAC reset before the cut marker leaves the FIFO makes the
       parser abort it again.
     - medium
     - None yet. Listed in the known issues.
     - not covered
   * - The overflow count crossed through two flops, so a count cleared by
       a MAC reset could reach ``cqf_rx_ovf`` at the second radio edge,
       while the radio side closes only at the second or third, and queue
       a false batch.
     - low
     - The count's synchronizer has three flops, as the pointers have.
     - ``reset_between_edges``
   * - After a short pulse of one pin, ``req_q`` would rise at once if the
       other side's state synchronizer reset to the low level, and the
       other side could miss the request.
     - low
     - None needed. It resets to the high level, which ``design.rst`` now
       states.
     - ``reset_between_edges``
   * - An ``EPOCH_HI`` write under traffic moves the grid. Rows and
       contexts stored under the old symbol numbers are never sealed, so
       a later slot finds them (``ROW_OVERLAP``, ``UP_DUP_PRB``), or, with
       the epoch moved the other way, rows stay live and blocks stay held.
     - high
     - An epoch write disables and flushes every downlink stream and
       enables it again 12,336 cycles later (see the release rule review
       below).
     - ``drop_epoch``, ``drop_epoch_flight``, ``drop_epoch_entries``, which
       failed on the design before
   * - A ToD step comes after an enable and before the stream's first
       release, whose data has already arrived. The restart from the
       published symbol seals only symbols 2,048 cycles after it, so that
       symbol is neither released nor freed.
     - high
     - A stream that is enabled but not yet running keeps its floor and
       the quiet rule of its start at a step. After a forward step it seeks
       from the floor, with quiet skip jobs for the symbols whose seal the
       step passed, and after a backward step it walks from the published
       symbol as a running stream does, whatever the size of the step.
     - ``step_early_forward`` and ``step_early_back`` in the release-unit
       bench, and ``held_forward``, ``held_forward_far`` there and
       ``drop_held_forward`` at the top for steps of a subframe or more,
       each of which failed before the fix
   * - A backward step comes while a job waits in its slot 50 cycles
       before its seal. The replay walk waits behind it and steps over the
       symbols that come again, which hold on-time data, without a seal.
     - high
     - A job whose seal is at least 32 cycles ahead is withdrawn at a
       backward step and emitted again by the walk.
     - ``step_back_queued`` in the release-unit bench, which failed
       before the fix
   * - A backward step of 3,000 cycles comes 200 cycles after a release
       that the beamformer takes slowly. The walk seals the symbol again
       while its first release still reads it, and the free returns blocks
       that are still being read.
     - high
     - The block reader keeps a held bit per context from a release's seal
       to its own free, and a skip of a held context neither seals nor
       frees it. The buffer checker now asserts that every block read is
       still held by a context.
     - ``step_back_held`` in the release-unit bench, which failed before
       the fix, and ``a_read_held`` in every run
   * - A step back of 2 s and a step forward of 0.5 s at the next 1PPS
       restart the stream during its replay walk. The floor is then after
       the target, the seek ends at once, and the symbols left in the walk
       are never sealed.
     - high
     - A forward step during a walk seals the walk's symbols whose seals it
       passed, and the walk goes on from the published symbol or, past the
       place, the seek from the place.
     - ``walk_step``, ``walk_step_past`` and ``walk_forward_partial`` in
       the release-unit bench, ``drop_walk_step`` seed 2 at the top, which
       failed before the fix
   * - After a forward step of 1 s, the seek seals the 16 symbols from the
       floor, but C-plane rows reach three slots ahead, so symbol 13 of
       those slots is never sealed and three rows stay live
       (``ROW_STALE``).
     - high
     - The seek also seals symbol 13 of the three slots after the floor's
       slot.
     - ``rows_forward`` in the release-unit bench, ``drop_rows_forward``
       at the top, which failed before the fix
   * - Buffer admission says that ``CTX_BUSY`` cannot happen within the
       window limits, but after a backward step data held for symbols
       sealed before the step can meet symbols that come again.
     - low
     - The sentence now names the backward step as its exception.
     - ``drop_ctx_busy``
   * - A backward step of 2^16 symbols or more (1.17 s at 60 kHz) leaves
       open how the replay walk tells that it has reached the floor, and
       a 16-bit compare would end it early.
     - low
     - The walk ends on a 32-bit air time compare, which ``design.rst``
       states. A step back of 2^29 cycles or more drops the data held, so
       that no 16-bit symbol of a walk meets it.
     - ``walk_step`` in the release-unit bench (a walk past the place's
       16-bit number), ``far_back_drop``, ``far_back_edge``,
       ``far_back_keep``

Release rule review
-------------------

The rules for data that a stream never releases (the seals a forward step
passes over, the epoch write, far backward steps) were reviewed twice from
the requirements, ``interface.rst`` and ``design.rst`` alone, first as
proposed and then as changed after the first pass. The reviews worked
epoch writes while a stream waits for its first release, during a replay
walk, near a disable and twice in a row; steps during the seals of an
earlier step; every numerology against the largest windows; the credit
order across steps; 48 streams against the loader; and the flush, the hold
and the uplink rows at an epoch write. The 16 symbols and the three slots
after the first unreleased one held at every numerology, as did the
514-cycle rule, the hold's cycle count, the 491-cycle step limit, the
2^29-cycle threshold and the frame length that a seal cannot cut.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The first proposal sealed the previous grid's symbols at an epoch
       write with their own release cycles. Credits leave in seal order, so
       a symbol three slots ahead held every later credit for up to 1.9
       million cycles, and at full load every fragment after the write was
       refused as ``DL_EXHAUST`` for about 1 ms.
     - high
     - An epoch write disables every downlink stream as a disabling write
       does, flushes what it holds with one credit per entry, and enables
       it again 12,336 cycles later, when the start rule applies.
     - ``drop_epoch``, ``drop_epoch_flight``, ``drop_epoch_entries``
   * - Data held for the symbols of a replay walk is outside the 16 symbols
       from the first unreleased one, so an epoch write or a forward step
       during the walk left those contexts and rows held.
     - high
     - The data that a stream can hold now includes the 16 symbols from
       the walk's next symbol, and an epoch write flushes every context.
     - ``walk_step``, ``walk_step_past``, ``far_back_walk`` in the
       release-unit bench, ``drop_walk_step`` seed 2
   * - A U-plane message stamped before a forward step of more than 2,048
       cycles, whose fragments reach the buffer after the step has sealed
       and freed their context, is admitted into the free context and never
       freed. A C-plane message in the same position makes a row live again.
     - high
     - The buffer keeps the release cycle of each context's symbol and
       drops an open context once its release cycle is 2,048 cycles past,
       with a credit due 8,192 cycles after it, and the C-plane table judges
       a row live by the message's arrival against the seal of its slot's
       symbol 13.
     - ``leak_step_flight``, which failed on seed 1 before the mend. Seed 2
       sends a C-plane message that arrives 150 cycles before the step and
       ends about 1,150 cycles after it, and passed before as well.
   * - After a forward step, on-time messages meet the contexts and rows of
       symbols passed over until their seals are taken (``CTX_BUSY``,
       ``ROW_STALE``), which the ``CTX_BUSY`` sentence said cannot happen.
     - high
     - Contexts and rows are judged by the message's arrival: a context
       held for a symbol whose release cycle is not after the arrival is
       taken over, and a row whose seal is past is not live. The release
       unit emits no seal for a symbol whose seal a forward step passed.
       The exception in the sentence is gone.
     - ``step_fwd_busy`` seed 1 and ``step_fwd_rows`` seed 1, which failed
       on the design before, ``step_small_traffic``
   * - A message that arrives before the write that enables its stream and
       is parsed after it, under a window set whose early edge reaches past
       16 symbols before a switch, stores data for a symbol beyond the 16.
     - high
     - The C-plane unit stamps each stream's enable and takes a message
       that arrived before it as for a disabled stream.
     - ``leak_enable_early``, which failed before
   * - Before the first window set takes effect every window is empty, so a
       message that arrives exactly at air time is on time after its
       symbol was released and freed.
     - high
     - The buffer refuses a fragment that arrives at or after its own
       symbol's seal (``CTX_SEALED``), and the row of a message past its
       slot's seal is not live.
     - ``leak_no_window``, which failed for U-plane (seed 1) and C-plane
       (seed 2) before
   * - A frame over about 12,900 bytes that arrives at its late edge is cut
       by its seal and counted ``ONTIME``.
     - high
     - The specification now gives 9,018 bytes as the length for which a
       seal cannot cut an on-time frame.
     - not covered (specification only)
   * - With 48 streams, the seals after a forward step (19 per stream)
       took about 7,300 cycles, past the 8,192-cycle bound once descriptors
       are held, and the first releases after the restart came late or were
       missed.
     - medium
     - No seal is taken after a forward step for a symbol whose seal the
       step passed, so the first releases after the restart are not held
       up. Only the seals of a step back of 2^29 cycles or more keep the
       12,288-cycle bound (20,480 when the step ends a walk).
     - the step cases of the release-unit bench, and ``rel_step_48``, which
       failed on the late first releases before
   * - A step or a second epoch write within the seals of an earlier one
       left open which seals remain and when.
     - medium
     - The epoch write is now a flush, whose events queue, and a disabling
       or epoch write does not cancel the count of an earlier step.
     - ``drop_epoch_entries`` seed 2, ``disable_count`` in the release-unit
       bench
   * - The credits of seals that a forward step passes over depend on when
       the seals are taken, so ``BUF_STATUS`` and ``DL_EXHAUST`` cannot be
       predicted in that time.
     - medium
     - Still so for the credit of any symbol that is not released, which
       is queued when the buffer drops its data, up to 6,144 cycles after
       its release cycle. Listed in the known issues. The model checks a
       range there.
     - not covered
   * - At an epoch write it was open which symbols of the previous grid
       are released or counted.
     - medium
     - The rule of Disabling a stream decides it, and a symbol whose
       release falls while the counters are derived can be dropped and
       counted ``REL_MISSED``, so tests keep releases clear of the write.
     - ``drop_epoch``
   * - The buffer's flush queue takes one entry per fall, and an epoch write
       disabled every entry in one cycle, so only one entry was flushed and
       the others' contexts stayed held.
     - high
     - The hold disables the entries one every three cycles, as separate
       writes would.
     - ``drop_epoch_entries``, which failed on the design before, and a
       checker assertion that falls are three cycles apart
   * - After a step back of 2^29 cycles or more, the credits queued before
       the step are due about 2^29 cycles ahead, and they hold back every
       later credit, so at full load the buffer is exhausted for the size
       of the step. The same holds, for the step's size, after any backward
       step of more than about 30,000 cycles at full load.
     - high
     - None yet. Listed in the known issues.
     - not covered
   * - A step back of 2^29 cycles or more dropped the held data but left
       the rows live, so C-plane for every slot of the walk counted
       ``ROW_STALE`` for about a second and stale sections met the place's
       slots again.
     - high
     - The drop also seals symbol 13 of the slots of the dropped symbols
       and of the three slots after each, which ends their rows.
     - ``drop_far_rows``, ``far_back_drop`` in the release-unit bench,
       which failed before
   * - A symbol sealed within the 513 cycles before a backward step keeps
       its place in the release path until its release cycle on the new
       timeline, and after a step of 2^29 cycles or more it then goes out
       with its data of before the step.
     - high
     - At a step of 2^29 cycles or more, the decoder drops it uncounted,
       its context is freed with the drop, and the walk releases it again.
       A disable after a smaller backward step drops it unreleased when
       its release cycle is after ``W + 514``, and the release unit hands
       its seal's credit to the buffer, whose flush credit takes its
       blocks.
     - ``far_back_sealed`` in the release-unit bench,
       ``rel_disable_after_back`` and the ``held_`` tests, which failed on
       the design before
   * - An epoch write left the uplink rows keyed to the previous grid's
       slots, so new C-plane met ``ROW_STALE`` for about 11 ms, or captures
       were built from the previous grid's sections.
     - high
     - An epoch write ends every uplink row, and no row is live for 1,024
       cycles after it.
     - ``ul_epoch_rows``, which failed on the design before
   * - The release unit's step window opens at an epoch write too, so a
       symbol kept by the flush rule whose release falls during the
       derivation can be dropped and counted ``REL_MISSED``.
     - medium
     - The specification says so, and tests keep releases out of the
       1,024 cycles after the write.
     - not covered (specification only)
   * - Whether a stream held by an epoch write counts as enabled was
       contradictory for a second epoch write and for writes that clear or
       set an enable during the hold.
     - medium
     - The specification gives the register checks the three bits and the
       data path the hold, and says what such writes do.
     - ``drop_epoch_entries`` seed 2
   * - The hold was given in local time, which a ToD step moves.
     - medium
     - It is counted in cycles of ``clk_radio``.
     - not covered
   * - A forward step during a walk would take at once the seals of walk
       symbols whose seals were still ahead, refusing their on-time data.
     - medium
     - The design already takes only the seals the step passed, and
       ``design.rst`` now says so.
     - ``walk_forward_partial`` in the release-unit bench
   * - A stream disabled while its seek still held back a step's count
       never sent the count.
     - medium
     - The seek goes on without jobs while the stream is disabled and
       counts each symbol.
     - ``disable_count`` in the release-unit bench
   * - The step's 1PPS was not given as a local time for the drop's credit.
     - low
     - The credit is due at the local time loaded at the step plus 16,383.
     - ``far_back_drop`` in the release-unit bench

Release change review
---------------------

The RTL that implements the release rules above (the release unit's
scheduler, job queue, loader, decoder and step edges, the register unit's
epoch hold and the uplink rows after an epoch write) was read against
``interface.rst`` and ``design.rst`` by working cases through it by hand.
No simulation was run for this review. The unpacker, the block reader and
the rest of the decoder, the C- and U-plane flush handling and the tests
were not read.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A step back of 5 s (any step back whose size plus the floor's lead
       is 2^31 or more modulo 2^32) looks like a step forward to the
       scheduler's 32-bit compare. No drop starts, the job left in the slot
       pops at once as overdue, and the stream then emits one overdue
       release per visit, about 105,000 ``REL_MISSED`` in 14 ms, before it
       releases symbols 2^32 cycles ahead with wrong ids, whose seals miss
       the contexts of current data.
     - high
     - None yet. Listed in the known issues with the other steps of 2^31
       cycles or more. Starting the drop for every step in the drop class
       and withdrawing the slot jobs at such a step would mend it.
     - not covered
   * - A stream enabled just after a step back of 2^29 cycles or more is
       released on time up to about 3,800 cycles before the drop's seals,
       whose release is the loaded time plus 8,191, so a seal goes back
       behind the last seal that found data and the release checker's
       seal order assertion fails. If that stream held data, its credit
       would leave behind the drop's, about 3,200 cycles late.
     - medium
     - Every job behind the last data seal now carries that seal forward
       (``cqf_rel_fetch.v``), as a passed-over symbol's seal already did.
     - not covered by a test
   * - An epoch write that finds no downlink stream enabled starts no hold,
       which only ``design.rst`` stated.
     - low
     - ``interface.rst`` now states it.
     - not covered (specification only)
   * - ``design.rst`` gave the epoch write's stagger as one cycle and its
       hold as 12,304 cycles.
     - low
     - Corrected to three cycles and 12,336, as the RTL and
       ``interface.rst`` have them.
     - not applicable
   * - ``cqf_csr.v`` has 633 lines of logic, four new lines of the
       register unit and the scheduler run past 100 columns, and the
       formatter rewrites two new port comments.
     - low
     - None yet. Listed in the known issues.
     - not applicable

Disable after a backward step review
------------------------------------

A symbol sealed before a backward step can wait in the release unit for
its release cycle on the new timeline. When its stream is disabled, the
release unit now hands its seal's credit back to the buffer (the void
port), and the buffer moves the blocks to the flush credit. The plan of
that change was reviewed before its RTL was written, by a reviewer with
no part in it, who worked cases through the plan and the current RTL. No
simulation was run for the review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The buffer's void table of four entries held every flush pass while
       a notice waited for room. After a step back that leaves held
       symbols of nine streams, an epoch write fills the table with later
       entries' streams while the flush queue's head waits on the first
       entry's notice, so ``DL_FLUSH.BUSY`` never falls.
     - high
     - The release unit presents notices in the order of the disabling
       writes, which is the order of the flush queue, so the notices of
       the queue's head event always find room, and a notice waiting for
       room holds no pass.
     - ``void_busy`` in the release-unit bench, the void cases of the
       buffer bench (a full table among them) and its checker's assertion
       that a waiting notice never belongs to the head event, and
       ``held_epoch_walk``
   * - A credit emptied by a void stays in the seal credit queue until its
       own due time, so the queue's bound (every queued credit holds a
       reserved descriptor) no longer holds, and after a long step back a
       full queue could overwrite an unread credit.
     - high
     - A void moves the blocks and all but one descriptor. The emptied
       credit keeps one descriptor until it pops, which the specification
       states.
     - the buffer checker's queue bound, ``rel_disable_after_back``
   * - A void notice that meets the credit's read from the queue RAM into
       the head register (the fetch cycle or the cycle after it) credited
       the blocks twice, or missed the credit.
     - high
     - The void reads and clears the slot in registered steps while
       fetches wait, and treats a credit on its way to the head as in the
       head.
     - the void cases of the buffer bench (voids in the RAM, in the head
       register, at the overdue pop and beside seal pushes), and the
       checker's exactly-once check per slot
   * - A job of the disabled stream popped before a backward step but not
       yet sealed (waiting at the loader behind two busy banks) is sealed
       after the write, released, and holds ``rel_stream_busy`` past the
       ``DL_FLUSH.BUSY`` bound.
     - high
     - The loader judges such a job against the write and discards it
       unsealed, leaving its context to the flush pass.
     - ``void_waiting`` in the release-unit bench, which failed on the
       design before
   * - Dropping held symbols of a disabled stream from the middle of a
       lane would need a lane to skip two places at once, so a later
       symbol could go out with another's beats.
     - high
     - Held releases are judged and their notices sent at ``W + 2``, but a
       release leaves the path only as the head or the entry behind it,
       through the existing drop.
     - ``void_second`` in the release-unit bench, ``held_two_streams_later``

Parked release review
---------------------

A release sealed before a backward step used to wait in the release unit's
in-order path for its release cycle on the new timeline, so every symbol
that the loader took after it waited too. The plan of the change (the
symbol leaves the path at the decoder, keeps its sealed context and comes
back through the loader at its seal time on the new timeline, with an
again walk of its descriptors in the buffer) was reviewed before its RTL
was written, by a reviewer with no part in it, who worked cases through
the plan and the design notes without the RTL. No simulation was run for
the review.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A short held symbol is walked into its lane and its context freed
       behind its last block read, long before its release cycle. Parked,
       it comes back to a free context and leaves as zeros.
     - high
     - The block reader keeps each release's free per walk tag until the
       decoder starts or drops the symbol, and cancels it on a park.
     - ``park_three`` in the release-unit bench,
       ``held_blocks_start`` (6-PRB symbols)
   * - A rule that parks every symbol due at or after the step window's
       end also parks each new release after any step, again and again,
       until it is missed.
     - high
     - Only a symbol whose release cycle is still at least 513 cycles
       ahead at the decoder's entries is parked, which no release loaded
       on time is.
     - ``held_blocks_start``, ``held_blocks_load``, every step test of the
       top-level list
   * - The order among parked symbols that fall due together was not
       defined, so a stalled loader could take a later one first and make
       the earlier one late.
     - medium
     - A registered tree gives the parked symbol with the earliest
       release, and the job queue offers it ahead of its own earliest job
       when its seal comes first.
     - ``park_order`` in the release-unit bench
   * - Parked symbols of two steps can take all 32 tickets.
     - medium
     - 64 tickets. One step parks at most the 21 releases in flight, so
       at most 42 are held with one step's parks. Parks of two steps meet
       only after a step back of more than 491,520,000 cycles, and the
       loader then waits for a ticket.
     - the release checker's ticket bound
   * - A step back of 2^29 cycles or more frees a parked symbol's context
       but leaves the stream's place after it, so the symbol is never
       released or counted.
     - medium
     - The release unit tells the scheduler which streams hold a parked
       release, and the drop step's restart moves the place back to it,
       as for a release popped just before the step.
     - ``park_drop`` and ``park_drop_loaded`` in the release-unit bench
   * - A disable in the cycle a parked symbol falls due could free its
       context twice, and a later step that puts a parked symbol inside
       its window left its free undefined.
     - low
     - A void or dropped parked ticket is never offered or parked again.
       An offered one that turns void goes through as a void release in
       flight, whose walk frees the context once. One that a later step
       puts in its window is offered when due and dropped and counted
       like any release in flight.
     - ``park_void`` in the release-unit bench, and the checker's
       assertion that a parked context is never freed while parked

Held data review
----------------

Data for a symbol that is parked across a backward step can come again on
the new timeline before the symbol's seal cycle, and the specification
admits it by time. The plan of the buffer's change (admit into the sealed
context, count the held descriptors toward the limit of 64, and hand the
new data to a credit at the again walk, a flush pass or a free) was
reviewed before its RTL was written, by a reviewer with no part in it, who
worked cases through the plan, the specification, the model and the
buffer's RTL. No simulation was run for the review. The fixes of the
first three rows and of the fifth are in the design. The fix of the fourth
is late by the time from the step to the free, and the row's test fails
for a wider fault of far backward steps, both listed in the README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The held symbol's stream is disabled. The release unit's free of
       the parked context reaches the buffer before the flush pass, and
       the plan took the new data off the totals at that free, so
       ``BUF_STATUS`` read low until the flush credit was due.
     - high
     - A free of a disabled stream keeps the new data in its record, and
       the stream's pass adds it to the flush credit. Nothing leaves the
       totals except through a credit, which the buffer checker asserts.
     - ``held_data_again``
   * - A forward step past the seal credit's due time and its timeout pops
       that credit before the again walk, and the plan's add then found no
       entry, so the new data stayed reserved for good.
     - high
     - An add that misses its entry pushes a credit of its own with the
       same due time, which the next judged open returns.
     - ``held_again_forward``
   * - A symbol sealed empty takes new data, the again walk queues a new
       credit, a second step back parks the symbol again and its stream is
       disabled. The release unit never learns the new credit's slot, so
       the data comes back at the release cycle plus 8,192 and not with
       the flush credit.
     - high (rare)
     - The buffer marks a credit that it queues at an again walk as its
       own and keeps its slot in a tag RAM beside the context. A free of a
       disabled stream before the pass leaves that credit, and the pass
       voids it into the flush credit. An again walk that finds the
       context open (the symbol had no data at its seal) seals it as a
       seal would.
     - ``held_again_second_flush``, ``held_again_second_step``
   * - A second step back of 2^29 cycles or more frees a held context with
       new data of an enabled stream.
     - medium
     - The new data is queued as a credit due at the free plus 16,383
       when the held release cycle is 2^28 cycles or more ahead at the
       free. The specification dates it from the local time loaded at the
       step, so the credit is late by the time from the step to the free.
       Blocks are conserved.
     - ``held_again_far_back`` (fails, see the README's known issues)
   * - A released symbol whose free is held back by the beamformer takes
       data that comes again after a backward step.
     - medium
     - The new data is queued as a credit due at the release cycle plus
       8,192, as the specification gives.
     - ``held_again_late_due``, ``held_again_late_free``
