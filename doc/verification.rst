Inuvik-ISP verification
=======================

We verify the block against one transaction-level reference model, written from the interface and datapath notes without reading the RTL. The model turns a test case into a stimulus file and an expectation file. A module-based SystemVerilog testbench replays the stimulus through bus-functional models, compares every output beat with the expectation, and writes what it saw for the target measurements.

Environment
-----------

- ``dv/model``: the fixed-point NumPy model (``inu_model.py``), the float64 model of the same algorithms (``inu_float.py``), the scene generator (gradients, step edges, moving rectangles, Poisson-Gaussian noise on fixed seeds), the case generator and the target measurements.
- ``dv/tests/cases``: one JSON file per test case, kept in the repository and not generated. The generator expands it into ``stim.txt``, ``expect.txt`` and ``dram.txt`` in the build folder.
- ``dv/tb``: the testbench top ``tb_top``, the stream BFM, the AXI4 slave memory model, the DRAM layout checker, the APB BFM, the scoreboard and the cycle watchdog.
- ``dv/unit``: unit testbenches of the hardest units.

Stimulus file
-------------

One command a line, executed in order by one sequencer. Numbers are decimal unless marked hex.

.. list-table::
   :header-rows: 1

   * - Command
     - Meaning
   * - ``I n``
     - Stream idle for n cycles.
   * - ``B dest data user last``
     - One input beat (data hex, 8 digits).
   * - ``W addr data``
     - APB write (hex). The stream is idle while it runs.
   * - ``R addr data mask``
     - APB read, compared under the mask (hex).
   * - ``P addr data mask timeout``
     - Poll by APB reads until (read and mask) equals data (hex), failing after timeout cycles.
   * - ``M key value``
     - Memory model setting: ``rlat`` read latency in cycles, ``blat`` write response latency, ``bw`` percent of peak bandwidth, ``aready`` percent of cycles that offer ``AWREADY`` and ``ARREADY`` (0 holds every new request), ``rerr id n`` (SLVERR on the n-th read burst of ID id from now), ``werr id n`` (likewise for writes), ``rdelay id n cycles`` (the n-th read burst of ID id from now returns its data that many cycles after its address instead of after ``rlat``, and later bursts of that ID wait behind it), ``bhold id n`` (with n = 1 the write responses of ID id wait until a ``bhold id 0``, and those of the other ID pass them).
   * - ``S pct``
     - Output TREADY high with this probability in percent.
   * - ``T n``
     - Output TREADY held low for n cycles from now.
   * - ``H n need``
     - Output TREADY held low for n cycles once the beat before the next end-of-frame beat is taken, so that the end-of-frame beat is first offered during the hold. With need 1 the case fails unless a write error response arrives while an end-of-frame beat waits.
   * - ``Z n [reads]``
     - Reset asserted for n cycles at this point. With ``reads``, the case fails unless at least that many read bursts are outstanding when the reset is asserted.
   * - ``X addr data dest beat user last``
     - An APB write and a stream beat that start in the same cycle (hex address, data and beat).
   * - ``Q addr mask lo hi``
     - APB read printed in the log. The value under the mask must lie in lo to hi - 1 (decimal, hi 0 for no upper bound).
   * - ``E``
     - End: wait until the expectation is used up, then finish.

In ``B`` lines the data are 8 hex digits and the other fields decimal. ``W`` and ``R`` take hex. In ``P`` the timeout is decimal and the rest hex. In ``M rerr id n``, ``M werr id n`` and ``M rdelay id n cycles``, n = 1 names the next burst.

Expectation file
----------------

``F mode err`` opens an expected output frame. ``mode`` is ``exact`` (every beat compared), ``struct`` (beat count, line ends and flags compared, data not), ``any`` (any beats until the next start of frame, and the frame may be missing) or ``maybe`` (compared like ``exact``, but the next reset may cut it or drop it). ``err`` is ``0``, ``1`` or ``x``. ``D data user last`` is one output beat (data hex, 10 digits). ``Z`` marks a reset point, at which the scoreboard drops what is left of the frame in progress. A frame before the marker that the reset cuts or that never started fails the case unless its mode is ``any`` or ``maybe``. With ``err x`` the error bit of the ``D`` lines is written as 0 and ignored. An ``F any`` frame has no ``D`` lines.

A case JSON names the build (``MAX_WIDTH``, ``IN_BITS``, ``MAX_STAGGER``), the seed, the scene, register settings, timing (``blank``, ``dense`` or ``line`` with 3,333-cycle line slots, jitter), memory settings, output readiness, and per frame the geometry, stagger, register changes, injected faults and stalls. A ``measure`` field names the target that ``measure.py`` computes from ``out.txt``. With ``nr_rule`` set, the generator writes ``NR_CKNEE``, ``NR_CSLOPE`` and both high scales by the firmware rule of the datapath note. Statistics are checked with ``P``, ``R`` and ``W`` lines only: after the frame count in ``FRAME_STATUS`` and ``STAT_READY`` are seen, the check sets ``STAT_LOCK``, reads the bins and zones, unlocks and clears ``STAT_READY``.

A frame entry can also carry ``eof_stall`` (``cycles``, ``need_werr``), which writes an ``H`` line before the frame's last short line or before short line ``line``, and ``memory`` settings, applied before its first long beat, and an ``after`` action of kind ``memory``, applied after its last short line. Memory settings take ``bhold`` as [ID, 1 or 0]. An ``extra_lines`` fault of the short exposure with ``after_next_long`` set to n sends the lines past ``HEIGHT`` once the next frame has sent n long lines, instead of right after the frame's last line. An action that polls ``FRAME_STATUS`` (``poll``, ``status``, ``ctx_free``) fails after ``timeout`` cycles when that is given, and after 400,000 otherwise. A ``during`` action runs before the short line of the frame that its ``line`` names, so a statistics check there reads the bank of the frame before while this frame is still arriving. With ``apply_after_long`` set to n, the frame's settings and ``APPLY`` are written after long line n of the frame before, which must come ahead of that frame's short start of frame. A ``reset`` fault (``line``, ``beat``, ``cycles``, ``min_reads``) asserts the reset in that short line. The generator then expects the frames cut by the reset as ``any``, marks frames that ended less than 10,000 cycles before it as ``maybe``, reads every register back at its reset value and programs the next frame from the reset state.

``disable`` (``exp``, ``line``, ``beat``) clears ``ENABLE`` before that beat, ``enable_before`` sets it before the frame's long start of frame, and an ``after`` action of kind ``enable`` sets or clears it after ``wait`` cycles. The bypass after ``ENABLE`` is set follows from the order of the starts of frame and the ``ENABLE`` writes, so the model needs no timing for it. An ``after`` or ``during`` action of kind ``poll`` waits until ``FRAME_STATUS`` counts the frames that the model has sent by then. One of kind ``join_end`` tells the model that the join has finished the short exposure of a frame there (the frame of index ``frame``, by default its own), which decides the long lines that a short frame ended early still writes to the ring, and then polls the same way, so that no later long line arrives before that frame has left. The generator fails on a join end that comes before that short frame has ended, which for a frame whose rest was dropped is at the next short start of frame. In the first run of an overflow case both kinds of poll are a single read, because the model does not know the drops yet. On copies of the model with a wrong rule, ``cut_long_lead`` failed at the first long line written after the join end when those lines still went to the ring, ``enable_clear_cut_long`` failed at its poll when a long start of frame that arrives while ``ENABLE`` is clear left the cut frame open, and ``enable_clear_unpaired`` failed at the first reference byte when such a start of frame did not release the unpaired long frame. ``overflow_early_end`` failed at the first long line after the drop (ring line 52) when the dropped beat ended the short frame and released its long frame, and also when the frame waited for the next short start of frame but its later long lines were not written. It failed at its poll after frame 1 when the dropped beat ended the frame and only its long frame was waited for. A ``no_context`` fault (``exp``) tells the model that the frame's start of frame of that exposure finds every context held, because the model has no timing. The case then drives the output stall that makes it so. A frame's ``after_long_sof`` actions run right after its long start of frame beat, inside its first long line, which lets a memory setting such as ``bhold`` change between a grant and the write of that line. With ``short_sof_after`` set to n, the frame's first short line is sent inside its first long line, with its start of frame n cycles after the long one. The model learns from the stimulus which beats are taken in consecutive cycles. An ``after`` or ``during`` action of kind ``status`` waits for the frame count of the frame that left last and reads its error classes in ``FRAME_STATUS``. One of kind ``read`` waits for the frame count in the same way and reads the shadowed register at ``addr``, which must return the model's pending set. One of kind ``ctx_free`` waits for the frame count in the same way (a single read in the first run of an overflow case), then ``wait`` cycles more (2,000 by default) for the last reference write responses, and reads ``STATUS.CTX_BUSY`` at 0. The generator fails if the model still has a frame there that holds a context, because the model cannot tell which context that is. A frame whose ``width`` is above ``MAX_WIDTH`` is programmed with that value and sent with lines of ``MAX_WIDTH`` pixels, because the model stores ``MAX_WIDTH`` for it as the interface note states.

The generator idles the stream for 4,000 cycles before it arms a ring error, so that the traffic of the frame before has drained, unless the fault gives its own ``settle``. A ``ring_rerr`` fault with ``delay`` also returns its burst that many cycles after the address (``M rdelay``). With ``dropped`` set, it tells the model that the reader fetched that line before the join ended the frame early and dropped it, so the error records ``RING_ERR`` for the frame although no beat uses the line. The model has no timing, and the case must make sure that the line is fetched, or the armed error lands on a later frame. A ``ring_werr`` fault on a line that no short frame reads records ``RING_ERR`` for its frame in the same way. Such a line belongs to a long frame released without a partner, lies past the end of a short frame that ended early, or was cut short, and a line cut short writes its bursts up to the one that holds its last beat. The model counts the class in ``ERR_CNT`` and ``IRQ_STATUS`` and leaves the frame error bit and ``FRAME_STATUS`` open for it, unless a failed write of a line that the frame reads records the class too. A frame's own ``min_period`` replaces that of the case before its long start of frame. An action of kind ``counters`` waits for the frame count as ``status`` does and reads every ``ERR_CNT`` and the error bits of ``IRQ_STATUS`` from the model. One of kind ``query`` reads ``addr`` once with a ``Q`` line, and the value under ``mask`` must lie in ``lo`` to ``hi`` - 1. It states a condition of the case's own timing that the model cannot know, such as every context held right after a start of frame, and never a result of the model.

The final register check waits 2,000 cycles after the last frame before it reads the error counters. A ``final`` entry with ``settle`` shortens that wait, which only the gate-level case uses.

Output checks
-------------

The scoreboard drives ``m_axis_tready_i`` from the ``S``, ``T`` and ``H`` lines and compares every beat that is taken with the expectation, in order. The frame error bit must be 0 on every beat without end of frame.

In every case the scoreboard also checks the handshake. A beat that is offered while TREADY is low must be offered again in the next cycle, with TVALID high and the same TDATA, TUSER and TLAST. A change fails the case with the cycle, the beat as first offered and what the next cycle showed. A reset ends the check, and it starts afresh after the reset. The concurrent assertion ``a_out_hold`` states the same rule and fails in the same cycle, without the values. The log counts the cycles in which a beat waited, those in which an end-of-frame beat waited, and the write error responses that arrived while an end-of-frame beat waited (a ``cover:`` line), and it notes every write error response with its cycle.

A reference write error is the only error that can be recorded after a frame's end-of-frame beat is first offered (interface note, Output stream), and ``ref_werr_eof_hold`` makes one arrive while that beat waits. Frame 1 of five 64 x 8 frames with the temporal filter on gets ``SLVERR`` on the write of its last reference row, write responses take 250 cycles, and the output is held for 500 cycles from the beat before that frame's end of frame. In ``make test`` the end-of-frame beat was first offered in cycle 6,929 and the error response arrived in cycle 7,204, and the case fails unless an error response arrives while an end-of-frame beat waits. The frame error bit of that beat is ``x`` in the expectation, because the order of the two is free. We ran the case on a copy with the top as it was before the bit was held, and both the check and ``a_out_hold`` failed it. The beat was offered with user 2 and showed user 6 from cycle 7,209, five cycles after the error response.

Ring errors after a context is granted again
--------------------------------------------

A ring error can come back after its frame has given up its context and the context has gone to a later frame. The interface note (Requests that meet) counts it once for its own frame and records it on no frame. Two cases reach it, each with reference write responses held (``bhold``) so that an earlier frame keeps its context and the later frame must take the freed one:

- ``ring_werr_after_regrant``: 82 x 10 frames at stagger 7 with the temporal filter on, 142-cycle line pairs, write responses after 450 cycles. Frame 2 has no short exposure and is released at S + 3 lines, and the write of its line 9, the line that releases it, answers ``SLVERR``. Frame 3's long start of frame comes 1,420 cycles after frame 2's.
- ``ring_rerr_after_regrant``: 64 x 8 frames at stagger 2 on 200-cycle line pairs. Frame 1 has the temporal filter off and its short exposure is cut after four lines by frame 2's short start of frame, after the reader has fetched all eight long lines. The read of line 6 answers ``SLVERR`` 4,000 cycles after its address, so the join has dropped it and frame 1 has left long before.

Right after frame 3's long start of frame each case reads ``STATUS.CTX_BUSY`` at 7 and ``ERR_CNT[4]`` and ``IRQ_STATUS.RING_ERR`` at 0 (``query``), and the second case also reads the frame count at 2. After frame 3 has left, ``FRAME_STATUS`` must show no class, ``ERR_CNT[4]`` must read 1 with ``RING_ERR`` set in ``IRQ_STATUS``, and frame 4 must be filtered against frame 3. In ``make test`` frame 3's long start of frame was taken in cycle 7,245 and the write error response arrived in cycle 7,520 in the first case, and 5,400 and 7,331 for the read error in the second. On the block as it was before such an error was counted without a context, both cases failed at frame 3's end-of-frame beat, which carried the frame error bit. With that bit excused, ``FRAME_STATUS`` read 0x10 after frame 3, and with that read left out as well, frame 4 bypassed the temporal filter.

Five more cases give one context to several frames while a ring response is outstanding, and read every counter from the model at the end (``counters``). In ``ring_werr_after_two_regrants`` a 64 x 8 frame without a short exposure fails two ring writes, answered 1,900 cycles late, while two later frames take its context in turn, and ``ERR_CNT[4]`` must read 1. ``ring_werr_after_three_regrants``, ``ring_rerr_after_three_regrants`` and ``ring_rerr_after_three_regrants_under`` answer a failed ring write or a dropped ring read 4,500 or 9,000 cycles late, after the context has been granted away from two later frames with ring lines, and ``ERR_CNT[4]`` must read 2, 1 and 2. In ``ring_werr_late_two_frames`` held reference write responses keep frames 0 and 1 in their contexts while frames 2 to 4, 114 x 9 long frames without a short exposure, and then frame 5 take the third context in turn, and the failed ring writes of line 3 of frames 2 and 3 are answered after frame 5's grant, about 4,600 and 2,900 cycles after their data, so ``ERR_CNT[4]`` must read 2.

Two more cases let 128 frames with ring lines pass while one frame keeps its context, so that a ring number is taken again. Frame 0, a 64 x 8 frame at stagger 0 with the temporal filter on, keeps context 0 while its reference write responses are held, and 128 long frames without a short exposure take context 1 in turn, so frame 128 takes the number of frame 0. Frame 129 then takes context 1 and frame 130 context 0. In ``ring_werr_number_reused`` frame 0 records ``RING_ERR`` from a failed write of its line 2, a failed ring write of frame 128 is answered about 3,000 cycles late, after frame 130's grant, and ``ERR_CNT[4]`` must read 2. In ``ring_werr_number_reused_twice`` frame 0 records nothing, frame 128 runs at stagger 4 and fails the writes of its lines 0 and 5, answered about 2,150 cycles late on either side of the grant to frame 130, and ``ERR_CNT[4]`` must read 1. Right after the long start of frame of frame 130 each case reads ``STATUS.CTX_BUSY`` at 1 and ``ERR_CNT[4]`` at 1 (``query``), and the second case also reads ``ERR_CNT[4]`` at 0 after that of frame 129.

``unit/stg/stg_regrant`` gives one context to more later frames in the ``inu_stg`` unit testbench, while ring responses of earlier frames are held. The testbench grants the contexts as ``inu_csr`` does and takes the frame of every ring line from the line's first beat, so it expects a frame's late errors to count once, unless ``err_o`` named that frame before, whatever the RTL keeps. A miscount fails with the frame, its context and the counts expected and seen. The runs are these:

- Two runs. Two long frames without a partner take context 0 in turn while the write responses of their last lines are held, and a third frame takes it. The responses return after that grant. In one run both frames fail and each must count once. In the other only the first fails, and ``err_o`` has named it for an earlier line, so it counts nothing.
- 48 runs. Frame 0 is cut by a frame end while the reads of two of its dropped lines are in flight, and the memory holds back the failed first of them. Frame 1, a long frame released without a partner, fails its write and the memory holds its response. Context 0 then goes to 3 to 8 later one-line long frames released without a partner, with a one-line frame without a long exposure after each. The read returns 40 cycles before or after the write response. Variants fail the second read as well, fail a write of frame 0 while it holds its context, or fail the writes of two later frames, which return behind the held response.
- 18 runs in which the write of the frame that held context 0 before the last grant fails and returns from five cycles before to three cycles after that grant, at 3 and 8 later frames. It must be named on ``err_o`` or counted late, once, and the testbench fails unless both outcomes occur among the 18 runs.
- One run in which the held read keeps the ring full. Long frames of 12 lines without a partner fill all 128 slots behind it, and the failed write response of the ninth waits from before the ring is full. The testbench keeps long frames at their start of frame while the ring is full, so no line is refused, and six frames without a long exposure pass meanwhile. Long frames fail writes on the way, one while it holds context 0 and one near a grant. Then the held response returns, failed, with two failed writes of the tenth long frame behind it, and the read after them.

A random campaign ran 5,791 cases on the default build against the record per numbered frame, with the seed of each recorded and the script not committed. The cases had 64 to 128 pixel lines, 8 to 12 lines, stagger 0 to 8, the temporal filter on or off, and 6 to 14 frames mixing whole, long-only, short-only and cut frames, with reference write responses held, ring write responses 450 to 20,000 cycles late, ring reads up to 20,000 cycles late and one to four ring errors each, and every case read the counters and ``FRAME_STATUS`` from the model at its end. Up to 12 grants passed while an error response was out, and in 381 cases the ring filled. No case showed the block departing from the interface note. Three cases failed because a start of frame found no free context, which the generator should have avoided at such latencies. The same generator, run on a copy of the block with two marks a context, failed 63 of 610 cases with two or more grants while an error was out.

DRAM layout file
----------------

The model lists, in the order the block must write them, every ring line that the ingress accepts and every reference row that a frame with ``TNR_EN`` writes, packed by the generator as the DRAM layout of the interface note gives it, and for every filtered frame the reference rows and bursts that its output rows need. For a frame that bypasses only because the frame before it turned bad, while its read buffer holds its ``WIDTH``, ``HEIGHT`` and base and no rise of ``ENABLE`` makes it the first after enable, the file lists the reads that it may have issued ahead and dropped (interface note, DRAM layout): every read that it would make as a filtered frame, with its own ``DX`` and ``DY``, in order of output line, of which it may have issued any leading part. A line cut by an abort or a release is listed as partial, with only the bytes it received. ``Z`` marks a reset. The checker ``inu_tb_dram_check`` takes every AXI burst at the ports and compares it with that list:

- Every ring address must be ``RING_BASE`` + 256 · (P_ring · s + b) with s below 128 and b below the line's bursts, P_ring computed by the checker from the build parameters. A line's bursts go to one slot in order from burst 0, and lines are written in the order they were accepted. A partial line may be written in part or not at all.
- Every written byte of a line or row must equal the packed value, with its strobe high. Bytes past the line's last bit must have their strobe low, and the bits of a partly used byte past the last pixel must be 0.
- Every reference write must fall in a row that a frame writes, each burst once per frame, and every row of a frame must be written by the end of the case. A frame cut short writes only the rows it received, and the file lists only those. A write is booked to the first frame on its buffer that writes its row and has not yet written its burst, so a later frame's write of the rows that a cut frame left out is booked to the later frame.
- Every reference read must fall in a row that a filtered frame reads at its offset, or be one of the reads ahead listed for a bypassed frame, and every burst that the model needs for an output row must be read. Reads ahead are allowed and never required. They are taken in order of output line, so a read of a later line while an earlier listed line still has a burst to come is not taken, and each listed burst is taken once. The checker does not know which frame is in progress, so a read is matched first against every filtered frame between two resets and only then against the reads ahead, and a stray read of a bypassed frame passes where another frame reads the same row of the same buffer. On a copy of ``tnr_look_dropped_first`` whose list of reads ahead was cut to seven bursts, put out of line order or moved down by one row, the checker failed with one reference read that matches no row.
- A ring read must name a slot holding a checked line and a burst below that line's count.

Cases whose counters come from the case file carry no contents, and only the addresses are checked. A reference write then needs only to fall within ``HEIGHT`` rows of a buffer that some frame writes.

Overflow cases
--------------

Where a buffer first fills depends on timing that the model does not have, so the model takes the drops as given: the exposure, frame, line and beat of every beat that found no room. A case with an ``overflow`` entry (the frames that may overflow, the ``OVERFLOW`` count, optionally a ``backlog``, the expected kinds of drop, drops that must be among those found and drops to start from) runs twice on the same stimulus:

- The first run compares the frames before the first overflowing frame and the DRAM addresses, and logs every input and output beat with its cycle.
- ``overflow.py`` compares the logged output with the model frame by frame. At each departure it tries single drops at the start of that line and the two lines on either side, of either exposure, and the tails of those lines, each replayed from a copy of the model, and keeps the drop that moves the departure furthest, until the whole output matches. A departure in a frame that the case does not name, or one that no drop explains, fails. A case on 3840-pixel frames states its drops as a start (``start``), because each tried tail costs a replay and a line has 1,920 of them. The search then only confirms that those drops explain the output, and the bounds below check each of them.
- Each short drop is checked against the FIFO. The short beats taken in, less the output beats by that cycle that took an entry from the FIFO (a beat that pads a short line or a dropped rest of frame takes none), must reach the fill limit of ``MAX_WIDTH`` - 2, and with a ``backlog`` they must not pass ``MAX_WIDTH`` plus the backlog, because the entries kept for starts of frame can hold two more beats.
- The second run gives the model those drops and compares every output beat, every DRAM byte and every counter. Its output log must equal that of the first run cycle for cycle.

A wrong drop fails the second run. We gave second runs wrong drops by hand, on copies of their run folders: ``stall_overflow`` with its frame ended one line early, one line late, or padded from one beat early, ``overflow_tnr_line`` with its frame ended after the padded line or with no drop at all, ``stall_mem_overflow`` with one long line fewer dropped, and ``overflow_dense_tnr`` with one long line more dropped or only a tail dropped. Each failed at the first differing output beat or ring byte, and the learned drops passed. An access that matches nothing is excused only by a following reset, because the model does not follow the line or frame that a reset cuts.

The testbench writes every output beat to ``out.txt`` as ``cycle data user last`` for the target measurements.

Context budget cases
--------------------

The context budget of the interface note (Configuration and shadowing) is an upper bound. In ``ctx_stall_limit`` (64 x 8 frames, stagger 3, 150-cycle lines, 1,300-cycle period) the stated stall limit is 450 cycles, while a frame was held about 2,630 cycles without a stall and 2,700 with it in runs of the case, against the 3,900 that three periods give. No make target reports the hold.

``ctx_stall_past`` stalls the output for 2,600 cycles. That is long enough for the loss of a frame to follow from the interface rules alone, because the end of frame cannot leave before the ring read of the frame's last long line. The stall is longer than the 512 cycles of the Input stream section, which the short FIFO takes at 64-pixel lines without overflow. The model follows the lost frame only because the case names it (``no_context``). Stalls between the two cases may or may not lose a frame, depending on latency, and no case runs them.

Frame period cases
------------------

``dv/model/period.py`` computes the rules of the interface note from a frame's geometry and line timing, without the model. A point is legal when ``WIDTH``, ``HEIGHT`` and ``STAGGER`` are in range with ``STAGGER`` + 2 below ``HEIGHT``, a line pair of ``WIDTH`` beats fits its L cycles at one beat a cycle, and long starts of frame are at least 1,300 cycles and ``HEIGHT`` line pairs apart. The budget of Configuration and shadowing must then hold with R = 450 and T = 0, and with the temporal filter on and a positive ``DY`` so must the wait of the first reference reads, so the shortest period is the largest of 1,300, H·L, ceil(((S + 2)·L + 1,400) / 2) and, for such frames, 1,450 + (min(``DY``, H - 1) + 1)·(W/2 + 64). The script also gives the memory load that the DRAM layout fixes for any design: each line pair moves 16 beats for every ring burst written and read and, with the temporal filter on, every reference burst written and read at ``DX``, against one beat a cycle shared by reads and writes. A point whose load over its period is above the memory's share, or whose reads need more than 16 bursts in flight at its latency, cannot be met by any design. Given a case of line timing it checks the case's own point, and with ``--input`` the ``in.txt`` of a run, from which it measures the period and checks the pairing window and the lead of the long exposure beat by beat. ``--search`` prints the shortest period of a grid of points.

The cases named ``min_period_<width>x<height>_s<stagger>_l<line pair>`` run 16 frames at the shortest period of their point, with the temporal filter on unless the name says ``notnr``, reads after 450 cycles, write responses after 20, the memory at 75% and the output always ready. ``model/test_model`` checks that every one of them is legal and at its shortest period. We ran ``period.py --input`` on the ``in.txt`` of each run, and the measured period equalled the computed one with no rule broken.

.. list-table::
   :header-rows: 1

   * - Case
     - Frame, stagger, line pair, filters
     - Period (set by)
     - Memory load (%)
     - Result
   * - ``min_period_64x8_s0_l64``
     - 64 x 8, 0, 64
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_64x8_s5_l64_snr``
     - 64 x 8, 5, 64, SNR
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_64x11_s2_l64_snr``
     - 64 x 11, 2, 64, SNR
     - 1,300 (minimum)
     - 54.2
     - pass
   * - ``min_period_64x13_s10_l100``
     - 64 x 13, 10, 100
     - 1,300 (all three)
     - 64.0
     - pass
   * - ``min_period_64x13_s10_l100_snr``
     - 64 x 13, 10, 100, SNR
     - 1,300 (all three)
     - 64.0
     - pass
   * - ``min_period_64x15_s12_l86``
     - 64 x 15, 12, 86
     - 1,302 (budget)
     - 73.7
     - fails, a ring line lost
   * - ``min_period_64x15_s12_l86_snr``
     - 64 x 15, 12, 86, SNR
     - 1,302 (budget)
     - 73.7
     - fails, a ring line lost
   * - ``min_period_64x8_s2_l150_snr``
     - 64 x 8, 2, 150, SNR
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_76x16_s0_l86_snr``
     - 76 x 16, 0, 86, SNR
     - 1,376 (lines)
     - 74.4
     - pass
   * - ``min_period_96x16_s0_l96``
     - 96 x 16, 0, 96
     - 1,536 (lines)
     - 66.7
     - pass
   * - ``min_period_128x8_s0_l128_snr``
     - 128 x 8, 0, 128, SNR
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_128x11_s8_l128``
     - 128 x 11, 8, 128
     - 1,408 (lines)
     - 50.0
     - pass
   * - ``min_period_148x8_s0_l150_snr``
     - 148 x 8, 0, 150, SNR
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_192x10_s2_l192_snr``
     - 192 x 10, 2, 192, SNR
     - 1,920 (lines)
     - 66.7
     - pass
   * - ``min_period_256x8_s5_l256_snr``
     - 256 x 8, 5, 256, SNR
     - 2,048 (lines)
     - 50.0
     - pass
   * - ``min_period_256x16_s13_l256``
     - 256 x 16, 13, 256
     - 4,096 (lines)
     - 50.0
     - pass
   * - ``min_period_notnr_64x16_s13_l64``
     - 64 x 16, 13, 64, TNR off
     - 1,300 (minimum)
     - 39.4
     - pass
   * - ``min_period_notnr_64x16_s13_l82_snr``
     - 64 x 16, 13, 82, TNR off, SNR
     - 1,315 (budget)
     - 38.9
     - pass

The load is over the period, and the failures are in the known-issues list. Before the temporal filter read the next frame's reference ahead, five of these cases fell behind until a long start of frame found every context held. Now only the two at 86-cycle lines of 64 pixels fail, at 73.7% of the memory's peak against the 75% of the memory model, where a ring line of a later frame is lost. Copies of them run outside the suite with the memory at 100% pass.

The cases named ``min_period_dy_<width>x<height>_s<stagger>_dy<DY>`` run 16 frames at the shortest period of their point with the temporal filter on and a positive ``DY``, where the wait of the first reference reads sets it, with reads and write responses after 450 cycles, the memory at 100% and the output always ready. ``tnr_offset_bottom_min_period`` runs ten frames of the first point with another scene and seed. ``model/test_model`` checks that all four are legal and at their shortest period.

.. list-table::
   :header-rows: 1

   * - Case
     - Frame, stagger, line pair, ``DY``
     - Period
     - Period that keeps up
     - Result
   * - ``min_period_dy_172x8_s1_dy64``, ``tnr_offset_bottom_min_period``
     - 172 x 8, 1, 172, 64
     - 2,650
     - 1,860
     - pass
   * - ``min_period_dy_74x10_s7_dy62``
     - 74 x 10, 7, 86, 62
     - 2,460
     - 1,564
     - pass
   * - ``min_period_dy_64x11_s8_dy10``
     - 64 x 11, 8, 80, 10
     - 2,506
     - 1,656
     - pass

The fourth column is the shortest period, to 4 cycles, at which 32 frames of the point kept up in runs outside the suite (see the DY sweep under Stress runs). At the period that the budget alone allows (1,376, 1,300 and 1,300 cycles) each point falls further behind in every frame until a long start of frame finds every context held.

For heights 8 to 16 the context budget sets the period only on lines shorter than 100 cycles, where (S + 2)·L passes 1,200 while H·L stays below the budget. We left out the points that the note allows but no design can meet, and the points outside the note:

- With the temporal filter on, frames of 16 lines of 64 to 84 pixels on line pairs of fewer than 86 cycles need 75.3% to 78.8% of the memory's peak over their period, which is above the 75% of the memory model. The budget-limited point 64 x 16, stagger 13, 82 cycles (1,315-cycle period) is one of them, at 77.9%, so it runs only with the temporal filter off (``min_period_notnr_64x16_s13_l82_snr``).
- A ``WIDTH`` of 32 is below the register map's range of 64 to ``MAX_WIDTH``.
- No point of widths 64 to 256 and heights 8 to 16 needs more than 16 read bursts in flight at 450 cycles.

Target measurements
-------------------

Temporal noise is measured on static scenes, between the first output frame, which the filter bypasses, and a later frame. ``noise`` takes the variance of flat blocks, each Bayer phase apart. ``noise_regions`` takes the variance down each column within one Bayer phase, so that a region can hold a horizontal ramp, and pools it over the region's columns. The figure is the ratio of standard deviations, and ``noise_regions`` requires it of the output and of the model alike. After n filtered frames at a blend floor α, a static pixel keeps a variance fraction of (1 - α)^2n + α² (1 - (1 - α)^2n) / (1 - (1 - α)²) of its input's, which gives a ratio of 2.64 for α = 1/4 and n = 12 (2.65 for many frames).

``motion_alpha`` recovers the blend factor of every filtered pixel as (y - r) / (x - r), with y the output pixel, r the previous output frame compressed and expanded again (the stored reference, with no offset) and x the merged input from the model. Pixels whose noise-free scene changed since the previous frame are moving, and their mean factor must reach a set value. On the other pixels the factor is fitted by least squares and must stay below a set value near the floor. The output and the model are measured alike.

The bandwidth target is checked by comparison. An input beat lost to overflow shows as a ring line or output beat that differs from the model, and the final register check reads ``ERR_CNT`` of ``OVERFLOW`` at the model's count of 0. ``bandwidth`` then requires every frame at the output with the model's geometry and no error flag. The testbench prints the memory model's burst count of each stream at every short start of frame and at the end, and with ``streams`` set to n the measurement splits the counts by frame and requires the following:

- A filtered frame issues at least the reference reads that the model needs for its output rows (distinct rows times bursts a row), and a bypassed frame issues none.
- A frame with the temporal filter on writes ``HEIGHT`` rows of P_ref bursts.
- At least n frames show ring reads, ring writes, reference reads and reference writes together.

A frame's reference reads come after its short start of frame, because a frame reads the reference only after its start of frame reaches the temporal filter. At 4K60 line timing and stagger 8 the next short start of frame comes eight line slots after a frame's last short line, which leaves the frame's last reads and writes ample time. At the densest timing it follows at once, so ``bw_3840_dense`` does not set ``streams``.

The bandwidth cases run 4K60 line timing (3,333 cycles a line pair) at 3,296 pixels, the widest line the port carries in that slot with the stream BFM's jitter of up to 8 cycles a line, 12 bits, 1 µs of read and write response latency and the memory at 75% of its peak, with both filters on and ``DX`` and ``DY`` at 2. The figures below and the burst counts after them are from ``make test``.

.. list-table::
   :header-rows: 1

   * - Case
     - Frames
     - Reference read in
     - Cycles
     - Reads outstanding at most
     - ``SFIFO_PEAK``
   * - ``bw_4k60``
     - 2 of 24 lines
     - frame 2
     - 194,624
     - 14
     - not read
   * - ``bw_4k60_tnr``
     - 6 of 64 lines
     - frames 2 to 6
     - 1,314,645
     - 14
     - 1,562 beats

In ``bw_4k60_tnr`` every frame wrote 1,280 ring bursts and 1,280 reference bursts, frames 2 to 6 read 1,280 reference bursts each (the model needs 1,240, because ``DY`` of 2 clamps two rows onto the last), and frame 1 read none. We ran copies of ``bw_4k60_tnr`` outside the suite with only the memory changed, through the test runner and no make target. With the memory at 30% the copy failed at ring line 9 of the first frame, whose long line had lost beats (strobe low at byte 969), and at 45% and 55% it failed at ring line 73, the tenth line of the first filtered frame. At 65% it passed, with the same ``SFIFO_PEAK`` of 1,562.

Top-level runs start from a random state. The testbench is built with ``--x-initial unique --x-assign unique`` and run with ``+verilator+rand+reset+2``, seeded from the case seed. Assertions are switched off until two clock edges have passed in the first reset, because a reset synchronizer that starts low gives its flops no reset edge.

Builds and runs
---------------

``make test`` builds the top once for every set of build parameters that a case names, and every case with those parameters runs on that build. Every unit testbench found in ``dv/unit`` (a ``tb_*.sv`` file with its file list, or with the sources of the bench it wraps, such as ``tb_inu_stg_w1280`` of ``tb_inu_stg``) is built and run as well, and a new case or testbench is picked up without a change to the scripts. All builds have assertions on and Verilator line and user coverage, so the same run gives the verdicts and the coverage data that ``make coverage`` reports on.

The cases name four builds: the default, the two ends of the tested ranges, (1280, 10, 8) and (4096, 14, 64), and one build in between, (2686, 13, 37). We took the least round values in between that the interface note allows. ``MAX_WIDTH`` need only be even, and 2,686 pixels make 1,343 beats a line, so the short FIFO and the line buffers get depths that are not powers of two, and a full-width ring line at 13 bits ends in a partly used byte of a burst that holds one beat of the line. Three cases run on that build:

- ``smoke_2686_13_37``: both filters on, a 66-pixel and a full-width frame pair on a log gradient that clips the long exposure.
- ``limits_2686_13_37``: programmed black levels and knots at 13 bits, ratio 10.9, ghost detection, both filters, two full-width frames of 8 lines with the second filtered at ``DX`` 64 and ``DY`` -2 and its statistics read back, then two 66 x 40 frames at stagger 37 (``MAX_STAGGER``) and 36, the second filtered.
- ``sfifo_full_2686_13_37``: an output stall that fills the short FIFO to ``MAX_WIDTH`` - 2 and overflows it, on 254-pixel lines at stagger 37, then good frames (``SFIFO_PEAK`` read back at 2,684).

The runner keeps as many jobs going as the process has cores, and each build compiles on one core. The builds of the top go first because they take longest, and the cases of a build start when it is done. The unit testbenches run for seconds, so their C++ is compiled without optimization, and their loops are unrolled only up to 16 iterations, because Verilator's unroller otherwise spends two minutes on the loops of the ``tb_inu_stg`` memory model. Where ccache is installed, every build goes through it with its cache in ``build/ccache``. The Verilator runtime and the precompiled headers are then compiled once, and the mutant copies reuse them.

Every command of the runner starts in a process group of its own. A build or run past its time-out is ended with its whole group, so the compilers and simulators below it do not outlive it. When the runner itself is interrupted or terminated, it ends every group that it started. The mutant runner starts each test run the same way and sends it SIGTERM before SIGKILL, so the runner below can end its own groups first.

Stress runs
-----------

We ran the top-level cases again outside the suite, with new seeds and with variants that change one condition (output ready at 60 to 85%, idle gaps inside lines, long and short beats interleaved, the memory at 75% with 1 µs or 450-cycle latencies, random output stalls of up to 512 cycles), together with random legal cases of our own (odd heights, offsets at their limits, all three filters, register writes in the middle of a frame, on all three builds). The scripts were not committed. About 2,200 runs simulated about 15,000 output frames in about 75 M cycles. They found one fault of the design, a reference row clamped to the wrong colour at the bottom edge when ``HEIGHT`` is odd, which is fixed and covered by ``tnr_odd_height``, and one fault of the DRAM layout checker, fixed and covered by ``tnr_cut_ref_rows``. Every other failure was traced to an overflow from a memory too slow for the traffic, a frame dropped for want of a context under output stalls past the context budget (now stated in the interface note and run by ``ctx_stall_past``), or the timing of an injected error in the case generator, and the outcome was checked against the interface note (Errors) where the model does not follow it. These are in the known-issues list.

The overflow campaign ran 4,298 random cases on the default build, with the seed and settings of each recorded and the script not committed. They covered dense timing with and without overlap, widths of 64 to 256 pixels, heights 8 to 16, stagger 0 to 8, the temporal and spatial filters on and off, the memory at 60 to 95% with latencies of 200 to 600 cycles, and output stalls of up to 512 cycles. Some had one frame with the memory at 5 to 40% or an output stall of 4,000 to 12,000 cycles. Of these, 1,855 had 64-pixel lines, the temporal filter on, 1 µs and the memory at 85 to 95%. A case that passed its plain run had no overflow, and every other case ran twice as an overflow case with every frame allowed to overflow. In all, 476 cases overflowed, all in long lines, because the short FIFO does not fill at these frame sizes. With the memory steady, 201 of the 202 that overflowed had the temporal filter on, whose reference rows add a write burst and at least one read burst to every line. Nine cases failed. Two showed rules that the Overflow section of the interface note did not state, for a long frame that loses its first beat and one that loses the rest of its lines below the stagger. Both are now stated and followed by the model, and ``overflow_long_sof_s2``, ``overflow_long_sof_s0`` and ``overflow_long_rest_early`` run them. The other seven lost a frame for want of a context at the 1,300-cycle period, three of them with a 600-cycle latency, where the memory is too slow for the context budget, and each passed, counters included, once the case named the lost frame. No other departure and no hang was seen.

The frame start and end campaign ran on the block in which a discarded short start of frame ends the short frame in progress. It ran 5,025 random cases, 4,925 on the default build and 100 on (1280, 10, 8), with the seed and settings of each recorded and the script not committed. The seeds were 1,000 to 13,343 and 30,000 to 30,888 for cases of random events and 1,000 to 1,029, 5,000 to 5,039, 20,000 to 20,075 and 40,000 to 40,535 for cases of refused starts of frame. The random cases combined these events on back-to-back frames of 64 to 128 pixels, 8 to 16 lines and stagger 0 to 4, with blank, dense or 150- to 300-cycle line timing and both filters on and off:

- ``ENABLE`` cleared before the long start of frame, between the two starts of frame or in the middle of a frame, and set again before either start of frame or after a frame.
- Frames cut at a random line and beat in either exposure, missing long or short frames and missing lines.
- Settings applied at random frames, some between the two starts of frame of the frame before.
- Output stalls of up to 400 cycles, and in 889 cases the output ready in 75 to 95% of the cycles.

In the other cases an output stall of 2,600 to 3,400 cycles at the 1,300-cycle period made both starts of frame of the next frame but one find every context held, as the case named, after a short frame cut at a random line and beat or a long frame cut short. In some of them ``ENABLE`` was clear at one start of that pair instead. Every case compares every output beat, DRAM byte and counter. Each short frame cut by a discarded start of frame is followed by a poll that it has left, before any later start of frame is taken. In all, the cases sent 34,283 output frames in 133 M cycles. A discarded start of frame cut 3,240 short frames (2,850 while ``ENABLE`` was clear and 390 refused for want of a context), 3,159 of them with that poll, and 710 long frames, and 1,079 starts of frame were refused.

No departure of the block from the interface note was found, and nothing hung. 79 random cases failed, and each passed, counters included, once the case named what the model cannot know:

- In 64, starts of frame refused for want of a context without a stall past the context budget. A frame without a long exposure takes a context of its own, and a long frame cut in the middle of a line holds its context and those of the short frames queued behind it until the next long start of frame, so a few such frames in a row hold all three contexts. The budget of the interface note counts one context a frame period and does not cover them.
- In 11, the rest of a long frame dropped by an overflow, and in 2 more such a drop and a refused start of frame. All were on dense 64-pixel lines at 1 µs, 12 of them with the temporal filter on, as in the overflow campaign. In 11 of them the long exposure arrived alone at one beat a cycle when the drop came, because its short frame had been cut, discarded or left out.
- In 2, the case itself was wrong. It wrote new settings while an ``APPLY`` was still pending, because every start of frame since had been discarded, and the poll for ``APPLY`` waited until it timed out.

We ran 70 of these cases on a copy of the block from before the change. The 42 in which a discarded start of frame cut a short frame timed out at that poll, and the other 28 passed. ``enable_clear_cut_dense``, ``cut_no_context_mixed`` and ``cut_open_long_refused`` come from the campaign. The first two time out on that copy, and ``cut_open_long_refused``, in which a refused long start of frame ends a long frame left open behind two frames without a long exposure, passes on both.

The reads-ahead campaign ran on the block in which the temporal filter reads the next frame's reference ahead, takes the order of frames from the short starts of frame and drops the reads ahead of a frame that bypasses after all. It ran 7,927 random cases on the default build in about 62 minutes on two cores, with the seed and settings of each recorded and the script not committed. The seeds were 100,000 to 102,015 for a mix of every event below, and 200,000 to 200,110 and 210,000 to 215,799 for a mix that keeps to or near the shortest period with the temporal filter on in every frame and puts most ring read errors on the last line of a frame, where the next frame may already have started its reads ahead. The second of these also favours staggers of 0 to 2, write responses after 250 to 450 cycles and output stalls in the first lines of a frame, which hold the frame before at the filter. Every case had 6 to 11 frames of 64 to 256 pixels and 8 to 16 lines at stagger 0 to ``HEIGHT`` - 3, on line timing with overlapped frames, at a period from the shortest that ``period.py`` gives to about twice that. Reads took 450 cycles, write responses 20 to 450, and the memory gave 75 to 100% of its peak. The load of a frame over its period was kept below 85% of the memory's setting at the start of the case. The temporal filter was on in most frames and the spatial filter on and off. Nearly every frame wrote new ``DX`` and ``DY`` values (27,130 of them at 64 or -64) and ``BLEND_LUT``, and some moved a reference base or changed ``WIDTH``. Between and inside the frames the cases did the following:

- They cleared ``ENABLE`` before a long start of frame, between the two starts of frame or inside a long line, and set it again before either start of frame of a later frame.
- They injected write and read errors on the reference and the ring.
- They held the output for up to 500 cycles, within the context budget.
- They cut frames short in either exposure, left out long or short frames and reset the block inside a short line.

In all, the cases sent 57,638 output frames in 244 M cycles. From seed 101,384 on the runs counted the reference reads. In 1,318 of the 6,458 passing cases counted, with no reset or cut, the frames issued more reference reads than the filtered frames need, so at least one frame read ahead and dropped what it had read.

No departure of the block from the interface note was found, and nothing hung. 106 cases failed:

- In 71, the DRAM layout checker could not place a reference read. Two bypassed frames had read ahead of the same buffer and dropped the reads, and the checker booked a read of the later frame to the list of the earlier one. We ran each of them again with every reference read printed, and every read fitted when the reads were booked frame by frame in the order of the frames at the filter, each bypassed frame taking a leading part of its own list in line order. ``tnr_look_dropped_twice`` is the shortest of them.
- In 18, the case generator armed a ring or reference error before a start of frame that ended the frame before, and the error hit traffic of that frame that the interface note places after the start of frame. Each write error passed once it was moved one burst later and each read error once it was left out, and one case also needed a refused start of frame named as in the item below. In that case the refused long start of frame left its pending ``APPLY`` for a later start of frame, as the interface note states. ``ring_werr_after_cut_long``, ``ref_werr_after_cut_short`` and ``ring_rerr_after_cut_short`` come from them.
- In 5, a reset cut the frame that a ring read error was armed for, and the testbench memory kept the error over the reset (``ring_rerr_before_reset``).
- In 4, starts of frame were refused for want of a context after frames without a long exposure and long frames cut short, as in the frame start and end campaign. Each passed once the case named the refused start of frame.
- In 6, the case itself was wrong. It wrote the next settings right after a reset and then cleared ``ENABLE`` before the next start of frame, so the poll for ``APPLY`` timed out.
- In 1, the memory gave 78% of its peak to 68-pixel lines that need 94% of it within a line, and the case passed with the memory at 100%. The load check of the script looked only at the period.
- In 1, frames were lost although the context budget holds. With ``DY`` of 8 on 8-line frames every output row reads the last reference rows, which a frame may read only after the frame before has had all its write responses, so the output fell further behind in every frame. The interface note now bounds the period of such frames (Configuration and shadowing), and ``tnr_offset_bottom_min_period`` runs that geometry at ``DY`` 64 at the bound.

The first five cases named above fail and are listed in ``dv/tests/known_issues.txt``. Two earlier runs, with 184 cases in all, were stopped to fix the script, which had armed read errors for frames that then bypassed and read nothing, and had cleared ``ENABLE`` in a short line that came after the next long start of frame.

The DY sweep checked the bound of the interface note on the period of frames with the temporal filter on and a positive ``DY`` (Configuration and shadowing). It ran about 2,900 cases on the default build in about 70 minutes on two cores, with the settings of each case recorded and the script not committed. Every case had reads and write responses after 450 cycles, the memory at 100% and the output always ready, and ran 24 frames, or 16 at widths of 512 and 1,024. A case kept up when it matched the model in every output beat, DRAM byte and counter and the time from a frame's long start of frame to its end of frame at the output, as a median over the last quarter of the frames, had grown by at most 30 cycles since the second quarter. The 600 points covered widths of 64 to 1,024, heights of 8 to 16, stagger 0 to 8, ``DY`` of 2 to 64, line pairs from the densest to twice that and the spatial filter on and off, among them the three points of the ``min_period_dy`` cases:

- With ``WIDTH``/2 cycles a row in the bound instead of ``WIDTH``/2 + 64, 19 of the 600 lost a frame and 19 more fell behind by more than 100 cycles, all at widths of 172 to 200 and heights of 11 to 16 with ``DY`` of 8 and more. Such lines move two ring and two reference bursts for little more than one burst of data, so a frame that has waited catches up at about 136 to 152 cycles a row.
- At the bound of the note, all 600 kept up. Three grew by 33 to 53 cycles and kept up with no growth over 64 frames with other seeds.
- A bisection over 250 points found the shortest period that keeps up over 32 frames. 181 of them kept up at the period that the budget alone gives. For the other 69 the bound of the note lies at least 452 cycles above that period (172 x 8 frames at stagger 2 with 172-cycle line pairs and ``DY`` of 2, which keep up at 1,448 cycles against a bound of 1,900), and a bound with ``WIDTH``/2 cycles a row would lie up to 303 cycles below it (172 x 15 frames at stagger 0 with 172-cycle line pairs and ``DY`` of 64, 3,043 against 2,740).
- 24 cases with ``DX`` of -64, 2 and 64 at ``DY`` of 64 kept up at the bound, and 88 cases with ``DY`` of 0, -2, -8 and -64 kept up at the period that the budget alone gives, with write responses after 20 and after 450 cycles.
- In 12 cases at widths of 172 to 3,840 that read ``SFIFO_PEAK``, the short FIFO peaked at 687 beats (512 x 8 frames, ``DY`` of 64), against 512 with ``DY`` of 0.

The ring error campaign ran on the block that counts a ring error of a frame whose context has been granted to a later frame without a context (interface note, Requests that meet). It ran 9,680 random cases on the default build in about an hour on two cores, with the seed and settings of each recorded and the script not committed. The seeds were 10,000 to 10,399, 20,000 to 21,999, 30,000 to 31,279, 40,000 to 42,999, 50,000 to 51,499 and 60,000 to 61,499. Every case had 6 to 10 frames of 64 to 256 pixels and 8 to 16 lines at stagger 0 to 8, on line timing with overlapped frames, at a period from the shortest that ``period.py`` gives at the case's latency to 12% above it. Reads took 200 to 1,000 cycles and write responses 200 to 1,000. The temporal filter was on in 88% of the cases and the spatial filter in 35%. The cases were of two kinds:

- 3,866 followed the case of the review (design review, W1). A long frame without a short exposure is released with ``MISSING`` at S + 3 lines, or cut without a partner by the next long start of frame, and the write response latency was set so that the error on its last whole line returns within 40 cycles of the next long start of frame. In half of them the reference write responses were held from two frames before until after that start of frame, so that the next frame takes the released context, and in some the ring write responses of the released frame were held until just after it.
- 5,814 mixed long frames without a short exposure, short frames cut by an early short start of frame, long frames cut after pairing, frames without a long exposure and output stalls of up to 400 cycles, within the context budget, with ring write errors on lines that a released or cut frame never reads, on the last line read and on the last lines of a frame, and ring read errors on the last lines of a frame and on the lines of a cut frame up to its last one. Some held the ring write responses of a cut frame into the next grant.

``FRAME_STATUS`` was read after the two frames that follow each released frame of the first kind and after about a quarter of the other frames, and ``ERR_CNT`` and ``IRQ_STATUS`` at the end. Of 14,623 ring write error responses, 368 arrived within three cycles of a long start of frame. In 546 cases the error returned up to 300 cycles after the next frame had taken the released context, which the held reference writes left as the only free one. The reference model of the project then counted no ring write error on a line that no short frame reads, and 8,208 of the cases had one, so the campaign compared against a copy of the model that records such an error once for its frame, as a class that may come after its end of frame. The model now follows that rule itself.

No departure of the block from the interface note was found, and nothing hung. 30 cases failed:

- In 10, the case generator armed an error before a start of frame that ended a cut frame, with a frame without a short or a long exposure between the two, and the error hit the cut frame's traffic as in the reads-ahead campaign (``ring_werr_after_cut_long`` and ``ring_rerr_after_cut_short``).
- In 15, the script held the ring write responses for over 4,000 cycles, and the block counted ``OVERFLOW`` once or twice where the model expected none. In the one case that we followed through the overflow search, the beat dropped was the next long start of frame, with the outcome that the Overflow section of the interface note gives.
- In 4, a start of frame was refused for want of a context after a frame without a long exposure, or after a cut short frame that stayed open over several frame periods, which the context budget leaves out (known issues, Weaknesses).
- In 1, the testbench memory failed a reference write to a row that a cut frame had read ahead and whose read was still open, an order that the interface note leaves free. ``tnr_cut_prefetch_rewritten`` is the reduced case.

``ring_werr_released_regranted`` and ``ring_werr_unread_after_cut`` are reduced cases of the model's missing count, run against a model that did not count a ring write error on a line that no short frame reads. The model now counts it for a long frame released without a partner and for the long lines that a cut frame never reads, and both cases pass. ``tnr_cut_prefetch_rewritten`` fails and is listed in ``dv/tests/known_issues.txt``.

Macro tilings
-------------

Synthesis builds the RAM wrappers with ``INU_ASAP7_MACROS``, which maps every array past 4,096 bits to ASAP7 macros, while the simulations run the wrappers' behavioural models. ``make lint`` and ``make elab`` therefore also read each shipped build with ``INU_ASAP7_MACROS`` and the macro models of ``syn/sim/fakeram_models.sv``. Yosys keeps the macros as black boxes there and fails if none is instantiated.

The unit testbench ``dv/unit/ram_tiling`` checks the tilings by simulation. Its ``pre.py`` elaborates the builds named by ``BUILDS`` in the Makefile with slang, collects the depth and width of every tiled wrapper, and fails if a wrapper past the threshold has no tiling of its own shape. The testbench then checks the tiling of every distinct shape on the macro models, together with two cases that no build uses: a one-port RAM below the threshold and a register file folded over two rows of macros. Each checker does the following:

- It writes a word to every address and reads it back, then does the same with the complement. The word carries the address in its low bits and a hash of the address above them, so aliased addresses and swapped data columns both show.
- A one-port checker reads, rewrites, idles and reads again at every address. The read word must stay on the output until the next read, although the macro output is undefined after a write or an idle cycle (the models give random data there).
- A register-file checker reads the address written in the same cycle, which must return the old word, and the address written in the cycle before, which must return the new one.
- It then runs 20,000 cycles of random traffic against its own copy of the array.

Expected words come from the pattern or from the checker's copy, never from the wrapper. ``make test`` runs the testbench with the other unit testbenches, and ``make tiling`` runs it alone. Note that a consistent permutation of the address bits of a one-port RAM whose depth fills its macros is no fault that a test can see. It shows only where the permuted address leaves the macro rows that exist.

Known failures
--------------

A test that fails and stays in the suite is listed in ``dv/tests/known_issues.txt``, one line each with three fields separated by ``|``: the test name, the text of its expected failure, and the reason. The text must be part of the reason that the runner prints on the test's ``FAIL`` line, such as the first ``TEST FAILED`` line of the testbench or the first line of a build error. The form is ``test | failure text | reason``.

- A listed test that fails with that text is reported as ``XFAIL`` and does not fail the run.
- A listed test that fails for another reason is reported as ``FAIL``, together with the text that was expected, so a second fault in the same case is not hidden.
- A listed test that passes is noted, so that its line can be removed.
- A line without the three fields, or one that names no test of a full run, fails the run.

Gate-level check
----------------

``make gls`` simulates the netlist that ``make synth`` wrote to ``build/syn`` of the same work tree, in Icarus Verilog and outside CI. It reads the PDK's RVT cell models and ``empty.v`` and takes the macros from ``syn/sim/fakeram_models.sv``. Icarus ignores the specify blocks of the cell models, so both runs have zero delay and say nothing about timing. A missing netlist, model, case or tool, a failed case generation or compile, and a time-out fail the check (``GLS_TIMEOUT``, one hour for each compile and for the reset run, ``GLS_SMOKE_TIMEOUT``, three hours for the smoke run).

- Reset from unknown state: ``syn/sim/tb_gls_xreset.sv`` reads the cell models as they come, so every flip-flop and macro word starts unknown, and the reset starts unknown too. The reset is held for 16 cycles and released, an APB read of ``ID`` starts in the first cycle after it, and the inputs stay idle for 400 more cycles. A quarter period before every rising edge from the third cycle of reset on, no control output may be unknown (``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``m_axis_tuser_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``, ``pready_o``, ``pslverr_o``, ``irq_o``). During reset every valid and ready must be low, and the ``ID`` read must return its constant without ``PSLVERR``.
- Smoke case: ``syn/sim/tb_gls_smoke.sv`` runs the ``gls_smoke`` case. The reference model writes its ``stim.txt`` and ``expect.txt`` as for ``make test``, and the testbench replays the stimulus, checks every APB read and poll, and compares every output beat in order with the expectation. The run fails at the first error, at an unknown bit in an output beat or valid, and when a beat is missing or extra (1,000 quiet cycles after the last one).

The case has two 64 x 8 frames at stagger 2 with the temporal and spatial filters on and ghost detection set, on a log gradient with a moving rectangle. The first frame bypasses the temporal filter and writes the reference, the second reads it back, so every unit and all four memory streams are in the path. The statistics of the second frame are read back and compared. The memory answers in 100 cycles, and the final counter check waits 400 cycles instead of 2,000, so the case takes 4,755 cycles in ``make gls``. ``make test`` runs the same case on the RTL in the top-level testbench.

In the smoke run every flip-flop starts at zero, and every macro word, like the output of an idle macro, holds random data (``INU_SIM_RANDOM``). The flip-flops get their start value from a copy of the cell models in the build folder, with an initial statement added to each sequential primitive, and the run fails unless every one of them got it. Zero is one of the states that silicon can start in, and the RTL runs start every flip-flop at a random value instead. From an unknown start, the first merged frame left the netlist of the RTL before the settings change with unknown pixels. In ``inu_mrg_window`` the row above a top row comes from the line buffer's read word or the tail register, which hold nothing yet, and a multiplexer selects the beat's own metric instead. The RTL gives a known sum, but the synthesized gates of the sum passed some unknown bits on. The smoke case from an unknown start was not run on the final netlist, so from an unknown start only the control outputs are checked, by the reset check.

The top-level testbench needs Verilator (a DPI-C exit, unpacked structs, associative arrays, concurrent assertions), and Verilator's front end did not finish the netlist, so the gate-level run has a smaller testbench of its own that Icarus accepts. It takes only the commands of a case without resets, injected errors or bandwidth limits (``I``, ``B``, ``W``, ``R``, ``P``, ``S`` and the ``M`` latencies) and frames of mode ``exact`` or ``struct``. Any other line fails the run before the first clock. Its memory model answers with a fixed latency, keeps every ready high and returns read bursts in order, one beat a cycle. It checks the burst format, that no burst is read before its write response, and that each ring burst is read once per write, but it has no random stalls, interleaving or errors. Inputs change at the falling edge and outputs are sampled a quarter period before the rising edge, so the zero-delay netlist never races with the testbench. A poll gives up after 10,000 cycles.
