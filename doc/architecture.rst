Inuvik-ISP architecture
=======================

The engine is eight units on one clock. Least area drives every choice: the long exposure's leading lines wait in DRAM, the temporal reference is stored as 12-bit companded codes, and every on-chip line buffer holds codes or reduced metrics.

.. code-block:: text

    s_axis --> inu_rx ingress --long--> inu_stg ring writer --> inu_mem --AXI4--> DRAM ring
                  |                                                ^
                  +--short--> inu_stg short FIFO --+               |
                                inu_stg join <-----+-- ring reader +
                                     | raw pair
                              inu_rx conditioning (black level, PWL)
                                     | 16-bit linear pair
                                  inu_mrg --tap--> inu_stat
                                     | 20-bit merged
                                  inu_tnr <--> inu_mem (reference read and write)
                                     | 20-bit value and 12-bit code
                                  inu_snr --> m_axis
    APB4 <--> inu_csr --own settings--> each unit;  events --> inu_csr --> irq_o

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage at 3840, 12 bits
   * - ``inu_rx``
     - Ingress: demux by TDEST, line and frame checks, pairing decisions, context allocation, overflow drops. Conditioning: black level and linearization on the joined pairs.
     - pipeline flops
   * - ``inu_stg``
     - Ring writer (packing, 128 slots), long-frame queue, ring reader, short FIFO of ``MAX_WIDTH`` beats, join.
     - short FIFO 3,840 x 26 b, read FIFO 8 bursts, write buffer 4 bursts
   * - ``inu_mem``
     - AXI4 master for four streams, least-slack arbitration, 16 outstanding reads.
     - outstanding tables
   * - ``inu_mrg``
     - Ratio scaling, saturation weight, ghost metric and window, blend.
     - 2 rows x 8-bit metric
   * - ``inu_tnr``
     - Reference read with offset and clamping, blend, compression, write-back.
     - read FIFO 8 bursts, write buffer 4 bursts
   * - ``inu_snr``
     - 5x5 same-colour range filter on codes, two-row flush at every end of frame.
     - 4 rows x 12-bit codes
   * - ``inu_stat``
     - Histogram and zones of merged green, two banks, lock and publish.
     - 2 banks
   * - ``inu_csr``
     - APB4 registers, pending set, three contexts, each consumer's settings, errors, interrupts, statistics window with divider.
     - register sets

Common pieces live in ``rtl/common``: the package ``inu_pkg`` (widths, beat structs, configuration struct, memory client structs, frame events), the assertion macros, the FIFO, the RAM wrappers, the reset synchronizer, the bit-packing gearboxes and the compander.

Internal links
--------------

Every pixel link after the join is valid/ready, carries one beat, and has registered outputs. A beat carries start of frame, end of line, end of frame and its context index on every beat, so a unit never has to remember where a frame came from.

.. list-table::
   :header-rows: 1

   * - Link
     - Type
     - Flow control
   * - ingress long and short beats to ``inu_stg``
     - ``inu_raw_beat_t``
     - valid with a same-cycle ready. A beat that finds ready low is dropped by ``inu_rx`` and counts as overflow. The ready depends on the beat only through its start-of-line and start-of-frame bits.
   * - ingress frame events to ``inu_stg``, and to ``inu_tnr`` for the order of frames
     - ``inu_fev_t``
     - one event a cycle, applied before a beat of the same cycle. A long-frame event comes only with a long start of frame or with no long beat, and ``lng_abort`` only with a line's first beat, so ``inu_stg`` answers the long ready without them. ``inu_tnr`` registers the events and uses only those of short starts of frame.
   * - ingress short frame end to ``inu_stg``
     - ``sht_end``, one bit from a register
     - no ready. It comes in place of the beat of a short start of frame that ``inu_rx`` discards, or in the cycle after the last beat of a short line ``HEIGHT`` - 1 that ended short, never with a short beat, and ``inu_stg`` keeps it until the short FIFO has room.
   * - join to conditioning
     - ``inu_pair_beat_t``
     - valid/ready
   * - conditioning to merge
     - ``inu_lin_beat_t``
     - valid/ready
   * - merge to temporal filter, tapped by statistics
     - ``inu_pix_beat_t``
     - valid/ready, the tap counts a beat when valid and ready are high
   * - temporal to spatial filter
     - ``inu_nr_beat_t``
     - valid/ready
   * - spatial filter to output
     - ``inu_pix_beat_t``
     - valid/ready, then the top forms TDATA and TUSER

Memory clients. Each of the four streams (ring write, ring read, reference write, reference read) talks to ``inu_mem`` with an ``inu_mem_req_t`` request (burst address and slack) under valid/ready. A read client asks only when its read FIFO has room for a whole burst, and read data come back as ``inu_mem_rdat_t`` with a valid and no ready. A write client asks only when a whole burst is in its buffer. ``inu_mem`` then pops the 16 beats with ``wr_pop`` (data ``inu_mem_wdat_t`` at the head of the buffer in that cycle) and returns one response (valid and error) a burst, in request order per stream. Slack is the number of 128-bit AXI beats the client can still deliver (read) or take (write) before it starves or fills. ``inu_mem`` grants the smallest slack on each address channel, round-robin among equals. The ring write is the one stream that loses data when it fills, because the input cannot be stalled, so while a ring burst waits for its write data, or the ring asks with less than a burst of room, ``inu_mem`` issues no new read and no reference write. This covers the catch-up after the two round trips at a frame start (ring read, then reference read), when the four streams together ask for about 75% of the memory's peak at 3840.

Errors. ``inu_rx``, ``inu_stg`` and ``inu_tnr`` each report ``inu_err_evt_t`` events (context and class bits). ``inu_csr`` keeps the error bits of every context, counts a class once per frame and raises the interrupt. It exports the bits of every context, and the top reads them for TUSER on the end-of-frame beat.

An exposure of ``inu_rx`` follows its frame until the exposure's next start of frame, so a line past ``HEIGHT`` can arrive after the frame has left and its context has been granted to a later frame. ``inu_rx`` never charges such a class to that context. It keeps the classes it has delivered for each context's frame, hands them at the grant to the exposure that still follows the old frame (only one can, because the grant comes with a start of frame that moves the other exposure on), and reports each class of the old frame that is new to it, together with any class still waiting for it at the grant, as a count per class (``err_late``, at most three frames a class and cycle). ``inu_csr`` adds these counts to ``ERR_CNT`` and sets the class bits of ``IRQ_STATUS`` without recording them on any context. The classes that ``inu_rx`` raises (``GEOM_L``, ``GEOM_S``, ``OVERFLOW``, ``MISSING``) come from no other unit, so its own record of them is the frame's record.

A ring write response or ring read can also come back after its frame has given up its context (a long frame released without a partner while its last line is being written, or a cut frame whose dropped reads are still out), and the memory may take any time to answer. ``inu_stg`` sees every grant, one cycle late. Every frame with ring lines takes the next 7-bit number with its first ring line. The ring writer carries the number with the line through its line order, burst tags and response tags, and the ring reader takes the number of its frame with each read into its read tags. Each context keeps the number of the frame that holds it, and one record per number says whether ``RING_ERR`` has been counted or recorded for that frame. The grant that takes the context from a frame sets the frame's record from what the frame has recorded. An error whose number its context still holds belongs to the frame in the context and goes out as an event for it. Any other error is counted without a context and sets the record, so it counts only if the record was clear. An error still waiting for the context at the grant, or leaving for it in the cycle after the grant, is counted the same way, and one that reaches ``inu_csr`` in the grant cycle itself is counted there against the old frame's bits and recorded on neither frame. The count takes the ``RING_ERR`` place in ``err_late``, because ``inu_rx`` never raises that class. The writer holds at most 24 lines waiting for write responses (four in its line order, four in its burst buffer and 16 response tags), and a slot with reads in flight is not reused, so every ring response comes back within 128 lines of the allocation pointer. 128 numbers take at least 128 lines, so a number is taken again only once no response of the frame that had it before can come back. That frame may still hold its context (its reference writes unanswered), so a number taken again is cleared from any context that still holds it, and that context's grant then writes no record. Simulation-only assertions in ``inu_stg`` check the number of every write response and of every failed or last read burst against the number its line was given, and their distance from the allocation pointer, and the queue's assertion ``alloc_within_response_window`` checks the writer's bound.

Contexts. ``inu_rx`` asks ``inu_csr`` for a context at each accepted long start of frame and at each short start of frame without a partner. The grant is in the same cycle. A context has two holds, the end of frame at the output and the completion of the frame's reference writes, and is free when both are released. ``inu_rx`` drops a context at once when it releases a long frame without a short partner.

Settings distribution
---------------------

``inu_csr`` holds the register set four times: the pending set that firmware writes and the three frame contexts. There is no separate committed set. The newest context (the one granted last) holds exactly what the committed set would hold, so a grant copies the pending set when ``APPLY`` is set and the newest context otherwise. After reset every context holds the register defaults and context 0 counts as the newest, so the first grant without ``APPLY`` commits the defaults as before. A context keeps every field except ``STAGGER``, which only the alloc fields of a grant read, and those come from a register of their own (Partitions).

Every consumer of settings gets its own fields of one context through a packed struct of the package and names that context with a select of ``CtxW`` bits. The consumers are:

.. list-table::
   :header-rows: 1

   * - Consumer
     - Struct
     - Select
   * - ``inu_rx`` ingress
     - ``inu_alloc_cfg_t`` (width, height, stagger)
     - none, the fields that a grant commits in this cycle
   * - ``inu_rx`` conditioning
     - ``inu_cond_cfg_t``
     - ``CfgSelCond``
   * - ``inu_stg`` ring reader and join
     - ``inu_geom_cfg_t``
     - ``CfgSelStg``
   * - ``inu_mrg``
     - ``inu_mrg_cfg_t``
     - ``CfgSelMrg``
   * - ``inu_mrg`` blend
     - ``inu_ghost_cfg_t`` (ghost table)
     - ``CfgSelGhost``
   * - ``inu_tnr``
     - ``inu_tnr_cfg_t``
     - ``CfgSelTnr``
   * - ``inu_snr``
     - ``inu_snr_cfg_t``
     - ``CfgSelSnr``
   * - ``inu_stat``
     - ``inu_stat_cfg_t``
     - ``CfgSelStat``

``inu_csr`` registers every select (reset to 0) and drives each consumer's struct from a three-way select of the contexts by that register, so a struct shows the context that its select named in the cycle before. A consumer drives its select from a register of its own, so it sees a new context two cycles after it decides to switch. No path runs from a select through ``inu_csr`` back to a consumer, and the choice of a frame's context is made once per consumer. A context does not change while its frame holds it, and a frame holds its context until its end of frame has left the output and its reference writes are answered, so a consumer reads its frame's settings straight from its struct and needs no copy of the register set. The per-buffer records of the temporal filter (the settings each reference buffer was written with) are part of the reference, not copies of settings, and stay.

``inu_rx`` ingress latches width, height and stagger at its grant for the long frame in progress. A paired short frame takes its partner's geometry from the long side at pairing, never from the grant port, where a pending ``APPLY`` may already show the next set. A short frame without partner latches the grant port at its own grant.

A consumer points its select at a frame's context when that frame's first beat is at its input and it owes the previous frame nothing more that reads settings (a cut line padded, a held last beat released), and it holds the beat until its struct shows the new context. Where the index does not change it need not wait. Work on the previous frame that lags the switch by a memory round trip cannot drain, so what it reads travels with it: the ring reader's descriptors carry the bursts of their line, and the temporal filter's reference write tags carry base, pitch and buffer. A stage that keeps something built from settings (the spatial filter's weight table) rebuilds it at every start of frame, even when the index is unchanged, because a context can be granted again with new contents. Each unit's RTL says which of its stages read settings behind the switch and how each gets them, and the stall that a frame start costs.

``inu_rx`` conditioning drains. Its input stage reads the black and clip levels and the next stage reads the knots, and a beat leaves either stage only when the struct shows its context. The select names the oldest beat that still reads settings, so a new frame's first beat waits in the input stage for two cycles while the last beat of the previous frame leaves the knot stage.

The ring reader and the join of ``inu_stg`` read the geometry once, at the frame's start, into registers, and share one select. The join works on the frame at the head of the short-frame queue. The reader works on the same frame, or on the one behind it once it has decided every line of the head frame and the join has started that frame (Stagger ring). The select follows the reader's frame one cycle ahead, so a frame start waits at most one cycle for its struct. While the join waits to start a frame, the reader is on that frame too, so the select names it, and the join never takes the geometry of another frame. Neither unit needs a copy of the select.

``inu_mrg`` takes a second select for the ghost table, which its blend reads 17 registers behind the input, because the select costs four flip-flops where a copy would cost 144 and a drain about 17 cycles at every frame start. Its early fields are kept once, for stages 1 to 3, and a frame's first beat passes two front registers while they arrive, so it waits only behind a previous frame still in those stages, for at most two cycles. ``inu_stat`` never holds a beat, because it points its select at a start of frame as that beat passes the tap and reads settings in its second register, or already in its first for the later beats of the frame.

``inu_snr`` drains. A filtered frame ends with its two-row flush, and the unit takes the next frame's first beat only after the frame's last filtered beat has left its pipeline, so no frame boundary is ever inside it. A bypassed frame has no flush and no stage behind the input that reads settings. The unit then points its select at the new context and holds the first beat for two cycles until the struct shows it, which is all that the settings add to a frame start. The settings that feed multipliers and wide adds (knee, slope, scales, compander) are registered once behind the port for timing. The first step of a frame needs them three cycles after its beat is taken, so the register adds no stall.

``inu_tnr`` moves its select to a new frame only once its 49-stage blend pipeline has drained, because after a frame's last beat only that pipeline reads the frame's settings. The reference writer keeps the base, buffer and generation that it took at the frame's setup, and the reference reader keeps the settings of the frame whose reads it issues. A frame's first beat is therefore taken five cycles after it reaches the unit's input FIFO or after the previous frame has drained, whichever is later. Every setting that feeds a multiply, an add or a compare (geometry, reference bases, offsets, compander, knee, slope and scales) is kept in a register behind the port, because that arithmetic leaves no room for the input delay that layout gives a unit's ports. The registers show the new context from the second of the three setup cycles after the select, ahead of the first beat, so they add no stall. The blend table and the enables are read at the port.

To start the next frame's reference reads early (Reference buffers), the select of ``inu_tnr`` also names the next frame for a single cycle, while a frame runs or between frames. The struct then shows that frame for one cycle (the look-ahead cycle). In that cycle the blend pipeline stands still and the registers behind the port keep their contents, so no stage of the running frame reads the other frame's settings. The frame control's registers of geometry, bases and offsets take the next frame's values in that cycle and hold them for two more, while it checks them and starts the reads. This costs the pipeline one cycle per frame, where a second copy of the blend table would cost 144 flip-flops.

The spatial filter's tap weight is the product of a spatial weight per tap class and a range weight per code difference. ``inu_snr`` forms these products once per frame from its struct into a table, with the rounding of the datapath note, and reads the table in the window instead of multiplying. The table holds 49 entries of 8 bits: the axial, diagonal and green-diagonal classes by the 16 range entries, and one entry for the centre tap, whose difference is always zero. One multiplier writes an entry a cycle from the cycle the first beat is taken, so the table is ready 51 cycles later. The frame's first window reaches the table no earlier than 74 cycles after that beat, because it needs two lines of at least 32 beats and the pipeline in front of the table, so the table costs no stall. The previous frame has drained before the build starts, so one table serves, and a second one for its flush would only add 392 flip-flops.

Paths through a unit
--------------------

Every unit, or every partition of a partitioned unit, is laid out as its own top, with 880 ps of each cycle given to the logic outside each port. A combinational path from an input port to an output port of a unit therefore gets what the two port budgets leave: 2,222 ps less 50 ps of setup uncertainty and twice 880 ps, which is 412 ps, and it fails as soon as the units that drive and take it sit apart. The units have no such path except those below, which their links need, each a few gates deep. A partition has none except the paths of its unit that pass through it, which keep their port names. ``inu_csr_bus`` holds the APB sequencer of ``inu_csr`` and therefore carries its six paths, and every other partition has none. ``make synth`` counts the paths on the RTL of every unit and partition (``syn/port_paths.tcl``, memories mapped to flip-flops so that only asynchronous reads count) and fails when they differ from this table or when the table lists a path for a partition that it does not list for the unit. The chain from the merge's output register through ``inu_stat`` and ``inu_csr`` back into the statistics read of ``inu_stat`` crosses three units in one cycle, and only the timing of the whole top in ``make synth`` checks it.

.. list-table::
   :header-rows: 1

   * - Unit
     - From
     - To
     - Why
   * - ``inu_stg``
     - ``sht_i``
     - ``sht_ready_o``
     - The ingress link answers in the cycle of the beat. A short start of frame may take the FIFO entries kept for it, so the ready depends on the beat's start-of-frame bit.
   * - ``inu_stg``
     - ``lng_i``
     - ``lng_ready_o``
     - A long line start needs a free slot and room for a whole line, so the ready depends on the beat's start-of-line and start-of-frame bits.
   * - ``inu_mem``
     - ``m_axi_awready_i``
     - ``wr_req_ready_o``
     - A write request is granted in the cycle its address is taken on the AW channel.
   * - ``inu_mem``
     - ``m_axi_arready_i``
     - ``rd_req_ready_o``
     - A read request is granted in the cycle its address is taken on the AR channel.
   * - ``inu_mem``
     - ``m_axi_wready_i``
     - ``wr_pop_o``
     - The client's write buffer pops the beat that the W channel takes in that cycle.
   * - ``inu_stat``
     - ``tap_valid_i``
     - ``publish_o``
     - A bank is published in the cycle its frame's end of frame leaves the merge.
   * - ``inu_stat``
     - ``tap_i``
     - ``publish_o``
     - As above, from the end-of-frame bit of the beat.
   * - ``inu_stat``
     - ``lock_i``
     - ``publish_o``
     - The lock is checked at publish time.
   * - ``inu_stat``
     - ``tap_valid_i``
     - ``overrun_o``
     - A frame that ends under the lock overruns in that cycle.
   * - ``inu_stat``
     - ``tap_i``
     - ``overrun_o``
     - As above, from the end-of-frame bit of the beat.
   * - ``inu_stat``
     - ``lock_i``
     - ``overrun_o``
     - As above.
   * - ``inu_csr``
     - ``psel_i``
     - ``stat_rd_req_o``
     - The statistics window is requested in the APB setup phase, which gives the unit the cycle it needs to return a bin.
   * - ``inu_csr``
     - ``paddr_i``
     - ``stat_rd_req_o``
     - As above, decoded from the address.
   * - ``inu_csr``
     - ``pwrite_i``
     - ``stat_rd_req_o``
     - As above, for reads only.
   * - ``inu_csr``
     - ``stat_publish_i``
     - ``stat_rd_req_o``
     - A window read whose setup phase is in the cycle of the first publication already finds the bank.
   * - ``inu_csr``
     - ``stat_bank_valid_i``
     - ``stat_rd_req_o``
     - A window read before any publication is answered without a request.
   * - ``inu_csr``
     - ``paddr_i``
     - ``stat_rd_idx_o``
     - The bin or zone index is the word address of the setup phase.
   * - ``inu_csr_bus``
     - ``psel_i``
     - ``stat_rd_req_o``
     - The path of ``inu_csr`` through the APB sequencer, which sits in this partition.
   * - ``inu_csr_bus``
     - ``paddr_i``
     - ``stat_rd_req_o``
     - As above.
   * - ``inu_csr_bus``
     - ``pwrite_i``
     - ``stat_rd_req_o``
     - As above.
   * - ``inu_csr_bus``
     - ``stat_publish_i``
     - ``stat_rd_req_o``
     - As above.
   * - ``inu_csr_bus``
     - ``stat_bank_valid_i``
     - ``stat_rd_req_o``
     - As above.
   * - ``inu_csr_bus``
     - ``paddr_i``
     - ``stat_rd_idx_o``
     - As above.

Partitions
----------

Detailed routing needs about 0.3 GB per thousand cells, so a unit far above 45,000 cells cannot be routed in the memory we have. Such a unit is laid out as partitions, each a module that its top instantiates, and the top keeps nothing but these instances, the wires between them and assertions on those wires. ``make pnr`` runs the partitions in place of the unit, from the same settings and port budgets.

``inu_snr`` has three partitions. Every signal that crosses a cut leaves a register, except the input ready, which is a gate on registers of the front. The cuts add no pipeline stage, and the unit is cycle for cycle what it was as one module.

.. list-table::
   :header-rows: 1

   * - Partition
     - Contents
     - Cells
   * - ``inu_snr_front``
     - Frame settings and select, step generator, stage 0, ``inu_snr_rows``, ``inu_snr_win``, both ``inu_expand``, bypass, output register and skid
     - 30,063
   * - ``inu_snr_range``
     - Difference of every tap to the centre and its range index (20 multipliers of 12 by 12 bits), codes carried alongside
     - 22,574
   * - ``inu_snr_mean``
     - ``inu_snr_wgt`` (weight table, table lookup, weighted codes and sums) and ``inu_snr_norm``
     - 34,368

The cell counts are from the synthesis step of ``make pnr UNIT=<partition>``, on each partition alone. In ``make synth`` the partitions have 211, 344 and 580 input bits and 391, 413 and 29 output bits in the order of the table, and no input-to-output path. The weight module alone had 48,000 cells, so the cut runs through it, between the range index and the table lookup, where both the codes and the 4-bit indices are registered. The step control and the output register must stay together, because the input ready combines the skid state with the frame state and would otherwise pass through a partition from input to output. The pipeline enable is the inverted skid valid, a register of the front. In the synthesized netlist of ``inu_snr_mean`` its buffer tree reaches the last enable about 300 ps after the port, well inside the 1,290 ps that the port budgets leave. The two expansions (7,449 cells each) were nearly all of the logic in the unit's own module. They feed the output register and sit in the front, which balances the three partitions.

The weight table starts on the cycle that the frame's first beat is taken, as before. ``inu_snr_mean`` therefore takes the input valid, the start-of-frame bit and the filter enable from the unit's ports and the input ready from the front, and they end in the table's counter. The other lane has no green diagonal, and its four taps there are zero at every cut, so that each partition synthesized alone keeps only the 20 range-index multipliers.

``inu_tnr`` has three partitions.

.. list-table::
   :header-rows: 1

   * - Partition
     - Contents
     - Cells
   * - ``inu_tnr_front``
     - Input FIFO, reference-domain compander C_R(x) and expansion E_R(cr) of both pixels with their delay lines, blend stages 1 and 2, the compander set of the read buffer
     - 34,152
   * - ``inu_tnr_back``
     - Blend stages 3 to 11, current compander C(y) of both pixels, output FIFO, the current compander and scale settings
     - 26,425
   * - ``inu_tnr_ctrl``
     - Frame control, order of frames, settings select and look-ahead, reference-buffer records, error and done events, reader ``inu_tnr_rd``, writer ``inu_tnr_wr``
     - 21,417

The cell counts are from the synthesis step of ``make pnr UNIT=<partition>``. In ``make synth`` the partitions have 179, 426 and 390 input bits and 206, 103 and 364 output bits in the order of the table, and no input-to-output path. The blend pipeline still moves as one, under the enable formed from the output FIFO's level, the writer's room flag and the look-ahead flag of the frame control. All three are flip-flops, and each partition forms its own copy of the enable from them, so only these registers cross a cut and every copy fans out inside its partition. For the same reason the frame control sends the front an offer (a frame is running and its reference pair is ready), and both sides form the take from it, and the back sends the writer a pending code that the frame control qualifies with its own enable. No output of a partition then depends on one of its inputs.

Every other signal across a cut leaves a flip-flop or a multiplexer of flip-flops. The front gets the input FIFO, because the compander's first multiply must start at a flop, and it registers the compander set of the read buffer from the record that the frame control selects at the frame's setup. Each setting that feeds arithmetic is registered in the partition that computes with it. The cut between front and back sits after stage 2, whose slope product leaves a register, so the back's first stage is only a clamp. The cuts add no cycle, and the latencies of the filter are those of the unit before the cut.

``inu_csr`` has three partitions. As one top it had about 54,800 cells and 8,179 flip-flops, and its detailed routing needed 17 GB.

.. list-table::
   :header-rows: 1

   * - Partition
     - Contents
     - Cells
     - Input bits
     - Output bits
   * - ``inu_csr_bus``
     - APB sequencer and response, pending set with its read view and write (``inu_csr_cfg``), ``inu_csr_ctx`` (allocation, holds, error bits), ``inu_csr_regs``, ``inu_csr_div``, the alloc fields of the newest context
     - 16,622
     - 193
     - 2,082
   * - ``inu_csr_sets_filter``
     - Three contexts of the fields of ``inu_stg``, ``inu_mrg`` (both selects), ``inu_tnr``, ``inu_snr`` and ``inu_stat``, 851 bits each, the newest-context pointer and the six selects of these consumers
     - 18,142
     - 870
     - 973
   * - ``inu_csr_sets_input``
     - Three contexts of the conditioning fields of ``inu_rx``, 1,098 bits each, the newest-context pointer and the conditioning select
     - 22,837
     - 1,107
     - 1,098

The cell counts are from the synthesis step of ``make pnr UNIT=<partition>``, and the port bits are those that ``syn/port_paths.tcl`` counts. Each context partition holds only the fields of its own consumers, and consumers that share fields share a partition: width and height (``inu_stg``, ``inu_mrg``, ``inu_tnr``), the compander and noise-scale fields (``inu_tnr``, ``inu_snr``) and ``GREEN_ODD`` (``inu_snr``, ``inu_stat``). No field is held in both. The conditioning fields alone outweigh all the others, so they take a partition of their own. Generic synthesis of each partition alone in Yosys (``synth -flatten``) gives 9,164, 12,429 and 15,384 cells, against 33,061 for the unit, so the largest partition has 47% of the unit's cells.

The pending fields reach the context partitions as packed structs of the package (``inu_filter_set_t`` and ``inu_cond_cfg_t``), so no partition has an input pin that it does not read. Every signal across a cut leaves a flip-flop of ``inu_csr_bus`` (the pending fields and ``APPLY``), except the allocation index and its ok, which are logic of the hold flip-flops. Each context partition forms the grant from ``ctx_alloc_i`` and these two, copies the pending fields or its newest context into the granted context as before, and registers the selects of its consumers. No output of a context partition therefore depends on one of its inputs, and the unit is cycle for cycle what it was as one module.

The alloc fields that a grant commits (``alloc_cfg_o``) were taken from the newest context, which now sits in another partition. ``inu_csr_bus`` therefore keeps its own register of the newest context's width, height and stagger (32 flip-flops, reset to the register defaults) and loads it at every grant with what the grant commits, so ``alloc_cfg_o`` shows the pending fields while ``APPLY`` is set and that register otherwise. It is thus a function of flip-flops of this partition, and equal in every cycle to its value before the cut. The contexts no longer hold ``STAGGER``, which no consumer reads, so the storage grows by 11 flip-flops net. Each context partition keeps its own newest-context pointer, a second copy of 2 flip-flops that synthesis of the whole unit merges.

The context partitions are placed at 25% utilization with a placement density of 0.40, as the unit was, because they hold the selects that crowded its routing. ``inu_csr_bus`` uses the defaults. The shadowing assertions follow the signals: ``ctx_only_at_grant`` sits in each context partition, and ``grant_only_unheld`` in ``inu_csr`` checks from the unit's ports that a grant never names a context whose frame still holds it.

Ingress and pairing
-------------------

``inu_rx`` runs one state machine per exposure. It counts beats per line and lines per frame against the frame's ``WIDTH`` and ``HEIGHT``, emits an end of line on beat ``WIDTH``/2 of a line that is too long, and drops lines past ``HEIGHT``. Because ``STAGGER`` + 2 is less than ``HEIGHT``, only the long frame in progress can be the partner of a short frame, so pairing needs no search: at a short start of frame, the long frame in progress is the partner when it has received S to S + 2 lines (a line counts once its ``TLAST`` beat, or its beat ``WIDTH``/2 if that comes first, has been taken) and has no partner yet (``FEV_SHT_PAIR``), and otherwise the short frame has no long exposure (``FEV_SHT_ABSENT``) and a new context. The context request of a short start of frame does not wait for the ready of the long beat in the same cycle. When that beat is the refused first beat of the long frame that the short frame would pair with, the short frame goes out absent with that lost frame's context instead of a new one. A long frame that reaches S + 3 lines unpaired is released (``FEV_LNG_RELEASE``), and so is an unpaired long frame that the next long start of frame cuts, at the cut. ``FEV_LNG_CLOSE`` tells ``inu_stg`` that the long frame in progress gets no more lines. ``inu_rx`` raises ``lng_abort`` when a long line loses its tail, so the ring writer marks that slot absent. A short start of frame that ``inu_rx`` discards (``ENABLE`` clear or no free context) still ends the short frame in progress, and ``inu_rx`` raises ``sht_end`` in its place once for each short frame it took, because the join would otherwise wait for a later start of frame. For the same reason ``inu_rx`` raises ``sht_end`` when short line ``HEIGHT`` - 1 ends without its beat ``WIDTH``/2 having been taken by ``inu_stg`` (``TLAST`` before that beat, or the line's tail dropped for overflow), one cycle after the line's last beat went out, and the join then pads the line and ends the frame. A short start of frame taken in that cycle ends the frame itself, so no end is raised. A full line ``HEIGHT`` - 1 raises none, because the join ends the frame at its last beat. A frame whose rest was dropped (a line's first beat refused) still ends at the next short start of frame.

Stagger ring
------------

Long lines are packed at ``IN_BITS`` a pixel into bursts, each line from a burst boundary, in 128 slots of a fixed pitch derived from ``MAX_WIDTH`` and ``IN_BITS``. Every slot has a bad bit (line absent: short, aborted or failed write). The long-frame queue has one entry per context, holding the first slot, the lines written, whether the frame is closed, its context and whether it is paired. A second queue holds the short frames in arrival order, each naming its long entry or none.

The ring reader reads the lines of each paired frame in the order of the short-frame queue, each line once, skipping bad lines. A read burst is requested only after the write response of that burst, and only when the read FIFO has room for it. A slot is freed when its last read burst has returned, or when it is skipped or released. Slots are freed in order, so a free pointer that only advances keeps the ring simple.

The reader works on one line at a time. At the start of each frame it waits until its struct shows the frame's context, spends three cycles on the frame's geometry, then decides the lines in order. A frame without a long exposure has no lines to decide. After the last line of a frame the reader moves on to the next frame in the queue as soon as the join has started the frame it leaves, so it reads the next frame's first lines while the join is still finishing the earlier one. The reader is never more than one frame ahead of the join. A frame enters the queue at its short start of frame, so its first long beat reaches the join one memory round trip after that start of frame at the earliest, and the join waits only for the part of that round trip that comes after it has ended the frame before. The lines are decided as follows:

- A closed line with its bad bit set is skipped, and its slot is freed at once, even while some of its writes are still in flight.
- A line beyond the lines written is absent once its long frame is closed, and the reader waits until then.
- Any other line is read once it is closed and every one of its bursts has its write response. This waits for the whole line, which is stricter than the burst-by-burst rule of the interface note.

The writer keeps a write-response pointer, the sequence number (slot index and a wrap bit, 8 bits for 128 slots) just past the last line whose last burst has been answered. A line is answered when this pointer is 1 to 128 lines past it. The value 128 occurs when every slot is in use and every line has been answered, and the reader must then still read the oldest line.

Each decision pushes a descriptor for the join, and the reader stalls while 16 descriptors wait. Read bursts leave through one request register, only while the read FIFO has room for a burst counted from both its fetch and its fill positions, and each burst pushes a tag (slot, context and frame number) with a last-burst flag. When the data of a flagged burst have returned, its slot is marked free. When the frame ends at the join while a line is half read, the flag of the newest tag is set, no further burst of that line is issued, and the release starts at the next line.

When the reader moves on to the next frame, it records the read FIFO position and the descriptor position where that frame starts, and it keeps the line length of the frame before for the unpacker. A frame end at the join then drops the descriptors and read FIFO data of the ended frame only, up to those positions, and the fetch starts again at the first burst of the next frame. The fetch can run a few words into that burst before the end, but never through it, because the unpacker stalls on a beat that the join does not take. A frame that the join cuts short while the reader is ahead has no unread line, because the reader had decided every line before it moved on.

A freed slot is marked in a table and the free pointer passes marked slots in order, one a cycle. A release marks only the first slot of its range, in a second table, and a third table flags the first line of every frame. The free pointer passes a slot marked as released and every following slot up to the first line of the next frame, one a cycle. Each release thus keeps its range in the slots themselves, so it is never lost when its context is taken again at once, and a range of no lines marks nothing. A released frame takes no further line, so its range always ends where the next frame begins.

Freeing a bad or released line with its writes in flight is safe because the slot is taken again only after every write of its previous line has been answered. The writer holds only a few lines that wait for write responses, because its 16 write tags, 4 buffered bursts and 4 lines in the packer bound them to a few dozen, against 128 slots. Ring writes share one ID, so a new line's writes are performed after the old ones. The bad bits name a slot by its index and the write-response pointer is compared modulo 256, and both rely on the same bound.

The join pops a short beat only when the long beat for it is at the head of the read FIFO, or when the long line is known absent (not written and the long frame closed, a bad slot, or an unpaired frame). Line and frame structure at the join come from the start-of-line and start-of-frame markers in the short FIFO. ``sht_end`` enters the FIFO as a start-of-frame marker without its start-of-line marker and without pixels. It ends the join's frame as a start of frame would and is then dropped, or is dropped at once between frames. It counts against the fill limit of the short FIFO like any other beat (interface note, Input stream), so it never takes an entry kept for a start of frame, and while the FIFO is at that limit it waits in a register. A short start of frame that arrives meanwhile takes a kept entry and ends the frame in its place, and the waiting end is dropped. A line that ends early is padded with its last beat. The last beat of a line is held until the next marker shows whether it ends the frame, unless it is line ``HEIGHT`` - 1. At the end of a frame the join releases the long entry and its unread slots.

Reference buffers
-----------------

``inu_tnr`` keeps a record of each reference buffer: the settings it was written with, the number of rows whose write responses have returned, and its failed rows. A frame with ``TNR_EN`` set decides at its start at the temporal filter whether it bypasses and which buffer it writes. The record of that buffer, and with it the count of answered rows, starts again at that moment, before any read of the following frame can look at it. A read of row r is issued only when the count has passed r or the writing frame's last write response has returned.

A frame's reads usually start before the frame reaches the filter, so that their round trip (about 520 cycles at 1 µs with the setup) overlaps the end of the frame before. Otherwise every frame would pay that round trip on top of its beats, which at the minimum period of 1,300 cycles does not fit 64 x 15 frames with 86-cycle line pairs. Frames reach the filter in the order of their short starts of frame, so the frame control queues the context of every ``FEV_SHT_PAIR`` and ``FEV_SHT_ABSENT`` event and takes the head of the queue as the next frame. The order of grants would not do, because a short frame without a partner can be granted after a long frame that still waits for its partner and reach the filter first, and a long frame released without a partner never reaches it. Every queued frame holds a context, so the queue has three entries.

The frame control looks ahead at the head (Settings distribution) once the reader has issued every read of the running frame and the frame before has all the long lines that it will get, which the frame events show (its long frame closed or released, or none). A frame whose long frame stops short waits at the join until a later long start of frame cuts it, and records ``GEOM_L`` only then, long after the next frame's short start of frame. The head must also have waited 15 cycles since it was queued and since the last long frame's end, so that a class raised with either event (a frame cut short) has reached the context bits. The head then reads ahead if all of these hold:

- it has ``TNR_EN`` set,
- the last writing frame wrote a buffer, and that buffer holds the head's ``WIDTH``, ``HEIGHT`` and base address,
- no write of that buffer has failed so far,
- the frame before is not bad so far, and no rise of ``ENABLE`` makes the head bypass (the records below, read for the head).

Its reads go to that buffer under the usual gating, which for a buffer still being written waits for the running frame's write responses. The reader issues the requests of the head while its data side still delivers the running frame. It counts the words that each of the two frames has requested, and the unpacker takes a word only while the frame that it delivers has one to come, so the head's first word waits at the head of the read FIFO. A frame that ends with all its lines has taken every row that it requested, so the head then takes the data side over. A frame that ends with fewer lines leaves words behind, and the reader drops them together with the reads of the head. Such a frame is bad, so the head bypasses anyway.

The bypass is still decided when the frame's first beat is at the filter (datapath note, Temporal filter). A frame that read ahead keeps its reads when it is filtered and reads the same buffer, and drops them otherwise (interface note, DRAM layout). A frame without reads ahead starts its reads once the reader is idle. The look-ahead, the queue and the second frame in the reader add 133 flip-flops to ``inu_tnr_ctrl`` and no RAM. The reader keeps the base, row pitch, ``WIDTH``, ``HEIGHT`` and offsets of the frame whose requests it issues (76), the last used beat of a row for that frame (12), the word counts of both frames (16) and two state bits. The frame control adds the registered frame event, the queue and its age (17), a bit per context for the end of its long frame (3) and the look-ahead state (13), and keeps the writer's base in a register of its own (32) instead of the reader's base and row pitch (37) and a start flag.

Two bypass conditions are judged in the cycle that the frame's first beat reaches the head of the unit's input FIFO, whatever the frame control is doing then:

- The frame before was bad. Its classes stay in its context until ``inu_csr`` grants that context again, and a class can arrive long after the frame's reference writes are answered and its end of frame has left (``GEOM_S`` of a line past ``HEIGHT`` while the output is stalled). ``inu_tnr`` therefore sees every grant and collects the classes of the frame before until its context is granted again.
- ``ENABLE`` rose after the frame before was granted its context and before the frame was granted its own (datapath note, Temporal filter). ``inu_tnr`` takes ``ENABLE`` from ``inu_csr`` and sees every grant. At a grant, the context records whether a rise has come since the grant of each other context, and whether one has come since the grant of the last frame to arrive. When a frame arrives, every other context takes from its first record the entry of the arriving frame's context. An arriving frame uses that entry when the frame before arrived after the arriving frame's grant, and the second record otherwise. The entry is taken at the arrival because the frame before's context can be granted again before the next frame arrives, and a later grant clears its context's entry in the records of the others, since no rise lies between a grant and an earlier one. A frame that holds a context but never reaches the filter (a long frame released without a partner) is never the frame before, so the bypass goes to the next one. Reset counts as a rise, and a grant in the cycle of a rise counts as after it. That cannot occur in the block, because a grant comes in the cycle after a start of frame that saw ``ENABLE`` set. The records take 22 flip-flops.

  A single mark, armed by a rise and taken by the first frame to arrive among those granted while it was armed, is not enough. With ``ENABLE`` cleared and set again while such a frame is still on its way, that frame takes the mark, and the first frame granted after the second rise is filtered against a reference written before the second clear.

Both results are held from that cycle to the frame's decision, and the assertion ``bypass_decided_after_arrival`` requires the decision to come after the arrival. A frame control that decides earlier must judge again at the arrival.

Storage budget
--------------

The target is at most 640 kbit of SRAM and flops at 3840, counted by ``make synth`` as physical macro bits plus flip-flop bits.

.. list-table::
   :header-rows: 1

   * - Item
     - kbit
   * - ``inu_snr`` rows, 4 x 3840 x 12
     - 184.3
   * - ``inu_mrg`` ghost metric, 2 x 3840 x 8
     - 61.4
   * - ``inu_stg`` short FIFO, 3840 x 26
     - 99.8
   * - Read FIFOs, 2 x 8 bursts
     - 32.8
   * - Write buffers, 2 x 4 bursts
     - 16.4
   * - ``inu_stat``, 2 banks
     - 32
   * - Register sets, contexts and pipeline flops (estimate)
     - 60
   * - Total
     - about 487

``make synth`` measured 502.8 kbit on the default build of the present RTL: 464,896 physical macro bits in 41 macros and 37,933 flip-flops. The one-port wrapper keeps a read-hold register so that its output stays on the last read word through writes and idle cycles, as the behavioural model does, and the register-file wrapper packs two narrow words into one macro word through the write mask. The write of a packed word is registered next to its macros, so that each mask lane is driven by a register of its own. A read of the word that this register is writing takes the register's data, so a write is seen by every read from the next cycle on, as in the behavioural model.
