Design review
=============

The plan was reviewed before design work against the requirements alone. Every fault was shown with a concrete case worked through the plan. A second review of the plan added five cases. A third review took the change of the ring queue to release marks in the slot table, against the requirements and the plan alone, and found one gap in the notes, now closed, and no fault in the design. Every fault below is fixed in the specification, and the last column names the test case (``dv/tests/cases``), unit test (``dv/unit``) or assertion that covers it. A case that is not yet covered says so.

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
     - ``regs_b2b`` (settings changed on each of eight back-to-back frames) and the ``inu_csr`` unit test (a context takes the last committed settings and changes only at an allocation), with the shadowing assertions of ``inu_csr`` (``ctx_only_at_grant``, ``ctx_stable_while_held``) on in both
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
     - ``cut_3840`` (exact match after the cut, no overflow, ``SFIFO_PEAK`` read back and below ``MAX_WIDTH``; 1,952 beats in ``make test``)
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
     - ``bw_4k60`` and ``bw_3840_dense``, and the known-issues list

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
     - ``enable_between`` (disabled before a long start of frame). ``ENABLE`` cleared in the middle of a frame was not run, because the stimulus generator clears it only before a long start of frame.
   * - T11. A long frame is cut by the next long start of frame with fewer than S + 3 lines, no short start of frame having met it, and the next short frame pairs with the newer long frame (its own short frame is missing). The notes release an unpaired long frame at S + 3 lines, and one kept at a short start of frame without a partner also when the next long start of frame cuts it, but give no rule for this one. Built from them, its slots are never passed, the ring fills 127 lines later, and every later long line overflows until reset.
     - medium
     - The RTL already releases such a frame at the cut. The interface note (Errors) and the architecture note (Ingress and pairing) now state it.
     - ``unpaired_cut_long`` (four such frames cut after 1 to 4 lines, then a 144-line frame through the ring, compared exactly)
