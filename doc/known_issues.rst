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
   * - VERIFY in the RTL
     - ev_kes and the Omega check exist, but ev_seq has no VERIFY program yet. The
       engine validates a VERIFY descriptor and completes it as INVALID with no AXI4
       traffic, and bit 3 of the ``JOBS`` register reads 0 (``JOBS`` reads 0x36).
       ``tb-test-verify`` and ``tb-test-verify_bound`` check that behaviour. Their
       real checks have run against the reference model only. Design review R4 and
       R16 are covered in the model only.
   * - Long write bursts from ev_xform
     - ev_wdma can join a run of beats of one row into one burst (``XformRunBeats``,
       measured by ``wdma-unit-runs``: 0.416 row beats per cycle with runs of eight),
       but the transposer in ev_xform still hands over single beats, so ev_top sets
       ``XformRunBeats`` to 1. Scratchpad rows (the RECOVER and REPAIR write-out) and
       zero rows already leave as one burst per row and page. A tile of N = 4,096 has
       32 columns, one beat per row, and can never give longer bursts.
   * - Layout (``make pnr``)
     - No part has been routed. A run of the whole layout build (215,826 cells)
       reached macro placement and tap cells and stopped at the power grid
       (PDN-0233, a macro between two straps); ``syn/pdn.tcl`` fixes the strap pitch
       but the whole build was not rerun. The partition (``synth-part-<part>``,
       ``pnr-part-<part>``) puts every part at or under about 40,000 cells except the
       transposer (50,523 cells, its 8,192-bit block store in flops) and ev_kes
       (40,383). Three of the six ev_loc parts were sized from the whole-unit netlist
       and not synthesized alone. The parts are not assembled, and every cut port gets
       the block's 30 % budget, so a path across two cuts can exceed a cycle.
   * - Synthesis of the full default build with the decode units
     - ``make synth`` has not completed on the build with ev_loc, ev_kes, ev_fix and
       ev_pwr. ``synth-unit-loc`` was stopped after 35 minutes in ABC, and
       ``synth-unit-fix`` gives 106,010 cells. The 360 MHz figure in the README
       predates these units, and no path in them has been timed.
   * - Gate-level checks
     - The synthesized netlist has not been run through a top-level test, and the
       start from X in Icarus has not been set up.
   * - Coverage flow
     - Not set up. The cover points of the verification plan are reached by
       construction and visible in the test logs, but no line, branch or
       cover-point figure is collected.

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
     - A solve at n - k = 256 takes 5,103, 74,803 and 601,469 cycles for 1, 16 and
       128 errors at 16 lanes (``make kes-unit``, test ``perf``), 3.2 to 3.5 times the
       model's solver count of 1,440, 23,040 and 184,320 cycles at 16 butterflies per
       cycle. A pass always moves a block of LANES/4 columns, so a single polynomial's
       transform costs four. There is no target for it.
   * - Abort during a REPAIR solve
     - ev_kes has no stop input, so an abort waits until the solve ends, up to about
       600,000 cycles at n - k = 256. No write is issued after the acknowledgement.
   * - Locator transforms of one column
     - ev_loc's root, coset and N-point transforms use one column of a LANES/4-column
       block, which costs about 13,000 cycles above the butterfly bound for
       (4096, 2048). The locator takes 45,916 cycles (``make loc-unit``, test
       ``big``) against the plan's 60,000.
   * - Write-out passes of narrow shapes
     - With ev_fix on the scratchpad path, a write-out pass with the two-layer shape at
       layer 0 runs at 10.67 of 16 butterflies per cycle and with the one-layer shape
       at 4.00 of 8 (``make test-xform``). Only ENCODE with n - k of 2, 4 or 16 uses
       them. A third transposer block buffer would restore the rate.
   * - Small jobs with near memory
     - With the record write overlapped, (16, 8) jobs with 64-byte shards run at 0.60
       jobs per 1,000 cycles with far memory (0.50 before) but 4.72 with near memory
       (4.81 before) (``make tb-test-host_small_jobs``).
   * - Write runs of ev_wdma
     - ev_wdma looks up the shard pointer once per beat, so a run of beats leaves at
       most one beat every two cycles.
   * - REPAIR after a solve
     - A solve drops the prefetched next tile, which costs one more tile load per
       solve.
   * - CI time
     - ``.ci/run`` took about 31 minutes on a clean clone on the shared eight-core
       machine (``make lint test elab`` about 20, ``make mutants`` 11) against an aim
       of ten. The ``tb_top`` build and ``tb-test-recover_perf`` (about ten minutes
       of simulation) form the longest chain (see the implementation notes).
   * - Pass overhead
     - One pass is in flight at a time, and each costs about 20 cycles of drain and
       set-up, 3 more with ev_fix on the path. On (1024, 960) that is well under 1
       percent (4.552 data symbols per cycle against 4.555 before).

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
   * - Area of the decode units
     - ev_fix looks up the bad-row bitmap for all eight slot rows every cycle (eight
       4,096-to-1 multiplexers) beside its 32 GF multipliers, ev_loc keeps a working
       store of 64 Ki symbols, and ev_rdma (bad and located rows) and ev_seq (live
       rows) keep 4,096-bit bitmaps in flops. ev_fix could take the in-B bit from
       ev_loc's Forney table instead.
   * - Timing of the decode units
     - Not synthesized yet. Paths to watch: ev_fix's Forney multiply in the cycle the
       factor arrives and its bitmap lookup, ev_loc's table address select fed by
       ev_fix's rows, its 512-to-1 byte select on the bitmap, ev_kes's store request
       path (router, its own mux, the packing map, the crossbar) and its 512-entry
       kappa table read in one cycle.
   * - Q-channel input
     - ``qreqn_i`` is taken as synchronous to ``clk_i``. There is no synchronizer.
   * - Power test tolerances
     - The power tests allow the AXI4-Lite readys two cycles to fall after QREQn falls,
       where the host interface says one, and the enables 64 + 4 cycles after the last
       write response. Each enable is checked against ev_top's activity net, so a
       missing activity term shows only through a wrong result or bus traffic, as the
       ev_spad read FIFO case did before it was fixed.
   * - Abort and reset in a solve
     - ``tb-test-repair_stop`` times the abort from the bus (every input read, nothing
       written yet), so it cannot show that the engine was solving at that moment.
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
     - ev_seq (881 lines), ev_seq_dec (748) and ev_loc (about 700) are past the
       600-line guide, mostly in instances and port lists.
   * - Top-level lane counts
     - The top-level tests run the default build. Other lane counts and m = 8 are
       reached at the top level only by ``make sweep`` and its CI subset, which run
       ENCODE and descriptor validation.
