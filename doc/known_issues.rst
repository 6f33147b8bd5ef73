Known issues
============

This is the one list of what does not work yet: features not built, tests that fail,
targets that are missed or not measured, and weaknesses found by review or by the
tests. Each line gives the reason. A test named here still runs in ``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Layout (``make pnr``)
     - One part is routed: ``make pnr-part-twid`` passed with no DRC error, no
       unrouted net and positive slack at both corners (see the implementation
       notes, Routed parts). ``make pnr-part-seq`` stopped in clock tree synthesis
       (DPL-0036, two clock buffers between macros), and a second run with 10 um
       macro halos stopped at macro placement (MPL-0065, the cells no longer fit
       beside the halos at 40 % utilization). No other part has been run through
       the flow, the whole layout build (215,826 cells) was not
       rerun after it stopped at the power grid, and the parts are not assembled.
       Every cut port gets the block's 30 % budget, so a path across two cuts can
       exceed a cycle. The transposer part (50,523 cells when its store was in
       flops) has not been synthesized since the store moved into RAM, and three of
       the six ev_loc parts were sized from the whole-unit netlist only.
   * - Synthesis of the full default build
     - ``make synth`` has not completed on the build with the decode units after two
       attempts. The first stayed in Yosys's SAT sharing pass for over 70 minutes.
       The second, with that pass left out (``-noshare``), reached ABC with 635,387
       gates after 42 minutes and was stopped after 1 h 46 min with ABC unfinished on
       a machine loaded 25 to 34 on eight cores. The best figures are per unit on the
       default build, after synthesis with an ideal clock and no wire model:
       ``synth-unit-fix`` +931 ps, ``synth-unit-kes`` +915 ps and ``synth-unit-seq``
       +570 ps worst setup slack at the slow corner, hold met at both corners.
       ``synth-unit-loc`` has no figure (its ABC did not finish), and ev_xform and
       ev_wdma have not been synthesized since their write-out rework. The 360 MHz
       figure of the whole block predates the decode units.
   * - Gate-level checks
     - The synthesized netlist has not been run through a top-level test, and the
       start from X in Icarus has not been set up.
   * - Coverage figures
     - ``make coverage`` collects line and toggle coverage of a subset of 33
       top-level tests (not in CI). No branch or cover-point figure is collected,
       and the last figures are from a working tree before the final edits (see the
       verification plan).

Failing tests
-------------

None. ``dv/tb/known_failures.txt`` is empty.

Missed or reduced figures
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Reason
   * - REPAIR solve time
     - A solve at n - k = 256 takes 2,060, 26,115 and 211,965 cycles for 1, 16 and
       128 errors at 16 lanes (``make kes-unit``, test ``perf``), 1.43, 1.13 and 1.15
       times the model's solver count of 1,440, 23,040 and 184,320 cycles. There is
       no target for it.
   * - VERIFY with bad columns
     - Every failing column that the suspects do not explain costs a check, one or
       two T-point transforms, a solve, a root search and a locator rebuild, about
       30,000 cycles at N = 1,024. A (1024, 512) stripe with four bad shards over a
       few columns took 332,000 cycles (``make tb-test-verify_random``). There is no
       target for it.
   * - Locator transforms of one column
     - ev_loc's root, coset and Lambda_B' transforms each hold one polynomial in one
       column of a LANES/4-column block, so at 16 lanes they take four times their
       butterfly count. A pass has one shift for all its columns, so a single
       transform cannot be spread over the block. The locator of (4096, 2048) takes
       32,184 cycles with chunk 0 erased and 35,021 with 1,500 random rows
       (``make loc-unit``, test ``big``), against the plan's 60,000.
   * - Write bursts of the widest tile
     - A row of a tile leaves as one burst up to the page split, but the tile of
       N = 4,096 with 4 KiB shards has 32 columns, one beat per row, so its
       write-out stays at one-beat bursts.
   * - Small jobs with near memory
     - With the record write overlapped, (16, 8) jobs with 64-byte shards run at 0.60
       jobs per 1,000 cycles with far memory (0.50 before) but 4.68 with near memory
       (4.81 before) (``make tb-test-host_small_jobs``).
   * - REPAIR after a solve
     - A solve drops the prefetched next tile, which costs one more tile load per
       solve.
   * - CI time
     - ``.ci/run`` took 36 minutes on a clean clone with an empty home folder on the
       eight-core machine (12,838 CPU seconds, a layout run beside it on two cores),
       against an aim of ten. ``tb-test-recover_perf`` alone simulates for about 17
       minutes while the other targets share the cores, and starts only after the
       engine build, and four mutant rows rebuild the whole engine. See the
       implementation notes, Continuous integration time.
   * - Pass overhead
     - One pass is in flight at a time, and each costs about 20 cycles of drain and
       set-up, 3 more with ev_fix on the path. A write-out pass also ends by draining
       its last transposer block, up to 256 beats, so a whole-half three-layer
       write-out averages 15.50 butterflies per cycle against 16.00 in steady state
       (``make test-xform``).

Weaknesses found by review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - REPAIR beyond its bound
     - The requirements say REPAIR outside 2e + f <= n - k either corrects or fails.
       No decoder can promise that, because a column can lie closer to another
       codeword. The model shows it on (16, 8) at m = 8, where 40 of 400 stripes
       beyond the bound ended on another codeword. What is kept is that every
       written column is a codeword.
   * - VERIFY beyond its bound
     - ev_loc refuses a root search that would take the suspects past n - k, so
       VERIFY counts that column as unlocated where the reference model adds the
       roots to the suspects. Within min(n - k, 256)/2 bad shards it cannot happen.
       ``tb-test-verify_bound`` compares every outcome beyond the bound with the
       model and found no such stripe.
   * - Area of the decode units
     - ev_loc keeps a working store of 64 Ki symbols, and ev_rdma (bad and located
       rows) and ev_seq (live rows) keep 4,096-bit bitmaps in flops.
   * - Timing of the decode and write-out units
     - Paths to watch: ev_fix's Forney multiply in the cycle its factors arrive (a
       stage of its own needs a longer scratchpad latency at ev_top), ev_kes's store
       request path (router, its own multiplexer, the packing map, the crossbar),
       which has no register because the buffer port's read latency is fixed, ev_kes's
       ``stop_i`` to ``cmd_ready_o`` (combinational, driven from a register in
       ev_seq), the transposer's write crossbar and 8-to-1 read unskew, and
       ev_wdma's ready for beats that reuse a run's address. ev_fix, ev_kes and
       ev_seq meet 360 MHz after synthesis; ev_loc, ev_xform and ev_wdma have no
       figure on the current RTL.
   * - Q-channel input
     - ``qreqn_i`` is taken as synchronous to ``clk_i``. There is no synchronizer.
   * - Power test tolerances
     - The power tests allow the AXI4-Lite readys two cycles to fall after QREQn falls,
       where the host interface says one, and the enables 64 + 4 cycles after the last
       write response. Each enable is checked against ev_top's activity net, so a
       missing activity term shows only through a wrong result or bus traffic, as the
       ev_spad read FIFO case did before it was fixed.
   * - Abort and reset in a solve
     - ``tb-test-repair_stop`` and ``tb-test-verify_stop`` find the solve through
       ev_kes's activity bit, which is also high while a command or a coefficient is
       offered to it, and stop two points of a solve. The ev_kes unit test stops
       every phase. ev_kes ends a stopped solve only after the rest of its
       coefficient column, which ev_seq always sends in full.
   * - Decode programs in the ev_seq unit testbench
     - The unit testbench ties off the ev_loc, ev_kes and ev_fix ports, so RECOVER,
       DELTA and REPAIR are tested at the top level only.
   * - ev_csr abort in the cycle of a fetch grant
     - A planted fault in the discard flag, when an abort lands in the same cycle as
       that queue's descriptor fetch grant, was not caught by the unit tests. An
       assertion guards the case, but no test reaches that exact cycle.
   * - Ring-order proofs
     - After the dispatch overlap, ``pdr_q2_r2_abort_owner`` and
       ``pdr_q2_r2_dispatch_entry`` timed out at 900 s (the bounded proofs hold
       both), so ``make formal-ring`` fails on them. The overlap itself needs a
       four-slot completion ring and has bounded proofs only. ``bmc_q3_r2`` and the
       other unbounded tasks were not rerun after the change. ``make formal`` is not
       in CI.
   * - Bank-map proof scope
     - ``formal-bank-map`` proves the access shapes against the package's bank
       function. The RTL crossbar is checked against the same property by a
       concurrent assertion in simulation only.
   * - Module size
     - ev_seq_verify (667 lines), ev_seq_engine (663) and ev_seq (623) are just past
       the 600-line guide, but below it without comments, blank lines and
       assertions (568, 596 and 539).
   * - Top-level lane counts
     - The top-level tests run the default build. Other lane counts and m = 8 are
       reached at the top level only by ``make sweep`` and its CI subset, which run
       ENCODE, descriptor validation and VERIFY on random stripes.
   * - Write checks of the testbench
     - The memory model's checks on WLAST and burst length have not been seen to
       fire, because the self-test plants no such fault. The write check takes a
       burst's buffer from its first strobed byte, does not require contiguous
       strobes, and cannot tell the running job's buffers from those of a job queued
       behind it.
   * - Constant tables and flop arrays
     - ev_kes's s_r table is exactly 4,096 bits, the flow's memory limit. The scan
       for flop arrays of 4,096 bits or more was not repeated on this RTL.
