Model check of the memory ordering rules
========================================

The stagger ring and the reference buffers are the two places where the block's own requests meet in DRAM. We check their ordering rules with two message-level Murphi models, run by Rumur outside CI through ``make model``. Both follow the interface note (Requests that meet, DRAM layout, Errors) and the architecture note (Stagger ring), not the RTL, and both run against the same memory:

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
     - 13 s
   * - ``tnr_ref.m``
     - 2 rows of 1 burst, buffers A and B, row offset -1, 0 or +1, read FIFO of 2 bursts, 2 writes in flight
     - 22,968
     - under 1 s

Run times are for 4 threads. ``make model`` also builds each model with a seeded fault and requires the check to report it, so a model that can no longer fail is caught. The whole target takes about a minute. It ends non-zero when a model reports an error, does not finish within 300 s, or cannot be built or run.

We ran the ring model once at 3 slots. It passed with 13.9 million states in 256 s, which is too close to the time limit for ``make model``, so the target uses 2 slots. Two slots still wrap the ring within one frame of two lines, so a slot is reused while the frame before it is being read.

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

Seeded faults: a cut frame frees a partly read slot at once (fault 1, caught as a ring write to a slot with a read in flight), and the reader starts a closed line before its write responses (fault 2, caught as a read ahead of a write response).

Reference buffers
-----------------

``tnr_ref.m`` contains the frames at the temporal filter with their bypass and row offset, the reference reader with its read gating, the write-back, cut frames, and the swap of buffers A and B at every frame. A frame must bypass after a bad frame (the first frame, a cut frame) and when a write error of the buffer it would read is already known.

The checks are that a reference read never returns data older than the last write of that row by the frame that wrote the buffer, unless that write failed (the row is then used like a failed read), that write responses of one buffer come back in row order, that no reference write meets a read whose data will be used, and the same deadlock check as the ring.

Seeded faults: no read gating (fault 1, caught as a stale read in 11 steps, which is review case R1), and a frame after a bad frame that does not bypass (fault 2, caught as a deadlock, because its gated read waits for rows that were never written).

What the writer had to decide
-----------------------------

The specification leaves these points open. Each model takes the choice below, and the specification should state it.

- A line whose read is partly issued when its frame ends at the join (a frame cut short) is not freed at once. No further burst of it is issued, and the slot is freed when the last burst already requested has returned. Freeing it at once lets the ring write a new line into the slot while the old read is still in flight (seeded fault 1).
- A slot of a released line can be freed while its writes are still in flight. This is safe because ring writes share one ID, so the new line's writes are performed after the old ones and the reader waits for the new line's responses. The writer must stop issuing bursts of a line once its frame is released.
- Read data of a frame that has ended are dropped when they return. In the model they keep their read FIFO space until then.
- The reference reads of a frame start at its start of frame at the temporal filter, when the bypass decision is known. A reader that prefetched the next frame's rows earlier would have to cancel them when the current frame turns out bad.
- The write-response count of a buffer starts again at the start of the frame that writes it, before any read of the following frame can look at it.
- A prefetched reference read of a frame that is cut short can meet the next frame's write of the same row. Its data are dropped, so the order is free.

What the models leave out
-------------------------

- The pixel data and packing (only which line a burst belongs to is kept), read errors, and the contents of a failed write.
- Short frames with no long partner, which never touch the ring, and more than one short frame waiting.
- The timing rules of pairing (S to S + 2 lines). Any unpaired long frame can be paired or released at any time, which covers them.
- The context allocation and its limit of three, the arbitration in ``inu_mem`` and its limit of 16 read bursts.
- The column offset and the read of a row shifted off a burst boundary, and reference rows of more than one burst.
- In the reference model, a frame starts at the filter only after every write of the frame before it has been issued (not answered).

Counterexamples
---------------

The models with the rules above found no error. The seeded faults give two cases that the tests should cover:

- Ring, fault 1. A frame has a bad line 0 and a good line 1. The reader skips line 0 and issues the first read burst of line 1. The next long frame takes the freed slot of line 0. The short frame is cut after line 0, so the join ends the frame while line 1 is half read. If the slot of line 1 is freed at once, the next long line is written into it while its read is still in flight.
- Reference, fault 1. A bypassed frame writes both rows of buffer A, and the next frame reads row 0 of A before the write response of row 0 has come back. The memory performs the read first and returns the data of the frame before.
