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
     - Both sides of each crossing are reset together and reopen after a
       reset-status handshake; egress frames carry a tag.
     - ``resets``, ``reset_edges`` (ingress side), ``ul_resets`` (egress
       side, every later timestamp matched by tag)
   * - Mixed numerology on one eAxC ID is rejected, so two thirds of the
       150-PRB grid goes out as zeros.
     - high
     - Local streams are (eAxC entry, numerology) pairs; type 3 selects by
       frameStructure, type 1 takes the default stream, U-plane binds to
       the stream whose section matches.
     - ``mixed_150``
   * - The UL capture buffer of 4,096 blocks is exceeded at full load.
     - high
     - 320 KiB (5,120 blocks).
     - ``ul_full_load`` reads the peak (2,160 blocks over one slot); the
       150 us window is not run
   * - A window switch retires rows that an on-time U-plane message under
       the new set still needs.
     - medium
     - A row stops being live when rel seals its slot's last symbol, which
       does not depend on the window set.
     - ``win_switch``
   * - Admission on exhaustion depends on beamformer backpressure, which the
       model cannot see.
     - medium
     - Admission by reservation in arrival order as of the arrival time,
       credited 8,192 cycles after each release cycle.
     - buffer unit bench, ``exhaust``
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
     - ``ul_full_load``
   * - T_proc was computed in the wrong clock and did not close with LEAD.
     - medium
     - T_proc is 2,560 cycles and LEAD 512, from the pipeline.
     - ``jumbo_late``
   * - A one-step delay Request cannot carry its own egress time.
     - medium
     - One-step Requests launch on a scheduled cycle on the 1,536-cycle
       grid.
     - ``dm_initiator``, ``dm_remote``, ``dm_late_launch``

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
     - not built; disabling under traffic is stated as unsupported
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
     - Each side's crossing logic is reset asynchronously by either
       domain's reset, so pointers and the open state clear in the same
       instant.
     - ``reset_edges``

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
     - uplink tests (assertion), buffer unit testbench with ``files_ul.f``;
       a capture buffer filled to refusal is planned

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
     - None yet; listed as a known issue.
     - not covered
   * - A launch frame waiting for its cycle fills owd's frame queue, owd
       stops taking delay messages, the rx bus stalls and the ingress
       overflows under downlink load.
     - high
     - owd never holds up the delay message path: behind a waiting launch
       frame four answers queue, one more message waits, and later
       messages are dropped and counted ``DELAY_DROP``.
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
     - None yet; the specification states it, listed as a known issue.
     - ``dm_errors``
   * - ``DM_START`` writes that find the 4-entry queue full are lost
       without a trace.
     - medium
     - Such a write completes with ``pslverr``.
     - ``dm_start_full``
   * - A second start of a waiting id can match the first Request's
       Response and record a short delay.
     - medium
     - None; the specification's replace rule allows it, and the
       known-issues list says so.
     - not covered
