Formal verification
===================

We prove the control properties that random simulation reaches least often on four units, each at a small size and with free inputs held to the unit's contract by assumptions. Every unit has a harness in ``formal/`` that instantiates it, keeps a small model beside it and states each property twice: as a one-expression assertion for SymbiYosys (under ``FORMAL``) and as concurrent SVA for Verilator. The same harness runs in a Verilator testbench with random stimulus that obeys the contract, in which the assumptions are checked as assertions, so a testbench that breaks the contract fails.

``make formal`` runs every proof and cover task and three seeds of every testbench, as many at a time as there are cores, prints one line per job, and ends with ``N passed, N failed``. An undecided proof (UNKNOWN or TIMEOUT), a failure, an elaboration error and a missing result all count as failures and make the target exit non-zero. Logs and traces are written to ``build/formal``.

Results
-------

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Property
     - Proof
     - Engine
   * - ``inu_fifo``, depth 4 and 3, 8-bit words
     - Level follows pushes and pops, never exceeds the depth, full and empty flags match the level. The n-th word pushed is the n-th popped, for a free n, so no word is lost, duplicated or reordered.
     - unbounded
     - abc pdr
   * - ``inu_csr_ctx``, three contexts
     - A context is never allocated while busy. Busy and allocation-ok match a model in which both holds must be released (or the context dropped). Error bits match a model, are zero after allocation, and the first-rise counts match.
     - unbounded
     - abc pdr
   * - ``inu_mem``
     - At most 16 read bursts are outstanding on AXI. Every grant goes to a requesting client, one per direction. W beats follow AW order (each beat carries its stream in data bit 0, and WLAST falls on beat 16). Every pop belongs to a granted burst. AR, AW and W hold valid and payload until ready. Read data and write responses are routed by ID. A grant goes to the smaller slack among the requests that were already up in the cycle before, a tie to the stream not granted last, and while a ring write is urgent nothing but the ring write is granted.
     - unbounded
     - smtbmc yices, k-induction at depth 4
   * - ``inu_mem``, AXI always ready
     - A read request waits at most 4 cycles while fewer than 16 reads are outstanding and no ring write is urgent (a ring burst waits for its W data, or the ring asks with less than a burst of room). A write request waits at most 90 cycles. A wait restarts when the other stream wins on strictly smaller slack, and a write wait also when an urgent ring write wins, both of which the arbitration allows without bound. Every property of the row above holds here too.
     - unbounded
     - smtbmc yices, k-induction at depth 6
   * - ``inu_stg_queue``, 128 slots (its only size), any one slot
     - A slot is read only after the write response of its last burst and only while not marked bad. A slot is allocated again only after it was read back, skipped or released.
     - unbounded
     - smtbmc bitwuzla, k-induction at depth 2

Cover tasks show that the proofs are not vacuous: a tracked word leaving a full FIFO, all three contexts busy, 16 reads outstanding, five write bursts between AW and the last W beat, a read that waits 2 cycles, a reference write that waits longer than a burst, and a read and a release of the tracked ring slot. The ``inu_mem`` covers run both with a free and with an always-ready memory, except the five bursts, which need a W stall.

Reuse of the tracked ring slot is not among the covers. It takes 129 allocations, and a cover run of ``smtbmc yices`` had reached step 67 of about 130 after four and a half minutes when we stopped it. The Verilator testbench of the queue reuses the tracked slot tens of times per seed under the same contract.

The ``inu_mem`` payload is narrowed in the harness to two address bits, seven slack bits and two data bits, because every bit of a payload takes the same path. Seven slack bits cover both sides of the ring urgency threshold.

Helper invariants of ``inu_mem``
--------------------------------

The ``inu_mem`` properties are not inductive on their own, because the model's counts and its write-order shadow can start an induction step in states that the master never reaches. The harness therefore asserts helper invariants that tie the model to the master's registers, which it reads by hierarchical name. They are proved together with the properties and are never assumed, and the Verilator testbench checks them as well.

.. list-table::
   :header-rows: 1

   * - Helper
     - States
   * - ``model_reads``
     - The master's read count equals the bursts outstanding on AXI plus the one in the AR register, equals the model's count of granted reads, and is at most 16.
   * - ``model_order``
     - From its head, the order queue holds the streams of the shadow's bursts, skipping the shadow's head while that burst's last beat waits in the W register. The queue and the AW register hold at most four bursts, the queue pointers agree with its level, and the ring backlog equals the ring bursts in the queue.
   * - ``model_w_reg``
     - The master's beat count is the model's plus the beat in the W register, WLAST is set exactly when that count is back at zero, the W register carries the stream of the shadow's head, and the count is zero while the queue is empty.
   * - ``model_pops``
     - The beats that each stream still owes equal the model's count: 16 for a burst in the AW register and for each queued burst, less the beats of the head burst already loaded into W.
   * - ``model_last``
     - The model's last read and write grants equal the master's AR and AW IDs.
   * - ``model_wait``, always-ready run only
     - A waiting read has been seen by the master, has waited at most 2 cycles, and wins the next tie once it has waited 2. A write's wait, plus the beats that W must still load, plus 18 while the other stream can still win a tie, is at most 82.

The write helper gives a bound of 82 cycles, below the 90 of the property: 64 beats of four queued bursts, and one lost tie, which costs a burst and two cycles. Long waits are reached. In runs outside ``make formal``, with ``WR_WAIT_MAX`` lowered to 72, ``abc bmc3`` fails ``wait_bound`` at step 83, and with 81 it passes to depth 100.

A ``model_*`` helper can fail on a change of the master's bookkeeping that leaves every property true (a read count that never falls, for example, issues too few reads but never too many). Such a helper is rewritten with the change, never dropped to let a proof pass.

The urgency of the ring write is read from the master, as the wait bounds do, because it depends on the beat that the W register holds. ``model_order`` ties the ring backlog behind it to the shadow.

The unbounded proofs add no assumption. The harness assumes, as before, the interface contract and one tagging rule:

- Read data come only while a read burst is outstanding, write responses only while one is owed, and both carry ID 0 or 1.
- A client holds its request and payload until it is granted.
- Each write client's data carry its stream in bit 0. The master never looks at write data, so fixing one bit loses no behaviour, and it lets the harness check W order.
- In the always-ready run, AWREADY, WREADY and ARREADY are high.

The count of owed write responses stays at 15 once it gets there, so from then on the harness allows B in any cycle. The earlier bounded proofs never reached 16 unanswered bursts, and a count that wrapped at 16 would have held B back. The master keeps no state for B, so this widens what is proved.

Helper invariants of ``inu_stg_queue``
--------------------------------------

The queue harness follows one slot, chosen freely at the first step and then held. Its model keeps the sequence number of the slot's current line, whether that line has been marked (read back, skipped or released), whether all its write responses are in, its bad bit, and whether a read of it has started. The properties are not inductive on this model alone (without helpers, induction fails at ``read_after_response``). An induction step can start with the slot's freeable bit left over from an earlier line, or with the write-done pointer a whole sequence away from the line, and neither state is reachable. The harness therefore asserts four helpers that tie the model to the queue's pointers and slot table. Every distance in them is counted back from the allocation pointer (the age of the tracked line, the slots in use, the lines still waiting for write responses), so no comparison depends on where the 8-bit sequence wraps. As with ``inu_mem``, they are proved with the properties, never assumed, and the Verilator testbench checks them.

.. list-table::
   :header-rows: 1

   * - Helper
     - States
   * - ``slot_fresh``
     - Until the tracked slot is first allocated, the allocation pointer has not wrapped or passed the slot, the free and write-done pointers are not ahead of it, and the model holds no mark, read or response.
   * - ``slot_counts``
     - At most 128 slots are in use and at most 128 lines wait for write responses.
   * - ``slot_table``
     - The queue's bad bit of the tracked slot equals the model's. Its freeable bit is set only while the line is in use and already marked.
   * - ``slot_line``
     - Once allocated, the tracked line's sequence number names the slot and lies 1 to 128 lines behind the allocation pointer. A line that is not marked is in use. The model's response flag is set exactly when the write-done pointer has passed the line.

Both properties follow from the helpers in one step. A new allocation of the tracked slot comes exactly 128 lines after its last line, and the writer allocates only while fewer than 128 slots are in use, so that line has left use. It can have left only through a release, which marks it, or over its freeable bit, which only a read-back or a skip sets. A read of the tracked line needs the queue's answered flag (the write-done pointer 1 to 128 lines past the line), which matches the model's response flag while at most 128 lines wait, and the queue's bad bit clear, which equals the model's.

The sample of the tracked slot is taken without reset, so every slot is covered from the first step. The harness of the bounded proof reset the sample, which held the tracked slot at 0. A cover run on that harness reached no other slot.

The harness assumes this contract of the queue's neighbours. The second and fifth terms were added for the unbounded proof. Each closes a way for a property to fail that needs more than 128 allocations, which the bounded proof never reached. Those failures were worked out by hand and not run.

- A line takes a slot only while ``slot_avail_o`` is high and the latest long frame takes lines, or the line opens a frame. ``inu_stg_wr`` holds a start-of-line beat until ``slot_avail_i`` is high, and discards the start-of-line beat of a frame that takes no more lines.
- A line takes a slot only while fewer than 128 lines wait for their write responses. ``inu_stg_wr`` holds at most 24 such lines, because each has its entry in the line-order FIFO (4 entries) or its last burst in the burst buffer (4 bursts) or among the response tags (16). Without the bound the write-done pointer could fall a whole sequence behind, and the queue would take an unanswered line as answered.
- The write-done pointer moves one line at a time and never past the allocation pointer. The writer sets it past the line whose last burst is answered, responses come back in order, and every line has exactly one last burst.
- The reader starts a line only when the queue reports it closed, answered and not bad, as the decide state of ``inu_stg_rd`` does. It reads the tracked line at most once per allocation, returns it only while its read is in progress, and skips it only if it was not read.
- The reader reads, skips or returns the tracked line only while the line holds its slot and no release has reached it. ``inu_stg_rd`` walks only the lines of the head frame, which is paired, and a paired frame is released only at its end at the join: the queue releases the latest frame at a new long start of frame only when it is unpaired, and ``inu_rx`` sends a release event only for an unpaired frame. At the frame end the reader stops deciding lines, and the release starts at ``frame_end_line_o``, which lies past every line with a read burst in flight. Without this term a skip or a return after the release would leave the freeable bit set for the slot's next line.
- A frame ends at the join only while the short-frame queue has a head, and a short frame is queued only while the queue has room.
- A frame event has one of the five kinds of the package, which are all that ``inu_rx`` sends.

Every term is asserted in simulation with the neighbours that really drive the queue, so the ``inu_stg`` unit testbench and every top-level case check the contract. The queue's assertions cover every slot at once, not only a tracked one. They compile away under ``SYNTHESIS``, which the proof also defines, so neither the netlist nor the proof sees them. For the reader terms the queue keeps two bits a slot in simulation only: a read since the slot was taken, and a mark for a return, a skip or the free pointer passing the slot inside a released range (``advance`` with ``in_tail``), which is the event that the harness takes as a release. The writer assertion checks the contract's bound of 128 lines, not the 24 that ``inu_stg_wr`` can hold. The assertions also run in the Verilator testbench of the queue harness, whose random reader returns a line at the earliest in the cycle after its read starts, as the contract requires of every slot.

.. list-table::
   :header-rows: 1

   * - Contract term
     - Assertions in simulation
   * - Free slot, frame that takes lines
     - ``alloc_of_free_slot`` and ``line_of_open_frame`` in ``inu_stg_queue``
   * - Fewer than 128 lines wait for write responses
     - ``alloc_within_response_window`` in ``inu_stg_queue``
   * - Write-done pointer one line at a time, never past the allocation pointer
     - ``done_one_line_a_step`` in ``inu_stg_queue``
   * - Reader starts, reads once, returns and skips by its own rule
     - ``read_after_write_response``, ``line_read_once``, ``return_of_line_in_read`` and ``skip_of_unread_line`` in ``inu_stg_queue``
   * - Reader acts only while the line holds its slot
     - ``read_of_held_line``, ``skip_of_unread_line`` and ``return_of_line_in_read`` in ``inu_stg_queue``, and ``cut_frees_no_slot_in_flight`` in ``inu_stg_rd``
   * - Frame ends and short-frame queue room
     - ``sfq_no_underflow`` and ``sfq_no_overflow`` in ``inu_stg_queue``
   * - Frame event kinds
     - ``fev_kind_listed`` in ``inu_stg_queue``

Engines
-------

In ``make formal`` the ``inu_mem`` proofs close by k-induction on ``smtbmc yices`` in 3 s (safety) and 3 s (always-ready run) on one core, and the two cover tasks take 6 s and 4 s. Induction already succeeds at depth 2 and 3, and the tasks run at 4 and 6 for margin. They replace bounded proofs at depths 24 and 20, which took 55 s and 13 s on ``abc bmc3`` on the same core. ``abc pdr`` does not converge on this harness. Without the helpers it proved every property except ``w_pop_granted`` within 15 minutes (``w_order`` took 8), and with them a one-minute run had not proved the helpers.

In ``make formal`` the ``inu_stg_queue`` proof closes by k-induction on ``smtbmc bitwuzla`` in 14 to 17 s, and its cover task takes 3 s on ``smtbmc yices``, which also gives the traces. Depth 2 is the least at which induction succeeds. We timed the engines on the same harness outside ``make formal``, one at a time on a shared machine:

.. list-table::
   :header-rows: 1

   * - Proof
     - smtbmc yices
     - smtbmc bitwuzla
     - smtbmc boolector
     - abc pdr
   * - ``inu_stg_queue``, k-induction at depth 2
     - 61 s
     - 16 s
     - 164 s
     - no result after 420 s

The bounded proof at depth 40 on ``abc bmc3`` is no longer run. The induction covers it, and with the tracked slot free it took 67 s. ``abc pdr`` runs only the unbounded FIFO and context proofs.

Planted faults
--------------

Each fault of the first table was applied to a copy of ``inu_mem.sv`` and run against the two proof tasks, outside ``make formal``. An induction failure leaves the proof undecided (UNKNOWN), which ``make formal`` counts as a failure, and names the first helper or property that breaks. To see a trace from reset, the same copy was also checked with ``abc bmc3`` to depth 24 (8 where the proof already failed at step 3, 30 for the never-falling read count) on a harness with the helpers removed, so that the trace shows a stated property failing.

.. list-table::
   :header-rows: 1

   * - Fault (old text, new text)
     - Safety
     - Always-ready run
     - Stated property from reset
   * - 17 reads: ``rd_out_q < OutW'(MaxReadOut)`` to ``<=``
     - UNKNOWN, ``model_reads``
     - UNKNOWN, ``model_reads``
     - ``read_limit`` fails at step 21
   * - 15 reads: ``rd_out_q < OutW'(MaxReadOut)`` to ``< OutW'(MaxReadOut - 1)``
     - PASS (fewer reads are safe)
     - UNKNOWN, ``model_wait``
     - ``wait_bound`` fails at step 22 (always-ready)
   * - mutant row 9: ``aw_valid_q && m_axi_awready_i`` to ``||``
     - FAIL at step 3, ``w_pop_granted``
     - FAIL at step 3, ``w_pop_granted``
     - ``w_pop_granted`` fails at step 3
   * - mutant row 10: ``ar_valid_q <= 1'b0`` to ``1'b1``
     - UNKNOWN, ``model_reads``
     - FAIL at step 5, ``model_reads``
     - ``read_limit`` fails at step 21
   * - mutant row 11: read count decrement to increment
     - UNKNOWN, ``model_reads`` (the stated properties hold)
     - UNKNOWN, ``model_reads``
     - ``wait_bound`` fails at step 22 (always-ready)
   * - five bursts for W: ``< OrderDepth`` to ``<= OrderDepth``
     - UNKNOWN, ``model_order``
     - UNKNOWN, ``model_order``
     - ``w_order`` fails at step 11
   * - slack compare reversed in ``pick_second``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - tie to the stream granted last: ``pick = !last_second`` to ``last_second``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - reads while the ring is urgent: ``!ring_urgent`` dropped from ``ar_take``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - W at half rate: ``(!w_valid_q || m_axi_wready_i)`` to ``!w_valid_q``
     - PASS (slower W is safe)
     - UNKNOWN, ``model_wait``
     - not reached, because a write wait past 90 cycles needs a trace of about 100 steps, and ``abc bmc3`` had reached step 37 when it was stopped after 9 minutes

Each fault below was applied to a copy of ``inu_stg_queue.sv`` and run against the queue's proof task, outside ``make formal``. Every one leaves the proof undecided (UNKNOWN) and names the helper or property in the table. A trace from reset was made only for the last fault. The others need 128 allocations or more (the kept freeable bit needs two reuses of the slot), and ``abc bmc3`` on the harness without helpers had reached step 38 of about 130 on the full-ring fault when we stopped it after two and a half minutes.

.. list-table::
   :header-rows: 1

   * - Fault (old text, new text)
     - Proof
     - Stated property from reset
   * - full ring takes a line: ``!used[SeqW-1]`` to ``(used <= SeqW'(Slots))``
     - UNKNOWN, ``slot_reuse``
     - not run
   * - free pointer passes the allocation pointer: ``&& (used != '0)`` dropped from ``advance``
     - UNKNOWN, ``slot_counts``
     - not run
   * - freeable bit kept when the free pointer passes: ``freeable_q[free_idx] <= 1'b0`` removed
     - UNKNOWN, ``slot_table``
     - not run
   * - return marks the wrong slot: ``freeable_q[ret_seq_i[IdxW-1:0]]`` to ``freeable_q[skip_seq_i[IdxW-1:0]]``
     - UNKNOWN, ``slot_table``
     - not run
   * - answered window of 129 lines: ``(done_dist - 1'b1) < SeqW'(Slots)`` to ``<=``
     - UNKNOWN, ``read_after_response``
     - not run
   * - bad line not marked: ``bad_q[line_bad_seq_i[IdxW-1:0]] <= 1'b1`` removed
     - UNKNOWN, ``slot_table``
     - ``read_after_response`` fails at step 3

Each fault below was applied to a copy of the RTL and run in the ``inu_stg`` unit testbench (``tb_inu_stg``), outside any make target, to show that the contract assertions can fail. The testbench stops at the first failing assertion. To list every assertion that fails and when, the reader faults other than mutant row 8 were run again with ``+verilator+error+limit+200``.

.. list-table::
   :header-rows: 1

   * - Fault (file, old text, new text)
     - Contract assertions that fail
     - Other assertions that fail
   * - ``inu_stg_wr``, write-done pointer reset a whole ring behind: ``done_seq_q <= '0`` to ``8'h80``
     - ``alloc_within_response_window`` at the first allocation
     - none before it
   * - ``inu_stg_wr``, write-done pointer moves two lines: ``rsp_seq + 1'b1`` to ``rsp_seq + 2'd2``
     - ``done_one_line_a_step`` at the first answered line
     - none before it
   * - ``inu_stg_rd``, reader skips a bad line again: ``line_d = line_q + 1'b1`` of the skip to ``line_d = line_q``
     - ``skip_of_unread_line`` at the second skip
     - ``skip_of_used_slot``, later, once the free pointer has passed the slot
   * - ``inu_stg_queue``, ``read_once_q`` never set (mutant row 8)
     - ``return_of_line_in_read`` at the first return
     - none before it
   * - ``inu_stg_rd``, a line returned at every burst: ``fill_done && tag_last`` to ``fill_done``
     - ``return_of_line_in_read``, later also ``read_of_held_line``
     - ``return_frees_no_slot_in_flight`` first, then ``return_of_used_slot`` and ``read_of_used_slot`` in the same cycles as the contract assertions
   * - ``inu_stg_rd``, reader walks unpaired frames, whose lines are released: ``head_valid_i && head_paired_i`` to ``head_valid_i``
     - ``read_of_held_line``, later also ``return_of_line_in_read``
     - ``line_read_once``, ``read_of_used_slot`` and ``return_of_used_slot`` in the same cycles
   * - ``inu_stg_queue``, a release runs past the end of its frame: ``(tail_q && !first_q[free_idx])`` to ``tail_q``
     - ``read_of_held_line``, then ``return_of_line_in_read``
     - ``read_of_used_slot`` and ``return_of_used_slot`` in the same cycles

The reader assertions add to the older ``*_of_used_slot`` assertions a line that is still in use but already returned or skipped, and a line that the free pointer passes as released in the cycle of the read, skip or return.

What is left out
----------------

- No cover task reaches reuse of the tracked ring slot (see Results). The Verilator testbench of the queue reaches it.
- The ``inu_mem`` wait bounds are proved with AXI always ready only. With a slow memory a wait has no bound, since the master cannot issue what the memory does not take.
- Reads can wait without bound while the ring write stays urgent. This is the arbitration's intent, so the read wait bound excuses it rather than proving it away.
- That each ring slot is read at most once per write belongs to the ring reader (``inu_stg_rd``), which is not in the harness. The queue harness assumes it, and simulation asserts it.
- The writer's limit of 24 lines waiting for write responses, against the 128 that the queue contract allows, follows from its buffer sizes and is not proved, because ``inu_stg_wr`` is not in the harness either. Simulation asserts only the bound of 128.
- The queue harness does not model the join. Frame ends and frame events are free, limited only to a valid head, a short-frame queue with room and the five listed event kinds, which are all that ``inu_rx`` sends.
- Settings copies of the contexts are not proved.
- A ring slot counts as released when the free pointer passes it inside a released range, which the harness takes from the queue's own logic, so the proof does not check which slots a release covers. The reader contract refers to the same release, so a queue that released a line while the reader still owned it would pass the proof. The ring reader pipeline model (``make model``) and the ``release_reuse`` case of the ``inu_stg`` unit testbench check that, and in simulation the reader assertions of the queue fail on such a release once the reader reads, skips or returns the line. The writer contract of the harness lets a line go only to a long frame that takes lines, as the ring writer does.
