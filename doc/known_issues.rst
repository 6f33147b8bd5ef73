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
     - One of the 22 parts is routed and passes every check: ``make pnr-part-twid``,
       on RTL older than the decode units' timing changes (see the implementation
       notes, Routed parts). ``make pnr-part-fix`` (on ``41faa79``, under the earlier
       50 % cut budget) routed its 10,592 cells with no DRC error and no unrouted net,
       register-to-register setup +1,932 ps and hold +26 ps at the slow corner, and
       failed setup by 158 ps (WC) and 77 ps (BC) on the port-to-port path
       ``xf_req_valid_i`` to ``forney_req_valid_o``. With 6 um macro halos and 30 %
       utilization the ``seq`` part passed the placement steps where it stopped
       before, and ``loc_forney`` reached detailed routing, but neither finished on
       this machine. No other part has been run on
       the current RTL, ``make pnr`` has not run as a whole and the parts are not
       assembled. ``kes`` (47,170 cells) is split into ``kes`` and ``kes_lambda`` with
       estimated sizes of about 27,700 and 19,500 cells, and ``xform_transpose``,
       ``loc_scale_table`` and ``loc_deriv`` have not been synthesized as parts, so their
       size against the 40,000-cell limit is not known. The top part's 21,437 ports
       give it a 715 um die.
   * - Paths through a part
     - A path that enters a unit's part at one cut port and leaves it at another
       without a flop has no share of the cycle under the cut budgets and fails setup
       at both corners. Under the earlier 50 % budget these were found: ``fix``
       ``xf_req_valid_i`` to ``forney_req_valid_o`` (-165 ps) and ``xf_req_i`` to
       ``forney_req_row_o`` (-93 ps), ``loc_forney`` ``start_i`` to ``done_o``
       (-256 ps) and to ``acc_o`` (-103 ps), and ``wdma`` ``cpl_req_valid_i`` to
       ``beat_ready_o`` (-616 ps) and ``spad_rd_rsp_valid_i`` to ``u_addr.item_i``
       (-554 ps). Each needs a flop in the RTL. The wires between units through the
       top part, which failed by 56 ps under that budget, now have 10 % of the cycle,
       but no part has been run under the present budgets.
   * - Synthesis of the full default build
     - ``make synth`` now synthesizes module by module (``SYNTH_HIERARCHICAL=1``). A
       first run with ``SYNTH_MINIMUM_KEEP_SIZE=5000`` passed the coarse passes with
       sharing per module in about 10 minutes and was killed for lack of memory on
       the shared machine after 90 minutes in the fine-stage ``opt``. A second run
       with a keep size of 2,000 reached ABC's mapping, module by module, after about 1 h 50
       min on the loaded machine and was stopped unfinished. The
       whole block has no 360 MHz figure on the current RTL. Per unit, after synthesis
       with an ideal clock and no wire model, on the current RTL: ``synth-unit-fix``
       +931 ps, ``synth-unit-kes`` +970 ps, ``synth-unit-xform`` +1,319 ps and
       ``synth-unit-wdma`` +44 ps worst
       setup slack at the slow corner, hold met at the fast corner. The other units'
       figures are older (see the implementation notes, Synthesis).
   * - Gate-level checks
     - ``make gate-reset GATE_BUILD=layout`` passed on the layout build's netlist:
       every control output is known in every cycle after reset, from X in Icarus.
       ``gate-test-half_rate`` and ``gate-test-recover_random`` have not run to the
       end on any netlist, and the full-size netlist has not been simulated. The
       gate-level tests use the project's macro models, which the RTL tests never
       use, so a tiling fault in the RAM wrapper would first show there.
   * - Coverage shortfalls
     - ``make coverage`` meets 90 % of lines and of branches for every unit and the
       whole design (95.5 % and 97.3 %), except ev_seq's lines at 89.1 %, whose
       unreached points are mostly stop branches of the decode programs in states no
       test stops in. Six of the 63 cover points are not hit: unaligned shard starts on
       reads and on writes, an all-zero stripe, a lost round-robin credit, an abort of
       all eight queues with work in each, and a reset with every queue loaded. The
       last is a corner case of the requirements that ``tb-test-reset_traffic``
       drives, so either the property or the test falls short. Each is listed in
       ``dv/cov/known_shortfalls.txt``.
   * - Cover properties
     - Some cover properties approximate their row of the verification plan:
       ``rw_overlap_c`` does not check that the reads and writes belong to one job,
       the page-split covers catch only a continuation burst issued right after the
       first part, and a validation-rule cover fires whenever its rule is broken, even
       if another rule is broken too. They read nets inside ev_top and ev_csr, so a
       rename there breaks the ``tb_top`` build.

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
     - A solve at n - k = 256 takes 2,072, 26,307 and 213,501 cycles for 1, 16 and
       128 errors at 16 lanes (``make kes-unit``, test ``perf``), 1.44, 1.14 and 1.16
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
     - ``.ci/run`` has not been timed on a clean clone with the present content. One
       ``make -k ci`` on a tree whose unit and engine objects were partly in the compiler
       cache, with layout and synthesis runs beside it, took 45 minutes, against an aim
       of half an hour. The chain is the engine build and then
       ``tb-test-recover_perf``, which with the coverage instrumentation simulates for
       1,602 CPU seconds (about 570 before), so it alone takes about half an hour. A
       threaded build of that test (``TB_PERF_THREADS``) has not been tried.
   * - Pass overhead
     - One pass is in flight at a time, and each costs about 20 cycles of drain and
       set-up, 4 more with ev_fix on the path. The registered buffer-port request of
       ev_kes and ev_seq_route adds about one more cycle to a pass that stores through
       that port (worked out from ev_xform's pass formulas, not measured). A write-out pass also ends by draining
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
   * - Area of the decode units
     - ev_loc keeps a working store of 64 Ki symbols, and ev_rdma (bad and located
       rows) and ev_seq (live rows) keep 4,096-bit bitmaps in flops.
   * - Timing of the decode and write-out units
     - ev_fix's Forney multiply now has a stage of its own (``FixLatency`` 4), ev_kes
       registers its buffer-port request and its ``cmd_ready_o``, and ev_wdma's beat
       and status readys come from a skid register. After the changes
       ``synth-unit-kes`` gives +970 ps (was +915 ps) and ``synth-unit-fix`` +931 ps,
       whose worst path is the port-to-port request valid passed to ev_loc. In ev_kes,
       ``stop_i`` to ``pass_valid_o`` and to ``done_o`` stay combinational. After its change ``synth-unit-wdma`` meets 360 MHz with 44 ps to
       spare on ``job_stop_i`` through the issue stage's cancel check to ``aw_o``, which
       needs a register or a balanced OR tree. ``synth-unit-xform`` (+1,319 ps) found
       neither the transposer's write crossbar nor its read unskew among the worst paths.
       ``synth-unit-spad``, ``-seq``, ``-rdma``, ``-csr``, ``-twid`` and ``-pwr`` were not
       run on the current RTL, and ``synth-unit-loc`` has never finished.
   * - Gating assertions
     - The assertions at the end of ev_top that no valid reaches a gated unit while its
       enable is low list each unit's valids by hand, so a new port must be added to
       them. Level inputs (``array_half``, the bad-row maps, ``fix_cfg``) are not
       checked against the enables.
   * - Abort and reset in a solve
     - ``tb-test-repair_stop`` and ``tb-test-verify_stop`` find the solve through
       ev_kes's activity bit, which is also high while a command or a coefficient is
       offered to it, and stop two points of a solve. The ev_kes unit test stops
       every phase. ev_kes ends a stopped solve only after the rest of its
       coefficient column, which ev_seq always sends in full.
   * - Decode programs in the ev_seq unit testbench
     - The unit testbench ties off the ev_loc, ev_kes and ev_fix ports, so RECOVER,
       DELTA and REPAIR are tested at the top level only.
   * - Formal proofs outside CI
     - ``make formal-ci`` runs the proofs that close in minutes. The ring tasks
       ``abort_owner`` (60 s in one run, past its 900 s limit in a ``make ci``),
       ``record_owner``, ``dispatch_entry``, ``abort_forward``, ``fetch_single``,
       ``abort_held``, ``ack_clean``, ``ack_expected``, ``fetch_stable``,
       ``dispatch_enabled`` and ``fetch_enabled``, the ring BMC tasks and the ev_wdma
       cover run only in ``make formal``, because each took from several minutes to
       past its 900 s limit on a loaded machine. ``dispatch_entry`` passed alone in
       413 s, ``dispatch_enabled`` and ``fetch_enabled`` timed out before their lemma
       was added and were not run with it, ``ack_expected`` and ``fetch_stable`` were
       not rerun after the dispatch overlap, and ``bmc_q3_r2`` now runs to 24 cycles
       with no cover at that size. ``make formal`` as a whole has not been run to the
       end.
   * - Route checker in the ev_seq unit testbench
     - The ev_seq_route checker is bound at the top level only. The ev_seq unit
       testbench's stand-in for ev_xform takes a new pass in the cycle that its
       previous pass ends, which the checker's neighbour rule excludes, so that
       testbench runs without it.
   * - Lemmas of the ring proofs
     - ``abort_owner`` and ``dispatch_entry`` are unbounded only together with lemma
       assertions on ev_csr's internal state, which are proved in the same task.
   * - ev_wdma stop proof
     - Bounded at 20 cycles (abc bmc3), because abc pdr had not decided it after 20
       minutes. It tells a record write from a data write by address, and checks
       neither the record's W data nor that every record is answered. Its cover had not
       reached the answer to a record taken after the acknowledgement. In the unit
       stop test a status command follows each stop and ends the checker's watch, so
       the no-write check may never be active there.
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
       reached at the top level only by ``make sweep`` and ``sweep-ci``, which now run
       every job type. ``make sweep`` at its 36 points has not been run with the
       DELTA, RECOVER and REPAIR tests.
   * - Write checks of the testbench
     - The write check finds the running job from each job's first read. A queued job
       whose inputs share a line with the running job's counts as started, so a write
       into its buffers is not flagged. The self-test shows that the WLAST and
       burst-length checks fire on planted faults, but was not run with a check
       removed.
   * - Constant tables and flop arrays
     - ev_kes's s_r table is exactly 4,096 bits, the flow's memory limit. An elaboration
       of the current RTL found three registers of 4,096 bits in the default build,
       ev_rdma's bad and located bitmaps and ev_seq's live-row bitmap (see the
       implementation notes, Flop arrays), and none in the layout build.
