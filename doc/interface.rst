Inuvik-ISP interface
====================

Inuvik-ISP takes the long and short exposures of a staggered-HDR Bayer sensor on one AXI4-Stream port, keeps the long exposure's leading lines in a DRAM ring, merges the two exposures and filters the result in time and space. The merged, filtered frame leaves as 20-bit linear Bayer at two pixels a clock. This note gives everything that can be seen at the ports and registers. The arithmetic of every pixel stage is in the datapath note, and the units behind the ports are in the architecture note.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range tested
     - Meaning
   * - ``MAX_WIDTH``
     - 3840
     - 1280 to 4096
     - Widest line in pixels, an even number. Sets the short FIFO, the ring pitch and every line buffer.
   * - ``IN_BITS``
     - 12
     - 10 to 14
     - Width of a raw sensor code.
   * - ``MAX_STAGGER``
     - 64
     - 8 to 64
     - Largest lead of the long exposure in lines.

Ports
-----

All ports are synchronous to ``clk_i`` (450 MHz). ``rst_ni`` is asynchronous and active low.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock for pixels, AXI and APB.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Released inside the block on the clock.
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Input beat valid.
   * - ``s_axis_tready_o``
     - out
     - 1
     - High whenever the block is out of reset. Never used for flow control.
   * - ``s_axis_tdata_i``
     - in
     - 32
     - Bits 15:0 hold pixel x and bits 31:16 pixel x+1, each ``IN_BITS`` wide in the low bits. Upper bits are ignored.
   * - ``s_axis_tdest_i``
     - in
     - 1
     - 0 for the long exposure, 1 for the short exposure.
   * - ``s_axis_tuser_i``
     - in
     - 1
     - Start of frame, on the first beat of an exposure's frame.
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of a line.
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Output beat valid.
   * - ``m_axis_tready_i``
     - in
     - 1
     - Output beat taken.
   * - ``m_axis_tdata_o``
     - out
     - 40
     - Bits 19:0 hold pixel x and bits 39:20 pixel x+1, unsigned 20-bit linear.
   * - ``m_axis_tuser_o``
     - out
     - 3
     - Bit 0 start of frame, bit 1 end of frame, bit 2 frame error (valid on the end-of-frame beat, 0 elsewhere).
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a line.
   * - ``m_axi_aw*``
     - out
     - AXI4
     - ``awid`` 2, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4, ``awprot`` 3, ``awvalid``, and ``awready`` in.
   * - ``m_axi_w*``
     - out
     - AXI4
     - ``wdata`` 128, ``wstrb`` 16, ``wlast``, ``wvalid``, and ``wready`` in.
   * - ``m_axi_b*``
     - in
     - AXI4
     - ``bid`` 2, ``bresp`` 2, ``bvalid``, and ``bready`` out.
   * - ``m_axi_ar*``
     - out
     - AXI4
     - ``arid`` 2, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arcache`` 4, ``arprot`` 3, ``arvalid``, and ``arready`` in.
   * - ``m_axi_r*``
     - in
     - AXI4
     - ``rid`` 2, ``rdata`` 128, ``rresp`` 2, ``rlast``, ``rvalid``, and ``rready`` out.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes and protection. ``pprot_i`` is ignored.
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 response.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set.

Input stream
------------

Every beat holds two horizontally adjacent pixels of one exposure. Lines are even in width and start on an even column, so each beat holds one green pixel and one red or blue pixel. ``s_axis_tready_o`` is high in every cycle outside reset, and a beat with ``s_axis_tvalid_i`` high is taken in that cycle. Beats of the two exposures may interleave in any way, and each exposure is tracked on its own.

The long exposure must lead. Long line n+S must start before short line n starts, where S is the committed ``STAGGER`` of the frame (0 to ``MAX_STAGGER``), and ``STAGGER`` + 2 must be less than ``HEIGHT``. At a short start of frame the long frame in progress must have received between S and S + 2 lines (a line counts once its ``TLAST`` beat, or its beat ``WIDTH``/2 if that comes first, has been taken). A ring line is read only once the whole long line and all its write responses are in, so that a line found bad is absent as a whole. At stagger 0, long line n should therefore end before short line n starts. A long line that arrives later than that is tolerated as long as the short FIFO can hold the short beats that wait for it (``MAX_WIDTH`` beats less the output backlog).

No horizontal blanking is needed. Long starts of frame must be at least 1,300 cycles apart, and further apart for frames with ``TNR_EN`` set and a positive ``DY`` (see Configuration and shadowing). The port carries at most one beat a cycle, so the two exposures together are limited to one beat a cycle. At 3840 pixels a 2,250-line frame of both exposures needs 3,840 cycles a line pair, so the port carries at most 52 frames a second at that width.

The output may be stalled. Beats that wait for the output are held in the short FIFO, which holds ``MAX_WIDTH`` beats. Its last two entries are kept for short starts of frame, so that a frame's first beat is never refused while the frame's pairing event has been taken, and other beats fill it to ``MAX_WIDTH`` - 2. Two entries are enough because the newest beat at that limit belongs to a frame that holds one of the three contexts until its end of frame has left the output, so at most two more short frames can start before the FIFO drains, and a later short start of frame finds no free context. Legal traffic needs at most about 1,100 beats for the memory round trip at stagger 0 and up to ``MAX_WIDTH``/2 beats for the spatial filter's flush at the end of a frame. The output may therefore hold ``m_axis_tready_i`` low for up to 512 cycles at a time, provided that over every input line period it takes beats at least as fast as short beats arrive. A longer stall overflows the short FIFO, with the outcome given under Errors. The stalls that one frame sees must also fit the context budget under Configuration and shadowing, which is the tighter limit at short frame periods.

Output stream
-------------

Exactly one output pixel leaves for every pixel of every accepted short line, in raster order, and every output line has ``WIDTH`` pixels. Start of frame marks the first beat of a frame. End of frame marks the last beat of the frame's last line, which is line ``HEIGHT`` - 1 or, for a frame cut short, the last accepted line. With the spatial filter on, the frame leaves two lines after its input. With it off, the last beat of each line is held until the block knows whether the line ends the frame (the next short line or start of frame has arrived, or the line is line ``HEIGHT`` - 1).

The frame error bit is set on the end-of-frame beat when any error class of the frame was recorded by the first cycle in which that beat is offered, and it holds while the beat waits for ``m_axis_tready_i``, like the rest of the beat. Every error is certain to be recorded by then except a reference write error, an error in input that follows the frame's last line (a line past ``HEIGHT``, or beats past ``WIDTH``/2 in line ``HEIGHT`` - 1) and an error response on a ring burst that the frame never uses (read data that are dropped, or the write of a line that is never read). A reference write error can reach the writing frame after its end of frame has left, and then shows only in the counters, the interrupt status and the next frames (see Errors).

Configuration and shadowing
---------------------------

Firmware writes the pending set and then sets ``CTRL.APPLY``. At the next start of frame that takes a context (a long one, or a short one without a partner), the pending set is copied into the committed set and ``APPLY`` clears. Every start of frame that takes one of the three frame contexts loads it from the committed set (after that copy), and the frame carries the index of its context through the whole pipeline. Every unit takes its settings from the context of the frame it is working on, so a unit that starts a frame late still sees that frame's settings.

A long frame pairs with one short frame only, so a short start of frame that arrives while the long frame in progress already has its partner finds none. A short frame with a partner uses its partner's context, and one without takes a new context. The one exception follows a dropped long start of frame beat (see Overflow under Errors).

A context is freed when the frame's end of frame has been taken at the output and all its reference writes have received their write responses. A long frame that is released without a short partner frees its context at once. A start of frame that finds no free context drops its frame (see Errors).

A context is held for the frame period P (from one long start of frame to the next), the stagger and two output lines, up to three memory round trips (ring write to read, the first reference read, the last reference write response) and the output stalls that the frame sees. A long start of frame finds a free context when the frame three before it has been released, so three contexts are enough when::

   P + (S + 2)·L + 3·R + T + 50 <= 3·P

Here S is the frame's stagger, L the period of one long and one short line, R the memory latency (450 cycles at 1 µs) and T the number of cycles in which ``m_axis_tready_i`` is low between the frame's long start of frame and its end of frame at the output. The 50 cycles are a reserve for the latency that the units add at each frame start, which may grow by a few cycles in a unit. Because S + 2 is less than ``HEIGHT``, (S + 2)·L is at most P - L, and without stalls or reserve the budget holds at every period of at least 3·R - L, which is below 1,300 cycles for every legal line. That is where the minimum period of the Input stream section comes from. Full-size frames are thousands of times longer, and only small test frames need vertical blanking to meet it.

At that minimum period of 1,300 cycles and 1 µs, a frame may see output stalls of at most T = 1,200 - (S + 2)·L cycles in all, for example 450 cycles for 64 x 8 frames at stagger 3 with 150-cycle lines. In general the budget needs P >= ((S + 2)·L + T + 1,400) / 2 at 1 µs, so a frame whose (S + 2)·L is above 1,200 cycles, which lines shorter than 100 cycles allow, needs a period above the minimum even without stalls. When the stalls keep frame f's end of frame at the output past the long start of frame of frame f + 3, that start of frame finds every context held and the long frame f + 3 is discarded. Its short start of frame then either finds a context freed in the meantime, and the frame is joined with the long exposure absent, or is discarded as well. Each start of frame that is refused counts once in ``ERR_CNT[3]`` (``MISSING``).

With ``TNR_EN`` set and a positive ``DY``, a frame's first output rows read rows further down the reference that the frame before wrote, and each read waits for the write responses of every row up to the one it reads (Requests that meet). The budget above leaves this wait out, so the period of such frames must also meet::

   P >= 3·R + (min(DY, HEIGHT - 1) + 1)·(WIDTH/2 + 64) + 100

For 172 x 8 frames with ``DY`` of 64 at 1 µs that is 2,650 cycles. The row term is ``WIDTH``/2 + 64 rather than the ``WIDTH``/2 cycles of the output, because on narrow lines a frame that has waited catches up at the pace of the whole bursts that the four memory streams move. Frames whose ``DY`` is 0 or negative need only the budget.

``CTRL.ENABLE`` is looked at only at a start of frame. A start of frame that arrives while it is clear ends the frame in progress of its exposure, as any start of frame does, and is then discarded with the rest of its frame. A short frame that it cuts is joined and sent without waiting for a later start of frame, and a long frame that it cuts is released with ``MISSING`` if it has no short partner yet. Clearing ``ENABLE`` never cuts a frame whose start of frame was taken: its beats are still taken to the end of the frame, and it is joined, filtered and sent, writes every reference row and frees its context as usual. A long frame whose short start of frame arrives while ``ENABLE`` is clear has no partner and is released at S + 3 lines with ``MISSING``. After ``ENABLE`` is set, and after reset, the temporal filter bypasses the first frame to reach it among those whose context was taken after that moment (datapath note, Temporal filter). A frame accepted before ``ENABLE`` was cleared is not the one bypassed after it is set again, even when it reaches the filter later, and a long frame released without a short partner never reaches the filter, so the bypass goes to the next frame that does. Frames reach the filter in the order of their short starts of frame, so the bypassed frame follows from the starts of frame and the ``ENABLE`` writes alone.

Registers marked shadowed in the map belong to the pending set. Reads of them return the pending value. Registers not shadowed take effect at once.

A write to a pending register in the same cycle as a commit lands in the pending set after the copy and takes part in the next commit. A write of ``APPLY`` in the cycle of a commit leaves ``APPLY`` set for the next commit.

Register map
------------

Addresses are byte offsets. Unlisted addresses return ``PSLVERR`` with read data 0, and a write there changes nothing. Writes honour ``pstrb_i``. Reserved bits read 0. A write to a read-only register is ignored without ``PSLVERR``. The clearing write of ``SFIFO_PEAK`` and ``ERR_CNT`` clears even with ``pstrb_i`` all low. A register read takes one wait state and a register write none.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Bits
     - Reset
     - Access
     - Shadowed
   * - 0x000
     - ``ID``
     - constant ``0x494E5530``
     - 31:0
     - 0x494E5530
     - RO
     - no
   * - 0x004
     - ``CTRL``
     - ``ENABLE`` [0], ``APPLY`` [1] (write 1 sets, reads 1 until committed), ``STAT_LOCK`` [2]
     - 2:0
     - 0
     - RW
     - no
   * - 0x008
     - ``STATUS``
     - ``CTX_BUSY`` [2:0], ``STAT_VALID`` [3] (a bank has been published), ``STAT_BANK`` [4], ``STAT_ERR`` [5] (error flag of the published bank's frame)
     - 5:0
     - 0
     - RO
     - no
   * - 0x00C
     - ``IRQ_STATUS``
     - ``FRAME_DONE`` [0], ``STAT_READY`` [1], ``GEOM_L`` [2], ``GEOM_S`` [3], ``OVERFLOW`` [4], ``MISSING`` [5], ``RING_ERR`` [6], ``REF_ERR`` [7], ``STAT_OVERRUN`` [8]
     - 8:0
     - 0
     - W1C
     - no
   * - 0x010
     - ``IRQ_ENABLE``
     - same bits as ``IRQ_STATUS``
     - 8:0
     - 0
     - RW
     - no
   * - 0x014
     - ``FRAME_STATUS``
     - error classes [5:0] of the last frame whose end of frame left the output, frame count [31:16] (wraps)
     - 31:0
     - 0
     - RO
     - no
   * - 0x018
     - ``SFIFO_PEAK``
     - highest short FIFO fill in beats since the last write to this register (any write clears it)
     - 12:0
     - 0
     - RW
     - no
   * - 0x020 + 4k
     - ``ERR_CNT[k]``, k = 0 to 5
     - frames that recorded error class k (``GEOM_L``, ``GEOM_S``, ``OVERFLOW``, ``MISSING``, ``RING_ERR``, ``REF_ERR``), saturating at 0xFFFF; any write clears it
     - 15:0
     - 0
     - RW
     - no
   * - 0x038
     - ``ERR_CNT[6]``
     - statistics overruns, saturating; any write clears it
     - 15:0
     - 0
     - RW
     - no
   * - 0x040
     - ``RING_BASE_LO``
     - ring base address bits 31:8, written only while ``STATUS.CTX_BUSY`` is 0
     - 31:8
     - 0
     - RW
     - no
   * - 0x044
     - ``RING_BASE_HI``
     - ring base address bits 39:32, written only while ``STATUS.CTX_BUSY`` is 0
     - 7:0
     - 0
     - RW
     - no
   * - 0x080
     - ``GEOM``
     - ``WIDTH`` [12:0] (even, 64 to ``MAX_WIDTH``), ``HEIGHT`` [27:16] (8 to 4095)
     - 
     - ``MAX_WIDTH``, 2160
     - RW
     - yes
   * - 0x084
     - ``MODE``
     - ``STAGGER`` [6:0], ``TNR_EN`` [8], ``SNR_EN`` [9], ``GREEN_ODD`` [10] (green at odd columns of even rows)
     - 
     - 0
     - RW
     - yes
   * - 0x088
     - ``BLACK``
     - ``BLACK_L`` [13:0], ``BLACK_S`` [29:16]
     - 
     - 0
     - RW
     - yes
   * - 0x08C
     - ``CLIP``
     - ``CLIP_L`` [13:0], raw long code from which the long exposure counts as clipped
     - 13:0
     - 2^\ ``IN_BITS`` - 1
     - RW
     - yes
   * - 0x090
     - ``RATIO``
     - exposure ratio, Q5.8, 256 to 4096
     - 12:0
     - 256
     - RW
     - yes
   * - 0x094
     - ``RATIO_SQ``
     - ratio squared, Q10.8, written by firmware as round(``RATIO`` · ``RATIO`` / 256)
     - 17:0
     - 256
     - RW
     - yes
   * - 0x098
     - ``KNEE``
     - ``KNEE`` [15:0] (linear long value), ``KNEE_LOG2`` [19:16] (blend width is 2^\ ``KNEE_LOG2``, values below 8 act as 8)
     - 
     - 0xC000, 12
     - RW
     - yes
   * - 0x09C
     - ``NOISE_A``
     - ``A_L`` [15:0], ``A_S`` [31:16], Q8.8 gains of σ² = a·x + b
     - 
     - 256, 256
     - RW
     - yes
   * - 0x0A0
     - ``NOISE_B``
     - ``B_L`` [15:0], ``B_S`` [31:16], offsets of σ² = a·x + b
     - 
     - 16, 16
     - RW
     - yes
   * - 0x0A4
     - ``COMP_G``
     - compander gain g, Q8.8
     - 15:0
     - 4096
     - RW
     - yes
   * - 0x0A8
     - ``COMP_O``
     - compander offset o
     - 23:0
     - 256
     - RW
     - yes
   * - 0x0AC
     - ``COMP_C0``
     - compander code offset c0
     - 14:0
     - 16
     - RW
     - yes
   * - 0x0B0
     - ``COMP_GINV``
     - round(2^24 / ``COMP_G``)
     - 23:0
     - 4096
     - RW
     - yes
   * - 0x0B4
     - ``NR_SEL``
     - ``NR_CKNEE`` [11:0], ``NR_CSLOPE`` [23:16]
     - 
     - 4095, 0
     - RW
     - yes
   * - 0x0B8
     - ``TNR_OFFSET``
     - ``DX`` [7:0], ``DY`` [15:8], signed, even, -64 to 64
     - 
     - 0
     - RW
     - yes
   * - 0x0BC
     - ``TNR_SCALE``
     - ``TNR_SCALE_LO`` [11:0], ``TNR_SCALE_HI`` [27:16]
     - 
     - 256, 256
     - RW
     - yes
   * - 0x0C0, 0x0C4
     - ``REF_BASE_A_LO``, ``_HI``
     - reference buffer A address bits 31:8 and 39:32
     - 
     - 0
     - RW
     - yes
   * - 0x0C8, 0x0CC
     - ``REF_BASE_B_LO``, ``_HI``
     - reference buffer B address bits 31:8 and 39:32
     - 
     - 0
     - RW
     - yes
   * - 0x0D0
     - ``SNR_SCALE``
     - ``SNR_SCALE_LO`` [11:0], ``SNR_SCALE_HI`` [27:16]
     - 
     - 256, 256
     - RW
     - yes
   * - 0x0D4
     - ``SNR_SW``
     - spatial weights, centre [7:0], axial [15:8], diagonal [23:16], green diagonal [31:24]
     - 
     - 255, 128, 64, 128
     - RW
     - yes
   * - 0x0D8
     - ``HIST_OFFSET``
     - histogram bin offset in Q5.4
     - 8:0
     - 0
     - RW
     - yes
   * - 0x0DC
     - ``ZONE``
     - ``ZONE_W`` [11:0], ``ZONE_H`` [27:16], zone size in pixels, each at least 2, ``ZONE_W`` even
     - 
     - 240, 240
     - RW
     - yes
   * - 0x100 + 4i
     - ``GHOST_LUT[i]``, i = 0 to 15
     - ghost weight, 0 to 256
     - 8:0
     - 0
     - RW
     - yes
   * - 0x140 + 4i
     - ``BLEND_LUT[i]``
     - temporal blend factor α, 0 to 256
     - 8:0
     - 256
     - RW
     - yes
   * - 0x180 + 4i
     - ``SNR_RW[i]``
     - spatial range weight, 0 to 255
     - 7:0
     - 255
     - RW
     - yes
   * - 0x200 + 4k
     - ``PWL_L[k]``, k = 0 to 32
     - long-exposure knot k, 16-bit linear value
     - 15:0
     - min(2048·k, 65535)
     - RW
     - yes
   * - 0x300 + 4k
     - ``PWL_S[k]``
     - short-exposure knot k
     - 15:0
     - min(2048·k, 65535)
     - RW
     - yes
   * - 0x400 + 4i
     - ``HIST[i]``, i = 0 to 255
     - published histogram bin i
     - 23:0
     - 0
     - RO
     - no
   * - 0x800 + 4z
     - ``ZONE_AVG[z]``, z = 16·row + column, 0 to 143
     - published zone average, floor(sum / count), 0 when the count is 0
     - 19:0
     - 0
     - RO
     - no

Writing a field outside its stated range gives undefined pixels but never a hang, a lost beat or a broken frame structure.

A write that leaves ``WIDTH`` above ``MAX_WIDTH`` (after its byte strobes) stores ``MAX_WIDTH`` instead. The field then reads back as ``MAX_WIDTH``, and every frame committed from it has lines of ``MAX_WIDTH`` pixels, checked against ``MAX_WIDTH``/2 beats like any other ``WIDTH``. Other values outside the range, odd or below 64, are stored as written.

Statistics window
-----------------

``HIST`` and ``ZONE_AVG`` read the published bank. A histogram read completes with one wait state, or with up to seven in the six cycles after a publish, while the published frame's last updates land. A zone average read divides the zone's sum by its count when it is read, and ``pready_o`` stays low for up to 48 cycles while it does. Before any bank is published both windows read 0. The statistics count only beats from a start of frame to its end of frame.

A frame's statistics are published in the cycle its end of frame leaves the merge, together with its error flag in ``STATUS.STAT_ERR``, and ``IRQ_STATUS.STAT_READY`` is set. If ``CTRL.STAT_LOCK`` is set at that moment, the frame's statistics are discarded instead. The published bank stays as it is, ``STAT_READY`` is not set, ``IRQ_STATUS.STAT_OVERRUN`` is set and ``ERR_CNT[6]`` counts. An APB read takes the published bank as it stands at the end of its setup phase, so a read whose setup phase falls in the publish cycle returns the new bank, and one whose access phase does returns the bank published before.

Interrupts
----------

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. A set event and a clear of the same bit in one cycle leave the bit set. ``irq_o`` is high while (``IRQ_STATUS`` and ``IRQ_ENABLE``) is not zero. ``FRAME_DONE`` is set when an end of frame is taken at the output. An error class bit is set when a frame first records that class, or first shows it after its context has gone to a later frame (see Requests that meet), and ``MISSING`` is also set when a start of frame is dropped for want of a context.

Errors
------

Each case below sets its error class on the frame named and counts that frame once in ``ERR_CNT``. A frame with any class set is a bad frame. Pixel values that the table calls absent come from the short exposure alone (see the datapath note).

.. list-table::
   :header-rows: 1

   * - Case
     - Class
     - Outcome
   * - Line with fewer than ``WIDTH``/2 beats, short exposure
     - ``GEOM_S``
     - The line is padded to ``WIDTH`` by repeating its last short beat. The long pixels of the padded beats come from the long line as usual. When the line is line ``HEIGHT`` - 1, the frame is padded and sent without waiting for a later start of frame, also when the line ended short because an overflow dropped its tail after its first beat.
   * - Line with fewer than ``WIDTH``/2 beats, long exposure
     - ``GEOM_L``
     - The long line is absent.
   * - Line with more than ``WIDTH``/2 beats
     - ``GEOM_L`` or ``GEOM_S``
     - Beats past ``WIDTH``/2 are dropped, so the line that the block passes on ends at beat ``WIDTH``/2. At the input a line lasts until its ``TLAST`` or a start of frame, so after a line of ``WIDTH``/2 beats without ``TLAST`` the beats up to the next ``TLAST`` are beats past ``WIDTH``/2.
   * - Lines past ``HEIGHT``
     - ``GEOM_L`` or ``GEOM_S``
     - Dropped until the next start of frame of that exposure.
   * - Short start of frame before ``HEIGHT`` short lines (frame cut short)
     - ``GEOM_S`` on the cut frame
     - The output frame ends with the last accepted line and carries end of frame. Its unread ring lines are released. The new frame starts clean.
   * - Long start of frame before ``HEIGHT`` long lines
     - ``GEOM_L`` on the cut long frame
     - Short lines with no long line are joined with the long exposure absent. A cut long frame that has no short partner yet is released at the cut, with ``MISSING`` as well.
   * - Start of frame in the middle of a line
     - as above
     - The line in progress ends there and is treated as a short line.
   * - Beats before the first start of frame, after a start of frame that arrived while disabled, or after a drop of the rest of a frame
     - none
     - Discarded until the next start of frame of that exposure.
   * - Short FIFO full, ring write buffer full, or no free ring slot
     - ``OVERFLOW``
     - The beat and the rest of its line are dropped. A short line that lost its tail is padded by repeating its last kept beat, and the long pixels of the padded beats come from the long line as usual. A long line that lost its tail is absent. The next line of that exposure is taken as usual if its first beat finds room. If the line's first beat was dropped, the rest of that exposure's frame is dropped. A short frame then ends early like a frame cut short, and the remaining long lines are absent. The lines that a frame lacks after such a drop record no geometry class. A long frame whose start of frame beat is dropped is discarded as a whole. See Overflow below.
   * - Long frame that receives more than S + 2 lines without a short partner
     - ``MISSING`` on the long frame
     - The long frame is released with its ring slots and context, and its remaining lines are discarded.
   * - Short start of frame with no long frame holding S to S + 2 lines
     - ``MISSING`` on the short frame
     - The frame is joined with the long exposure absent on every line. A long frame in progress that holds fewer than S lines is kept, so a later short start of frame can still pair with it. Such a frame is released as above once it passes S + 2 lines, or when the next long start of frame cuts it (then with ``GEOM_L`` as well).
   * - Start of frame with no free context
     - ``MISSING`` (interrupt, and the counter once for each start of frame refused)
     - That exposure's frame is discarded. The start of frame still ends the frame in progress of its exposure, as one that arrives while ``ENABLE`` is clear does (see Configuration and shadowing). A short frame that it cuts is joined and sent without waiting for a later start of frame, and a long frame that it cuts is released with ``MISSING`` if it has no short partner yet.
   * - ``SLVERR`` or ``DECERR`` on a ring write
     - ``RING_ERR``
     - The long line is absent.
   * - ``SLVERR`` or ``DECERR`` on a ring read
     - ``RING_ERR``
     - Every beat whose long pixels lie, even in part, in a failed burst is joined with the long exposure absent.
   * - ``SLVERR`` or ``DECERR`` on a reference read
     - ``REF_ERR``
     - Every beat whose reference pixels lie, even in part, in a failed burst passes the temporal filter unfiltered (output = input, see the datapath note).
   * - ``SLVERR`` or ``DECERR`` on a reference write
     - ``REF_ERR`` on the writing frame and, when it reads that buffer, the reading frame
     - The next frame that reads the buffer treats the rows with a failed write like a failed read. If the error is known when that frame starts, the frame bypasses the filter instead, as after any bad frame.

An error response never stops the engine. Every response is consumed, and the engine goes on with the next burst.

Overflow
~~~~~~~~

The input is never stalled, so overflow is the block's normal defence against an output stalled too long or a memory too slow. Which beat first finds no room depends on timing that the registers do not show, and the rules below fix everything else:

- Only the beat that finds no room and the rest of its line are dropped. A buffer that has room again takes the next line from its first beat.
- The short start of frame always finds room in the short FIFO (see Input stream), so an overflowing short frame keeps at least its first beat.
- A frame records ``OVERFLOW`` once, however many of its lines lose beats, and carries the frame error bit on its end of frame. ``OVERFLOW`` is known before the end of frame leaves.
- A filtered frame that overflowed writes reference rows for the lines it has, and the next frame bypasses the temporal filter as after any bad frame.
- A short frame whose rest is dropped ends at the next short start of frame that arrives, as a frame cut short does, and is then joined and sent, so its end of frame leaves only after that start of frame. This holds too when the dropped first beat is that of line ``HEIGHT`` - 1.
- A short frame that ends early, because its rest was dropped or a short start of frame cut it, releases its long frame when the join reaches the end of the short frame. Long lines of that long frame that arrive before that are written to the ring and never read, and later ones are discarded until the next long start of frame. The discarded lines record no class.
- A long frame whose start of frame beat is dropped writes nothing to the ring. It records ``OVERFLOW`` and is discarded at once with its context, without ``MISSING``, and no short frame can pair with it. A short start of frame that would have paired with it is joined with the long exposure absent in a new context and records ``MISSING``.
- The exception is a short start of frame taken in the cycle right after that dropped beat, which would have paired with the long frame had the beat been taken (at stagger 0, or at stagger 1 when that beat also ended its line). It takes over the discarded frame's context instead of a new one, so it needs no free context, takes no pending ``APPLY`` and carries ``MISSING`` as well as ``OVERFLOW``. Either way ``ERR_CNT`` counts one ``OVERFLOW`` and one ``MISSING``.
- A long frame that loses the rest of its lines from its second line on goes on counting the lines that arrive at the port, and that count decides its pairing and its release as if it had taken them. The lines it lacks are absent.
- Recovery needs nothing from firmware. The next start of frame of that exposure starts clean.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Order or outcome
   * - Ring slot: read against its write
     - A read burst is issued only after the write of the same burst has returned its write response. Each written line is read at most once, and a slot is reused only after the read data of its last burst have returned.
   * - Reference buffer: read against the previous frame's write
     - A read of reference row r is issued only after every burst of rows 0 to r of the frame that wrote the buffer has returned its write response.
   * - Reference buffer: read against the same frame's write
     - Never meet. Reads use one buffer and writes the other, and the two swap at every frame that writes a reference.
   * - Ring slot of a line partly read when its frame ends (cut frame)
     - The slot is freed only when the last burst that was issued for it has returned.
   * - Ring slots of a released long frame with writes in flight
     - Freed at once. The line takes no further beat, but its bursts already in the write buffer, and the last one closed by the release, are still written. Ring writes share one ID and complete in order, so they are performed and answered before any write of the slot's next line.
   * - Ring slot of a bad line that the reader skips with writes in flight
     - Freed at once. The slot is written again only after every write of the bad line has returned its response.
   * - Ring slot read when every slot is in use
     - Read as usual. A full ring whose lines have all returned their write responses never stops the reader.
   * - Ring or reference read data that return after their frame has ended
     - Dropped. They keep their read FIFO space until they return. An error response on them records ``RING_ERR`` for a ring read and no class for a reference read.
   * - Reference reads that a frame issued before its start at the temporal filter, when the frame then bypasses
     - Dropped at its start. Data that return later are dropped and keep their read FIFO space until they return, and an error response on them records no class.
   * - Prefetched reference read of a cut frame against the next frame's write of the same row
     - The order is free. The read data are dropped.
   * - Histogram bin hit on consecutive cycles
     - Both updates count. The second sees the first.
   * - APB read of the statistics window in the publish cycle
     - A read whose setup phase is in the publish cycle returns the new bank. A read whose access phase is in it returns the bank published before.
   * - ``CTRL.STAT_LOCK`` write in the publish cycle
     - The publish sees the old value. A write of ``CTRL`` takes effect in the cycle after its access phase.
   * - ``CTRL.ENABLE`` write and a start of frame
     - A start of frame taken in the access-phase cycle of the write, or earlier, sees the old value, and one taken in a later cycle sees the new value. A context taken by a start of frame that sees a new value of 1 counts as taken after the rise for the temporal filter's bypass.
   * - Register read in the cycle its value changes (``STATUS``, ``IRQ_STATUS``, ``FRAME_STATUS``, ``SFIFO_PEAK``, ``ERR_CNT``)
     - A read returns the register as it stands in the first cycle of its access phase, so a change in the setup phase is seen and a change in the access phase is not. For an access that the block takes late after reset, the register is read one cycle later.
   * - Pending register write in the cycle of a commit
     - Lands after the copy, in the next commit.
   * - ``IRQ_STATUS`` clear in the cycle of a set
     - The bit stays set.
   * - Error counter write in the cycle of an increment
     - The counter clears and the increment is lost.
   * - ``SFIFO_PEAK`` write in the cycle of a new peak
     - The register clears.
   * - Context allocation when no context is free
     - Refused. A pending ``APPLY`` is not taken.
   * - Error event for a context in the cycle it is allocated
     - It belongs to the frame that held the context before, and is counted as an error of a frame whose context has already been granted to a later frame (below). No unit can name a context for its new frame before its allocation cycle has ended.
   * - Context freed in the cycle of an allocation
     - Refused when no other context is free, because a context is free from the cycle after its last hold is released. A start of frame is allocated in the cycle after its beat is taken, so one taken in the same cycle as the end-of-frame beat that releases a context's last hold finds that context free.
   * - Error event for a context in the cycle it is freed
     - Recorded. It counts in ``ERR_CNT`` and sets its ``IRQ_STATUS`` bit, but it is not on the frame's end-of-frame beat or in ``FRAME_STATUS``.
   * - Error of a frame whose context has already been granted to a later frame (a line past ``HEIGHT`` that arrives after the frame has left, a ring write or read answered after the frame has left or was released, or a class raised in the cycle before that grant)
     - Counted once for that frame. It counts in ``ERR_CNT`` and sets its ``IRQ_STATUS`` bit unless the frame had recorded the class before, and it is recorded on no frame, so the later frame's ``FRAME_STATUS`` and end-of-frame error bit never show it.
   * - One error class recorded by two frames in the same cycle
     - Counted twice, once for each frame.
   * - Reference write error against the end-of-frame beat of the writing frame
     - The order is free. The beat's frame error bit shows the error only if it was recorded before the beat was first offered, and the counters and ``IRQ_STATUS`` show it in either case.
   * - Reference write error against the next frame's start at the temporal filter
     - The next frame bypasses the filter if the error has reached the filter by then, and otherwise treats the failed rows like failed reads. The ports do not show that start, so firmware cannot rely on either outcome.

Reset
-----

There is one clock and one reset. ``rst_ni`` is asserted asynchronously and released on the clock through a two-stage synchronizer. While the internal reset is asserted, and for the cycle it is released in, no port accepts or starts a transfer: ``s_axis_tready_o``, ``pready_o``, ``m_axis_tvalid_o``, every AXI ``valid`` and ``ready`` are low. After reset every register holds its reset value, the block is disabled, every context is free and all AXI transactions that were outstanding are forgotten. The memory must be reset with the block, because a response to a forgotten transaction would be taken as a response to a new one.

An APB access that starts in the first cycle after reset is extended with ``pready_o`` low until the block can take it, and then completes normally. A stream beat in the first cycle after reset is taken (``s_axis_tready_o`` is high) and, because the block is disabled, discarded.

DRAM layout
-----------

The ring holds 128 line slots at ``RING_BASE``. Every slot has the same pitch, P_ring = ceil(``MAX_WIDTH`` · ``IN_BITS`` / 2048) bursts of 256 bytes, whatever ``WIDTH`` is, so a change of ``WIDTH`` never moves a slot. Slot s starts at ``RING_BASE`` + 256 · P_ring · s.

Reference buffers A and B each hold ``HEIGHT`` rows of P_ref = ceil(``WIDTH`` · 12 / 2048) bursts. Row r starts at base + 256 · P_ref · r. A filtered frame writes one reference row for each output line, so a frame cut short writes only the rows of the lines it has, and the rows past them keep what an earlier frame wrote. A frame with ``TNR_EN`` set may issue reference reads before its start of frame reaches the temporal filter, where its bypass is decided, once the frame before it at the filter has issued all of its own. It does so only when the buffer that it would read holds its ``WIDTH``, ``HEIGHT`` and base address and nothing known by then makes it bypass. A frame that bypasses after all, because the frame before it turned bad or a write of that buffer failed in the meantime, drops these reads. It has then read a leading part of the reads that it would make as a filtered frame, in the same order and under the same wait for write responses (Requests that meet). How long that part is depends on the room in the temporal filter's read buffer and on when the frame reaches the filter. Every other bypassed frame reads nothing. The ring and the two reference buffers must not overlap. Overlapping regions fall under the rule for fields outside their range.

A line is packed from its first pixel, ``IN_BITS`` (ring) or 12 (reference) bits a pixel, the first pixel in the lowest bits of the lowest byte. Bit k of the line is bit (k mod 128) of beat floor(k / 128) of the line. The line's last burst is written in full, and bytes past the line's last bit have their write strobes low. Bits of a partly used byte past the last pixel are written as 0.

Every burst is INCR, 16 beats of 16 bytes (``axlen`` 15, ``axsize`` 4), 256-byte aligned, with ``axcache`` 0b0011 and ``axprot`` 0. ID 0 is the ring and ID 1 the reference, for reads and writes alike. The block keeps at most 16 read bursts outstanding, takes read data of the two IDs interleaved, and holds ``rready`` and ``bready`` high outside reset.
