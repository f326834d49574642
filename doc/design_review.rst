Design review
=============

The first architecture was reviewed before design work against the requirements alone. Every fault was shown with a concrete case worked through it. A second review of that architecture added five cases. A third review took the change of the ring queue to release marks in the slot table, against the requirements and the architecture alone, and found one gap in the notes, now closed, and no fault in the design. A fourth review took the settings distribution. Every fault it found is fixed in the architecture and interface notes and covered by the case in the last column, except where that column says otherwise. Every fault of the first three reviews is fixed in the specification, and the last column names the test case (``dv/tests/cases``), unit test (``dv/unit``) or assertion that covers it. A case that is not yet covered says so. A fifth review took three later changes: the frame end that a discarded short start of frame sends, one settings select for the ring reader and the join of ``inu_stg``, and the partitions of ``inu_snr`` and ``inu_tnr``. It found three faults, one of them older than the change it was found in. The RTL had the first two, which are now fixed, and never had the third, which the architecture note now rules out. A sixth review took the frame end of a short last line, the count of a class whose frame's context has been granted again and the temporal filter's bypass decisions, and found two faults and four gaps in the notes. All but W5 are now fixed or closed. A seventh review took the partitions of ``inu_csr`` and the store of ``MAX_WIDTH`` for a ``WIDTH`` above it, with the RTL and a formal comparison of the unit before and after the split. It found no fault in the RTL and one gap in the notes, still open. An eighth review took the temporal filter's reads ahead of the next frame, with the RTL. It found one fault in the interface note, the bound on what a frame reads before it drops its reads ahead, and showed the cause of a fault older than the change, the record of an ``ENABLE`` rise that a later grant clears. Both are now fixed. A ninth review took the count of a ring error whose frame has given up its context, three times as the design of that count changed, and found three faults, all fixed.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1. A 64x8 frame with DY = +64 reads a reference row about 150 cycles after the previous frame wrote it, ahead of the write response, and gets stale data. The same at DY = 0 on frames of four rows or fewer.
     - high
     - A read of reference row r waits until every burst of rows 0 to r of the writing frame has its write response.
     - ``tnr_offsets`` (DY = +64 on 64x16 frames) and ``tnr_static`` (DY = 0 on 64x8 frames), both with write responses 450 cycles late, the memory model's check that no read passes a pending write response, the ``read_after_write_response`` assertion of ``inu_tnr_rd``, and the R1 scenarios of the ``inu_tnr`` unit test (64x8 frames at DY = +64 and 0). Frames of four rows or fewer are below the smallest ``HEIGHT``.
   * - R2. At 64x8 and stagger 0 the join starts a frame after the next long start of frame has committed new settings, so the merge scales frame f by frame f+1's ratio.
     - high
     - Three frame contexts, allocated at each long start of frame, the index carried on every beat.
     - ``regs_b2b`` (settings changed on each of eight back-to-back frames) and the ``inu_csr`` unit test (a context takes the last committed settings and changes only at an allocation), with the shadowing assertions of ``inu_csr`` and its context partitions (``ctx_only_at_grant``, ``grant_only_unheld``) on in both
   * - R3. An auto-exposure change of the noise model decodes a static reference with the wrong compander, leaving a bias of about 0.7 sigma. A WIDTH change reads the wrong rows.
     - high
     - Each reference buffer keeps the settings it was written with. Decoding and the difference use them. A change of WIDTH, HEIGHT or base bypasses the filter.
     - ``comp_change``, ``width_change`` and ``tnr_bypass``
   * - R4. Pairing by queue order: one missing short frame pairs every later short frame with the wrong long frame, and the ring overflows every frame.
     - high
     - Pairing by timing. The partner holds S to S + 2 lines at the short start of frame, older entries are released, and a frame with no partner is joined as absent.
     - ``missing_short``, ``missing_long`` and ``enable_between``
   * - R5. An output stall of 5,000 cycles drops 1,032 single beats, and a join that counts pops per line stays misaligned in every later frame.
     - high
     - Start-of-line and start-of-frame markers in the short FIFO. An overflow drops the rest of its line, and the join takes structure from the markers.
     - ``stall_overflow`` (output stall) and ``stall_mem_overflow`` (memory held at 2% of its bandwidth for a stretch), each followed by exact frames
   * - R6. At 3840 and stagger 0 the round trip of a cut frame's last line and the two-row flush together overflow a 2,048-beat short FIFO.
     - high
     - Long-first order is required, and the short FIFO holds ``MAX_WIDTH`` beats.
     - ``cut_3840`` (exact match after the cut, no overflow, ``SFIFO_PEAK`` read back and below ``MAX_WIDTH``; 1,953 beats in ``make test``)
   * - R7. Dividing 144 zone sums at the end of a frame outlasts tiny frames, and a lock set during the divide lets a half-read bank be replaced.
     - medium
     - Banks publish at the end of frame with no finishing pass, valid bits clear on first touch, averages divide on read, the lock is checked at publish time.
     - ``stats_b2b``, ``stats_lock`` and the ``inu_stat`` unit test
   * - R8. In the ``MAX_STAGGER`` 8 build, 16 ring slots cannot cover the write-then-read round trip of 64-pixel lines.
     - medium
     - 128 slots in every build, and a slot is freed when its last read data return.
     - ``max_stagger8_dense``
   * - R9. Two 3840-wide exposures at 4K60 line timing exceed the input port by 15%.
     - medium
     - Listed as a known issue with the port's 52 frames a second. The bandwidth target is measured at 4K60 line timing at the widest width the port carries, and at 3840 at the densest timing with the memory at 65%.
     - ``bw_4k60``, ``bw_4k60_tnr`` and ``bw_3840_dense``, and the known-issues list

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1. At stagger 16 and 2,160 lines a lost short frame leaves its long frame unread. It fills all 128 slots, the next long frame finds no slot, and no later frame ever pairs.
     - high
     - A long frame that receives more than S + 2 lines unpaired is released at once with its slots and context, and its remaining lines are discarded.
     - ``lost_short_tall`` (64x160 frames, stagger 16, a lost short frame, then exact frames)
   * - S2. At ratio 16 the merged noise above the knee is at least four times the single curve's sigma, so static highlights look like motion, or real motion in the long region leaves trails.
     - medium
     - A second difference scale for the temporal and spatial filters, interpolated from the pixel's code across ``NR_CKNEE`` with slope ``NR_CSLOPE``.
     - ``tnr_moving`` and ``snr_edges`` check the interpolated scale bit for bit. ``noise_highlight`` and ``noise_knee`` measure the temporal noise reduction above and across the knee at ratio 16, and ``tnr_motion_highlight`` the blend factor of moving and still pixels above the knee.
   * - S3. With the spatial filter off, a frame cut short has no beat left to carry end of frame and its error flag, and its context is never freed.
     - high
     - The join holds the last beat of each line until the next marker shows whether it ends the frame, or releases it at once on line ``HEIGHT`` - 1.
     - ``cut_frame`` (cuts with the spatial filter off and on)
   * - S4. A WIDTH change moves the ring's slot pitch, so the new long frame overwrites unread lines of the old one.
     - high
     - The ring pitch is fixed by ``MAX_WIDTH`` and ``IN_BITS``. Only the reference buffers follow ``WIDTH``.
     - ``width_change_ring`` (stagger 64, WIDTH 256 to 128 and back on dense frames)
   * - S5. A long frame released unpaired never frees its context. Three such losses hold every context and disable the long exposure until reset.
     - high
     - A released long frame frees its context at once. An unpaired short frame takes a new context from the committed set.
     - ``lost_short_many`` (four lost short frames, then exact frames), and ``release_reuse`` in the ``inu_stg`` unit testbench (a context released again while the slots of its first release are still in the ring)

Review of the ring release marks
--------------------------------

The ring queue now frees a released range by marking its first slot, and the free pointer passes a marked slot and every slot after it up to the next first line of a frame. We worked the cases below through the architecture note (Stagger ring) and the interface note (Errors, Requests that meet), and ran each in simulation unless the last column says otherwise. In none of them did the RTL lose a slot, free one twice, free one before its read or read one after its free. The last case shows a rule that the notes lack. The unit cases are in the ``inu_stg`` unit testbench, compare every joined beat, and end with every ring slot free.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1. The join ends a cut frame whose long frame goes on, after the reader has read every line written, so the release marks nothing. The frame's next long line starts in the cycle of the release. The architecture note (Stagger ring) says that a released frame takes no further line, but not which wins in that cycle.
     - none
     - No fault. No slot is lost in any of the cycles tried.
     - ``release_line_start`` (the line starts at each of the 40 cycles from the next short start of frame on, and no line is unread at that start of frame)
   * - T2. An unpaired long frame is released in or near the cycle in which the join releases the unread lines of a cut frame, so two ranges are marked together.
     - none
     - No fault.
     - ``release_with_cut`` (26 runs, the unpaired frame released from 15 cycles before the cut frame's end-of-frame beat to 31 cycles after it)
   * - T3. A range is marked while the free pointer passes the previous released range, or in the cycle the pointer reaches the marked slot. The pointer stops at the next first line, and a mark is set only on an unread slot, which the pointer cannot have passed.
     - none
     - No fault.
     - ``release_behind_release`` (20 runs, the held frame let go 8 cycles later in each)
   * - T4. The 128 slots are full, with two unpaired frames released behind a read that the memory holds. The pointer passes one slot a cycle, so a range of 128 slots takes 128 cycles, and the first slot is free one cycle after the pointer reaches the mark.
     - none
     - No fault. A line that finds the ring full is dropped as overflow, as specified.
     - ``cut_half_read``
   * - T5. A released frame whose lines wrap from slot 127 to slot 0. The range ends at a first-line flag, not after a count of lines.
     - none
     - No fault.
     - ``release_behind_release`` and ``release_line_start``, which go round the ring about 16 times between them
   * - T6. A write error on a line inside a released range, and a write error that returns after the free pointer has passed its slot. A slot is taken again only after every write of its last line is answered, so a late error cannot mark the next line.
     - none
     - No fault.
     - ``release_werr`` (15% of ring writes fail, released and cut frames, exact compare), ``errors``
   * - T7. A cut frame whose end-of-frame beat is held at the output for 3,000 cycles while the reader reads 8 bursts of the next frame. The release covers only the cut frame's unread lines.
     - none
     - No fault.
     - ``release_cut_held``, ``cut``, ``cut_half_read``, ``cut_frame``, ``cut_3840``
   * - T8. Reset while at least 64 slots are in use and two ranges are marked behind a frame held at the output.
     - none
     - No fault. Frames after the reset go round the ring with the output held and match.
     - ``release_before_reset`` and ``release_after_reset``, ``reset_mid_frame``
   * - T9. WIDTH and STAGGER change between frames. The slot pitch is fixed by ``MAX_WIDTH`` and ``IN_BITS`` and a range ends at a first-line flag, so neither changes which slots a release covers. STAGGER only moves the line at which an unpaired frame is released.
     - none
     - No fault.
     - ``width_change_ring``, ``release_werr`` (64 to 192 pixels, staggers 0 to 4), ``release_behind_release`` (stagger 50, then 0)
   * - T10. ``ENABLE`` is cleared after a frame. A short frame still open at the join ends at the next short start of frame after ``ENABLE`` is set again, and its unread lines are released then. Its slots and context stay held while the block is disabled.
     - none
     - No fault in the ring. A long frame in progress at that moment is case T11.
     - ``enable_between`` (disabled before a long start of frame), and ``enable_clear_lead``, ``enable_clear_joined`` and ``enable_clear_ref`` (cleared in the middle of a frame, which then goes on to its end).
   * - T11. A long frame is cut by the next long start of frame with fewer than S + 3 lines, no short start of frame having met it, and the next short frame pairs with the newer long frame (its own short frame is missing). The notes release an unpaired long frame at S + 3 lines, and one kept at a short start of frame without a partner also when the next long start of frame cuts it, but give no rule for this one. Built from them, its slots are never passed, the ring fills 127 lines later, and every later long line overflows until reset.
     - medium
     - The RTL already releases such a frame at the cut. The interface note (Errors) and the architecture note (Ingress and pairing) now state it.
     - ``unpaired_cut_long`` (four such frames cut after 1 to 4 lines, then a 144-line frame through the ring, compared exactly)

Review of the settings distribution
-----------------------------------

We reviewed the settings distribution (architecture note, Settings distribution) against the requirements, the rest of the architecture note, the interface note (Configuration and shadowing, Errors, Reset, Input stream, Output stream) and the struct definitions of the package, without the RTL of the units. Each case was worked by hand. The cases of the last column were run on the RTL from before this change, which selects every setting per beat from the three contexts, and on the RTL after it, and they pass on both. The commit itself holds up. A commit in the cycle of a long start of frame or of a short one without partner, a newest context that is freed and granted again, a long frame released at a cut whose context is granted in the same cycle, reset and ``ENABLE`` all leave the contexts as the committed set did. The faults lie in when a consumer moves its select and what it still owes the previous frame at that moment.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1. A frame cut in the middle of a line, at the join. Frame f has ``WIDTH`` 128 (64 beats a line) and is cut after 10 beats of line 3, and f+1 committed ``WIDTH`` 64 at its long start of frame. The join learns that line 3 ended early from the start-of-frame marker of f+1 at the head of the short FIFO, which is the moment at which the reviewed draft pointed the select at f+1. Two cycles later the struct shows ``WIDTH`` 64, and line 3 of f is padded to 32 beats instead of 64. With the widths the other way round a line of 32 beats is padded to 64. Every unit behind the join then sees a line of the wrong length.
     - high
     - A unit moves its select when the next frame's first beat is at its input and it owes the previous frame no further beat (padding done, held last beat released). The architecture note gives this trigger instead of the arrival of the first beat.
     - ``cut_width_change``: 15 frames on dense timing with a read latency of 1 µs. Ten are cut in mid-line (eight on the short exposure, 1 to 100 beats into the line, and two on the long one), and each cut is followed by a frame whose ``WIDTH`` is halved or doubled by ``APPLY`` (64, 128 and 256), with the spatial filter off and on, compared exactly. ``cut_frame`` cuts in mid-line only at one width.
   * - U2. The spatial filter's table against the flush. Frames of 64x8 reach ``inu_snr`` back to back from a backlog, with ``SNR_RW`` changed on every frame. The last input beat of frame f is taken in cycle c, and the two flush rows of f leave in cycles c+1 to c+64 at the earliest. The first beat of f+1 is at the input in c+1 and its struct shows f+1 from c+3, when the reviewed draft built the table. A single table is rewritten while the flush windows of f read it, so rows 6 and 7 of f get a mix of both frames' weights. The flush also reads f's scales and knee, which the struct no longer shows. If f+1 has ``SNR_EN`` 0, its first beat passes in c+3, ahead of about 60 flush beats of f, and the output leaves raster order.
     - high
     - The fix taken is a drain instead of two tables. ``inu_snr`` takes the next frame's first beat only after the previous frame's last filtered beat has left, then builds the one table in 51 cycles, and the first window of a frame reads it no earlier than 74 cycles after the first beat at the smallest ``WIDTH`` of 64 (assertion ``table_ready_at_use``). A frame with ``SNR_EN`` 0 waits behind the flush the same way. A second table would have cost 392 flip-flops.
     - ``snr_weights_b2b``: ten back-to-back frames on dense timing with ``SNR_SW`` and ``SNR_RW`` changed on each (all-zero and all-255 weights among them), two ``GREEN_ODD`` changes, heights 8 to 10, one width of 66 and one ``SNR_SCALE_LO`` change. The ``inu_snr`` unit test changes the weights in every frame.
   * - U3. A consumer that keeps a copy (the spatial filter's table, a reference buffer's record in ``inu_tnr``) and refreshes it only when the beat's context differs from its select. Consecutive frames can carry the same index. Frames spaced 20,000 cycles apart each free their context before the next long start of frame, and an allocator that takes the lowest free context gives every frame context 0, which is also the newest. With ``SNR_RW`` changed by ``APPLY`` on each frame, the table keeps the first frame's weights for good. After a reset in mid-frame the first frame takes context 0 again, and a table built before the reset is used with the defaults.
     - medium
     - Every copy is refreshed at every start of frame. The wait for the struct may be skipped when the index is unchanged, because the struct then already shows the frame's context. The architecture note states both.
     - ``snr_weights_sparse``: 64x8 frames with 20,000 idle cycles before each, both filters on, ``SNR_SW`` and ``SNR_RW`` changed by ``APPLY`` on every frame and the compander on one. The seventh frame is cut by a reset with read bursts outstanding, and three frames follow, the first with weights new to the case and one with the register defaults, compared exactly.
   * - U4. Stages that work on the previous frame long after the next one has arrived, where a drain costs a memory round trip. The ring reader decides f's last line and moves to f+1, but its request register issues that line's bursts only when the read FIFO has room, hundreds of cycles later at 1 µs. With ``WIDTH`` 256 in f (2 bursts a line at 12 bits) and 64 in f+1 (1 burst), a burst count read from the struct at issue time gives f's last line one burst, and the join waits for beats that never come. In ``inu_tnr`` the write client asks for a reference burst up to 4 bursts behind the pixels, and the address uses f's ``REF_BASE`` and row pitch. With ``WIDTH`` 256 in f and 128 in f+1, row 7 of f is written at base + 256 · 7 instead of base + 512 · 7, over the second burst of row 3. f's write responses, which mark failed rows of its buffer, also arrive after f+1 has started.
     - high
     - Neither stage reads the struct after the switch. The ring reader works on one line at a time and issues every burst of a line before it decides the next, so it reads the next frame's geometry (once, into registers) only after the last burst of the previous frame. The reference writer of ``inu_tnr`` latches its burst address and buffer at the frame's first code, and ``inu_tnr`` moves its select only once its blend pipeline and reference reader have drained.
     - ``width_change_ring`` (reader, 256 to 128 and back at stagger 64). ``ref_settings_b2b``: eight back-to-back frames of 256x8 and 128x8 in turn with the temporal filter on, both ``REF_BASE_A`` and ``REF_BASE_B`` changed on each, read latency and write responses at 1 µs, then four 128x8 frames that move the base of the buffer they write and keep the one they read, so that they filter. The DRAM layout checker checks every reference write and read, and the output is compared exactly. ``tnr_settings_b2b`` brings frames with another compander to ``inu_tnr`` while the last pixels of the frame before are still in its blend pipeline.
   * - U5. ``inu_stat`` is a tap without a ready, so it cannot hold the first beat as the reviewed draft asked. Its select shows f+1 two cycles after the beat appears at the merge output, which is in time only because ``inu_tnr`` holds the same beat for its own select. The tap's pipeline also applies f's last updates for up to six cycles after f's end of frame, while the struct already shows f+1 (stats with ``HIST_OFFSET``, ``ZONE_W`` and ``GREEN_ODD`` changed on back-to-back frames).
     - medium
     - The architecture note states that ``inu_stat`` relies on the hold of ``inu_tnr``, and that no stage of the tap past the second reads the struct. Fields needed later travel with the beat.
     - ``stats_settings_b2b``: nine 64x24 frames on dense timing with the output ready in 65% of the cycles, ``HIST_OFFSET``, ``ZONE_W``, ``ZONE_H`` and ``GREEN_ODD`` changed on each, and every bank compared during the next frame (every zone and every bin that holds a count). Five frames come without a long exposure, so they need no ring read and queue at the join right behind the frame before. On the RTL before the change the first output beat of such a frame still left 44 to 54 cycles after the previous end of frame, and that of a frame with a long exposure 350 to 600 cycles after (from a run of the case, a figure that no make target reports), so the case may not reach the six-cycle window there. Assertions ``beat_settings_own`` and ``pixel_settings_own`` of ``inu_stat``.
   * - U6. The ingress geometry of a paired short frame. At stagger 2 the long start of frame of f takes context 1 with ``WIDTH`` 128. Firmware then writes ``WIDTH`` 64 and ``APPLY``, and two lines later the short start of frame of f pairs without a grant. The grant port now shows the pending set, because ``APPLY`` is set. An ingress that latches the short frame's geometry from that port, as "once for the short one" reads, ends every short line at beat 32 with ``GEOM_S`` while the frame's context says 128.
     - medium
     - A paired short frame copies the long frame's latched width, height and stagger. Only a short frame without partner latches from its grant.
     - ``apply_between_sof``: 13 frames in which the next frame's ``WIDTH``, ``HEIGHT`` and ``RATIO`` (on some also ``STAGGER`` and the filter enables) are written with ``APPLY`` after long line 1 to S + 1, between every long start of frame and its partner, at staggers 2 and 8, compared exactly. The same sequence in the ``inu_rx`` unit test does not exist.
   * - U7. The context hold budget. The interface note (Configuration and shadowing) holds a context for the period P plus about 2,600 cycles, and three contexts cover P when P + 2,600 is at most 3P, so 1,300 cycles has no margin. Every consumer on the path to the first reference read now waits two cycles for its struct at a frame start (join, conditioning, merge, temporal filter), which is 8 cycles and a minimum spacing of 1,304. Each unit that drains adds its depth, and the temporal filter alone is deeper than its 15-stage square roots. At stagger 64 a frame has at least 67 lines, or 4,288 port cycles at 64 pixels, so the minimum spacing cannot occur there.
     - medium
     - The interface note (Configuration and shadowing) now gives the hold as the frame period plus the stagger's lines, two output lines, three memory round trips and the output stall that the frame sees, with a reserve of 50 cycles for the frame-start stalls of the units, and limits the output stall at the 1,300-cycle minimum period accordingly.
     - ``ctx_stall_limit`` (stalls at the stated limit on every third frame at the 1,300-cycle period, every frame delivered) and ``ctx_stall_past`` (a stall past it loses the stated frame and counts ``MISSING``). The hold at 64x8 was about 2,630 cycles in a run of ``ctx_stall_limit``, against the 3,900 that three periods give. No make target reports the hold.
   * - U8. A consumer that accepts the first beat once its own select names the beat's context. The beat appears in cycle c and the consumer's select shows f+1 in c+1, but the select register of ``inu_csr`` loads only at the end of c+1, so the beat taken in c+1 uses f's struct (``RATIO`` changed on every frame scales f+1's first beat by f's ratio).
     - medium
     - The consumer waits until a copy of its select delayed by one cycle names the context, which is the register that ``inu_csr`` holds. The architecture note gives the wait as two cycles from the beat's arrival.
     - ``regs_b2b`` (``RATIO`` and other settings changed on every frame, compared exactly), and the assertions of each consumer that the stage reading its struct holds a beat of the context named by the select register of ``inu_csr`` (``frame_settings_stage1`` to ``3`` and ``ghost_table_of_own_context`` in ``inu_mrg``, ``settings_of_frame`` in ``inu_snr``, ``select_names_frame`` in ``inu_tnr``, ``beat_settings_own`` and ``pixel_settings_own`` in ``inu_stat``, ``geometry_of_own_frame`` in the ring reader and the join). The ``inu_rx`` conditioning has no such assertion.
   * - U9. The reset value of the select registers is not given. After a reset in mid-frame the first frame can take context 0, and a consumer whose select already names 0 does not wait (U3). The struct then relies on the register of ``inu_csr`` showing 0 in the first cycle after reset, which a register without reset, or one loaded only on a change, does not.
     - low
     - Both select registers of every consumer reset to 0, so that the structs show the defaults of context 0 from the first cycle after reset.
     - ``reset_mid_frame``, ``snr_weights_sparse`` (a reset in mid-frame followed by frames with new weights) and the gate-level check that every control output is known after reset.
   * - U10. The reviewed draft said that a consumer reads its struct straight from the port and keeps no copy. The temporal filter must still keep, per reference buffer, the ``WIDTH``, ``HEIGHT``, base and compander it was written with. Read literally, the rule decodes the reference with the current frame's compander, which is fault R3 again.
     - low
     - The architecture note names the buffer record as a copy, taken from the struct while it names the writing frame.
     - ``comp_change``, ``width_change`` and ``tnr_bypass``.

Review of the frame end, the shared select and the partitions
-------------------------------------------------------------

We reviewed three changes against the requirements, the interface note, the architecture note and the datapath note, without the RTL, the tests or the model. They are the frame end that ``inu_rx`` sends for a short start of frame that it discards (architecture note, Internal links, Ingress and pairing and Stagger ring, and interface note, Errors), the one select that the ring reader and the join now share (architecture note, Settings distribution), and the partitions of ``inu_snr`` and ``inu_tnr`` (architecture note, Paths through a unit and Partitions). Each case was worked by hand and none was run.

Most cases of the frame end hold. A second discarded start of frame raises nothing, because ``inu_rx`` raises ``sht_end`` once for each short frame that it took. After a whole frame, or with no frame taken since reset, the frame end reaches the join between frames and is dropped. In the middle of a line it ends that line as a short line, and it releases the held last beat as the end of frame. A long start of frame in the same cycle acts on the long-frame queue only. A discarded long start of frame closes a paired long frame, so that the reader treats its missing lines as absent, and releases an unpaired one with ``MISSING``. Reset clears the waiting frame end and the record of the open frame. The faults lie in the last entry of the short FIFO (V1, and V2, which is older than the change).

A ring reader one frame ahead of the join is safe with one select, because the join keeps the geometry of the frame that it finishes in registers. So is a join that ends a cut frame while the reader is still in it, provided that the join waits until the select names the next frame. The fault is a reader two frames ahead (V3). At stagger 64 the join finishes a frame before the next-but-one short start of frame can arrive, unless the output is held far beyond 512 cycles, so we found no failing case there.

We found no fault in the partitions. By the notes no output of a partition depends on one of its inputs. The input ready of ``inu_snr_front`` is a gate on registers of the front, every other signal leaves a flip-flop or a multiplexer of flip-flops, and in ``inu_tnr`` the pipeline enable, the take and the writer's pending code are formed in each partition from registers that cross the cut. The one combinational crossing runs from that input ready into the table counter of ``inu_snr_mean``. The 880 ps outside each port leave each side 1,292 ps (2,222 ps less 50 ps of uncertainty and 880 ps), so the two layouts would accept up to 2,584 ps for a path that has 2,172 ps. What keeps the crossing short is its depth (a gate on one side, an AND into a counter on the other), just as a registered port relies on the short path behind its register, and only ``make synth`` times the whole path, on the whole top before layout. The cuts add no register to the pixel path. The largest partition, ``inu_tnr_front``, has 34,504 cells from a synthesis of the partition alone, which leaves about 10,000 cells for the buffers that layout adds before the 45,000-cell limit.

A further review took the fix of V1 and V2, two entries kept for starts of frame where the first review proposed three, against the same notes. It found V4, a rule of the pairing that the RTL had and the notes did not state, and no other case that needs a third entry (V5).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1. A discarded short start of frame behind an overflow. Default build, ``WIDTH`` 3840, ``HEIGHT`` 8, stagger 2. The output is held from short line 2 of frame f. About two lines later the short FIFO holds 3,839 entries, the rest of the line in progress is dropped and the next line loses its first beat, so the rest of f is dropped and f stays open at the join. ``ENABLE`` is cleared before the long start of frame of f+1 and set again after its short one, so both are discarded, and ``sht_end`` takes the entry that the FIFO keeps for a start of frame. The long start of frame of f+2 takes a context (f+1 took none), the short one pairs, and its beat finds all 3,840 entries taken, so it is refused, although the interface note (Overflow) says that a short start of frame always finds room. Before the change the discarded start of frame left that entry free for f+2. The same happens when f+1 is discarded for want of a context. The notes give no outcome for a refused short start of frame whose pairing event has been taken. Built from them, the short-frame queue holds an entry for f+2 that has no marker in the FIFO, and from the next short start of frame on every short frame is joined with the long lines and the context of the frame before it, until reset.
     - high
     - Fixed as proposed, with the fill limit of V2. ``sht_end`` counts against the fill limit of ``MAX_WIDTH`` - 2 like any other beat, so it never takes an entry kept for a start of frame, and waits in its register while the FIFO is at that limit. A short start of frame that arrives meanwhile takes a kept entry and ends the frame in its place, and the waiting end is dropped. The interface note (Input stream) states the limit and the architecture note (Stagger ring) the frame end.
     - ``frame_end_leaves_sof_entry`` in the ``inu_stg`` unit testbench: a frame fills the FIFO in an output stall and loses its rest, a discarded start of frame follows, and the paired start of frame after it must find room and end the frame, then exact frames. It failed on the RTL before the fix (the paired start of frame refused). ``frame_end_waits_for_room`` makes the frame end wait behind a start of frame. Assertions ``end_leaves_kept_entries``, ``end_waits_for_sof`` and ``sof_finds_room`` of ``inu_stg``, on in every case. At the top level ``overflow_discarded_sof`` runs the case as worked here (3840 x 8, stagger 2, the output held from short line 2 of f until just after the short start of frame of f+2). It failed before the fix as worked here and passes after it.
   * - V2. Two short starts of frame in one output stall, older than the change. Default build, ``WIDTH`` 3840, ``HEIGHT`` 8, stagger 2. The output is held from about short line 6 of frame f-1, so the FIFO holds 3,839 entries when the short start of frame of f arrives. That beat takes the kept entry, the rest of f is dropped, and with the output still held the short start of frame of f+1 pairs and finds every entry taken. The stall needs to last only about one frame period (8 line pairs of 3,840 cycles), which the context budget of the interface note (Configuration and shadowing) allows for frames of that size. The outcome is that of V1. One kept entry covers one start of frame in a stall, not every start of frame that the input may bring during it.
     - high
     - Fixed with two kept entries, not three. When ordinary beats have filled the FIFO to its limit, the newest of them is still in the FIFO, so its frame has not left the output and holds one of the three contexts, so only two more short frames can start before the FIFO drains, and a third finds no context. Three entries would only be needed if the FIFO could fill with the start-of-frame markers alone. Other beats now fill the FIFO to ``MAX_WIDTH`` - 2, and the FIFO keeps its size. The overflow bound of the case checker and the ``SFIFO_PEAK`` of ``sfifo_peak_full`` and ``sfifo_full_2686_13_37`` moved down by one beat with it.
     - ``two_sof_in_stall`` in the ``inu_stg`` unit testbench: a frame fills the FIFO in an output stall, and two paired short starts of frame arrive in the same stall and must both find room, then exact frames. It failed with one kept entry, with the V1 fix in place (the second start of frame refused and every later frame joined with the long lines and context of the frame before). Assertion ``sof_finds_room`` of ``inu_stg``. ``stall_overflow``, ``sfifo_peak_full`` and ``sfifo_full_2686_13_37`` pass with the new limit. At the top level ``overflow_two_sof_stall`` (the output held from short line 5 of f-1 until just after the short start of frame of f+1) and ``enable_clear_cut_sfifo_full`` (1280 build, a discarded and a paired short start of frame in the second of two stalls) failed before the fix with the outcome of V1 and pass after it.
   * - V3. The ring reader two frames ahead of the join. Stagger 0, line pairs of 150 cycles, read latency 450 cycles. Frame f is 64x8. Its long line 7 ends about 1,080 cycles after its long start of frame. Frame f+1 is a short frame without a long frame, 64x8, which starts at cycle 1,130 and takes a new context with the committed settings. Firmware then writes ``WIDTH`` 128, ``HEIGHT`` 10 and ``APPLY``, and the long start of frame of f+2 at cycle 1,300 commits them. Its first long line shares the port with f+1, which ends at about cycle 1,450, and the short start of frame of f+2 pairs at about cycle 1,460. The reader has issued the last burst of f and passes f+1 without a read, because that frame needs no write response and no room in the read FIFO, and its eight descriptors fit beside the one of f. It starts f+2 at about cycle 1,460, or a few cycles after the last burst of f if that burst waits longer for its write response, and the shared select names the context of f+2. The join ends f 450 cycles or more after that burst, so at cycle 1,530 or later, and takes the geometry of f+1 from the struct, which shows 128 and 10. Each 32-beat line of f+1 is padded to 64 beats, the last beat of line 7 waits for the start of frame of f+2 because line 7 is not ``HEIGHT`` - 1, and f+1 leaves with lines of 128 pixels while every later unit takes ``WIDTH`` 64 from its context. With the widths the other way round the join finds 64-beat lines where it expects 32 beats. Nothing in the notes limits the reader's lead to one frame. A frame that needs reads cannot be passed this way, because eight lines of one burst do not fit in the read FIFO beside the burst that the join still reads.
     - high
     - No fault in the RTL. The reader is at most one frame ahead of the join, and it moves on to the frame behind the join's only after the join has started its frame and latched that frame's geometry. The shared select follows the reader's frame, so while the join waits to start a frame the select names that frame, and no second select is needed. The reader passes a frame without a long exposure as soon as the join has started it, and reads the next frame's lines while the join finishes the frame before. The architecture note (Settings distribution and Stagger ring) states the rule.
     - ``geometry_behind_absent`` in the ``inu_stg`` unit testbench: the case of the review at stagger 0 and a latency of about 450 cycles, 64x8, then a 64x8 frame without a long exposure, then 128x10, and the same with the widths falling, compared exactly, with two frames queued behind the one that the join finishes at two frame ends. It passes on the RTL before and after this review. A copy of the RTL whose select followed the newest queued frame, without the wait for the struct and without the select assertion, failed it (the frame without a long exposure padded to 64 beats a line). ``reader_ahead_of_join`` in the same testbench has the reader read the next frame while the join finishes the frame before, with a new width and height on every frame, a frame without a long exposure and a frame cut short while the reader is ahead, compared exactly. Assertions ``frame_at_queue_head`` of ``inu_stg_join`` and ``inu_stg_rd``, ``geometry_of_own_frame`` of both, ``ahead_inside_join_frame``, ``join_descriptors_only`` and ``fetch_within_join_frame`` of ``inu_stg_rd``, and ``select_names_reader_frame`` of ``inu_stg``, on in every case, and the invariant of the ring reader pipeline model that the reader is ahead only while the join holds its frame's geometry. At the top level ``reader_ahead_widen`` and ``reader_ahead_narrow`` bring the timing of the case and pass.
   * - V4. A short start of frame that finds the long frame in progress at S to S + 2 lines after that long frame has already paired. Default build, ``WIDTH`` 3840, ``HEIGHT`` 8, stagger 2. Frame f - 1 has left the output, and the output is held from short line 2 of frame f (context a) as in V1, so the short FIFO reaches its fill limit of 3,838 and the rest of f is dropped. The long frame of f + 1 takes context b, its short start of frame pairs at 2 long lines and takes the first kept entry (3,839), and the rest of that line is dropped at the limit. The short exposure then restarts while the long frame holds 3 lines, so a short start of frame g cuts f + 1 after one line. The ingress rule (architecture note, Ingress and pairing) names the long frame in progress as the partner whenever it holds S to S + 2 lines and does not exclude one that has paired, and the Errors table gives the outcome without a partner only when no long frame holds S to S + 2 lines. Built from the notes, g pairs with the long frame of f + 1 in context b, takes the second kept entry (3,840), and leaves context c free. About five line pairs later the long start of frame of f + 2 takes c, its short start of frame pairs at 2 lines, and its beat finds all 3,840 entries taken, with the outcome of V1 until reset. The two-entry argument (interface note, Input stream) counts one context for every short frame that starts, which holds only if no two short frames share one. Sharing is a fault even without a stall. The end of frame of f + 1 frees b while g is still in the pipeline, the next grant rewrites b under g, and the join releases the long entry that g names when it ends f + 1.
     - high
     - Fixed in the notes, and the RTL already had the rule: ``inu_rx`` takes the long frame in progress as a partner only while it has none, and a short start of frame that finds it paired starts a frame of its own in a new context with the long exposure absent. The architecture note (Ingress and pairing) and the interface note (Configuration and shadowing) now state it. With it, g takes c in the case above, both starts of frame of f + 2 find no context and are discarded, and two kept entries suffice.
     - Not covered by a top-level case. The reference of the ``inu_rx`` unit testbench follows the same rule, and whether its random runs restart a short exposure within S + 2 lines of a paired long frame was not checked. The assertion ``sof_finds_room`` of ``inu_stg`` would show a refused start of frame in any case. Listed in the known issues.
   * - V5. The two-entry argument against the other cases of this review. A context is freed only when its end of frame has been taken at the output and its reference writes are answered, never at the join, so a frame with any entry in the short FIFO holds its context. A frame end that is the newest ordinary entry at the limit has its frame's last beat in front of it, so that frame still holds its context, and a frame end dropped between frames cannot stand at the limit, because everything in front of it has left. A FIFO of markers alone holds at most one start of frame per context and one frame end per frame taken, a few entries against at least 1,280. A frame whose first beat is its only beat, a frame without a long exposure and a frame in the kept entries each hold a context of their own. A long frame released unpaired or at a cut has no entry and frees only its own context. A short start of frame discarded with ``ENABLE`` clear or for want of a context takes no context, its frame end waits at the limit and a second discard raises nothing. The takeover after a dropped long start of frame passes on a context that the long frame could take only while one was free. A start of frame in the cycle that frees a context comes after the freeing frame has left the FIFO. Reset clears the FIFO, the waiting frame end and every context together.
     - none
     - No fault beyond V4.
     - Worked by hand from the notes, not run.

Review of the short last line, late classes and the bypass decisions
--------------------------------------------------------------------

We reviewed three changes against the requirements, the interface note, the architecture note and the datapath note, without the RTL, the tests or the model. They are the frame end that ``inu_rx`` raises when short line ``HEIGHT`` - 1 ends short (architecture note, Internal links and Ingress and pairing), the count of a class whose frame's context has already been granted to a later frame (architecture note, Errors, and interface note, Interrupts and Requests that meet), and the temporal filter's bypass after a bad frame and after ``ENABLE`` (datapath note, Temporal filter, and architecture note, Reference buffers). Each case was worked by hand and none was run. The interface note on this branch carries a merge fault (W6), and we read the later of its two ``ENABLE`` paragraphs.

The frame end of a short last line holds in every case we worked. The port carries one beat a cycle, so no short start of frame shares the cycle of the line's last beat. One taken in the next cycle ends the frame itself and no end is raised, and a discarded one there raises the single end that the frame is owed. One taken later finds the end ahead of it in the FIFO, or waiting in its register at the fill limit, where the start of frame takes a kept entry and the waiting end is dropped. A discarded start of frame after the end raises nothing, because the frame has had its end. The end counts against the fill limit, so it never takes an entry kept for a start of frame, and the newest ordinary entry at the limit still belongs to a frame that holds its context, so the two-entry argument of V5 stands. A line ``HEIGHT`` - 1 of exactly ``WIDTH``/2 beats raises no end and ends the frame at its last beat, with or without ``TLAST`` (beats after it are dropped as ``GEOM_S``). An overflow in that line raises the end one cycle after the refused beat, unless the refused beat is the line's first, and then the frame waits for the next start of frame as the interface note (Overflow) states. Reset clears the end's register and the record of the open frame together. A frame ended this way has all its ``HEIGHT`` lines at the join, so the spatial filter flushes its two rows as at any end of frame and the FIFO budget for that flush is unchanged, and the frame frees its context earlier than before, which only helps the context budget. The interface note does not state the new outcome (W4).

For the classes of ``inu_rx`` the late count holds. Its record per context holds the classes that either exposure delivered, so a class that the frame recorded before the grant is not counted again, and a second line past ``HEIGHT`` counts nothing. Only one exposure can still follow the old frame at the grant, because the grant comes with a start of frame that moves the other one on. A class raised before the grant and not yet delivered is reported as late, so none is lost in the allocation cycle and none reaches the new frame's context. We found no cycle that needs more than three counts of one class. The classes of ``inu_stg`` have no such path (W1), and whether a late class of the frame before makes the next frame bypass the temporal filter depends on which free context the allocator picks (W3).

The bypass after a bad frame holds where the frame before recorded its classes before its context was granted again. ``inu_tnr`` keeps what it collected, so a bad frame whose context goes to a later frame before the next frame arrives still makes that frame bypass, and the new owner's own classes, which land on the context after the grant, do not. A reference write error that reaches the filter between the next frame's arrival and its decision is caught by the write-error condition, as the interface note (Requests that meet) allows. The ``ENABLE`` mark holds for ``ENABLE`` toggled twice between frames (one mark, one bypass), for reset (which arms it while both buffers count as unwritten anyway), and for a long frame released without a partner, which leaves the mark to the next frame. It fails for a frame accepted before a disable that reaches the filter after the enable (W2). A reference write error that reaches the reading frame after its end of frame leaves the bypass of the frame after it open (W5). The changes add a few flip-flops and no storage worth counting.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1. A ring error of a frame whose context has been granted again. Default build, 64x8 frames, stagger 4, line pairs of 150 cycles, long starts of frame 1,300 cycles apart, the temporal filter on, write responses 450 cycles after the write. The memory holds the reference write responses (ID 1) from the first reference row of frame f-2 until 200 cycles after the long start of frame of g, so f-2 and f-1 keep their contexts. Frame f sends only its long exposure and is released with ``MISSING`` when its line 6 ends (S + 3 lines unpaired), about 930 cycles after its start of frame. Its context x is free at once, while the burst of line 6 is still to be written (interface note, Requests that meet). The long start of frame of g, at 1,300 cycles, finds x the only free context and takes it. The write of line 6 is answered with ``SLVERR`` at about 1,400 cycles, and ``inu_stg`` reports ``RING_ERR`` for x. The late path is that of ``inu_rx`` alone (architecture note, Errors), so ``inu_csr`` records the class on x. g, a whole frame, leaves with the frame error bit set and ``RING_ERR`` in ``FRAME_STATUS``, and the temporal filter finds it bad, so g+1 bypasses. The interface note (Requests that meet) counts the error for f and records it on no frame, and in the grant cycle itself its row for an error event in the allocation cycle loses it instead. Ring read data of a cut frame that return after the frame has left take the same path.
     - medium
     - Report an error on a ring burst whose context has been granted again through the late count, as ``inu_rx`` does. A bit per outstanding ring burst, set when its context is granted, marks the error as late, and ``inu_stg`` keeps one bit per context so that it counts ``RING_ERR`` once for that frame. The cheaper way is to record no class for such an error and say so in the interface note, as for reference reads after their frame. Either way the row for an error event in the allocation cycle must say which units it still applies to.
     - Fixed. ``inu_stg`` sees the grants and counts such an error without a context (architecture note, Errors), once for its frame. The interface row for an error event in the allocation cycle now names the frame it belongs to. ``ring_werr_after_regrant`` (this case at 82x10 frames) and ``ring_rerr_after_regrant`` (dropped reads of a cut frame) failed before the fix and pass, and ``ring_werr_after_two_regrants`` failed with one mark a context and passes.
   * - W2. A frame accepted before a disable reaches the filter after the enable. Default build, 64x8 frames, stagger 2, line pairs of 150 cycles, long starts of frame 1,300 cycles apart, the temporal filter on, the spatial filter off. The memory holds the reference write responses (ID 1) from the first reference row of frame a-2. a-1 reads a-2's buffer, so its row 0 read waits, its first beat stays at the head of the filter's input FIFO, and a waits behind it. ``ENABLE`` is cleared after the short start of frame of a and set again after that of a+1, so both starts of frame of a+1 are discarded. The memory then answers the held writes, a-1 passes, and a reaches the filter after the rise, takes the mark and bypasses, though it follows a-1 directly. a+2, the first frame accepted after ``ENABLE`` was set, finds the mark taken and a good frame before it, and is filtered against the reference that a wrote before the disable, with a+1 missing between them. That reference is what the bypass after enable of the requirements keeps out of the filter, and the rule before this change (the first frame to take a context after the rise) bypassed a+2 here. Which frame bypasses also rests on when a frame reaches the filter, which the ports do not show, so for a frame still in the block at the rise the notes give no outcome that can be checked at the ports.
     - medium
     - Let only a frame whose context was granted after the rise take the mark. ``inu_tnr`` already sees every grant. It keeps a bit per context, set at a grant while the mark is armed and cleared at a grant otherwise, and the first frame to reach the filter with its bit set bypasses and disarms the mark. A frame granted before the rise neither takes nor needs the mark, and a long frame released without a partner still leaves it to the next frame. The bypassed frame then follows from the starts of frame and the ``ENABLE`` write alone (interface note, Requests that meet).
     - Fixed with a stricter rule than proposed, because one mark still fails when ``ENABLE`` is cleared and set twice while a frame is in the block: a frame bypasses when a rise of ``ENABLE`` or a reset lies between the grant of the frame before it at the filter and its own grant (datapath note, Temporal filter). Section ``marks`` of the ``inu_tnr`` unit testbench runs the case of this row and the double toggle, and failed on the RTL before the fix. ``cut_no_context_mixed`` and ``tnr_first_after_enable_missing`` run it at the top level.
   * - W3. A late class of the frame before against the next frame's bypass. Default build, 64x8 frames, stagger 2, line pairs of 150 cycles, the temporal filter on, write responses after 20 cycles. Frame f (context x) is good and filtered, and has left with its writes answered when the long start of frame of g comes 3,000 cycles after its own, with all three contexts free. Between that start of frame and the short one of g, 300 cycles later, the short exposure sends a ninth line of f, which records ``GEOM_S`` for f. If g was granted x, the class is late, counted and on no frame, and ``inu_tnr``, which stopped collecting x at the grant, filters g against f's reference. If g was granted another context, the class lands on the free x, ``inu_tnr`` still collects it, and g bypasses. The notes do not give the order in which free contexts are granted, so a reader cannot tell which output is right, and the datapath note (the frame before "was bad, as recorded when the frame's first beat reaches the filter") reads as a bypass in both.
     - low
     - Make the outcome independent of the allocation. ``inu_rx`` passes each late class with the context of its frame, and ``inu_tnr`` adds a late class of the frame before, reported before the next frame arrives, to what it collected, so g bypasses either way. The interface row for an error of a frame whose context has been granted again then says that such a class still counts against the next frame at the filter. Stating the allocation order instead would let the model predict the output, but would keep the output depending on the allocator.
     - Closed by the notes. The datapath note (Temporal filter, frame decisions) now leaves it free whether such a class counts once a later start of frame has taken a context, because the frame's reference is whole either way. No test checks a document.
   * - W4. The interface note does not say when a frame whose line ``HEIGHT`` - 1 ends short leaves. Default build, 64x8 frames, line 7 of frame f ends with ``TLAST`` on its 10th of 32 beats, and nothing follows on the input. The architecture note (Ingress and pairing) ends f at once. The interface note says only that the line is padded (Errors), and that a frame whose rest is dropped ends at the next short start of frame (Overflow), so a reader can expect f, and the release of its context, either at once or only at the next short start of frame, which here never comes.
     - low
     - State in the interface note (Errors) that a frame whose line ``HEIGHT`` - 1 ends short, by ``TLAST`` or by an overflow after its first beat, is padded and sent without waiting for a later start of frame, and that one whose line ``HEIGHT`` - 1 loses its first beat waits for the next short start of frame.
     - Fixed as proposed in the interface note (Errors, the row of a short line, and Overflow). ``short_last_line_snr_off`` and ``short_last_line_snr_on`` run the case and check the end of frame and the free context.
   * - W5. A reference write error that reaches the reading frame after its end of frame, older than this change. Default build, 64x8 frames, the temporal filter on, ``DY`` -64. Frame f writes buffer B. The memory answers its rows 0 and 1, holds the later reference write responses until a few hundred cycles after the end of frame of f+1 has left, and then answers row 7 with ``SLVERR``. f+1 reads B, but at ``DY`` -64 only rows 0 and 1 (datapath note, Filtered pixels), so no read waits for row 7 and f+1 leaves first. Its own writes follow those of f on ID 1, so it still holds its context and records ``REF_ERR`` ("when it reads that buffer", interface note, Errors) after its end of frame. f+2 then bypasses if its first beat reached the filter after that, and is filtered otherwise, and the ports do not show which. The interface note leaves only the next frame's outcome free (Requests that meet), and does not say whether a reading frame that never reads the failed row records the class.
     - low
     - Record ``REF_ERR`` on the reading frame only for failed rows that it reads. The read gating makes it learn of them before the read, so the class is in place before its end of frame and before the next frame reaches the filter, and f+2 is filtered in the case above. Otherwise add the frame after the reading frame to the row of Requests that meet, with the order free.
     - Open
   * - W6. The interface note on this branch carries a merge fault. Its first 169 lines repeat its opening sections up to the context budget of Configuration and shadowing, and that section then holds two versions of the ``ENABLE`` paragraph between conflict markers. The first lacks the bypass after reset and the frame released without a partner, so a reader has two rules for the case of W2.
     - low
     - Keep the second version of the paragraph and drop the repeated lines and the markers.
     - Fixed. The note holds the second paragraph only and no repeated lines, which was read after the fix. No test covers a document.

Review of the partitions of inu_csr and the WIDTH clamp
-------------------------------------------------------

We reviewed two changes with the RTL, against the requirements, the interface note and the architecture note. The first splits ``inu_csr`` into ``inu_csr_bus``, ``inu_csr_sets_filter`` and ``inu_csr_sets_input`` for layout (architecture note, Settings distribution, Paths through a unit and Partitions). The second stores ``MAX_WIDTH`` for a write that leaves ``WIDTH`` above it (interface note, Register map). The claim under review is that the unit is cycle for cycle what it was at its ports, apart from the clamp, that no partition has an input-to-output path except the six of ``inu_csr`` in ``inu_csr_bus``, and that every signal between partitions leaves a flip-flop except the allocation index and its ok.

Each case below was worked by hand through the new RTL. The split holds in all of them. The grant is formed in each partition from ``ctx_alloc_i`` and the same index and ok, so the three copies of the newest context (the pointers of the two context partitions and the alloc register of ``inu_csr_bus``) move together, and ``APPLY`` and the pending fields cross from flip-flops, so every copy takes the pending set as it was before a write of the same cycle. The clamp holds as the interface note states it. We found one gap in the notes (X11).

We then compared the two units formally, outside the project. A miter holds the unit from before the split, renamed and with its own copy of the package, and the unit after it. Both take the same inputs, and an assertion checks in every cycle that every output is equal. The inputs are free, except that the first cycle is in reset and every context index at an input names one of the three contexts, as the assertions of ``inu_csr`` require. The runs were made with SymbiYosys.

- Plain BMC (``abc bmc3``) with the clamp taken out of a copy of the new pending set cleared 6 cycles from reset in 15 minutes and was stopped there. The step to the next cycle had run for over 10 minutes without an answer.
- We therefore strengthened the miter with the correspondence of every register of the two units. The sequencer, the allocator, the counters, the divider, the pending set and the selects match one to one, each old context matches the fields of the two context partitions, the old newest-context pointer matches both new ones, and the alloc fields of the old newest context match the alloc register of ``inu_csr_bus``. k-induction of depth 2 (``smtbmc`` with Bitwuzla) then proves the miter unbounded, in 3 to 5 minutes of wall time for each run. It was proved with the clamp taken out, on the default build and on the build of ``MAX_WIDTH`` 1280 and ``IN_BITS`` 10, and with the clamp in place on the default build when every ``GEOM`` write leaves ``WIDTH`` at or below ``MAX_WIDTH``.
- A copy of ``inu_csr_bus`` whose alloc register loads the pending fields at every grant, with or without ``APPLY``, fails the miter 4 cycles after reset, so the miter can fail.

The miter stays out of the project, because it needs a second copy of the unit from before the split, which the project does not keep, and because each proof runs for 3 to 5 minutes.

``syn/port_paths.tcl``, run on ``inu_csr`` and its three partitions alone, finds the six paths of the unit in ``inu_csr_bus`` and none in the context partitions, with the port bits that the architecture note lists (193 and 2,082, 870 and 973, 1,107 and 1,098). In the elaborated ``inu_csr_bus``, ``APPLY`` and the pending fields are wired straight from flip-flops, and the allocation index and its ok are 6 and 4 cells behind the hold flip-flops with no input in their cone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1. A grant without ``APPLY`` in the cycle in which a write to the pending set completes. Both context partitions copy their newest context into the granted one and point at it, the alloc register of ``inu_csr_bus`` keeps its value, and the write reaches the pending set alone.
     - none
     - No fault.
     - The miter (proved), the ``inu_csr`` unit test and ``regs_b2b``
   * - X2. A grant with ``APPLY`` in the cycle of a write. Every copy takes the pending set as it was before the write, ``APPLY`` clears, and the written value stays pending for a later ``APPLY``.
     - none
     - No fault.
     - The miter (proved), ``commit_takes_pending`` in ``inu_csr_bus`` and both context partitions, the ``inu_csr`` unit test
   * - X3. The write that sets ``APPLY`` lands in the cycle of a grant. ``APPLY`` crosses from its flip-flop, so all three partitions see it clear at that grant and commit at the next one. With ``APPLY`` already set, that grant commits and ``APPLY`` stays set for the next grant.
     - none
     - No fault.
     - The miter (proved), ``apply_taken_at_start_of_frame`` and ``commit_at_start_of_frame``, ``apply_between_sof``
   * - X4. A grant in the first cycle after reset. Context 0 is free and the lowest, both newest pointers are 0, and the alloc register holds the register defaults (``MAX_WIDTH``, ``HEIGHT`` 2160, ``STAGGER`` 0), which are the alloc fields of the old context 0. Context 0 is copied onto itself.
     - none
     - No fault.
     - The miter (proved from reset), the ``inu_csr`` unit test
   * - X5. Grants in two consecutive cycles. The second grant sees the hold bits of the first, takes the next free context and copies the first one, or the pending set if ``APPLY`` was written again in between.
     - none
     - No fault.
     - The miter (proved)
   * - X6. A consumer's select names the granted context in the cycle of the grant. The select is registered in the partition, and the struct shows the new context in the next cycle, as the unit did before.
     - none
     - No fault.
     - The miter (proved), the ``inu_csr`` unit test (each struct against contexts rebuilt from the register writes)
   * - X7. The alloc register of ``inu_csr_bus`` against the newest context, after reset, after each grant with and without ``APPLY``, after a drop of the newest context and after that context is granted again. The register loads what the grant commits and nothing else, and no context changes except at its grant, so the two stay equal.
     - none
     - No fault.
     - The miter, where it is one of the proved invariants, and ``committed_only_at_commit`` in ``inu_csr_bus``
   * - X8. A start of frame while all three contexts are held, and reset in the middle of a frame. With ok low no partition writes and the alloc register holds. Reset clears the holds and sets every copy to the defaults in the same cycle.
     - none
     - No fault.
     - The miter (proved), ``cut_no_context_long`` and ``reset_mid_frame``
   * - X9. ``WIDTH`` written as ``MAX_WIDTH`` + 2, as 8,191 on the 4096 build, and as 4,095 by a write of byte 0 alone over a stored 3,840. The merged value is compared, so each stores ``MAX_WIDTH``. A write of the ``HEIGHT`` bytes alone leaves ``WIDTH`` as it was, and an odd value or one below 64 is stored as written.
     - none
     - No fault.
     - ``width_above_max``, the ``inu_csr`` unit test (byte 1 alone, ``MAX_WIDTH`` + 2, random words and strobes against its register model)
   * - X10. Paths and crossings. The six paths of ``inu_csr`` lie in ``inu_csr_bus``, and the context partitions have none. Every signal between partitions leaves a flip-flop except the allocation index and its ok.
     - none
     - No fault.
     - ``syn/port_paths.tcl`` on the unit and its partitions, and ``make synth``
   * - X11. The known issues explain the crossing of the allocation index and its ok with the figures and argument of the input ready of ``inu_snr``, saying that only its short logic on each side keeps it inside the cycle. Here only the side in ``inu_csr_bus`` is short. In each context partition the index and ok form the write enable of every context flip-flop, 2,555 in ``inu_csr_sets_filter`` and 3,296 in ``inu_csr_sets_input``, so layout will put a buffer tree behind the input pins. Each layout times its own side against 880 ps, and after placement nothing times the two sides together.
     - low
     - State the crossing on its own in the known issues, with the fanout on the receiving side. Before a release, check the arrival at the output pins of ``inu_csr_bus`` from its layout against the input delay that the context partitions assume.
     - Open. No run covers it until the partitions of ``inu_csr`` are laid out.

Review of the reads ahead
-------------------------

We reviewed the temporal filter's reads ahead of the next frame (architecture note, Settings distribution and Reference buffers, interface note, DRAM layout and Requests that meet, datapath note, Temporal filter) with the RTL of ``inu_tnr``, against the requirements and the notes. We started from the cases worked while the change was designed, which this section replaces, and worked each case below by hand through the RTL. The cases in the last column were run on the default build. The copies of ``min_period_tnr_dense`` named there, whose frames read ahead in every frame, were run once and not kept, because they passed.

Most of the change holds. The select names the next frame for one cycle, and the struct shows that frame in the next cycle only. In that cycle the pipeline enable is low and the registers of the front and back partitions keep their contents, while those of the frame control take the next frame's geometry, bases and offsets and hold them for the check and the start. The frame control reads them only in its setup states, which cannot overlap a look-ahead, and the reader and the writer keep their own copies. The checks before a start ahead read the same records as the decision at the frame's start. A start ahead and a start after the decision exclude each other, because a look-ahead needs no start pending and a frame cannot reach its setup during one. The queue of frames cannot overflow, because the frame at the filter holds a context and is no longer queued.

Budgets. The change adds the 133 flip-flops that the architecture note counts (106 in the reader, 27 net in the frame control) and no RAM. ``syn/port_paths.tcl``, run on the partitions alone, gives 179, 426 and 390 input bits and 206, 103 and 364 output bits for ``inu_tnr_front``, ``inu_tnr_back`` and ``inu_tnr_ctrl``, and no input-to-output path in any of them. Inside ``inu_tnr_ctrl`` the reader has two such paths, from ``ref_pop_i`` and ``stop_i`` to ``ahead_lost_o``, which end at a flip-flop of the frame control. The long path runs from ``head_valid_i`` through the take, the reader's stop, the hand-over and the start ahead. With ``inu_tnr_ctrl`` mapped by Yosys to two-input gates, ``head_valid_i`` reaches a flip-flop through at most 15 gates, and its cone ends at 306 flip-flop bits. Layout will add three or four levels of buffers. At 20 to 35 ps a gate at the slow corner this is about 0.3 to 0.7 ns against the 1,292 ps that the port budget leaves, so we expect it to fit, but only ``make pnr UNIT=inu_tnr_ctrl`` can show it. In ``tnr_look_dropped_first`` the reads ahead of frame 2 start 23 cycles after its short start of frame and the first one leaves 42 cycles later, and the frame reaches the filter 518 cycles after its short start of frame. At a read latency of 450 cycles its first words therefore return about when its setup at the filter ends. The reads ahead hide the round trip because the frame's first beat waits about as long for its own ring read.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1. A frame that drops its reads ahead has read more than eight bursts. Frames of 64 x 15 at stagger 11, 86-cycle line pairs, long starts of frame 1,300 cycles apart, reads after 450 cycles, write responses after 20. Frame 2 starts its reads ahead at cycle 7,714. The write of reference row 11 of frame 1 is answered with ``SLVERR`` at 7,824. An output stall of 500 cycles from frame 2's first short line holds frame 1's last lines, so frame 2 reaches the filter at 8,343 and bypasses. A 64-pixel row uses 6 of the 16 words of its burst, and the other 10 free their FIFO space when they arrive, so once the first eight reads return the reader issues two more. Frame 2 has read rows 0 to 9 when it drops them. The interface note (DRAM layout) allows at most the first eight bursts, and the model and the DRAM checker follow it. The read FIFO limits reads ahead to 8 bursts in flight and 128 words held, so for rows of one burst (``WIDTH`` up to 170) a frame can read all its rows ahead.
     - low
     - The interface note now states that such a frame has read a leading part of its reads as a filtered frame, in the same order and under the same wait for write responses, and the model lists all of them as reads that it may make. A counter that stopped the reads ahead after eight bursts would only add logic.
     - ``tnr_look_dropped_held`` (passes). The output matches the model in every frame, so the drop with words in the read FIFO works.
   * - Y2. The record of an ``ENABLE`` rise is lost when the frame before's context is granted again. In ``tnr_first_after_enable_regranted`` the rise comes at cycle 2,690 and frame 2 takes context 0 at 2,869. Frame 1 (context 1) reaches the filter at 3,379, so frame 2's decision reads ``rise_between_q[0][1]``, which is set, and the look-ahead at 3,399 reads it too and does not read ahead. Frame 3 takes context 1 at 4,914, and that grant clears ``rise_between_q[0][1]``, which stands for the grants of frame 3 and frame 2 from then on. Frame 2 reaches the filter at 6,745, with frame 1 still the frame before, reads the cleared bit and is filtered against the reference written before the disable. The fault is older than the reads ahead (review case W2), and the look-ahead reads the same record.
     - high
     - Fixed. At every arrival each other context takes from its record the entry of the arriving frame's context (three flip-flops), and the bypass and the look-ahead read that bit when the frame before arrived after the context's grant, so a later grant of the frame before's context no longer changes it.
     - ``tnr_first_after_enable_regranted`` (passes).
   * - Y3. The frame before turns bad after the next frame's reads have started. A reference write error of the frame before (designer's case), and a ring read error on its last line.
     - none
     - No fault. The bypass is decided at the frame's start as before, and the reads are dropped there. A write error that reaches the filter after that start leaves the frame filtered with the failed rows read as failed reads, as the interface note (Requests that meet) allows. Copies of ``tnr_look_dropped_held`` with the stall one line later reach this order, which the model does not predict, so cases must keep clear of it.
     - ``tnr_look_dropped``, ``tnr_look_dropped_first``, ``tnr_look_ring_err`` (a ring read error on line 14 of frame 3, frame 4 drops its reads ahead)
   * - Y4. The order of frames at the filter. A short frame without partner reaches the filter ahead of a long frame granted earlier, and a long frame released without partner never reaches it.
     - none
     - No fault. The queue takes the short starts of frame, and a released long frame is never queued.
     - ``tnr_first_after_enable_missing``, copies of ``min_period_tnr_dense`` with frame 3's short exposure missing and with its long exposure missing, assertion ``arrival_in_order``
   * - Y5. ``DY`` at +64 and -64, with ``DX`` at +64, -64 and small values, changed on every frame at the minimum period. At +64 every read ahead waits until the running frame has every row answered, and at -64 it reads rows 0 and 1 only. The reader keeps the request frame's settings apart from those of the frame whose data it delivers, and the data side takes the new frame's settings only at the hand-over.
     - none
     - No fault.
     - ``tnr_look_offsets`` (reads ahead in every frame), ``tnr_offsets``
   * - Y6. Reset with reads ahead in flight, and in the cycles of a look-ahead. Every register of the look-ahead, the queue and the reader's two frames is reset, and the port registers follow the struct of context 0.
     - none
     - No fault.
     - ``tnr_look_reset`` (reset in frame 3's second line with reads outstanding, then four frames), ``reset_mid_tnr``
   * - Y7. A frame cut short while the next frame waits, and the drop of both frames' reads (``ahead_lost_o``). The class of the cut reaches the context within the 15 cycles that the frame control waits, so the next frame does not read ahead, and the drop is not reached.
     - none
     - No fault found. The 15 cycles are still a margin and not a bound (known issues).
     - Copies of ``min_period_tnr_dense`` with frame 3 cut after 12 short lines, after 13 short lines and 9 beats, and after 13 long lines and 5 beats. ``tnr_ref.m`` of ``make model``.
   * - Y8. ``ENABLE`` cleared and set between frames at the minimum period (200 cycles after a short frame and set 100 cycles later, or cleared and set 10 cycles apart).
     - none
     - No fault beyond Y2.
     - Copies of ``min_period_tnr_dense``, ``tnr_first_after_enable_missing``
   * - Y9. The frame before waits at the join for long lines that never come, and records ``GEOM_L`` only when a later long start of frame closes its long frame, about 6,600 cycles after the next frame was queued.
     - none
     - No fault. The next frame reads ahead only once the frame before has all the long lines that it will get and 15 cycles have passed since the end of the last long frame.
     - ``cut_open_long_refused``

Review of the late ring error count
-----------------------------------

We reviewed the count of a ring error whose frame has given up its context (architecture note, Errors) with the RTL, against the interface note (Requests that meet), first with one mark a context, then with two marks a context, and then with the record per numbered frame that replaced the marks. Each case below was run in the top-level testbench against the model. Every review confirmed the grant timing. An error of the old frame is delivered by the grant cycle and counted there against the old bits, or counted late, and none reaches the new frame. The new frame's first long beat leaves ``inu_rx`` from a register, so its first line is allocated no earlier than the cycle after the grant, which the assertion ``grant_before_new_line`` checks.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1. With one mark and one record a context, every grant replaced the record. Default build, 64x8 frames at stagger 4, the temporal filter on. Frame 1 has no short exposure and fails the ring writes of lines 0 and 6, answered 1,900 cycles late. Frame 2, also without a short exposure, and frame 3 take its context in turn. The error of line 0 is counted late after frame 2's grant, frame 3's grant replaces the record with frame 2's, and the error of line 6 is counted again, so ``ERR_CNT[4]`` reads 2.
     - low
     - Fixed. Each frame with ring lines has a record of its own (Z2).
     - ``ring_werr_after_two_regrants`` (failed with one mark, passes), ``unit/stg/stg_regrant``
   * - Z2. Two marks still share a record three frames back. Frames 2 to 4 have no short exposure and take context 0 in turn, and the failed ring write of frame 2 is answered 4,500 cycles late, after frame 5 took the context. Frames 2 and 3 share a record, so the failed write of frame 3 is not counted. A frame cut short whose dropped read fails 9,000 cycles late, after two long frames without a partner held its context, is counted twice or not at all in the same way.
     - low
     - Fixed. Every frame takes a number with its first ring line, the number travels with its ring traffic, and one record per number keeps the frame's count (architecture note, Errors).
     - ``ring_werr_after_three_regrants``, ``ring_rerr_after_three_regrants``, ``ring_rerr_after_three_regrants_under``, ``ring_werr_late_two_frames`` (failed with two marks, pass), ``unit/stg/stg_regrant``
   * - Z3. A record written for a number that a later frame has taken. Frame 0 records ``RING_ERR`` and keeps context 0 while its reference write responses are held, and 128 long frames without a short exposure take context 1 in turn, so frame 128 takes frame 0's number again. A failed ring write of frame 128 is answered about 3,000 cycles late. The grant of context 1 to frame 129 writes frame 128's record, and the grant of context 0 to frame 130 then overwrites it with frame 0's, so frame 128's error is not counted. With frame 0 clean and two failed writes of frame 128 answered on either side of frame 130's grant, the second is counted again.
     - low
     - Fixed. A number taken again is cleared from any context that still holds it, so the older frame's grant writes no record. By the 128-line bound no response of that frame can still come back.
     - ``ring_werr_number_reused``, ``ring_werr_number_reused_twice`` (failed before the fix, pass), and the 128-line bound by the assertions ``write_response_near_alloc`` and ``read_response_near_alloc`` of ``inu_stg``, on in every case
