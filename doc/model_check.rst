Model check of the memory ordering rules
========================================

The stagger ring and the reference buffers are the two places where the block's own requests meet in DRAM. We check their ordering rules with two message-level Murphi models, and the ring reader of ``inu_stg``, which reads slot state and frees slots cycles later, with a third model that follows its RTL cycle by cycle. All three run by Rumur outside CI through ``make model``. The two message models follow the interface note (Requests that meet, DRAM layout, Errors) and the architecture note (Stagger ring), not the RTL, and both run against the same memory:

- Writes of one AXI ID are performed and answered in order.
- Reads of one ID are answered in order, but each read is performed at any moment between its request and its data, so it can see a write that was issued after it, or miss one issued before it whose response has not come back.
- Nothing orders a read against a write, and the write response comes at any time after the write is performed.
- Every write response can be ``SLVERR``.

A message that its receiver does not expect in its state stops the check. The two models run apart because the ring (ID 0) and the reference (ID 1) share no address and no table, and read data are routed by ID, so interleaving them only multiplies the states.

Models
------

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Run time
   * - ``stg_ring.m``
     - 2 slots, 2 lines a frame, 2 bursts a line, 2 long-frame entries, 1 short-frame entry, read FIFO of 2 bursts, 2 writes in flight
     - 846,013
     - 16 s
   * - ``tnr_ref.m``
     - 2 rows of 1 burst, buffers A and B, row offset -1, 0 or +1, read FIFO of 2 bursts, 2 writes in flight, reads of the next frame ahead
     - 966,414
     - 10 s
   * - ``stg_pipe.m``
     - 2 slots, 2 lines a frame, 2 bursts a line, 2 contexts, 2 short frames waiting, read FIFO of 2 bursts, 4 read tags, 2 descriptors, 2 write bursts held by the writer
     - 966,816
     - 214 s

States and run times are from ``make model`` on 2 threads (``THREADS=2``). ``make model`` also builds each model with a deliberate test fault and requires the check to report it, so a model that can no longer fail is caught. The whole target took 282 s on a shared machine while other builds ran, 214 s of it in ``stg_pipe.m``, before ``tnr_ref.m`` had its reads ahead. With them it took 167 s on 4 threads (``THREADS=4``). It ends non-zero when a model reports an error, does not finish within 300 s, or cannot be built or run.

Outside ``make model``, we ran the pipeline model once at 3 slots (a sequence of 6). It passed with 2,266,990 states in 911 s, so the target uses 2 slots, where a frame of two lines already fills the ring. With the release marks and no restriction on context reuse, the 3-slot run passed again with 2,173,674 states in 815 s on 2 threads. Both 3-slot runs were made before the reader could move on ahead of the join, and the present model has not been run at 3 slots.

We also ran the ring model once at 3 slots, outside ``make model``. It passed with 13.9 million states in 256 s, which is too close to the time limit for ``make model``, so the target uses 2 slots. Two slots still wrap the ring within one frame of two lines, so a slot is reused while the frame before it is being read.

Stagger ring
------------

``stg_ring.m`` contains the ring writer (slot allocation, one write a burst, line end or abort, write responses with errors), the long-frame queue (start, close, pairing, release unpaired), the ring reader, the read FIFO reservation, the join and the free pointer. Long input, pairing, releases and cut frames happen in any order that the rules allow.

The checks are:

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Data
     - Read data taken by the join belong to the line that owns the slot. A read that misses the last write of its burst, or sees the write of a later line, fails.
   * - Order
     - A line is read only from its closed state, so it is read once. A read burst is issued only when no write of its slot is in flight.
   * - Ownership
     - No ring write goes to a slot with a read in flight. An allocated slot is free. Free slots are exactly those outside the used range, and every line not yet decided by the reader keeps its slot.
   * - Deadlock
     - From every state the model can reach the state where every frame has finished, every response has returned and every slot is free (Rumur ``liveness``), and no state is stuck.

Test faults, applied to copies: a cut frame frees a partly read slot at once (fault 1, caught as a ring write to a slot with a read in flight), and the reader starts a closed line before its write responses (fault 2, caught as a read ahead of a write response).

Ring reader pipeline
--------------------

``stg_pipe.m`` follows the RTL of ``inu_stg_queue``, ``inu_stg_rd`` and the wiring of ``inu_stg`` between them and the join. One firing of its rule is one clock cycle. The rule's parameters are the inputs of that cycle: a long beat (start of frame, start of line, a burst, an abort) or a frame event (close, release, pair, absent), the memory taking the read request, returning the oldest read burst, answering the oldest ring write, and the join going on, stalling, or taking a short start of frame at the end of its line. The body first forms the combinational signals from the registers, then every register, as the RTL's blocks do. It keeps the RTL's tables:

- the long-frame queue (first slot, lines, closed, released, paired per context) and the latest frame;
- the short-frame queue;
- the slot table with its bad, freeable, first-line and released bits, and the allocation and free pointers with their wrap bit, the free pointer passing one freed slot a cycle and carrying a release on to the next frame;
- the reader's state machine (three cycles at a frame start, decide, issue, done), its line and burst counters, the request register, the tag FIFO with its last-burst flags, the cut that sets the flag of the newest tag, the read FIFO positions and the descriptor queue;
- the reader's move to the frame behind the join's once the join has started its own, with the count of bursts and descriptors of that frame, which a frame end at the join keeps while it drops those of the ended frame;
- the join's frame, line and burst state, with its line held until the next marker.

The writer and the memory are cut down to what the reader sees. A line takes a slot, its bursts join a write queue in order, and a line that is aborted or killed by its frame's release closes with its bad bit set and a last burst. Ring writes are answered in order at any later cycle, which moves the write-response pointer. Ring reads share ID 0, so their data return in request order, each burst at any cycle after the memory has taken it. The read FIFO positions are kept as their two differences (reserved but not filled, filled but not fetched), and the fetch position moves when the join takes a burst. The state is rotated after each cycle so that the free pointer sits at slot 0, because the ring behaves the same under a rotation, and fields that nothing reads are undefined.

The checks are:

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - The free pointer never passes a slot while a read tag names it. A new line never takes a slot with a read, or a write of its previous line, in flight. Returns, skips and releases mark only slots in use, and a return only when its burst is the last read of the slot in flight.
   * - Order
     - A line is read only when it is closed, not bad and answered, and only while it is in use. No read burst is issued while a write of its slot is queued. A line is read at most once for each allocation of its slot.
   * - Data
     - Every burst that the join takes belongs to the line the join is on, and the join never reaches the bursts or descriptors of the frame that the reader has moved on to.
   * - Settings
     - The reader is on the frame behind the join's only while the join has started its own frame, so the shared select names the join's frame whenever the join takes its geometry.
   * - Tables
     - The read FIFO is never reserved past its size, there is one tag for every burst in flight, the short-frame and descriptor queues never overflow, and no slot is marked released twice.
   * - Progress
     - From every state, a drain reaches the idle state (no frame, no slot in use, nothing in flight). During a drain no frame or line starts, an open line aborts, the latest frame is released or closed, the memory answers at once and the join never stalls. A drain that stops short ends in a state whose only successor is itself, which Rumur reports as a deadlock (``--deadlock-detection stuttering``).

We use the drain because Rumur's proof of a ``liveness`` property over this model ran past the 300 s limit. Reaching the idle state under one fixed policy implies that it can be reached, so the drain checks at least as much. A drain that went round a cycle of states would not be reported. Every drain step moves a queue, a counter or a pointer forward, so we do not expect one.

The model restricts its inputs in two ways:

- A new line takes a slot only while fewer lines than slots wait for write responses. The RTL's writer holds a few dozen such lines at most, against 128 slots (architecture note, Stagger ring).
- A frame event never comes in the cycle of a long beat, which keeps the number of rule instances down. The interface allows it, so that collision of the ring writer is left to simulation.

A context is handed out as the design does it: once its frame has left the join, and at once when its long frame is released without a short partner. Nothing holds a context back for the slots of its earlier frame.

Four deliberate test faults are applied by ``make model`` to copies of ``stg_pipe.m`` (``build/model/stg_pipe_cut.m``, ``stg_pipe_wrap.m``, ``stg_pipe_norel.m`` and ``stg_pipe_ahead.m``), and each copy must fail with its own report:

- ``stg_pipe_cut``: a line cut while half read frees its slot at the cut instead of when its last issued burst returns, as the RTL did before it was fixed. It is caught as a slot freed with a read in flight, in 11 cycles.
- ``stg_pipe_wrap``: the reader takes a line as answered only when the write-response pointer is less than half the sequence past it, as the RTL did before the fix below. It is caught as a deadlock, in 7 cycles and a drain.
- ``stg_pipe_norel``: a long frame released without a partner marks none of its slots, so they are never freed. It is caught as a deadlock, in 4 cycles and a drain.
- ``stg_pipe_ahead``: the reader moves on to the next frame without waiting for the join to start its own, so the select would name the next frame while the join waits to take its geometry. It is caught by the settings invariant.

Reference buffers
-----------------

``tnr_ref.m`` contains the frames at the temporal filter with their bypass and row offset, the reference reader with its read gating, the write-back, cut frames, and the swap of buffers A and B at every frame. A frame must bypass after a bad frame (the first frame, a cut frame) and when a write error of the buffer it would read is already known. The next frame may read ahead, with a row offset of its own, once the frame at the filter has requested all its rows or reads none, while the frame before is not yet bad and no write error of the buffer is known. It reads the buffer that the frame at the filter writes, under the same gating. Its reads are kept when it starts filtered with that offset, and dropped when it bypasses or when the frame before is cut short.

The checks are that a reference read never returns data older than the last write of that row by the frame that wrote the buffer, unless that write failed (the row is then used like a failed read), that write responses of one buffer come back in row order, that no reference write meets a read whose data will be used, and the same deadlock check as the ring.

Test faults, applied to copies: no read gating (fault 1, caught as a stale read in 11 steps, which is review case R1), a frame after a bad frame that does not bypass (fault 2, caught as a deadlock, because its gated read waits for rows that were never written), and reads ahead without gating (fault 3, caught as a reference write that meets a live read, because the read of a row goes out before the running frame writes it).

Points the models decide
------------------------

The models had to decide the points below. The interface note states the ones seen at the ports (Input stream, Requests that meet, DRAM layout), and the architecture note those of the ring reader (Stagger ring) and of the reference buffers (Reference buffers).

- A line whose read is partly issued when its frame ends at the join (a frame cut short) is not freed at once. No further burst of it is issued, and the slot is freed when the last burst already requested has returned. Freeing it at once lets the ring write a new line into the slot while the old read is still in flight (test fault 1 of the ring model).
- A slot of a released line can be freed while its writes are still in flight. This is safe because ring writes share one ID, so the new line's writes are performed after the old ones and the reader waits for the new line's responses. The writer must take no further beat of a line once its frame is released. The bursts that it has already buffered are still written, which is safe for the same reason, and the pipeline model writes them.
- Read data of a frame that has ended are dropped when they return. In the model they keep their read FIFO space until then.
- The next frame's reference reads may start before its start of frame at the temporal filter, and they are dropped when that frame bypasses after all or the frame before is cut short. Its reads wait for the write responses of the frame at the filter, which writes the buffer they read, like any read.
- The ring reader reads a line only after the write responses of all its bursts, skips a closed bad line without waiting for them, and takes a line as answered when the write-response pointer is 1 to 128 lines past it. The architecture note now states these points.
- The write-response count of a buffer starts again at the start of the frame that writes it, before any read of the following frame can look at it.
- A prefetched reference read of a frame that is cut short can meet the next frame's write of the same row. Its data are dropped, so the order is free.

What the models leave out
-------------------------

In the ring reader pipeline:

- Write and read errors. A write error sets the bad bit of its line like an abort, which the model covers, but not at the same cycle.
- The word-level fetch, stage and unpack between the read FIFO and the join. In the RTL the fetch runs a few words ahead of the join, and while the reader is ahead a few words into the next frame's first burst, which a frame end fetches again.
- The writer's packer and burst buffer, and the arbitration in ``inu_mem``.
- The third context, the frame geometry (every frame has 2 lines of 2 bursts), and the timing rules of pairing. Any unpaired latest frame can be paired or released at any cycle.
- The short FIFO. The join decides at any cycle whether the next marker starts a line or a frame.

In the message models:

- The pixel data and packing (only which line a burst belongs to is kept), read errors, and the contents of a failed write.
- Short frames with no long partner, which never touch the ring, and more than one short frame waiting.
- The timing rules of pairing (S to S + 2 lines). Any unpaired long frame can be paired or released at any time, which covers them.
- The context allocation and its limit of three, the arbitration in ``inu_mem`` and its limit of 16 read bursts.
- The column offset and the read of a row shifted off a burst boundary, and reference rows of more than one burst.
- In the reference model, a frame starts at the filter only after every write of the frame before it has been issued (not answered).
- In the reference model, the read FIFO of the reads ahead is kept apart from that of the frame at the filter. The RTL shares one FIFO and counts the words of each frame, so the handover of the data side at a frame end that leaves nothing behind is checked only by simulation (``handover_at_row_start`` and the word counts of ``inu_tnr_rd``).

Counterexamples
---------------

The ring reader pipeline found two faults in the RTL. The reader took a line as answered when the write-response pointer was 1 to 127 lines past it, the upper half of the 8-bit distance being read as behind. With every one of the 128 slots in use and answered, the pointer is 128 lines past the oldest line. A reader that then starts a frame whose first line is the oldest in the ring (the frame before it still held at the join, so the ring filled meanwhile) waits for ever, and the join and the output with it. The model showed it in 7 cycles at 2 slots. The ``ring_full_start`` case of the ``inu_stg`` unit testbench holds the output in a 4-line frame while the reader reads the next 4-line frame ahead of the join and then waits, until a 128-line long frame at stagger 64 has been written and answered. It passes since ``inu_stg_queue`` takes 1 to 128 lines as answered.

The second fault lost a release. The queue kept one release range per context and walked it one slot a cycle, the walks of several contexts going lowest context first. A long frame released without a partner frees its context at once, so the context could be taken by a new long frame and released again while its first walk still waited, and the new range overwrote the rest of the first. Those slots were never freed and the ring stayed full until reset. With the restriction on context reuse removed, the model reached the queue's assertion against it in four cycles. The queue now marks the first slot of each released range in the slot table, where no later release can overwrite it, and the model passes without the restriction. The ``release_reuse`` case of the ``inu_stg`` unit testbench releases a 120-line long frame on context 0 and then three one-line long frames without a partner, on contexts 1, 2 and 1, within about 80 cycles, while context 0 goes to a short frame without a long one. On the old RTL the queue's assertion ``release_not_stacked`` fires, and with that assertion removed 13 slots are never freed. It passes on the current RTL.

The message models with the rules above found no error. Their test faults give two cases for the tests:

- Ring, fault 1. A frame has a bad line 0 and a good line 1. The reader skips line 0 and issues the first read burst of line 1. The next long frame takes the freed slot of line 0. The short frame is cut after line 0, so the join ends the frame while line 1 is half read. If the slot of line 1 is freed at once, the next long line is written into it while its read is still in flight. No test runs this case as it stands. The nearest is ``cut_half_read`` of the ``inu_stg`` unit testbench, which cuts a frame while a line is half read and holds that read while two unpaired long frames wrap the ring, but skips no bad line 0, so the gap is listed in the known issues.
- Reference, fault 1. A bypassed frame writes both rows of buffer A, and the next frame reads row 0 of A before the write response of row 0 has come back. The memory performs the read first and returns the data of the frame before. ``tnr_static`` (DY = 0 on 64x8 frames, the first frame bypassed, write responses 450 cycles late) and the ``r1`` section of the ``inu_tnr`` unit test cover it.
