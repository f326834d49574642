Inuvik-ISP datapath
===================

This note gives the exact integer arithmetic of every pixel stage. The reference model implements the same integers, so the output of a good frame matches it bit for bit. Register names are those of the interface note, and every register value is taken from the frame's own context.

Notation
--------

- ``x >> n`` is floor division by 2^n, also for negative x. ``x << n`` is multiplication by 2^n.
- ``clamp(x, lo, hi)`` limits x to the closed range.
- A pixel is at column x (0 to ``WIDTH`` - 1, counted from the first beat of its line) and row y (counted from the frame's start of frame). A beat holds columns x and x + 1 with x even. ``pix[0]`` is column x.
- ``W`` is the frame's ``WIDTH`` and ``H`` its number of output lines (``HEIGHT``, or fewer for a frame cut short).
- Green sits at column parity ``gp(y) = GREEN_ODD xor (y mod 2)``.

Log2 in Q5.4
~~~~~~~~~~~~

``LQ(0) = 0``. For v >= 1, let e = floor(log2 v) and m = floor(32 · v / 2^e) - 32, the five bits below the leading one (zero-filled when e < 5). Then ``LQ(v) = 16·e + LTAB[m]`` with ``LTAB[m] = round(16 · log2(1 + m/32))``::

   LTAB = 0 1 1 2 3 3 4 5 5 6 6 7 7 8 8 9 9 10 10 11 11 12 12 13 13 13 14 14 15 15 15 16

Black level and linearization
-----------------------------

For each exposure e (long L, short S) and each pixel with raw code r (the low ``IN_BITS`` of its 16-bit field), with F = ``IN_BITS`` - 5 and K the exposure's ``PWL`` knots::

   d   = max(r - BLACK_e, 0)
   s   = d >> F                      (0 to 31)
   f   = d mod 2^F
   lin = clamp(K[s] + (((K[s+1] - K[s]) · f + 2^(F-1)) >> F), 0, 65535)

The long pixel is clipped when its raw code r (before black level) is at or above ``CLIP_L``.

Merge
-----

With L and S the linear long and short values of one pixel::

   Ss = min((S · RATIO + 128) >> 8, 2^20 - 1)

Saturation weight, with KW = max(``KNEE_LOG2``, 8)::

   ws = 0                                   if the long pixel is absent or clipped
   ws = 256                                 if L <= KNEE
   ws = max(256 - ((L - KNEE) >> (KW - 8)), 0)   otherwise

Ghost metric of every pixel::

   δ    = |Ss - L|
   σL²  = ((A_L · L) >> 8) + B_L
   σS²  = ((A_S · S) >> 8) + B_S
   V    = σL² + ((RATIO_SQ · σS²) >> 8)
   m    = clamp(2·LQ(δ) - LQ(V) + 128, 0, 255)

An absent long pixel has m = 255. So m = 128 means a difference of one sigma, and every 16 steps double the ratio of squared difference to variance.

Ghost weight of pixel (x, y), over the six same-colour pixels of rows y - 2 and y at columns x - 2, x and x + 2. A column outside 0 to W - 1 is replaced by x, and row y - 2 by row y when y < 2::

   Σ   = sum of the six metrics
   a   = min((Σ · 43) >> 8, 255)
   gw  = GHOST_LUT[a >> 4]

Merged value::

   w = (ws · (256 - gw) + 128) >> 8
   M = min((L · w + Ss · (256 - w) + 128) >> 8, 2^20 - 1)

When the long exposure is absent or clipped, w is 0 and M = Ss, which also covers both exposures clipped.

Compander
---------

A settings set holds g = ``COMP_G`` (Q8.8, 2 or more), o = ``COMP_O``, c0 = ``COMP_C0`` and gi = ``COMP_GINV``. Compression of a 20-bit value x and expansion of a 12-bit code c are::

   C(x) = clamp(isqrt(((g · x) >> 8) + o) - c0, 0, 4095)
   E(c) = min((max((c + c0)² + (c + c0) - o, 0) · gi + 2^15) >> 16, 2^20 - 1)

isqrt is the floor of the square root. For a merged-domain noise model σ² = a·x + b and a code step of q sigma, firmware writes g = round(256 · 4 / (q² · a)), o = round(4·b / (q² · a²)), c0 = isqrt(o) and gi = round(2^24 / g). We use q = 0.5 in most tests. The temporal-noise runs (``noise_tnr``, ``noise_highlight``, ``noise_knee`` and ``tnr_motion_highlight``) use q = 0.35, because re-quantizing the reference in every frame at q = 0.5 costs about 0.2 of the noise-reduction ratio, which leaves the reference model at the edge of the target of 2.4.

Scale selection
---------------

The temporal and spatial filters choose a difference scale per pixel from a code c. The spatial filter takes the code of the centre pixel. The temporal filter takes the larger of the input's code and the stored reference code, because the input code alone is too noisy near the knee (see below). Below ``NR_CKNEE`` the merged value comes from the long exposure and above it increasingly from the scaled short exposure, whose noise is larger::

   t        = clamp(((c - NR_CKNEE) · NR_CSLOPE) >> 4, 0, 256)
   sc(lo,hi) = (lo · (256 - t) + hi · t + 128) >> 8

Firmware lays the ramp over the merge's blend and lowers the high scale by the ratio of the two exposures' noise. With KW as in the merge, x_h = ``KNEE`` + 2^KW (the merged value at which the long weight reaches 0) and C the frame's compression::

   NR_CKNEE   = C(KNEE)
   NR_CSLOPE  = min(ceil(4096 / (C(x_h) - C(KNEE))), 255)
   σL²        = A_L · x_h / 256 + B_L
   σS²        = RATIO_SQ / 256 · (A_S · x_h / RATIO + B_S)
   SCALE_HI   = round(SCALE_LO · σL / σS)     (for TNR and SNR alike)

σS² is the noise of the scaled short exposure at x_h, the same sum as in the ghost metric, and ``*_SCALE_LO`` is chosen for the long exposure's noise. At ratio 16 the code noise of the scaled short exposure (about 11 codes at q = 0.35) is wider than the ramp (about 18 codes), so a t that followed the input code alone would give noisy pixels near the knee the low scale and filter them as motion. The temporal filter therefore takes t from the larger of the input and reference codes. The spatial filter has no reference and keeps the centre code.

Temporal filter
---------------

The filter keeps two reference buffers, A and B. Each remembers the ``WIDTH``, ``HEIGHT``, base address and compander set that it was last written with, and whether it has been written since the filter was last off.

Frame decisions. For a frame with ``TNR_EN`` = 0 the output is the input, nothing is read or written, and both buffers count as unwritten. For a frame with ``TNR_EN`` = 1 the write buffer is the one that the last writing frame did not write (A after reset or after a frame with the filter off), and the read buffer is the other one. The frame is bypassed when any of these holds:

- the read buffer is unwritten (first frame after ``TNR_EN`` is set),
- ``CTRL.ENABLE`` rose, or the block was reset, after the frame before it at the filter took its context and before the frame took its own (a frame's context is taken by its long start of frame, or by its short one when it has no partner, as the interface note gives under Configuration and shadowing). So after every rise the first frame to reach the filter among those that took a context after it bypasses, whenever it gets there,
- the frame before it at the filter was bad, as recorded when the frame's first beat reaches the filter. A class that the frame before records after its context has been freed, once a later start of frame has taken a context, may or may not count,
- a reference write of the read buffer has been answered with an error by the time the frame's bypass is decided,
- the read buffer's stored ``WIDTH``, ``HEIGHT`` or base address differs from the frame's ``WIDTH``, ``HEIGHT`` and ``REF_BASE`` of that buffer.

A bypassed frame outputs its input and writes the reference. After the frame, the write buffer holds the frame's settings. The filter may start a frame's reference reads before the frame reaches it (interface note, DRAM layout), but the decision is taken as above when the frame's first beat is at the filter, and reads started earlier never change it.

Filtered pixels. Output pixel (x, y) reads the stored code ``cr`` at ``(cl(x + DX, W), cl(y + DY, HEIGHT))``. The function ``cl`` keeps a coordinate that is inside 0 to N - 1 and otherwise moves it to the nearest coordinate of the same parity inside: ``cl(v, N) = v mod 2`` for v < 0, and for v > N - 1 the largest coordinate below N with the parity of v. An offset wholly outside the frame therefore reads only the edge row or column. The row clamp uses ``HEIGHT`` even in a frame cut short, because the reference holds ``HEIGHT`` rows. With C_R and E_R using the read buffer's stored compander set::

   r   = E_R(cr)
   cx  = C_R(x_in)
   d   = |cx - cr|
   s   = sc(TNR_SCALE_LO, TNR_SCALE_HI) with t from max(cx, cr)
   i   = min((d · s) >> 8, 15)
   α   = BLEND_LUT[i]
   y   = clamp(r + ((α · (x_in - r) + 128) >> 8), 0, 2^20 - 1)

A beat whose two reference pixels lie, even in part, in a burst whose read failed, or in a row whose write failed, outputs its input unfiltered. A row is read again for every output line that needs it, and a failed read leaves unfiltered only the beats that its data serve.

Write-back and code. Every output pixel of the filter also carries ``c = C(y)`` with the frame's own compander set. With ``TNR_EN`` = 1 the code is written to the write buffer at (x, y). The spatial filter uses the same code.

Spatial filter
--------------

With ``SNR_EN`` = 0 the output is the input, with no delay. With ``SNR_EN`` = 1, pixel (x, y) with centre code c0 uses nine same-colour taps at column offsets i and row offsets j in {-2, 0, 2}, and a green pixel adds the four diagonal greens at (±1, ±1). A tap's coordinates are moved inside the frame with ``cl`` of the temporal filter, using W and the number of lines H that the frame actually has, which keeps its colour. A frame cut to one line has no row of the other parity, so there every tap takes row 0, and the diagonal greens of a green pixel become the red or blue pixels beside it on that row, each counted twice. Such a frame is already bad (``GEOM_S``). Tap classes index ``SNR_SW``: centre (0), axial (1), diagonal at ±2 (2) and green diagonal (3). For each tap k with code ck::

   s   = sc(SNR_SCALE_LO, SNR_SCALE_HI) with t from c0
   ik  = min((|ck - c0| · s) >> 8, 15)
   wk  = (SNR_SW[class_k] · SNR_RW[ik] + 128) >> 8
   Wt  = Σ wk            (at most 3,302)
   N   = Σ wk · ck

If Wt = 0 the mean is c0. Otherwise the mean is formed with a 257-entry reciprocal table and no divider::

   T[j] = floor((2^25 / (2048 + 8j) + 1) / 2),  j = 0 to 256
   e    = floor(log2 Wt)
   Wn   = Wt << (11 - e)            (2048 to 4095)
   i    = (Wn >> 3) - 256
   f    = Wn mod 8
   R    = T[i] - (((T[i] - T[i+1]) · f) >> 3)
   mean = min((N · R + 2^(12+e)) >> (13 + e), 4095)

The output is E(mean) with the frame's compander set.

Statistics
----------

On every beat that leaves the merge, the green pixel G = ``pix[gp(y)]`` is counted in histogram bin ``clamp(LQ(G) - HIST_OFFSET, 0, 255)``. Its zone is ``16 · min(floor(y / ZONE_H), 8) + min(floor(x / ZONE_W), 15)`` with x the beat's even column, and the zone adds G to its sum and 1 to its count. The bank is published with the frame's end of frame. Histogram counts are 24 bits, zone sums 44 bits and zone counts 23 bits, none of which can overflow at legal sizes.
