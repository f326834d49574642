Known issues
============

Each line is a missed target, a test that fails, a feature not yet built or a weakness found by review, with its reason. Tests listed here stay in the suite. A test named in ``dv/tests/known_issues.txt`` is reported as an expected failure and does not fail CI.

Targets
-------

- The input port carries two 3840-wide exposures at 52 frames a second, not 60. A 3840 line pair needs 3,840 beats on a port of one beat a cycle, and a 4K60 line has 3,333 cycles. No design behind this port can close it. The bandwidth target is therefore measured at 4K60 line timing at 3,296 pixels (``bw_4k60``) and at 3840 at the densest port timing with the memory at 65% (``bw_3840_dense``).
- At a code step of 0.5 sigma the temporal-noise reduction sits at the target's edge (the model gives 2.40 to 2.44 after 12 frames against at least 2.4), because the reference is re-quantized in every frame. The ``noise_tnr`` run uses a step of 0.35 sigma.

- After synthesis and before placement, the worst setup slack at the slow corner is -48.2 ps, over 48 endpoints (``make synth``). Every one is the write mask of the histogram's register file, which packs two bins into one macro word: a single register bit drives 48 mask pins through one unbuffered inverter (3 ns slew). Two rounds of RTL fixes brought the worst slack from -588 ps to this figure. Placement buffers such nets, but ``make pnr`` has not been run to show it, so the 450 MHz target is listed as not yet met.

Not yet done
------------

- ``make pnr`` has not been run on this release, so there is no routed layout, no hold or fast-corner figure and no gate-level check from unknown state. The simulation models of the macros for that check are in ``syn/sim``.
- CI ran for about 40 minutes on eight cores (``make test``, ``make coverage``, ``make formal`` and ``make mutants`` take about ten each), against an aim of half an hour.

Weaknesses
----------

- The proofs of ``inu_mem`` and of the ring queue are bounded (depths 24 and 40). Slot reuse needs 129 allocations, which is beyond the bound, so it is checked only in simulation, and that each ring line is read once is checked by assertions and the memory model, not proved.
- While a ring burst waits for its write data, ``inu_mem`` issues no new read. A memory too slow for the input rate can therefore hold reads back for as long as it stays slow. Reads then wait, and the short FIFO absorbs the delay.

- The join reaches about 0.73 beats a cycle on 64-pixel lines, because the unused words of a line's last ring burst are fetched and dropped and each line start costs a cycle. Lines of 1,280 pixels and more run at one beat a cycle.
- A ring line is read only after the whole long line has its write responses. With long and short beats interleaved beat by beat at stagger 0 and 3840, the short FIFO would have to hold a whole short line plus the round trip, and a cut frame's flush on top of that can overflow it. Sensors send lines whole, and no case interleaves beats at that width.
- A reference write error that reaches the block after the next frame's first beat gives unfiltered rows in that frame instead of a bypass. The error is still counted and flagged.
