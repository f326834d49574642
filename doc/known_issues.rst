Known issues
============

Each line is a missed target, a test that fails, a feature not yet built or a weakness found by review, with its reason. Tests listed here stay in the suite. A test named in ``dv/tests/known_issues.txt`` together with the text of its expected failure is reported as an expected failure when it fails with that text, and does not fail CI.

Targets
-------

- The input port carries two 3840-wide exposures at 52 frames a second, not 60. A 3840 line pair needs 3,840 beats on a port of one beat a cycle, and a 4K60 line has 3,333 cycles. No design behind this port can close it. The bandwidth target is therefore measured at 4K60 line timing at 3,296 pixels (``bw_4k60`` and ``bw_4k60_tnr``) and at 3840 at the densest port timing with the memory at 65% (``bw_3840_dense``).
- At a code step of 0.5 sigma the temporal-noise reduction sits at the target's edge (reference-model runs of ``noise_tnr`` at that step, outside any make target, gave 2.395 to 2.478 after 12 frames for seeds 43 to 45, against at least 2.4), because the reference is re-quantized in every frame. The ``noise_tnr`` run uses a step of 0.35 sigma.
- ``make lint``, ``make elab`` and ``make test`` meet their aim of ten minutes only on an otherwise quiet machine. In the last ``.ci/run`` (1,011 s on two cores, the other cores mostly idle) they took 511 s together. An earlier run on the same RTL, with a layout and a test campaign on the other cores, took 693 s for the three.
- ``min_period_64x15_s12_l86`` and its ``_snr`` copy fail and are listed in ``dv/tests/known_issues.txt`` (verification note, Frame period cases). At the 1,302-cycle period that the context budget sets, their frames need 73.7% of the memory's peak, and the case gives the memory 75%. The memory's queues then grow until a frame falls behind and a ring line of its long exposure is lost (``ring line 157`` and ``ring line 145`` in the DRAM checker). Both pass with the memory at 100%, as do the three other cases at the shortest period that failed before the temporal filter read ahead. The requirements set the 75% figure at 4K60 line timing, where these frames do not apply, so this is a margin of the memory and not a hang, but the interface note allows the timing.
- In runs outside the suite with the memory at 75%, write responses after 450 cycles, the temporal filter on and ``DY`` of 0, 172 x 16 frames at stagger 0 with 172-cycle line pairs (2,752-cycle period, 74.4% of the memory's peak) and 176 x 13 frames at stagger 4 with 176-cycle line pairs (2,330 cycles, 71.4%) lost a ring line in the same way, although ``period.py`` calls both legal. With write responses after 20 cycles the second passed and the first did not. Lines of 172 to 176 pixels move two bursts on each stream for little more than one burst of data.

Layout and gate-level check
---------------------------

The layout runs unit by unit, and partition by partition for ``inu_snr``, ``inu_tnr`` and ``inu_csr``, each as its own top from ``syn/config.mk`` and ``syn/constraint.sdc`` (``make pnr UNIT=...``). The runs are in the README (Layout). Every unit and partition meets every layout criterion with the present constraints on the present RTL.

- A unit laid out as partitions is never routed whole, so the wires between its partitions are timed only by ``make synth``, on the whole top before placement. Each partition meets its port budgets, and every signal between partitions leaves a register except the input ready of ``inu_snr``, which crosses from ``inu_snr_front`` into the table counter of ``inu_snr_mean``, and the allocation index and ok of ``inu_csr``, which are logic of the hold flip-flops of ``inu_csr_bus`` and end in the context writes of both context partitions. The budgets would accept up to 2,584 ps on that path, which has 2,172 ps, and only its short logic on each side keeps it well inside (design review, Review of the frame end, the shared select and the partitions). The crossing of ``inu_csr`` is short only in ``inu_csr_bus``. In each context partition the index and ok form the write enable of every context flip-flop (2,555 and 3,296), and after placement nothing times the two sides together (design review, Review of the partitions of inu_csr and the WIDTH clamp, X11, open).
- ``make pnr`` counts a net as routed when it has a wire, and does not check that the wire reaches every pin of the net. An open inside a routed net is caught only where the router or the flow reports it.
- Yosys prints the area of each cell type to three digits above 1,000 µm² (``1.01E+03``), and ``make synth`` sums these figures, so its area per unit carries that rounding.
- ``make synth`` is not repeatable to the cell: seven runs on the present RTL gave 86,254, 86,351, 86,607, 85,976, 85,958, 86,423 and 86,088 cells for ``inu_snr``, six 32,696, 32,781, 32,890, 32,890, 33,316 and 32,890 for ``inu_mrg`` and three 54,445, 54,503 and 54,445 for ``inu_csr``, and two on an earlier RTL 54,701 and 54,577 for ``inu_csr``. Each layout synthesizes its unit or partition again on its own, so its cell count differs from the ``make synth`` table too.
- The gate-level smoke case passes only from a known start (flip-flops at zero). On an earlier netlist, output beat 4 of the first frame had unknown pixel bits from an unknown start, traced to ``inu_mrg_window``: the RTL selects away a line-buffer word and a register that were never written, but the synthesized sum lets their unknown bits through in simulation. The smoke case from an unknown start was not run on the final netlist, so that start is covered only by the reset check of the whole netlist, which passes.
- The gate-level testbench is a reduced one (no stalls, interleaving, errors or resets, one case), because Icarus cannot read the top-level testbench and Verilator did not finish building the netlist of the RTL before the settings change (313,513 cells). The present netlist has 309,862 cells.

Area
----

The block goes into a SoC where SRAM is the largest cost, so these units are listed because their logic area is out of proportion to their job (figures from ``make synth``, standard cells only).

- ``inu_csr`` keeps its 1,956-bit register set four times in flip-flops (the pending set and three frame contexts), 8,190 flip-flops, 54,445 cells and 7,098 µm² or 17% of the standard-cell area. Its partitions added 11 flip-flops net (architecture note, Partitions). Removing the committed set saved 1,933 flip-flops, but the unit grew by about 5,600 cells and 40 µm², because the three-way selects of every consumer's fields now sit in it and a grant copies either the pending set or the newest context, a four-way select of the whole set. A register-file macro for the contexts, or contexts that hold only the per-frame fields, would do better.
- ``inu_tnr`` takes 11,293 µm² (28%) with 11,952 flip-flops, now in three partitions for layout. Most of them are in four 15-stage pipelined square roots (about 2,160 flip-flops) and the delay lines beside them (about 2,220).
- ``inu_snr`` takes 10,768 µm² and 86,088 cells, now in three partitions for layout. The spatial-by-range weight products now come from a table built once per frame, but 20 range-index multipliers (12 by 12 bits) and the normalization remain.

Weaknesses
----------

- A reference write error that reaches the reading frame after its end of frame leaves open whether the frame after it bypasses, and the notes do not say so (design review, W5, open).
- The temporal filter marks a failed reference read per 16-byte data beat, while the ring reader marks the whole burst. A memory that fails only some beats of a burst leaves fewer reference beats unfiltered than the interface note (Errors) implies. The testbench memory always fails whole bursts.
- No case reaches the drop of reads ahead when the frame before ends with fewer lines than ``HEIGHT`` (``ahead_lost_o`` of ``inu_tnr_rd``). Such a frame is cut or has overflowed, and its class reaches the context bits within the 15 cycles that the frame control waits after the next frame's short start of frame or the end of a long frame, so the next frame does not read ahead. The 15 cycles are a margin chosen by hand, not a bound taken from the RTL of ``inu_rx`` and ``inu_csr``. Only ``tnr_ref.m`` of ``make model`` checks the drop.
- The ``inu_tnr`` unit testbench sends each frame's short start of frame event right after its grant, a few cycles before the frame's first beat, so reads ahead seldom overlap a running frame there. The top-level cases run them, and the minimum-period cases start every read ahead.
- No case injects a read error on reads ahead that are then dropped. The interface note (Requests that meet) records no class for them, and the RTL records ``REF_ERR`` only for a beat that the filter takes.
- ``inu_tnr_ctrl`` keeps four failed reference rows per buffer. From the fifth failed row on, every later row of that buffer counts as failed, which the notes do not state and no case reaches.
- ``tnr_bad_after_wresp`` reaches the filter's decision as the fault report describes, but its end of frame of frame 1 is first offered before the line past ``HEIGHT`` arrives, so that beat's error bit is 0 and ``GEOM_S`` is checked through ``ERR_CNT`` and ``IRQ_STATUS`` instead of ``FRAME_STATUS``.
- The top-level testbench leaves the ``irq_o`` pin unread. Interrupts are checked only through ``IRQ_STATUS``, read at the end of each case, and in the ``inu_csr`` unit testbench.
- Mutant row 16 (the reset value of ``s0_valid_q`` in ``inu_snr_front`` set to 1) is waived. It changes no output, because the stage-0 registers load on every edge while reset is held, and eqy cannot follow the extra step through the line buffer and window pipeline (mutants note, Waiver).
- ``make lint`` waives three Verilator rules in ``lint/verilator.vlt`` (unused package parameters, the asynchronous reset that also appears in ``disable iff``, and the file name of the macro models), and 12 lines of the RTL carry an inline Verilator waiver with its reason beside it.
- The unit testbenches start from reset with their flip-flops at zero, not from a random state. Only the top-level cases run with random initial values.
- Nothing checks the RTL for a loop that searches a RAM. The rule rests on reading.
- The message models of ``make model`` leave out pixel data, read errors, short frames without a long partner, the limit of three contexts, the arbitration of ``inu_mem`` with its limit of 16 reads, and reference rows of more than one burst (model check note, What the models leave out).
- The cover statement ``cover_clear_kill`` of ``inu_stat_zone`` (a zone update killed by the clear of its bank) is reached only by the ``inu_stat`` unit testbench. It needs the end of frame of a frame discarded under ``STAT_LOCK`` and the next frame's first two beats on three consecutive cycles at the statistics tap, with a ``ZONE_W`` of 2. No top-level case brings two frames that close to the merge output (see ``stats_settings_b2b`` below).
- ``overflow_long_sof`` runs the short start of frame that takes over the context of a long frame whose start of frame beat was dropped (interface note, Overflow), and one that comes a cycle too late for it. The case reaches the drop by holding every memory request until the ring write buffer is full, which must happen within its 24-line frames, and the two outcomes differ at the ports only in the error classes of ``FRAME_STATUS``. That the takeover allocates no context, so that it needs no free one and takes no pending ``APPLY``, is checked only in the ``inu_rx`` unit test, because no case has every context held or an ``APPLY`` pending in that cycle.
- ``tnr_settings_b2b`` brings a frame to ``inu_tnr`` while the previous frame's last pixels are still in its blend pipeline only where that frame has no long exposure, so it is a bad frame (``MISSING``). In runs outside the suite, a next frame with both exposures never got there at 1 µs latency, with the output always ready or ready in 50 or 70% of the cycles. With a 16-cycle memory and the output ready in 60 or 70% of the cycles it got there behind the bypassed first frame in every seed tried, and behind a filtered frame in one seed of three. These runs were made before the ring reader read the next frame ahead of the join, and were not repeated since.
- A frame cut short is ended by the next start of frame of its exposure (interface note, Errors), as the requirements ask. If the sensor stops in the middle of a frame and sends no further start of frame, the cut frame stays in the block, because nothing else tells the block that the frame has ended. The same holds for a frame whose line ``HEIGHT`` - 1 lost its first beat to an overflow, which the interface note (Overflow) lets end only at the next short start of frame. A line ``HEIGHT`` - 1 that ends short in any other way ends its frame at once.
- The ring-queue proof (slot reuse and read after write response, unbounded by k-induction) rests on a contract of its neighbours: the ring writer keeps fewer than 128 lines waiting for write responses, and the ring reader reads, skips or returns a line only until a release reaches it. Both are argued from the RTL of ``inu_stg_wr``, ``inu_stg_rd`` and ``inu_rx`` and asserted for every slot in ``inu_stg_queue`` in every simulation (formal verification note, Helper invariants of ``inu_stg_queue``), but not proved, so traffic that no test drives could still break them. The frame numbers of the late ring error count rest on the same bound (architecture note, Errors). Which slots a release covers is taken from the queue itself. No cover task reaches reuse of a slot, which only the Verilator testbench reaches, and that each ring line is read once is checked by assertions, the memory model and ``make model``, not proved.
- While a ring burst waits for its write data, ``inu_mem`` issues no new read. A memory too slow for the input rate can therefore hold reads back for as long as it stays slow. Reads then wait, and the short FIFO absorbs the delay.
- The join reaches about 0.73 beats a cycle on 64-pixel lines, because the unused words of a line's last ring burst are fetched and dropped and each line start costs a cycle. Lines of 1,280 pixels and more run at one beat a cycle.
- A ring line is read only after the whole long line has its write responses. With long and short beats interleaved beat by beat at stagger 0 and 3840, the short FIFO would have to hold a whole short line plus the round trip, and a cut frame's flush on top of that can overflow it. Sensors send lines whole, and no case interleaves beats at that width.
- A reference write error that reaches the block after the next frame's first beat gives unfiltered rows in that frame instead of a bypass. The error is still counted and flagged.
- The longest bandwidth run, ``bw_4k60_tnr``, is six frames of 64 lines at 4K60 line timing (1.31 M cycles, 93 s on one core in ``make test``, 46 s of it simulation), with the ring and the reference write in all six frames and the reference read in the last five. No full-height run has been done, because one frame of 2,250 line slots is 7.5 M cycles, over four minutes of simulation at the rate of that run. ``bw_3840_dense`` is still two frames of 24 lines with the reference read only in the second.
- Between the ends of the build parameter ranges only one build, (2686, 13, 37), is run, by ``make lint``, ``make elab``, the macro tilings and three top-level cases. No other unit testbench runs it.
- The rule that every line buffer holds companded values is met in this reading: the short FIFO holds the sensor's own codes before linearization, the spatial filter's rows hold 12-bit companded codes, and the merge's ghost rows hold an 8-bit metric, which is smaller than a code. No test checks it beyond the storage widths that ``make synth`` reports.
- The cycle-level model of the ring reader (``make model``) runs at two slots and two lines of two bursts. It leaves out write and read errors, the fetch and unpack stages and frame events in the cycle of a long beat, and its progress check is one fixed drain policy (model check note, What the models leave out).
- The DRAM layout checker matches a reference read against every filtered frame since reset, not the frame in progress, so a stray read of a bypassed frame passes if another frame reads the same row of the same buffer. The reads that a frame drops when it bypasses after reading ahead are matched against that frame's reads as a filtered frame in order of output line, but only after the filtered frames, so in ``tnr_look_dropped``, where frame 6 reads the same rows of the same buffer, they are booked to frame 6 and their order is not checked. The checker does not check that reads ahead wait for the write responses of the rows they read. For a ring line cut by an abort or a release only the bytes it received are compared, because the interface note does not state what the rest of that burst holds. When two bypassed frames drop reads ahead of the same buffer, a read of the later frame that matches the next line of the earlier frame's list is booked to the earlier frame, and a later read can then match no list. ``tnr_look_dropped_twice`` fails this way, and 71 cases of the reads-ahead campaign did. In each of them the reads fit the lists when they are booked frame by frame in the order of the frames at the filter (verification note, Stress runs). A sound check needs to know which frame each read belongs to, or to search the bookings that keep the frames in their order at the filter, as the campaign did.
- A write of ``SFIFO_PEAK`` in the cycle of a new peak is checked only in the ``inu_csr`` unit testbench, because the short FIFO level is not visible at the ports. Arbitration by least slack has no simulation check, because the ports show only the granted request, and only the ``inu_mem`` proof covers it.
- ``stats_settings_b2b`` cannot show at the ports whether the next frame's first beat reaches the statistics tap within six cycles of the previous end of frame, the window of review case U5. On the RTL before the settings change the closest frames leave the output 44 cycles apart, and a frame with a long exposure follows at least 350 cycles after the frame before, which is close to one ring read latency of the case. These figures were not measured on the current RTL (design review, Review of the settings distribution, U5).
- The ``inu_mem`` arbitration proof takes each client's slack as given, and no test compares a client's slack with its FIFO or buffer level.
- The settings copies of the frame contexts are not proved, and the ``inu_mem`` wait bounds are proved only with an always-ready memory.
- In one random case outside the suite (dense timing, 64-pixel lines, temporal filter on, memory at 90%), the block counted one overflow and flagged the frame bad, and the output had the long exposure absent from line 3 beat 3 onward, while the memory saw lines 0 to 9 of that long frame written. Its seed and settings were not recorded. The overflow campaign (verification note, Stress runs) ran 1,855 cases in that setting. Of them, 95 overflowed, most losing the rest of a long frame from line 3 or 4, and every one followed the Errors section in output, DRAM and counters once the two rules that the campaign brought to light were stated. No long exposure was lost inside a line. The first differing beat of an overflowing frame lay inside its line in 45 of 301 overflowing cases and above the dropped line in 83, because the merge and the filters reach neighbouring pixels, so a first difference at line 3 beat 3 does not by itself show such a loss. The original case stays unexplained.
- The overflow check learns where beats were dropped from the output of a first run, so a drop that changes no output pixel and no DRAM byte is not pinned down, and only the visible outcome is checked. The short FIFO drops are bounded from below by the beats that the FIFO must hold, and in the output-stall cases from above with an allowance of 128 beats between the FIFO and the port, which the interface note does not state. With the spatial filter on, the case adds the two lines that the filter holds (384 beats in all at 256 pixels in ``enable_clear_cut_sfifo_full``). Long drops are checked by the output and every DRAM byte but not bounded, because the ring write buffer is not specified. A long line that lost its tail may be written in part or not at all, so a run of such lines ending in a dropped rest gives the same outcome as the rest dropped from the first of them, and the kinds of drop that a case expects are the explanation that the search finds first.
- The model has no timing, so a case names the point where the join has finished a short frame that ended early (``join_end``) and polls there until that frame has left. Where a case names none, the model writes every long line of that frame to the ring, which holds only when the long frame ends first. That is so in every overflow case, because a short frame whose rest was dropped ends only at the next short start of frame, which legal traffic sends after the next long start of frame. No case sends a short start of frame while the long frame of a short frame whose rest was dropped still arrives, so the discard of the later long lines is run only through a frame cut short (``cut_long_lead``, and ``enable_clear_cut_lead``, where the start of frame that cuts it arrives while ``ENABLE`` is clear).
- The spatial filter's weight table is ready 51 cycles after a frame's first beat is taken and first read 74 cycles after it at the smallest ``WIDTH`` of 64. Nothing stops firmware from programming a ``WIDTH`` below 42, and the first windows of such a frame would read a partly built table. Only the assertion ``table_ready_at_use`` of ``inu_snr_wgt`` would show it, and no test runs such a width. Any ``WIDTH`` below 64 is already outside the range of the register map, and no test checks the promise of the interface note for fields outside their range (never a hang, a lost beat or a broken frame structure).
- The mutants are drawn from every RTL line outside comments, declarations, directives and assertions, which includes the simulation-only code under the ``SYNTHESIS`` guard. Row 8 is such a line.
- The case generator counts an injected memory error from the burst after its command, which it writes before a start of frame of the frame that the error is meant for. Traffic of the frame before that the interface note places after that start of frame is counted too, and the error lands on it or one burst early. The block follows the note in each case below, which fail and stay in the suite (verification note, Stress runs):

  - ``ring_werr_after_cut_long``: the long frame before is cut without a partner in the middle of a line, and the release by the next long start of frame closes that line's last burst and writes it after the command.
  - ``ref_werr_after_cut_short``: the short frame before is cut at a line end, and its last reference row is written after the short start of frame that cuts it, so the frame after the one named is expected to bypass and does not.
  - ``ring_rerr_after_cut_short``: the short frame before is cut in the middle of a line, and the second burst of that ring line, which the padded beats need, is read after the command.

  The model has no timing, so the generator cannot tell how much of that traffic is left. Cases must not put such an error on the frame right after a cut frame.

- The testbench memory keeps an armed read or write error (``M rerr``, ``M werr``) over a reset. When the reset cuts the frame that the error was meant for before the burst that it names, the error hits a burst of a later frame, which the model does not expect. ``ring_rerr_before_reset`` fails this way, and the case passes without the reset. The memory should drop its armed errors at a reset, as the block forgets the bursts in flight.
- The testbench memory fails a write to any burst whose read is still open. That holds for the ring, but a frame cut short may have read reference rows ahead for lines it never sends, and the interface note (Requests that meet) leaves free the order of such a read and the next frame's write of the same row. ``tnr_cut_prefetch_rewritten`` fails this way. Frame 1 is cut after two lines, and frame 2, which has no long exposure and so reaches the temporal filter at once, writes row 8 of buffer A while the read of that row by frame 1 is still open (reads take 902 cycles). With the check limited to the ring, the case passes.
- The context budget of the interface note (Configuration and shadowing) is an upper bound, and output stalls between its limit and the stall of ``ctx_stall_past`` may or may not lose a frame, depending on latency. No case runs them (verification note, Context budget cases).
- The bound on the period of frames with a positive ``DY`` (interface note, Configuration and shadowing) was checked only with reads and write responses after 450 cycles and the memory at 100% (verification note, Stress runs). A memory held below its peak slows the catch-up of a frame after the wait, and no run measured by how much.
- Starts of frame that find no free context cut a short frame in ``cut_no_context`` and ``cut_no_context_mixed``, a long frame with a partner in ``cut_no_context_long`` and an open long frame in ``cut_open_long_refused``. No case of the suite has an ``APPLY`` pending when a start of frame is refused; only random cases of the frame start and end campaign ran that (verification note, Stress runs).
- The context budget of the interface note counts one context a frame period. A frame without a long exposure takes a context of its own, and a long frame cut in the middle of a line holds its context, and those of the short frames queued behind it, until the next long start of frame. Traffic with a few such frames in a row loses frames with short stalls or none, which 66 random cases of the frame start and end campaign did (verification note, Stress runs). The model follows such a loss only where the case names it.
- ``stagger_64`` (64-pixel lines, 1 µs latency) overflows when the memory is limited to 75%, with no output stall, although its average demand is about 56% of what the memory offers. Every line costs a whole burst on each of the four streams, and the read-ahead of one burst a line may be what limits it. This is outside the bandwidth target, which is stated at 4K60 line timing, and it has not been worked out.
- Test fault 1 of the ring message model (a skipped bad line 0, then a frame cut while line 1 is half read) has no test of its own. ``cut_half_read`` of the ``inu_stg`` unit testbench cuts a frame while a line is half read, but skips no bad line before it (model check note, Counterexamples).
- ``overflow_discarded_sof``, ``overflow_two_sof_stall`` and ``enable_clear_cut_sfifo_full`` bring a discarded and a paired, or two paired, short starts of frame into one output stall with the short FIFO full. In all three the discard comes from a clear ``ENABLE``. No top-level case discards such a start of frame for want of a context, and none brings three starts of frame into one stall, which the two entries kept for starts of frame rely on ``inu_rx`` to refuse (interface note, Input stream). Only the ``inu_stg`` unit testbench (``frame_end_leaves_sof_entry``, ``two_sof_in_stall``) runs them with an ingress model of its own, and the assertion ``sof_finds_room`` of ``inu_stg`` would show a short start of frame refused in any case.
- No top-level case restarts a short exposure while its paired long frame still holds S to S + 2 lines, so the rule that a long frame pairs with one short frame only, on which the two short FIFO entries kept for starts of frame rest, is checked at the top level only by the assertion ``sof_finds_room`` of ``inu_stg`` (design review, Review of the frame end, the shared select and the partitions, V4).
