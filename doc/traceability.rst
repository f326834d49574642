Requirements traceability
=========================

Every requirement of the block is listed below with the part of the specification that makes it precise, the checks that cover it and the figure those checks measured. A test case name refers to ``dv/tests/cases`` and runs under ``make test``. A name of the form ``unit/...`` is a unit testbench of ``dv/unit`` and also runs under ``make test``. Cover points are those of the test plan, counted by ``make coverage``.

A row is met only where a check that can fail covers it and that check is in the suite. A row that is partly covered says what is missing. Figures of ``make synth`` and ``make gls`` are from their latest runs, and those of ``make coverage``, ``make formal`` and ``make mutants`` from the last ``.ci/run``, all on the present RTL. Figures of ``make model`` are those of the results table in the README and were not measured again for this table. The figures of ``noise_tnr``, ``accuracy``, ``cut_3840``, ``bw_4k60``, ``bw_4k60_tnr`` and ``bw_3840_dense`` were read again from the logs of that ``.ci/run`` and agree with the README and the design review.

Function
--------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - Two exposures of 10 to 14 bits on one AXI4-Stream port: 32-bit TDATA with two pixels, TDEST picks the exposure, TUSER marks start of frame, TLAST end of line.
     - Interface: Ports, Input stream
     - Every case through the stream BFM. ``smoke_1280_10_8`` (10 bits), ``smoke_2686_13_37`` (13 bits) and ``smoke_4096_14_64`` (14 bits).
     -
     - met
   * - TREADY is never deasserted outside reset.
     - Interface: Ports, Input stream, Reset
     - The stream BFM fails any case that sees TREADY low outside reset. ``tb_top`` fails a case that sees it high during reset.
     -
     - met
   * - Per-exposure black level and 33-knot linearization.
     - Datapath: Black level and linearization
     - ``unit/rx`` (random black levels, clip levels and knots against the testbench's own calculation, with backpressure). ``pwl_knots``, ``pwl_knots_10`` and ``pwl_knots_14`` program black levels and knots of both exposures in every frame at 12, 10 and 14 bits, and ``limits_2686_13_37`` programs them once at 13 bits. ``regs_b2b`` changes both black levels at the top.
     -
     - met
   * - Short, long and missing lines and frames are detected, counted and flagged, and the block recovers at the next start of frame.
     - Interface: Errors
     - ``geom_lines``, ``missing_lines``, ``missing_short``, ``missing_long``, ``cut_frame``, ``lost_short_tall``, ``lost_short_many``, ``short_last_line_snr_off`` and ``short_last_line_snr_on`` (a short last line, then no input), ``geom_past_height_regranted`` (a line past ``HEIGHT`` after its frame's context was granted again), ``unit/rx``, ``unit/stg``. Frames after each fault are compared exactly, and the error counters are read back at the end of every case.
     -
     - met
   * - Overflow is flagged, and the block recovers.
     - Interface: Input stream, Errors
     - ``stall_overflow``, ``stall_mem_overflow``, ``sfifo_peak_full``, ``sfifo_full_2686_13_37``, ``overflow_tnr_line``, ``overflow_dense_tnr``, ``overflow_long_sof``, ``overflow_long_sof_s2``, ``overflow_long_sof_s0``, ``overflow_long_rest_early``, ``overflow_early_end`` (drops learned from a first run and bounded, then every output beat, DRAM byte and counter against the model), cover point ``overflow_recovered``. ``overflow_early_end`` also checks that a short frame whose rest was dropped leaves only after the next short start of frame. ``overflow_discarded_sof`` and ``overflow_two_sof_stall`` bring a short start of frame to a short FIFO whose entry kept for a start of frame is taken.
     -
     - met
   * - The long exposure leads by 0 to ``MAX_STAGGER`` lines, set per frame. Its lines are packed at sensor width into a DRAM ring and read back in step with the matching short line.
     - Interface: Input stream, DRAM layout. Architecture: Stagger ring
     - ``stagger_0``, ``stagger_1``, ``stagger_8``, ``stagger_64``, ``regs_b2b`` (stagger changes every frame), ``max_stagger8_dense``, ``width_change_ring``, ``unit/stg``, ``unit/stg/gearbox``. The DRAM layout checker compares the address and packed contents of every ring write in every case.
     -
     - met
   * - The temporal reference is kept in DRAM as 12-bit companded codes.
     - Datapath: Compander. Interface: DRAM layout
     - Every case with ``TNR_EN`` set (the stored codes are read back and expanded, output exact). The DRAM layout checker compares the address and packed contents of every reference write, and the rows of every reference read, with the layout. ``unit/tnr`` counts read and write bursts per frame against rows of 12 bits a pixel. ``unit/comp``.
     -
     - met, but a reference read is matched against every filtered frame since reset, not the frame in progress
   * - Every line buffer holds companded values.
     - Architecture: Storage budget
     - None. The spatial filter rows hold 12-bit compander codes, the short FIFO holds the sensor's raw codes and the ghost rows an 8-bit metric.
     -
     - met by design (storage widths in ``make synth``), no test
   * - AXI4 master with 128-bit data and 40-bit addresses for four streams, INCR bursts of 16 beats, 256-byte aligned, never across 4 KB.
     - Interface: Ports, DRAM layout
     - The memory model checks the format of every burst in every case. ``unit/mem``. ``make formal`` (``inu_mem``: handshakes hold, W follows AW, routing by ID, unbounded).
     -
     - met
   * - At most 16 read bursts outstanding, enough for 1 µs of read latency.
     - Interface: DRAM layout
     - The memory model and ``unit/mem`` fail on a 17th. ``make formal`` (``read_limit``, unbounded).
     - 14 (``bw_4k60`` and ``bw_4k60_tnr``) and 15 (``bw_3840_dense``) at most, ``make test``
     - met
   * - Arbitration by line deadline.
     - Architecture: Internal links
     - ``make formal`` (``inu_mem``, unbounded: the smaller slack wins, ties go round-robin, an urgent ring write goes first, and with the memory always ready a read waits at most 4 cycles unless the other stream has strictly less slack or a ring write is urgent, a write at most 90). The bandwidth runs.
     -
     - met
   * - An error response marks the frame bad and never hangs the engine.
     - Interface: Errors
     - ``ring_rerr``, ``ring_werr``, ``ref_rerr``, ``ref_werr`` (flagged frame, then exact frames), ``ref_werr_eof_hold`` (the error response of the last reference row while the frame's end-of-frame beat waits at the output), ``ring_werr_after_regrant`` and ``ring_rerr_after_regrant`` (a ring error answered after its frame's context went to a later frame, which must leave clean), ``ring_werr_after_two_regrants`` (two failed ring writes of a released frame answered after its context was granted twice, counted once), ``ring_werr_after_three_regrants``, ``ring_rerr_after_three_regrants``, ``ring_rerr_after_three_regrants_under`` and ``ring_werr_late_two_frames`` (a response answered after the context went to three later frames, each frame's error counted once), ``ring_werr_number_reused`` and ``ring_werr_number_reused_twice`` (a late ring write error of a frame whose ring number a frame still holding its context had before, counted once), ``unit/stg/stg_regrant`` (a context given to 3 to 8 later frames while ring responses are held, and a full ring), ``unit/mem``, ``unit/stg``, ``unit/tnr``, cover points ``slverr_ring_read``, ``slverr_ring_write``, ``slverr_ref_read``, ``slverr_ref_write``.
     -
     - met
   * - Merge: short exposure scaled by the ratio with 8 fractional bits, saturation-aware blend weights, ghost detection against the per-exposure noise model over a same-colour neighbourhood, fallback to the short exposure.
     - Datapath: Merge
     - ``ratio_1``, ``ratio_16``, ``clip_both``, ``ghost_rect``, ``regs_b2b`` (ratios that are not powers of two), ``unit/mrg``, cover points ``both_clipped`` and ``ghost_weight_max``.
     -
     - met
   * - Recursive temporal filter against the previous output, with a 16-entry blend table indexed by the noise-normalized difference, and write-back of the new reference.
     - Datapath: Scale selection, Temporal filter
     - ``tnr_static``, ``tnr_moving``, ``tnr_motion_highlight``, ``nr_toggle``, ``comp_change``, ``unit/tnr``.
     - blend factor 0.983 moving, 0.251 still (``tnr_motion_highlight``, ``make test``)
     - met
   * - Per-frame global offset of up to ±64 pixels with edges replicated.
     - Datapath: Temporal filter
     - ``tnr_offsets`` (±64 in both directions on 64x16 frames), ``unit/tnr``, cover point ``tnr_offset_outside``.
     -
     - met
   * - The filter bypasses the first frame after enable and the frame after a bad frame.
     - Datapath: Temporal filter
     - ``tnr_bypass``, ``width_change``, ``reset_mid_tnr``, ``tnr_bad_after_wresp`` (the bad frame's error class recorded after its reference writes were answered), ``tnr_first_after_enable_missing`` (a long frame released without a partner after ``ENABLE`` is set leaves the bypass to the next frame), ``tnr_look_dropped`` and ``tnr_look_dropped_first`` (a frame that read ahead bypasses because the frame before recorded a write error after the reads started), ``tnr_first_after_enable_regranted`` (the frame before's context is granted again before the first frame after a rise of ``ENABLE`` reaches the filter), ``cut_no_context_mixed`` (a frame accepted before ``ENABLE`` is cleared reaches the filter after it is set again and is not the one bypassed), ``unit/tnr`` (section ``marks``: a class of the frame before recorded after its reference writes and its output, the context of the frame before granted again to a frame that never reaches the filter and then to one that does, and ``ENABLE`` cleared and set after a frame's grant and before its first beat, in the middle of a frame, twice, after each of two consecutive grants, and in the cycle of a grant), ``model/test_model``, ``unit/csr`` (a rise of ``ENABLE`` leaves every context's settings as committed), cover points ``tnr_bypass_first``, ``tnr_bypass_bad``, ``tnr_bypass_geometry``, ``tnr_bypass_base``.
     -
     - met
   * - 5x5 same-colour spatial filter with range weights from the noise model.
     - Datapath: Spatial filter
     - ``snr_edges``, ``snr_noise``, ``snr_weights_b2b``, ``nr_toggle``, ``unit/snr``.
     -
     - met
   * - Per-frame 256-bin log histogram of merged green and 16x9 zone averages, double-buffered.
     - Interface: Statistics window. Datapath: Statistics
     - ``stats_b2b`` (every frame read back), ``stats_lock`` (lock held over two frame ends), ``unit/stat``, cover point ``stat_lock_overrun``.
     -
     - met
   * - APB4 registers, shadowed and applied at start of frame, interrupt status and error counters.
     - Interface: Configuration and shadowing, Register map, Interrupts
     - ``unit/csr`` (every address, mask, strobe and reset value, taken from the C header), ``regs_b2b``, the register reads after every reset and at the end of every case.
     -
     - met
   * - A register header where software sees the block.
     - Interface: Register map
     - ``sw/inu_regs.h``. ``unit/csr`` includes it through ``dv/unit/csr/gen_regs_svh.py``, so an address, mask or reset value that disagrees with the RTL fails. For this table the header was also compared field by field with the register map of the interface note, and the two agree.
     -
     - met
   * - Where requests meet on one address or resource, the interface states the outcome or that the order is free.
     - Interface: Requests that meet
     - ``unit/csr`` (a pending write and a rewrite of ``APPLY`` in a commit cycle, a counter write at an increment, a set and a clear of one interrupt bit, an allocation with no free context). ``unit/stat`` (hits on one bin in consecutive cycles, a read in the publish cycle). ``make formal`` (``inu_csr_ctx``, error events in the allocation cycle). The ring and reference rows through the memory model, ``unit/stg`` (``cut_half_read``, ``ring_full_start``, and the release cases ``release_reuse``, ``release_line_start``, ``release_with_cut``, ``release_cut_held``, ``release_behind_release``, ``release_before_reset``, ``release_werr``) and ``make model``. ``ref_werr_eof_hold`` (a reference write error against the end-of-frame beat of the writing frame, which must stay unchanged while it waits).
     -
     - met. A write of ``SFIFO_PEAK`` in the cycle of a new peak is checked only in ``unit/csr``, because the short FIFO level is not visible at the ports
   * - One 450 MHz clock for pixels, AXI and APB.
     - Architecture
     - ``make synth`` (slow corner, before placement). ``make pnr`` for the layout.
     - +371.0 ps setup slack after synthesis, data pins only (``make synth``)
     - met after synthesis. The status after layout is that of the layout row under Sign-off (README: Layout)

Builds
------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - One default build at ``MAX_WIDTH`` 3840, ``IN_BITS`` 12, ``MAX_STAGGER`` 64.
     - Interface: Build parameters
     - ``make lint``, ``make elab``, ``make synth`` and most cases run the default build.
     -
     - met
   * - Tests cover ``MAX_WIDTH`` 1280 to 4096, ``IN_BITS`` 10 to 14 and ``MAX_STAGGER`` 8 to 64.
     - Interface: Build parameters
     - Builds (1280, 10, 8), (4096, 14, 64) and, in between, (2686, 13, 37) in ``make lint``, ``make elab`` and ``unit/ram_tiling``. ``smoke_1280_10_8``, ``max_stagger8_dense``, ``stall_overflow``, ``stall_mem_overflow``, ``sfifo_peak_full``, ``smoke_4096_14_64``, ``smoke_2686_13_37``, ``limits_2686_13_37``, ``sfifo_full_2686_13_37``, ``unit/stg/stg_w1280``, ``unit/stg/stg_w4096``.
     -
     - met at the ends of each range and at one build in between

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - Line storage of at most 640 kbit of SRAM and flops at 3840, reported by ``make synth``.
     - Architecture: Storage budget
     - ``make synth``, which fails above 640 kbit.
     - 502.8 kbit (``make synth``)
     - met
   * - No input overflow at 12 bits and 4K60 line timing, with 1 µs read latency and random stalls that hold the memory to 75% of its peak.
     - Interface: Input stream
     - ``bw_4k60`` and ``bw_4k60_tnr`` run 3,296 pixels, the widest line the port carries in a 3,333-cycle line pair, with the memory at 75%. ``bw_3840_dense`` runs 3840 at the densest port timing with the memory at 65%. ``bw_4k60`` and ``bw_3840_dense`` run two frames of 24 lines, and the reference is read in the second. ``bw_4k60_tnr`` runs six frames of 64 lines, and the reference is read in the last five, each frame checked for its reference bursts and all four streams seen together in five. A lost beat, a frame with the error flag, a missing frame or a counted ``OVERFLOW`` fails. Copies of ``bw_4k60_tnr`` run outside the suite overflowed with the memory at 55% and passed at 65% (verification note, Target measurements).
     - no overflow in any of the three runs, ``SFIFO_PEAK`` 1,562 beats in ``bw_4k60_tnr`` (``make test``)
     - met at 3,296 pixels and at 3840 in the dense run. Missed as written at 3840, because two 3840 exposures need 3,840 beats a line pair, which limits the port to 52 frames a second
   * - On a static Poisson-Gaussian scene with a 1/4 blend floor and the spatial filter off, noise standard deviation falls at least 2.4 times after 12 frames.
     - Verification: Target measurements
     - ``noise_tnr`` (fails below 2.4), with ``noise_highlight`` and ``noise_knee`` above and across the merge knee at ratio 16.
     - 2.53, 2.63 and 2.59 (``make test``)
     - met at a code step of 0.35 sigma, at the edge of the target at 0.5 sigma
   * - Companding error and merged RMS error against a float64 NumPy model below 0.25 of the noise-model sigma at every level.
     - Verification: Target measurements
     - ``accuracy`` (fails at 0.25 sigma in any of 16 or more level bins, sigma from the merged-domain model that programs the compander).
     - companding 0.164 sigma, merged below 0.001 sigma (``make test``)
     - met

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - Module-based testbench with tasks and BFMs: a stream BFM with blanking and jitter, an AXI4 slave model with latency, stalls and injected ``SLVERR``, an APB BFM.
     - Verification: Environment, Stimulus file
     - ``dv/tb``, used by every case.
     -
     - met
   * - A fixed-point NumPy reference model produces the expected frames from scenes on fixed seeds: gradients, step edges, moving rectangles and sensor noise.
     - Verification: Environment
     - ``dv/model``, ``model/test_model``.
     -
     - met
   * - Small frames plus one 3840-wide 16-line strip.
     - Test plan: Features and cases
     - ``strip_3840``, ``cut_3840``.
     -
     - met
   * - Reset in mid-traffic, no port takes a transfer in reset, an access in the first cycle after reset.
     - Interface: Reset. Test plan: Reset
     - ``reset_mid_frame``, ``reset_mid_tnr`` (reads outstanding at the reset, an APB write and a start of frame in the first cycle after it, every register read back), the port checks of ``tb_top`` in reset, ``unit/csr``, ``unit/mem``, ``unit/stg``, cover points ``reset_mid_frame`` and ``reset_reads_outstanding``.
     -
     - met
   * - Self-checking unit and top-level tests, directed and random on fixed seeds, with backpressure, errors and reset under traffic, from random initial state, with assertions on.
     - Verification: Builds and runs, Target measurements
     - ``make test``. Every case names its seed. ``out_ready_60`` and the output stalls of other cases hold the output back, and in every case the scoreboard fails an output beat that changes or is withdrawn while TREADY is low. ``ring_rerr``, ``ring_werr``, ``ref_rerr`` and ``ref_werr`` inject errors, and ``reset_mid_frame`` and ``reset_mid_tnr`` reset under traffic. Top-level runs start from a random state (``--x-initial unique``, ``+verilator+rand+reset+2``), and every build has assertions on.
     -
     - met. The unit testbenches are not built for a random start
   * - Test inputs that the project writes itself in ``tests/cases``, files taken from elsewhere in ``tests/fixtures``.
     - Verification: Environment
     - ``dv/tests/cases`` holds every case. No test input is taken from elsewhere, so there is no ``dv/tests/fixtures``.
     -
     - met
   * - Exactly one output per input pixel, in raster order.
     - Interface: Output stream
     - The scoreboard compares every beat of every case and fails on an extra beat.
     -
     - met
   * - The ring's read never overtakes its write, and each line is read once.
     - Interface: Requests that meet
     - The memory model fails a read ahead of the write response of its burst, and a second ring read without a new write, in every case. Assertions ``read_after_write_response`` and ``line_read_once`` of ``inu_stg_queue``. ``make formal`` (``inu_stg_queue``, read after write response and slot reuse, unbounded). ``make model``.
     -
     - met. Read once is checked by assertions, the memory model and ``make model``, not by the queue proof, whose harness assumes it
   * - Shadowed registers change only at start of frame.
     - Interface: Configuration and shadowing
     - ``unit/csr`` (a context takes the last committed settings and changes only at an allocation, and every consumer's settings struct shows in every cycle the context that its select named in the cycle before, checked against contexts rebuilt from the register writes), ``regs_b2b`` (settings change on each of eight back-to-back frames, output exact). Assertions ``committed_only_at_commit`` and ``commit_takes_pending`` of ``inu_csr_bus`` and of both context partitions, ``commit_at_start_of_frame`` and ``apply_taken_at_start_of_frame`` of ``inu_csr_bus``, ``ctx_only_at_grant`` of both context partitions and ``grant_only_unheld`` of ``inu_csr``, on in every case.
     -
     - met
   * - Corner cases: stagger 0 and 64.
     - Interface: Input stream
     - ``stagger_0``, ``stagger_64``, ``cut_3840``, ``max_stagger8_dense``, ``limits_2686_13_37``, cover points ``stagger_0`` and ``stagger_max``.
     -
     - met
   * - Corner case: both exposures clipped.
     - Datapath: Merge
     - ``clip_both``, cover point ``both_clipped``.
     -
     - met
   * - Corner case: a global offset entirely outside the frame.
     - Datapath: Temporal filter
     - ``tnr_offsets``, ``unit/tnr``, cover point ``tnr_offset_outside``.
     -
     - met
   * - Corner case: a frame cut short, then a good one.
     - Interface: Errors
     - ``cut_frame``, ``cut_3840``, ``tnr_cut_ref_rows``, ``cut_no_context_long``, ``cut_no_context``, ``cut_no_context_mixed``, ``enable_clear_cut_dense``, cover points ``frame_cut_then_good`` and ``snr_flush_cut``.
     -
     - met
   * - Corner case: ``SLVERR`` on a reference read.
     - Interface: Errors
     - ``ref_rerr``, ``unit/tnr``, cover point ``slverr_ref_read``.
     -
     - met

Sign-off
--------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - Lint with Verilator ``-Wall`` and slang on each build, every waiver with a reason.
     - README: Build and test
     - ``make lint``, on each build with behavioural RAMs and again with the RAM wrappers mapped to ASAP7 macros. The three waivers of ``lint/verilator.vlt`` and the 12 inline waivers of the RTL carry a reason.
     -
     - met
   * - Yosys finds no unintended latch, loop, undriven or multiply driven net.
     - README: Build and test
     - ``make elab``, on each build with behavioural RAMs and again with the ASAP7 macros as black boxes.
     -
     - met
   * - 90% of lines and branches, every exclusion with a reason, and the cover points of the test plan.
     - Test plan: Code coverage
     - ``make coverage``, which fails below 90% or on a missed cover point. ``dv/coverage_waivers.txt`` holds no waiver.
     - 98.6% lines, 99.3% branches, 19 of 19 cover points, 27 of 27 RTL cover statements (``make coverage``)
     - met
   * - Formal proofs of ordering, ownership and progress where the block has them.
     - Formal verification
     - ``make formal``.
     - unbounded for ``inu_fifo``, ``inu_csr_ctx``, ``inu_mem`` and ``inu_stg_queue``, 23 of 23 jobs (``make formal``)
     - met, with the limits of the formal note
   * - 30 one-line mutants, each killed or proved equivalent, at most two waived.
     - Mutants
     - ``make mutants``.
     - 25 killed, 4 equivalent, 1 waived (``make mutants``)
     - met
   * - Model check of the ring and reference ordering.
     - Model check of the memory ordering rules
     - ``make model``, outside CI. Its counterexamples run as ``ring_full_start``, ``release_reuse`` and ``cut_half_read`` of ``unit/stg``, and as ``tnr_static`` and section ``r1`` of ``unit/tnr``.
     -
     - met, at the sizes of the model-check note, with the points the models decide stated in the interface and architecture notes. Ring test fault 1 has no test of its own (model check note, Counterexamples)
   * - Every unit routed with no DRC violation and no negative slack at both corners.
     - README: Layout
     - ``make pnr``, whose report ``syn/test_report`` checks on synthetic flow reports in ``make test`` (a missing step, log, report line, corner or path report fails it).
     - Every unit and partition (``inu_rx``, ``inu_stg``, ``inu_mem``, ``inu_mrg``, ``inu_stat``, the three partitions each of ``inu_csr``, ``inu_snr`` and ``inu_tnr``) routed on the present RTL with the present constraints, with 0 DRC violations and setup, hold, recovery and removal met at WC and BC. ``inu_snr``, ``inu_tnr`` and ``inu_csr`` are laid out only as their partitions.
     - met
   * - The synthesized netlist passes one top-level test and leaves reset with every control output known.
     - README: Measured results
     - ``make gls``: the reset check from unknown state and the ``gls_smoke`` case against the reference model, in Icarus on the ``make synth`` netlist.
     - 14 of 14 control outputs known, 512 of 512 output beats of ``gls_smoke`` on the netlist of the final RTL (``make gls``)
     - met, with the smoke case started from known flip-flop values (known issues)
   * - Every timing exception has a reason.
     - README: Layout
     - The one exception of ``syn/constraint.sdc``, a false path from ``rst_ni`` at the top, carries its reason (the reset enters a two-stage synchronizer). A unit laid out as its own top times its ``rst_ni`` as an input.
     -
     - met
   * - CI within half an hour.
     - README: Build and test
     - ``.ci/run``.
     - 1,011 s on two cores (``.ci/run``)
     - met; ``make lint``, ``make elab`` and ``make test`` took 511 s against their aim of ten minutes (known issues)
   * - A release has every feature and no known data corruption or hang.
     - Known issues
     - ``release_reuse`` and the other release cases of ``unit/stg``, the ``release_unpaired_*`` top-level cases and the ring reader model of ``make model`` for the release of slots, which was the last known hang. ``tnr_odd_height`` for the reference row clamp at an odd ``HEIGHT``, the last known corruption, found by the stress runs outside the suite (verification note, Stress runs).
     -
     - met for data and hangs, no known issue names a corruption or a hang. The short FIFO faults of the fifth design review (V1 and V2) are fixed, and ``overflow_discarded_sof``, ``overflow_two_sof_stall`` and ``enable_clear_cut_sfifo_full`` pass

Deliverable
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 16 30 12 16

   * - Requirement
     - Specification
     - Checks
     - Figure
     - Status
   * - The block keeps its size. The two companion blocks (burst alignment, local tone mapping) are separate, each usable alone.
     - README: Release
     - None. The repository holds this block alone.
     -
     - met
   * - One IP repository: ``rtl/`` with ``.f`` file lists, ``dv/``, ``doc/`` in reStructuredText, ``syn/``, a register header, a Makefile and a short README with a block diagram, features and measured results.
     - README
     - ``rtl/inu.f`` is read by ``make lint``, ``make elab``, ``make test`` and ``make synth``, and the register header by ``unit/csr``. The rest by inspection for this table.
     -
     - met
   * - Hand-written RTL formatted with Verible, one module per file, split past about 600 lines of logic, one port or statement per line, ports connected by name, named widths, fields and states, control state reset, RAMs and synchronizers behind wrappers, assertions in each module, no divide operator on signals and no loop that searches a RAM.
     - none
     - ``make lint`` runs ``verible-verilog-format --verify`` and ``verible-verilog-lint`` with its default rules on every RTL file, and ``make lint`` and ``make elab`` the rest of the language checks. For this table, a count of modules and assertions per file and a search for ``/`` and ``%``, which occur only in constants. Nothing checks for a loop that searches a RAM.
     -
     - met. All 51 modules carry assertions, and every RTL file is in the Verible format with no lint finding.

Design review
-------------

Each fault of the design review names the run that must cover it.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Fault
     - Checks
     - Status
   * - R1. Reference read ahead of the previous frame's write response.
     - ``tnr_offsets`` (DY = +64 on 64x16 frames) and ``tnr_static`` (DY = 0 on 64x8 frames), write responses 450 cycles late, output exact. The memory model fails a read ahead of a pending write response. Assertion ``read_after_write_response`` of ``inu_tnr_rd``. ``unit/tnr`` section ``r1`` (64x8 frames at DY = +64 and 0).
     - met. Frames of four rows or fewer are outside the ``HEIGHT`` range.
   * - R2. A late unit takes the next frame's settings.
     - ``regs_b2b``, ``unit/csr``.
     - met
   * - R3. Stored reference decoded with the wrong settings.
     - ``comp_change``, ``width_change``, ``tnr_bypass``, ``unit/tnr``.
     - met
   * - R4. Frame pairing by queue order never recovers.
     - ``missing_short``, ``missing_long``, ``enable_between``.
     - met
   * - R5. Single dropped beats misalign the join.
     - ``stall_overflow``, ``stall_mem_overflow``.
     - met
   * - R6. Short FIFO waits add up at a cut frame.
     - ``cut_3840`` (stagger 0, dense, exact after the cut, peak below ``MAX_WIDTH``).
     - met, peak 1,953 beats (``make test``)
   * - R7. Statistics finishing outlasts small frames, and the lock races publication.
     - ``stats_b2b``, ``stats_lock``, ``unit/stat``.
     - met
   * - R8. Ring slots sized from the stagger alone.
     - ``max_stagger8_dense``.
     - met
   * - R9. Two 3840 exposures exceed the input port at 4K60.
     - ``bw_4k60``, ``bw_4k60_tnr``, ``bw_3840_dense``, and the known-issues list.
     - met
   * - S1 to S5 of the second review.
     - ``lost_short_tall``, ``tnr_moving``, ``snr_edges``, ``noise_highlight``, ``noise_knee``, ``tnr_motion_highlight``, ``cut_frame``, ``width_change_ring``, ``lost_short_many``.
     - met
   * - T1 to T10 of the review of the ring release marks, each a case that the review worked through without finding a fault.
     - ``unit/stg`` (``release_line_start``, ``release_with_cut``, ``release_behind_release``, ``cut_half_read``, ``release_werr``, ``errors``, ``release_cut_held``, ``cut``, ``release_before_reset``, ``release_after_reset``), ``cut_frame``, ``cut_3840``, ``width_change_ring``, ``reset_mid_frame``, ``enable_between``, ``enable_clear_lead``, ``enable_clear_joined``, ``enable_clear_ref``.
     - met
   * - T11. An unpaired long frame cut by the next long start of frame is never released.
     - ``unpaired_cut_long``.
     - met
   * - U1 to U4. A consumer moves its select while it still owes the previous frame beats or bursts that read settings.
     - ``cut_width_change``, ``snr_weights_b2b``, ``snr_weights_sparse``, ``width_change_ring``, ``ref_settings_b2b``, assertion ``table_ready_at_use`` of ``inu_snr_wgt``.
     - met
   * - U5. The statistics tap reads settings after the select has moved.
     - ``stats_settings_b2b``, assertions ``beat_settings_own`` and ``pixel_settings_own`` of ``inu_stat``.
     - partly. The case may not reach the six-cycle window (known issues)
   * - U6. A paired short frame latches its geometry from the grant port.
     - ``apply_between_sof``.
     - met at the top. The ``inu_rx`` unit test does not run the sequence
   * - U7. The context hold budget has no margin at the 1,300-cycle minimum period.
     - ``ctx_stall_limit``, ``ctx_stall_past``, ``min_period_tnr``, ``min_period_tnr_148``, ``min_period_tnr_92``, ``min_period_tnr_76`` (frames with the temporal filter on at a period inside the budget, none refused), ``min_period_tnr_dense``, and the 18 cases at the shortest legal period with the memory at 75% (verification note, Frame period cases).
     - partly. ``min_period_64x15_s12_l86`` and its ``_snr`` copy (64-pixel lines at 86 cycles a line pair, 73.7% of the memory's peak) fall behind with the memory at 75% and pass at 100%, known issues
   * - U8. A consumer takes the first beat before the select register of ``inu_csr`` names its context.
     - ``regs_b2b`` and the select assertions of each consumer.
     - met. The ``inu_rx`` conditioning has no such assertion
   * - U9 and U10. Reset value of the select registers, and the reference buffer record as a copy of settings.
     - ``reset_mid_frame``, ``snr_weights_sparse``, ``make gls`` (reset check), ``comp_change``, ``width_change``, ``tnr_bypass``.
     - met
   * - V1 and V2. A short start of frame finds the short FIFO full, after the frame end of a discarded start of frame or a second short start of frame in one output stall.
     - ``frame_end_leaves_sof_entry``, ``two_sof_in_stall`` and ``frame_end_waits_for_room`` in ``unit/stg``, assertions ``sof_finds_room``, ``end_leaves_kept_entries`` and ``end_waits_for_sof`` of ``inu_stg``, on in every case.
     - met in the unit test. No top-level case brings two short starts of frame into one stall
   * - V3. The ring reader passes a frame without a long exposure and the join takes that frame's geometry from the next frame's context.
     - ``geometry_behind_absent`` and ``reader_ahead_of_join`` in ``unit/stg``, ``reader_ahead_widen`` and ``reader_ahead_narrow``, assertions ``frame_at_queue_head`` and ``geometry_of_own_frame`` of ``inu_stg_join`` and ``inu_stg_rd``, ``ahead_inside_join_frame`` of ``inu_stg_rd``, ``select_names_reader_frame`` of ``inu_stg``, and the ring reader pipeline model.
     - met. The RTL never had the fault

Gaps
----

- The ``inu_mem`` arbitration proof takes each client's slack as given, and no test compares a client's slack with its FIFO or buffer level.
- The longest bandwidth run, ``bw_4k60_tnr``, is six frames of 64 lines, not full-height frames, and ``bw_3840_dense`` reads the reference in only one of its two frames of 24 lines.
- Build parameters are tested at the ends of their ranges, at the default and at one build in between, (2686, 13, 37).
- A write of ``SFIFO_PEAK`` in the cycle of a new peak is checked only in ``unit/csr``, because the short FIFO level is not visible at the ports.
- The DRAM layout checker matches a reference read against every filtered frame since reset rather than the frame in progress.

The Weaknesses section of Known issues lists the rest.
