Inuvik-ISP test plan
====================

We verify the features of the interface and datapath notes with top-level cases that are compared beat for beat with the reference model, and with the unit testbenches of the hardest units. A feature counts as covered when a case that exercises it passes. The points that no case reaches are in the known-issues list. Every top-level case starts from a random initial state (see the verification note), and every case and cover point below is run by ``make test`` and checked by ``make coverage``.

Features and cases
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Feature
     - Cases
     - Cover points
   * - Plain path through the ring, the default build, the builds at both ends of the tested ranges and the build in between
     - ``smoke``, ``smoke_1280_10_8``, ``smoke_4096_14_64``, ``smoke_2686_13_37``, ``strip_3840``
     -
   * - Black level and programmed 33-knot linearization per exposure, changed every frame
     - ``pwl_knots`` (12 bits), ``pwl_knots_10`` and ``pwl_knots_14`` (10 and 14 bits, with 66-pixel lines in the first frame, so that a ring line ends in a partly used byte), ``limits_2686_13_37`` (13 bits)
     -
   * - DRAM layout: ring and reference addresses, packing, strobes and zero fill
     - every case through the DRAM layout checker, contents compared wherever the model follows every line
     -
   * - Every unit in one short case, also run on the netlist by ``make gls``
     - ``gls_smoke``
     - ``ghost_weight_max``, ``tnr_bypass_first``
   * - Stagger from 0 to ``MAX_STAGGER``
     - ``stagger_0``, ``stagger_1``, ``stagger_8``, ``stagger_64``, ``max_stagger8_dense``, ``limits_2686_13_37`` (stagger 37 and 36 in the build whose ``MAX_STAGGER`` is 37)
     - ``stagger_0``, ``stagger_max``
   * - Merge: ratio, knee, clipping, ghost detection
     - ``ratio_1``, ``ratio_16``, ``clip_both``, ``ghost_rect``, ``accuracy``
     - ``both_clipped``, ``ghost_weight_max``
   * - Temporal filter: blend, offsets, bypass rules, compander change
     - ``tnr_static``, ``tnr_moving``, ``tnr_offsets``, ``tnr_bypass``, ``comp_change``, ``width_change``, ``nr_toggle``, ``noise_tnr``, ``tnr_motion_highlight``, ``tnr_odd_height`` (an odd ``HEIGHT`` of 11 with ``DY`` of 2 and 62, so that the row clamp lands on both parities below the last row), ``ghost_odd_height`` (13 rows, ``DY`` of -4 and 4, all three filters on), ``tnr_bad_after_wresp`` (a short line past ``HEIGHT`` 400 cycles after the last line of a filtered frame, after its last reference row was answered and while its end of frame is held at the output, so the next frame must bypass), ``tnr_first_after_enable_missing`` (``ENABLE`` cleared 300 cycles before a frame's long start of frame and set again 100 cycles after its short one, so both are discarded, then a long frame without a short exposure, released at S + 3 lines, so the next whole frame is the first to reach the filter and must bypass), ``tnr_look_dropped`` (the minimum-period timing of ``min_period_tnr_dense`` with a write error on reference row 12 of frame 3, which reaches the filter after frame 4 has started its reads ahead and before frame 4 is decided, so frame 4 bypasses and drops them), ``tnr_look_dropped_first`` (the same on frame 1, the first filtered frame, whose buffer no later frame reads), ``tnr_first_after_enable_regranted`` (``ENABLE`` cleared and set between the grants of a filtered frame and the next one, whose first beat is held at the join by ring write responses until the filtered frame has left and two later frames are granted, one of them with its context), ``tnr_look_dropped_held`` (the reads ahead of ``tnr_look_dropped_first`` held behind an output stall of 500 cycles, so that the frame reads ten bursts before it drops them), ``tnr_look_offsets`` (``DY`` and ``DX`` of +64, -64 and small values changed on every frame at the minimum period), ``tnr_look_reset`` (reset with reads ahead outstanding) and ``tnr_look_ring_err`` (a ring read error on the last line of the frame before, after the next frame has started its reads ahead)
     - ``tnr_bypass_first``, ``tnr_bypass_bad``, ``tnr_bypass_geometry``, ``tnr_bypass_base``, ``tnr_offset_outside``
   * - Spatial filter and its flush
     - ``snr_edges``, ``snr_noise``, ``snr_odd_height`` (11 and 9 rows), ``snr_weights_b2b`` (spatial and range weights changed on each of ten back-to-back frames), ``cut_frame``, ``cut_3840``
     - ``snr_flush_cut``
   * - Output stalls: ``m_axis_tready_i`` high in 60% of the cycles, chosen at random, with all three filters on
     - ``out_ready_60``
     -
   * - Output beat unchanged while ``m_axis_tready_i`` is low, checked in every case, and a reference write error response that arrives while the writing frame's end-of-frame beat waits (the output held for 500 cycles from the beat before that end of frame, write responses after 250 cycles)
     - every case, ``ref_werr_eof_hold``
     -
   * - Statistics, publish and lock
     - ``stats_b2b``, ``stats_lock``, ``unit/stat`` (among others a frame that ends under ``STAT_LOCK`` followed at the tap with no idle cycle by a frame of two-pixel zones, once in each bank, so that the clear of the bank meets the last zone update of the discarded frame. It reaches the cover statement ``cover_clear_kill`` of ``inu_stat_zone``)
     - ``stat_lock_overrun``
   * - Register shadowing and contexts
     - ``regs_b2b``, ``width_change_ring``, ``enable_between``, ``unit/csr`` (requests that meet on a register, among them a write of ``SFIFO_PEAK`` in the cycle of a new peak, and ``WIDTH`` written above ``MAX_WIDTH``, also through single byte strobes, read back and committed), ``width_above_max`` (``WIDTH`` written as 8190 and as ``MAX_WIDTH`` + 2 in the 1280 build between frames of 1,280-pixel lines, two of them with a short last line, then no input until each frame has left and freed its context, with ``GEOM`` read back after each)
     -
   * - Settings of the previous frame still in use at a frame start: a mid-line cut followed by a ``WIDTH`` change, reference writes of a frame whose successor has moved ``WIDTH`` and both bases, statistics settings on frames that queue at the merge, merge settings on frames whose first beat meets the previous frame's last beats at the merge's input, temporal filter and compander settings on frames whose first beat reaches the filter while the previous frame's last pixels are still being blended, ``APPLY`` between the two starts of frame of one frame, and frames that each find every context free (before and after a reset)
     - ``cut_width_change``, ``ref_settings_b2b``, ``stats_settings_b2b``, ``mrg_settings_b2b`` (64x8 frames on dense timing with the output ready in 50% of the cycles, ``RATIO``, ``KNEE`` and ``KNEE_LOG2`` changed on each, four of six without a long exposure so that they queue right behind the frame before, and the last long pixels of the other two on the knee ramp. It reaches the cover statement ``frame_start_waits`` of ``inu_mrg``), ``tnr_settings_b2b`` (four 64x8 frames with the temporal filter on and the output always ready, the compander, ``TNR_SCALE``, ``NR_SEL`` and ``BLEND_LUT`` changed on each and the offset on two. The third and fourth frames have no long exposure, so their first beats queue right behind the frame before, and the third frame's settings are applied between the second frame's two starts of frame, so its first beat arrives in the cycle after that frame's last one. A copy of the RTL in which ``inu_tnr`` moves its select without waiting for the drain fails on the assertion ``select_held_until_drained``, and with that assertion removed at output frame 1, line 7), ``apply_between_sof``, ``snr_weights_sparse``, ``reader_ahead_widen`` and ``reader_ahead_narrow`` (a frame without a long exposure at stagger 0 between a 64 x 8 and a 128 x 10 frame, and the other way round, the new geometry applied before the next long start of frame, while the last ring read of the first frame is still in flight)
     -
   * - ``ENABLE`` cleared while the long exposure leads, in a joined frame and while the last reference rows are written, each followed by ``ENABLE`` set again and a bypassed frame, and starts of frame that arrive while it is clear and end a cut long frame with a partner (``enable_clear_cut_long``), one without (``enable_clear_unpaired``) or a cut short frame (``enable_clear_cut_short``), each with a poll that the cut frame has left before ``ENABLE`` is set again. On dense 96 x 10 frames (``enable_clear_cut_dense``), ``ENABLE`` cleared between a frame's two starts of frame while the short frame before is cut mid-line, a long frame without a short exposure cut mid-line by a long start of frame that arrives while ``ENABLE`` is clear, and settings applied while it is clear, which the discarded long start of frame leaves pending and the next short start of frame takes once ``ENABLE`` is set between the two
     - ``enable_clear_lead``, ``enable_clear_joined``, ``enable_clear_ref``, ``enable_clear_cut_long``, ``enable_clear_unpaired``, ``enable_clear_cut_short``, ``enable_clear_cut_dense``
     -
   * - Output stalls against the context budget at the 1,300-cycle minimum period: stalls of the stated limit in every third frame, all frames delivered (``ctx_stall_limit``), and a stall that holds an end of frame past the third long start of frame after it, which loses that frame (``ctx_stall_past``). Without stalls, 16 frames of 64 x 11 at stagger 8 with the temporal filter on, 105-cycle line pairs, long starts of frame 1,365 cycles apart, reads after 450 cycles and write responses after 20, every frame delivered whole and ``MISSING`` never counted (``min_period_tnr``), and the same at the 1,300-cycle period for 148 x 7 at stagger 4 with 164-cycle line pairs, 92 x 10 at stagger 7 with 124 and 76 x 11 at stagger 8 with 102 (``min_period_tnr_148``, ``min_period_tnr_92``, ``min_period_tnr_76``) and 64 x 15 at stagger 11 with 86 (``min_period_tnr_dense``). With the memory at 75%, 16 frames at the shortest period that ``dv/model/period.py`` finds for each of 18 points of width 64 to 256, height 8 to 16, stagger 0 to ``HEIGHT`` - 3 and line pairs from the densest legal to 256 cycles, the spatial filter on and off, the temporal filter on and, in two, off (verification note, Frame period cases), two of them known issues. With the temporal filter on and a positive ``DY``, 16 frames at the shortest period that the wait of the first reference reads sets, for 172 x 8 at stagger 1 with ``DY`` of 64, 74 x 10 at stagger 7 with 62 and 64 x 11 at stagger 8 with 10, reads and write responses after 450 cycles and the memory at 100%, and ten frames of the first point with another scene and seed
     - ``ctx_stall_limit``, ``ctx_stall_past``, ``min_period_tnr``, ``min_period_tnr_148``, ``min_period_tnr_92``, ``min_period_tnr_76``, ``min_period_tnr_dense``, the 18 cases ``min_period_<width>x<height>_...``, the three cases ``min_period_dy_...``, ``tnr_offset_bottom_min_period``, ``model/test_model`` (each of them legal and at its shortest period)
     -
   * - Starts of frame that find every context held and end the frame in progress: a short one that cuts a short frame in the middle of its sixth line, with a poll that the cut frame has left before any later start of frame arrives (``cut_no_context``), and a long one that cuts a long frame in the middle of its seventh line while its short frame still arrives, whose later short lines are joined with the long exposure absent (``cut_no_context_long``), each followed by good frames. ``cut_no_context_mixed`` refuses one start of frame of a pair and discards the other because ``ENABLE`` is clear, in both orders, each after a short frame cut mid-line and with a poll that it has left. In ``cut_open_long_refused`` a long frame cut mid-line stays open behind two frames without a long exposure, so the long start of frame that ends it finds all three contexts held and is refused, and the short start of frame after it arrives while ``ENABLE`` is clear. A poll checks that the three frames leave before any start of frame is taken
     - ``cut_no_context``, ``cut_no_context_long``, ``cut_no_context_mixed``, ``cut_open_long_refused``
     -
   * - Geometry errors, cut and missing frames
     - ``geom_lines``, ``missing_lines``, ``cut_frame``, ``snr_one_row`` (frames cut to one line with the spatial filter on), ``tnr_cut_ref_rows`` (a filtered frame cut short, then frames that write the reference rows it left out), ``cut_long_lead`` (a short frame cut at line 11 while its long frame, 8 lines ahead, still arrives, so that the long lines after the join has finished it are discarded), ``missing_short``, ``missing_long``, ``lost_short_tall``, ``lost_short_many``, ``short_last_line_snr_off`` and ``short_last_line_snr_on`` (a last line of 16 of 46 beats in the last frame, then no input for 20,000 cycles, in which the frame must leave padded with its end of frame and free its context), ``geom_past_height_regranted`` (a short line past ``HEIGHT`` that arrives after the frame's freed context went to the next long frame, while reference write responses held back keep the other two contexts busy. It must count once in ``ERR_CNT`` and leave the next frame clean)
     - ``frame_cut_then_good``
   * - Ring slots and contexts of unpaired long frames: releases back to back and mixed with paired, cut and short-only frames, at stagger 2, 8, 16 and 64, with the memory at 1 µs, stalled to 5% or with 6,000-cycle reads, each case ending with two tall frames so that a range left unfreed overflows the ring
     - ``release_unpaired_burst``, ``release_unpaired_mix``, ``release_unpaired_s64``, ``release_unpaired_stall``, ``release_cut_slow_read``
     -
   * - Pairing window: a long frame cut at S + 2 lines or fewer without a partner is released (``unpaired_cut_long``), a short start of frame that finds S + 3 lines is joined with the long exposure absent (``late_short_lead``), and one that finds fewer than S lines keeps the long frame in progress, which is then cut with ``GEOM_L`` (``early_short_release``), paired with a later short start of frame or released past S + 2 lines (``early_short_pair``)
     - ``unpaired_cut_long``, ``late_short_lead``, ``early_short_release``, ``early_short_pair``
     -
   * - Error responses on each stream
     - ``ring_rerr``, ``ring_werr``, ``ref_rerr``, ``ref_werr``, ``ring_werr_released_regranted`` (reduced from a random campaign, a long frame released without a partner whose failed ring write returns after the next long start of frame took its context), ``ring_werr_unread_after_cut`` (a failed write of a long line that a frame cut short never reads, counted for that frame), ``ring_werr_after_regrant`` (a failed write of the line that releases a long frame without a short partner, answered after the next long frame has taken the freed context) and ``ring_rerr_after_regrant`` (a failed read of a line that a frame cut short fetched and dropped, answered after a later frame has taken that frame's context), in both of which the later frame must leave clean and ``ERR_CNT`` must count the error once, and ``ring_werr_after_two_regrants`` (two failed ring writes of a long frame released without a partner, answered 1,900 cycles late after its context was granted twice, counted once), ``ring_werr_after_three_regrants``, ``ring_rerr_after_three_regrants``, ``ring_rerr_after_three_regrants_under`` and ``ring_werr_late_two_frames`` (a ring response answered after its context went to three later frames, each frame's error counted once), and ``ring_werr_number_reused`` and ``ring_werr_number_reused_twice`` (a frame takes the ring number of an older frame that still holds its context, and its failed ring writes, answered late around the next grant of the older frame's context, count once) (verification note, Ring errors after a context is granted again)
     - ``slverr_ring_read``, ``slverr_ring_write``, ``slverr_ref_read``, ``slverr_ref_write``
   * - Two paired short starts of frame in one output stall with the short FIFO at its fill limit, each taking an entry kept for it, then exact frames
     - ``two_sof_in_stall`` in the ``inu_stg`` unit testbench
     -
   * - Geometry changed around a frame without a long exposure at stagger 0 and 1 µs latency, with two frames queued behind the one that the join finishes, widths rising and then falling
     - ``geometry_behind_absent`` in the ``inu_stg`` unit testbench
     -
   * - Ring reader on the next frame while the join finishes the frame before, with a new geometry on every frame, a frame without a long exposure and a frame cut short meanwhile
     - ``reader_ahead_of_join`` in the ``inu_stg`` unit testbench (it reaches the cover statements ``cover_read_ahead_of_join`` and ``cover_end_with_reader_ahead`` of ``inu_stg``), ``reader_ahead_widen``, ``reader_ahead_narrow``
     -
   * - Ring full at the start of a frame, every slot answered
     - ``ring_full_start`` in the ``inu_stg`` unit testbench
     -
   * - Ring slots of released long frames freed while their contexts are taken again at once
     - ``release_reuse`` in the ``inu_stg`` unit testbench
     -
   * - Ring releases against a line start, another release, a held cut frame, a reset and write errors
     - ``release_line_start``, ``release_with_cut``, ``release_cut_held``, ``release_behind_release``, ``release_before_reset`` and ``release_werr`` in the ``inu_stg`` unit testbench
     -
   * - Ring errors of a frame whose context has been granted to a later frame, with the testbench granting the contexts as ``inu_csr`` does: failed write responses of a long frame released without a partner and failed reads of a frame cut short, ending from five cycles before that grant to three cycles after it, a failed write and a failed read of one cut frame answered in the same cycle around that grant, errors of the frame that then holds the context, and random errors on cut, released and short-only frames
     - ``ring_late_write``, ``ring_late_read``, ``ring_late_both`` and ``ring_late_random`` in the ``inu_stg`` unit testbench (they reach the cover statements ``cover_ring_err_late`` and ``cover_ring_err_withheld`` of ``inu_stg``), ``unit/stg/stg_regrant`` (errors of two frames that held one context in turn, answered after a third frame took it, each counted once for its frame, and a failed read of a cut frame and a failed write response of a released frame, held while their context goes to 3 to 8 later frames with ring lines, with a one-line frame without a long exposure after each, then returned in either order, with a frame that fails twice, a frame named on ``err_o`` before, more later frames failing, an error at the next grant of the context, and a ring full of 128 lines behind the held read)
     -
   * - Short frame ended by a short start of frame that is discarded, while ``ENABLE`` is clear or with every context held, cut mid-line or between lines, after a whole frame, without a long frame, as the last frame before the input stops, and with the short FIFO full
     - ``enable_clear_cut_short``, ``enable_clear_cut_lead`` (a short frame cut between lines 4 and 5 while its long frame leads by 8 lines, with a join end and a poll, so that the frame leaves before its long frame ends), ``enable_clear_discard_b2b`` (the discarded short start of frame that ends a frame cut mid-line is followed three cycles later by another with no short frame open, then by a frame whose starts of frame are both discarded and in which ``ENABLE`` is set again before short line 3. A poll checks that only the cut frame has left, and ``STATUS.CTX_BUSY`` is read at 0), ``enable_clear_cut_sfifo_full`` (output stalls that fill the short FIFO and drop the rest of a frame, and last past a short start of frame that arrives while ``ENABLE`` is clear, which must end that frame. In the second stall a frame with both starts of frame taken follows the discarded one, see the known-issues list), ``unit/rx`` (the frame end expected from the testbench's own rule, on both exposures), ``discarded_sof_ends_frame``, ``frame_end_waits_for_room`` and ``frame_end_leaves_sof_entry`` (the frame end waits behind a full FIFO and the paired start of frame after it takes a kept entry) in the ``inu_stg`` unit testbench
     -
   * - Overflow of the short FIFO and recovery
     - ``stall_overflow`` (output stall), ``stall_mem_overflow`` (memory held at 2% of its bandwidth), ``sfifo_peak_full``, ``sfifo_full_2686_13_37`` (the short FIFO filled at a depth of 2,686), ``overflow_tnr_line`` (a short line padded in the middle of a filtered frame, then a bypassed and a filtered frame), ``overflow_dense_tnr`` (dense 64-pixel lines, the rest of a long frame dropped), ``overflow_long_sof`` (memory requests held until two long frames are dropped, the second from its start of frame, with the short start of frame one cycle after it and, in a second pair, two cycles after it), ``overflow_long_sof_s2`` and ``overflow_long_sof_s0`` (a long frame dropped from its first beat, at stagger 2 and 0), ``overflow_long_rest_early`` (a long frame dropped from line 2 at stagger 8, still paired), ``overflow_early_end`` (the rest of a short frame dropped while the long exposure leads by 8 of 32 lines. The frame must not leave before the next short start of frame, and every line of its long frame is written to the ring), ``overflow_discarded_sof`` (3840 x 8, the short FIFO held full by an output stall across a frame whose two starts of frame arrive while ``ENABLE`` is clear, then a paired short start of frame in the same stall) and ``overflow_two_sof_stall`` (two short starts of frame in one output stall with the FIFO full). Both pass
     - ``overflow_recovered``
   * - Reset under traffic and the first cycle after it
     - ``reset_mid_frame`` (plain path, stagger 8), ``reset_mid_tnr`` (temporal and spatial filters on)
     - ``reset_mid_frame``, ``reset_reads_outstanding``
   * - Bandwidth, noise and accuracy targets
     - ``bw_4k60``, ``bw_4k60_tnr`` (six frames of 64 lines at 4K60 line timing, the reference read in the last five and all four streams counted in each), ``bw_3840_dense``, ``noise_tnr``, ``noise_highlight``, ``noise_knee``, ``accuracy``
     -

Cover points
------------

Cover points come from two places. The case generator records which points the model reaches in frames whose output is compared (not ``any``), and the testbench prints its own counters (``cover:`` lines in the log). ``make coverage`` counts a point only from a passing case.

.. list-table::
   :header-rows: 1

   * - Point
     - Reached when
   * - ``stagger_0``, ``stagger_max``
     - a compared frame runs at stagger 0, or at the build's ``MAX_STAGGER``
   * - ``both_clipped``
     - a pixel has its long code at or above ``CLIP_L`` and its short code at full scale
   * - ``ghost_weight_max``
     - the ghost weight of a pixel with a present, unclipped long exposure is 256
   * - ``tnr_bypass_first``, ``tnr_bypass_bad``, ``tnr_bypass_geometry``, ``tnr_bypass_base``
     - the temporal filter bypasses a frame for that reason (first frame after enable or reset, frame after a bad frame, stored ``WIDTH`` or ``HEIGHT`` differs, stored base differs)
   * - ``tnr_offset_outside``
     - a filtered frame has ``DX`` or ``DY`` at least its width or height
   * - ``snr_flush_cut``
     - a frame cut short leaves the spatial filter
   * - ``frame_cut_then_good``
     - a cut frame is followed by an exactly compared frame
   * - ``stat_lock_overrun``
     - a frame ends while ``STAT_LOCK`` is set
   * - ``slverr_ring_read``, ``slverr_ring_write``, ``slverr_ref_read``, ``slverr_ref_write``
     - the memory model answers a burst of that stream with ``SLVERR``
   * - ``overflow_recovered``
     - a case counts ``OVERFLOW`` and its last frame is compared exactly
   * - ``reset_mid_frame``, ``reset_reads_outstanding``
     - a reset is asserted in mid-frame, and with read bursts outstanding

Code coverage
-------------

``make test`` builds every testbench with Verilator line and user coverage and with assertions on, so one run gives both the verdicts and the coverage. ``make coverage`` merges the data of all runs and reports line and branch coverage of ``rtl/`` per unit and in total, read from the merged coverage file. It takes the verdicts and data of the last full ``make test`` when that run was made on the same sources, testbenches, cases and scripts (``build/tb/results.json`` holds a hash of them), and otherwise runs the tests itself first. The target is 90% of lines and of branches. A point can be excluded only by a line in ``dv/coverage_waivers.txt`` (file, line range, reason), and the report lists every waiver and any waiver that no longer matches a point.

Assertions
----------

The testbenches of ``make test`` are built with the concurrent assertions of the RTL on. The invariant that shadowed registers change only at start of frame is stated on the three context registers, which hold every committed setting that the units see. A start of frame is a granted context allocation (``ctx_alloc_i`` and ``ctx_alloc_ok_o``), and a frame holds its context from the grant until both holds are released or the context is dropped. The holds are tracked from the ports by a register of their own, so an allocator that frees a context too early still fails the check.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - States
   * - ``committed_only_at_commit``
     - ``inu_csr_sets_filter``, ``inu_csr_sets_input``, ``inu_csr_bus``
     - The newest context holds its settings in every cycle without a commit, also when a grant without ``APPLY`` makes another context the newest. The newest context stands for the committed set. In ``inu_csr_bus`` the same holds for its register of the newest context's alloc fields.
   * - ``commit_takes_pending``
     - ``inu_csr_sets_filter``, ``inu_csr_sets_input``, ``inu_csr_bus``
     - A commit copies the pending set as it was before a write of the same cycle into the granted context, which becomes the newest, and its alloc fields into the register of ``inu_csr_bus``.
   * - ``commit_at_start_of_frame``
     - ``inu_csr_bus``
     - A commit happens only at a start of frame.
   * - ``apply_taken_at_start_of_frame``
     - ``inu_csr_bus``
     - A start of frame with ``APPLY`` pending commits.
   * - ``ctx_only_at_grant``
     - ``inu_csr_sets_filter``, ``inu_csr_sets_input``, per context
     - A context holds in every cycle in which it is not granted.
   * - ``grant_only_unheld``
     - ``inu_csr``, per context
     - A grant never names a context that its frame still holds, so with ``ctx_only_at_grant`` a context holds while its frame holds it.

Reset
-----

A reset fault asserts ``rst_ni`` for 20 to 40 cycles in the middle of a short line, and the case fails unless read bursts are outstanding at that moment. The frames cut by the reset are expected as ``any``, and frames that ended shortly before it as ``maybe``. In the first cycle after the reset an APB write of ``IRQ_ENABLE`` and a long start of frame start together: the write must complete, and the beat must be discarded because the block is disabled. Every register is then read back at its reset value, the block is programmed again from the reset state, and the following frames must match the model exactly, including the bypass of the first temporal frame.
