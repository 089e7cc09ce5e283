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
     - ``cqf_dly_drop``
     - not yet; delay messages are counted and dropped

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
  ``cqf_sync`` and ``cqf_rst_sync``.
- Counter events go to csr on a per-unit port ``<unit>_ev_valid``,
  ``<unit>_ev_ready``, ``<unit>_ev_id[10:0]`` (the counter index of
  ``cqf_defs.vh``) and ``<unit>_ev_inc[7:0]``, the amount added (1 for
  almost every event; time merges steps that wait for csr). A unit queues its events in a small FIFO and stalls
  when it is full.
- Interrupt causes are one-cycle pulses into csr.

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
       bit all set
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
- ``time_sym_*`` describe the symbol whose start is the latest start not
  after ``time_now``; ``time_sym_stb[mu]`` is high in the cycle when
  ``time_now`` equals that start. ``time_frame_*`` likewise for frames.
- After any load of ``time_now`` that changes it, or a write of the
  epoch, frame and symbol counters are derived again by a sequential
  shift-subtract divider. ``time_valid`` is low while they are derived.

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
- Every message rx forwards reaches cpl, upl or the delay path, so no
  drop token is needed beyond this point (see win).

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
code through ``cqf_sync``, and ``cqf_rx_ovf`` sends each batch of new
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
``cfg_wset_prev[223:0]``, ``cfg_wset_switch[63:0]``, ``time_frame_start``,
``time_frame_id``, ``time_frame_cnt``, ``time_valid``, and three buses out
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

C-plane (``cqf_cpl``)
---------------------

Ports: ``win_cp_*`` in, configuration, the lookup port, the retire port,
``cpl_resolved_ticket[15:0]``, ``cpl_ev_*``.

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
   * - ``cpl_lk_rsp_valid``
     - one response per request, in request order, no backpressure
   * - ``cpl_lk_rsp_hit``
     - an entry of a live row with this slot tag has the sectionId and
       covers the symbol
   * - ``cpl_lk_rsp_entry[89:0]``
     - the entry (``CQF_EN_*``)

Retire port (rel to cpl): ``rel_retire_valid``, ``rel_retire_stream[5:0]``,
``rel_retire_slot[15:0]``, no backpressure. The row's live flag is
cleared if its tag equals the slot.

The table registers every parser item before it acts on it. A section
then takes two cycles: a compare cycle builds the clash vector against the
32 entries of the working row and takes the free vector from their valid
bits, and a reduce cycle picks the lowest free slot and writes the entry.
The next item waits for the reduce, so its compare sees the row with the
previous section in it. A message whose last beat also ends a section
keeps its end item for the cycle after that section's reduce. The table
therefore takes at most one section every two cycles, while a type 1
section of two words can arrive every cycle, so a frame packed with
minimum sections is slowed to that rate by backpressure into the item
queue.

``cpl_resolved_ticket`` is the number of C-plane messages whose fate is
final: row written, rejected, discarded as early or late, or aborted. A
U-plane message may look up once ``cpl_resolved_ticket - ticket`` is
non-negative as a 16-bit signed number.

U-plane (``cqf_upl``)
---------------------

Ports: ``win_up_*`` in, the lookup port, ``cpl_resolved_ticket``,
configuration, the buffer writer port, ``upl_ev_*``.

Buffer (``cqf_buf``)
--------------------

Parameter ``BLOCKS`` (6,144 downlink, 5,120 for the capture buffer). The
unit testbench runs with 512 blocks and, from ``files_ul.f``, with
5,120. Ports on ``clk_radio``:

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
   * - ``time_now_lo[31:0]``
     - low word of local time, for returning overdue credits
   * - ``wr_rsp_valid``, ``wr_rsp_code[2:0]``
     - one per open, in order: 0 admitted, 1 blocks exhausted, 2
       descriptor pool empty, 3 context descriptor limit or 64 fragments
       waiting for an end, 4 context held by another symbol, 5 context
       sealed
   * - ``wr_data_valid``, ``wr_data_ready``, ``wr_data[63:0]``, ``wr_data_last``
     - the admitted fragment's bytes, first byte in ``[63:56]``
   * - ``wr_end_valid``, ``wr_end_ready``, ``wr_end_commit``
     - ends every fragment opened since the last end, committing or
       returning them
   * - ``rd_seal_valid``, ``rd_seal_ready``, ``rd_seal_ctx[9:0]``,
       ``rd_seal_tag[15:0]``, ``rd_seal_release[31:0]``
     - seals a context for reading; the release cycle sets its credit time
   * - ``rd_desc_valid``, ``rd_desc_ready``, ``rd_desc_data[79:0]``,
       ``rd_desc_last``, ``rd_desc_empty``
     - the context's descriptors in arrival order,
       ``{bytes[13:0], first_block[12:0], desc[52:0]}``; an empty context
       gives one beat with ``empty`` set
   * - ``rd_blk_req_valid``, ``rd_blk_req_ready``, ``rd_blk_req_addr[12:0]``
     - block read request
   * - ``rd_blk_valid``, ``rd_blk_ready``, ``rd_blk_data[511:0]``,
       ``rd_blk_next[12:0]``
     - block word, byte 0 in ``[511:504]``, and its link
   * - ``rd_free_valid``, ``rd_free_ready``, ``rd_free_ctx[9:0]``
     - frees the sealed context, its blocks and descriptors
   * - ``buf_used_blocks``, ``buf_peak_blocks``
     - status, 13 bits each

Requests are taken at most one per cycle, in the order seal, free, end,
open, and take effect in that order. An end is taken only once every open
before it has been answered and every admitted fragment has had its last
beat. A fragment carries 1 to 16,383 bytes, sent only if admitted, as
``ceil(bytes / 8)`` beats. At most 64 admitted fragments may wait for an
end, and an open beyond that is refused with code 3. A seal
succeeds only on an open context with the same tag, and seals come in
release order. A free acts only on a sealed context and follows its last
descriptor beat and block read. ``wr_rsp_valid`` comes at least 3 cycles
after the open is taken. The context engine does one operation every two
cycles, and the descriptor stream and block reads each give at most one
result every two cycles.

Admission is kept apart from the context table in ``cqf_buf_admit``. It
holds the block and descriptor reservation totals, the peak, and the
credit queue of sealed contexts, and answers the open code from the
context record that the engine read in stage 0. The context table, the
pending ring, the lists and the data RAM stay in ``cqf_buf``.

Release (``cqf_rel``)
---------------------

Ports: configuration (stream enables, ``numPrb`` and ``L_e`` per stream),
the time base, the reader side of ``cqf_buf``, the retire port, the
beamformer port of ``interface.rst``, ``rel_ev_*`` and
``rel_irq_missed``.

Uplink sections (``cpl`` to ``cqf_ulc``)
----------------------------------------

cpl parses uplink messages with the downlink section checks and passes
every section that passes them, then one end item per message, on a
valid/ready port. Messages that are early, late, for a disabled stream or
corrupt as a whole pass nothing.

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
them on ``ulcmd_*``, counting ``UL_SECTION``. Rows retire on the time
base's slot strobes. Lookup port (capture to ulc):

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

Packet build (``cqf_ulp_bld``)
------------------------------

The builder makes one packet per request from tx and keeps the progress of
up to ``CQF_TX_INPROG`` jobs, one per stream. On a job's first packet it
seals the context (``rd_seal_release`` is the current cycle), loads the
descriptors, and after the job's last block read frees the context.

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

Egress (``cqf_tx``)
-------------------

Ports: ``clk_mac``, ``rst_mac_n``, ``clk_radio``, ``rst_radio_n`` (and the
raw resets for the crossing), the job port, the packet request and frame
ports of the builder, the MAC TX and timestamp ports of ``interface.rst``,
``time_now``, ``tx_ev_*``.

tx keeps a job FIFO per stream, picks by deadline among eligible heads,
asks the builder for one packet at a time, and passes each frame through
the egress crossing, which starts a frame toward the MAC only when it can
be sent whole. Tags and the outstanding-frame table sit on the radio side;
timestamps cross back through their own FIFO and are converted by a
``cqf_ns2cyc``.

Registers (``cqf_csr``)
-----------------------

Ports: APB4, every configuration output named above, the window sets,
event ports of every unit, interrupt pulses, ``irq``.

Converter (``cqf_ns2cyc``)
--------------------------

Ports: ``clk``, ``rst_n``, ``conv_in_valid``, ``conv_in_sec[47:0]``,
``conv_in_ns[31:0]``, ``conv_out_valid``, ``conv_out_cyc[63:0]``. One
conversion may start every cycle, and its result appears
``CQF_NS2CYC_LAT`` = 5 cycles later. Its inputs need no register in front.
