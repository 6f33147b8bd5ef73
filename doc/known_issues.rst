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
     - 15 of the 22 parts are routed under the current SDC, which times ``rst_ni``
       of every part but the top one as a cut input with the recovery and removal checks
       of its reset pins on, and pass every check: ``twid``, ``fix``, ``loc_forney``, ``loc_deriv``, ``loc_forney_table``, ``rdma_align``, ``xform_transpose``, ``kes_lambda``, ``kes``, ``wdma_addr``, ``xform``, ``wdma_issue``, ``loc_scale_table``, ``rdma_ret``, ``seq`` (see the
       implementation notes, Routed parts). Not routed: ``wdma`` and ``rdma``,
       whose detailed routers grew past the machine's 24 GB in their first iteration
       (23.9 GB and 24.3 GB, on ``789cf7b``), ``rdma`` also with -180 ps of setup after
       global routing on the read data that passes through it to ``rdma_ret``; ``spad``
       (stopped in detailed routing at 18.9 GB and 12,763 violations) and ``loc_store``
       (router killed for memory beside ``spad``), both on ``1ba65a7``; ``csr``, whose
       first layout with the reference flop was stopped in its second router iteration
       to free memory; and ``loc`` and the top part, which have not been laid out on the
       current configuration. ``make pnr`` has not run as a whole and the parts are not
       assembled, so the alignment of the parts' reference flops that the budget assumes
       is not checked. The top part's 21,437 ports give it a die of about 715 um.
   * - Paths through a part
     - A path that enters a unit's part at one cut port and leaves it at another
       through logic, without a flop, has no share of the cycle under the cut budgets
       and fails setup at both corners. ``make synth-part-PART`` on ``b0e5b16`` found
       them in eight parts. Those of ``csr``, ``kes``, ``rdma``, ``rdma_ret``,
       ``rdma_align``, ``wdma``, ``wdma_issue`` and ``seq`` now have a flop at the
       cut, and each of these parts has positive worst setup slack after synthesis
       (see the implementation notes, Part sizes). Of these, ``kes``, ``rdma_ret``,
       ``rdma_align``, ``wdma_issue`` and ``seq`` are routed and pass under the current
       SDC, and ``csr``, ``rdma`` and ``wdma`` have not been placed or routed since. In ``spad``, whose DMA valids reached
       both readys through the beat sequencer, the readys now come from the beat
       registers alone when a beat takes more than one step (four in the layout build),
       and the part has +445 ps after synthesis (``make synth-part-spad`` on
       ``61e573f``, not placed or routed since). ``seq`` failed last on its buffer port (-387.4 ps on ``fffc88b``).
       ev_seq now registers ev_xform's request toward ev_kes, whose own input register
       is gone, and the answer after the response multiplexer, which makes a
       buffer-port read take 5 cycles instead of 4. ``make synth-part-seq`` on
       ``433e325`` gives +527.5 ps. The registers sit beside ev_seq_route, not in it,
       because the router's checker, bound into every simulation and proved by
       ``make formal-route``, states its outputs toward ev_kes and ev_xform as
       unregistered. On this change ``test-seq`` (17 runs), ``kes-unit`` (seven
       tests) and ``tb-test-recover``, ``-repair``, ``-verify``, ``-verify_bound``,
       ``-delta`` and ``-repair_stop``
       pass, and on ``c89bc15`` so do the m = 8 sweeps of the buffer port
       (``sweep-m8-l4-g7-recover_sweep``, ``-repair_sweep``, ``-verify_random``) and
       ``make formal-route``, prove and cover. ``make synth-part-kes`` on the same
       tree gives +718.5 ps (+781.9 before), worst from ``buf_req_i`` to the bank
       request registers of the store. The margins
       left in ``rdma`` (+100 ps) and ``wdma`` (+75 ps) are on wires that pass through
       the part. The added flops cost cycles: each pass of ev_loc and ev_kes spends two
       more in ev_seq's router, every read return and descriptor fetch one more, and a
       write_done leaves two cycles after its last B (one before). Small ENCODE jobs
       with near memory fell from 4.57 to 4.30 jobs per 1,000 cycles
       (``tb-test-host_small_jobs``), 4.34 before the buffer-port registers of ev_seq. The rdma change also lets a command that ends in
       the cycle of a stop keep its load_done (ev_rdma section, Stop and errors). The
       wait of ev_seq's router for ev_fix now rests on ev_fix turning busy only under a
       pass in flight. ``make formal-fix`` proves the half of this that lies in ev_fix
       (abc pdr, unbounded): its busy rises only in the cycle after a request and ends
       within 4 cycles of the last one. That ev_xform makes requests only while a pass
       is in flight is checked by a simulation assertion only. Wires
       that pass straight through a part (the Forney, scale, buffer-port and bad-row
       wires of ``loc``, for example) have 5 % of the cycle in that part and 5 % in its
       parent (see the implementation notes, Budgets at a cut), and ``loc`` meets them
       with +87 ps after synthesis.
   * - Synthesis of the full default build
     - ``make synth`` meets 360 MHz on ``d93955c`` with an ideal clock and no wire
       model (+767.8 ps setup at the slow corner, +1.4 ps hold at the fast corner after
       the hold repair, see the implementation notes, Full-size synthesis by modules).
       ``synth-unit-xform`` and ``synth-unit-wdma`` meet 360 MHz on ``560b336`` with
       +1,330 ps and +829 ps, and the other units on ``c34f7f3`` to ``c89bc15``, whose
       RTL differs only in ev_csr, with +1,029 ps (ev_loc) or more (see the
       implementation notes, Results after synthesis).
       No figure after synthesis includes the clock tree or routed wires. ``make
       synth`` has not run on the current RTL, which has the registers at the layout
       cuts, the ev_csr tail fix and the FAILED drain of ev_seq_job and ev_rdma. It takes about an hour and a half alone on this
       machine, and the machine's time went to the layout parts, which cannot share it
       with the full synthesis.
   * - Gate-level checks
     - Every gate-level check has run on the layout build's netlist only, from
       ``make synth-layout`` on ``d93955c``. Both top-level tests pass on it with one
       seed each, and the reset check passes. They have not run again since ev_seq_job
       and ev_rdma changed for the write-out after a failed check (``bf48529``), whose
       netlist of the seq part has been routed but not simulated. The full-size netlist of ``make synth`` has not been
       simulated. Its reset check was not started because the machine was too loaded
       for it, and the Verilator tests were not tried on it. There is no full-size
       netlist of the current RTL, since ``make synth`` has not run on it (see
       Synthesis of the full default build). The reset check holds
       every input idle, so it says nothing of a control that turns unknown once
       traffic starts. It also misses a flop without reset that loads a known value
       during reset (the flop of ``qacceptn_o`` is one). Icarus uses the platform's
       clock-gate model and Verilator the project's. The gate-level tests use the
       project's macro models, which the RTL tests never use, so a tiling fault in
       the RAM wrapper would first show there.
   * - Coverage shortfalls
     - The 295 runs of one ``.ci/run`` on ``7dee9cc`` give 97.3 % of lines and
       97.7 % of branches over the whole block, every unit at 93.4 % or more (ev_xform's
       lines the lowest), and ``make coverage`` passed. ev_seq's lines have left the shortfall list,
       because the stop-state tests reach its stop branches. Every cover point of the verification plan is
       hit by a test that checks the outcome, except ``invalid_lg_n_c``. The default
       build cannot break the lg N rule alone, as the property means it, because its
       largest lg N of 12 is also the most that n up to 4,096 needs. The point is
       listed in ``dv/cov/known_shortfalls.txt``.
   * - Cover properties
     - The cover properties read nets inside ev_top and ev_csr, so a rename there
       breaks the ``tb_top`` build.

Failing tests
-------------

No test is in the known-failures list.

Missed or reduced figures
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Reason
   * - REPAIR solve time
     - A solve at n - k = 256 takes 2,078, 26,403 and 214,269 cycles for 1, 16 and
       128 errors at 16 lanes (``make kes-unit``, test ``perf``), 1.44, 1.15 and 1.16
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
     - ``.ci/run`` on a clean clone of ``c6b1055`` with an empty HOME and nothing else
       running passed in 3,071 s (51.2 minutes): ``make formal-ci`` 452 s, 101 of the
       102 mutant rows killed and row 69 waived, coverage over 374 runs, ``sweep-ci``
       21 of 21 and ``sweep-fail-drain`` 2 of 2, against the aim of half an hour. On
       ``7c10b26`` it had passed in 3,072 s. Since ``08b7157`` the suite has gained
       fifteen top-level tests, two sweep points and twelve mutant rows. On
       ``08b7157`` it had passed in 2,617 s
       (43.6 minutes), and on ``9a4afcf`` it had passed in 2,500 s (41.7 minutes) on
       eight cores with nothing else running: ``make formal-ci`` 497 s, 85 of the 86 mutant
       rows killed and row 69 waived. The top-level mutant rows now build four at a time
       (see the mutant table's README), since eight side by side ran the machine out of
       memory. On ``7dee9cc``, with 76 rows and one layout part beside it, the run had
       passed in 2,014 s. ``make formal-ci`` took 508 s
       of it with 8 jobs, no task ran twice, and ``tb-test-recover_perf`` ended at
       1,030 s on its own -O2 build. The last recipes were the 76 mutant rows (75
       killed, row 69 waived). The ``ci-time`` lines of the log give the start, end and
       CPU time of every recipe line of two minutes or more. The same make took 2,899 s
       on ``6856268`` and 3,108 s on ``7bc2e4f`` on busier machines, so the time moves
       with the load by more than the aim's margin, and ordering alone cannot hold it
       under half an hour. Two earlier runs on clean clones stopped on one abc pdr task
       each that ran past its limit of 1,800 s of process time with no result
       (``pdr_q2_r2_fetch_enabled`` on ``5b297cb`` beside the configuration sweep,
       ``pdr_q2_r2_abort_owner`` on ``77f8cc1``, a task that took 33 s in the other
       run). A formal task that ends with no result now runs once more (see Formal
       proofs in CI).
   * - Pass overhead
     - One pass is in flight at a time, and each costs about 20 cycles of drain and
       set-up, 4 more with ev_fix on the path. The buffer-port request register in
       ev_seq adds about one more cycle to a pass that stores through that port
       (worked out from ev_xform's pass formulas, not measured). By the same formulas
       the answer register adds none, because the scratchpad through ev_fix is still
       the slower port. A write-out pass also ends by draining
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
   * - Depth of the write-error proof
     - ``formal-wdma-fail`` is bounded at 20 cycles, and its earliest error B comes at
       step 15, so the proof covers only about five cycles after the error, not the
       16 cycles that the host interface allows. Each step past 18 takes several times
       as long as the one before (about 250 s of process time for step 20), and abc pdr
       did not converge in 15 minutes of process time. An unbounded proof needs
       invariants over the command slots and every pipeline stage of the unit.
   * - Stop with busy command slots
     - ev_seq holds ev_wdma's data commands and ev_rdma's loads cancelled from the first
       cycle of a stop (``job_halt_i``), because an offered write command may wait there
       for one of four busy command slots. Without the halt those slots would be written
       out in full, and a load in flight would go on reading, until the stop pulse. The
       ev_wdma unit test ``halt`` and the top-level test ``abort_slots_full`` reach that
       state, and both fail when ev_wdma's halt is dropped (mutant rows 97 and 100). The
       ev_rdma unit test ``halt`` fails when ev_rdma's halt is dropped (row 101).
       ``abort_slots_loading`` and ``error_slots_loading`` stop a job there with a chunk
       load in flight, by an ABORT and by read and write error responses, and failed on
       the tree before ev_rdma took the halt (94 reads up to 2,753 cycles after the stop).
       The state is reached only with B responses held back for thousands of cycles, and
       each of these tests reaches it once per job.
   * - Write-out after a failed check
     - The top-level tests of the write-out that a failed check lets finish
       (``recover_fail_drain`` and the four beside it, ``sweep-fail-drain``) run one
       seed each with the W channel ready in 1 or 2 % of cycles, and the ABORT, write
       error and read error each come at one time in the drain. The 16-cycle bound
       after such a cut is checked there and by the stop watch, but no planted fault
       has been shown to fail it at the top level; the faults that undo the cut or the
       takeover (mutant rows 105, 108 and 109, and 111 in ev_rdma) are caught by the
       unit tests. ``formal-job`` proves ev_seq_job's part alone, and the ev_wdma
       proofs tie its halt low.
   * - Read fail event behind a stalled return path
     - ev_rdma raises its read fail event when the error beat leaves its return path,
       5 to 7 cycles after a data beat in ``rdma-unit-m16-read_fail``. Beats ahead of the
       error beat that wait on the scratchpad or the pointer writer delay it, so a long
       scratchpad stall could push a job's stop past the 16 cycles that the host
       interface allows. A pointer-list error behind four beats of the list's second
       burst gave its event 19 cycles after the beat in ``rdma-unit-m8-read_fail``. The
       stop watch of the top-level tests has not seen a late stop, and no test stalls
       the scratchpad on purpose behind an error beat.
   * - Stop watch by address
     - The stop watch takes a burst as a stopped job's when it touches the job's buffers
       and the job can still be running, which it judges from the dispatch order that
       the bus shows: once a later job has a transfer that is its own alone, the
       stopped job's count ends. The ports do not show a dispatch, so a burst that both
       the stopped job and the job dispatched after it may touch, started after the
       stopped job's transfers have all ended and before the later job's first transfer
       of its own, still counts as the stopped job's. That first transfer is a read of
       the later job's pointer list, because no shard can be addressed before its entry
       has been read, so the case needs two jobs that share pointer-list lines as well
       as shards. It would show as late bursts of the stopped job, a false failure
       rather than a missed one.
   * - Scoreboard of written shards
     - Each write burst belongs to the job whose output shard or status array holds its
       first strobed byte, of the jobs that can be running. A job that completes with
       the model's status must have had every output byte and every status byte in a
       strobed beat of its own bursts, and no job may strobe a byte outside its output
       bytes and status array. The host interface never asks for a byte to be written
       exactly once, so a byte written twice passes. REPAIR writes the rows of B tile
       by tile, and a shard that it locates joins B no later than the tile of the first
       column that the model changes in it, so the bytes of that shard before this tile
       may stay unwritten.
       Two jobs that can both be running and both hold a burst's first byte, which
       needs shared output buffers, give the burst to the first of them in queue order.
       An RTL assertion stops the run, so the jobs after it in the same test are not
       checked.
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
     - ev_fix asks for the Forney factors from a register and multiplies them in the
       last of its four stages (``FixLatency`` 4), where they arrive. ev_seq registers
       ev_kes's buffer-port request, and ev_kes registers its ``cmd_ready_o``. ``synth-unit-kes``
       gave +970 ps before the stop change below and gives +1,260 ps on ``c34f7f3``
       (+1,466 ps on ``d93955c``), and ``make synth-part-fix`` gives +656 ps on the
       factor path and ``synth-unit-fix`` +1,257 ps on ``c34f7f3``. ev_kes now sees the
       stop through ``stop_q`` at the pass port and in ``done_o``, so a pass request can
       still rise in the first cycle of a stop, and a stop that first rises in the done
       cycle no longer fails that solve.
       ev_wdma's cancel check now uses only the slot's cancel flag, and its readys and
       completion request come from registers (see Paths through a part). An earlier
       ``synth-unit-wdma`` gave +512 ps, worst from ``ptr_q`` to ``beat_ready_o``, with
       81,491 cells and 12,569 flops, and an earlier ``synth-unit-xform`` +1,319 ps.
       On ``560b336`` ``synth-unit-wdma`` gives +829 ps, worst from ``take_slot_o`` to
       ``status_ready_o``, with 75,553 cells and 12,605 flops, and ``synth-unit-xform``
       +1,330 ps. ``synth-unit-rdma``
       and ``synth-unit-loc`` finish, synthesized module by module, with +1,143 ps on
       ``c34f7f3`` and +1,029 ps on ``be6fc42``. On ``d93955c`` ``synth-unit-loc`` and
       ``synth-unit-kes`` failed hold at the fast corner by 1.9 ps, where the write-data
       register of a store bank feeds a ``fakeram_512x8`` pin directly (48.1 ps from
       clock to output against the macro's 50 ps of hold). The hold repair after
       synthesis now buffers the failing endpoints (2,048 in ev_loc, 512 in ev_kes),
       and both units end at +1.4 ps on a bank address register that feeds the macros
       directly, with an ideal clock. ev_seq and ev_spad end at +18 ps on a write-data
       register of the parity buffer. Any margin these paths need is left to the hold
       repair after clock tree synthesis.
   * - Gating assertions
     - The assertions at the end of ev_top that no valid reaches a gated unit while its
       enable is low, and that its level inputs hold still while it cannot register
       them, list each unit's valids and the level inputs that need a check by hand, so
       a new port must be added to them. The unit clocks are checked against the
       enables in the power tests only, on the behavioural clock-gate model.
   * - Abort and reset in a solve
     - ``tb-test-repair_stop`` and ``tb-test-verify_stop`` find the solve through
       ev_kes's activity bit, which is also high while a command or a coefficient is
       offered to it, and stop two points of a solve. The ev_kes unit test stops
       every phase, and ``tb-test-stop_states_repair_solve`` stops ev_seq in each of
       its six REPAIR solve states. ev_kes ends a stopped solve only after the rest of
       its coefficient column, which ev_seq always sends in full.
   * - States the stop-state tests cannot reach
     - An abort cannot be made to arrive in ``StDecode`` or ``StStart``. It reaches
       the job control 5 cycles after the register write, and those states are over
       within 3 cycles of dispatch. At the first chunk of the last decode tile,
       entered from ``CmpIdle``, ``CmpFwdLook`` was not stopped in in three tries.
       Each ``StStop`` entered there lasted two cycles, and the runner was in
       ``CmpFwdAct`` by the stop pulse. The decode stop-state tests stop it at the
       next chunk instead, so the first chunk's case is not covered.
   * - Decode programs in the ev_seq unit testbench
     - The unit testbench ties off the ev_loc, ev_kes and ev_fix ports, so RECOVER,
       DELTA and REPAIR are tested at the top level only. The one exception is the
       stop around the end of the first solve of a REPAIR and a VERIFY job, which
       ``test-seq-stop`` sweeps with behavioural neighbours. The top-level stop tests
       do not aim at the cycle of a solve's done.
   * - Formal proofs in CI
     - Every task of ``make formal`` runs in ``make formal-ci`` except
       ``pdr_q2_r2_dispatch_queued`` (313 s of process time and more), and only
       ``bmc_q2_r4`` and ``bmc_q2_r2_rewind`` are bounded shorter there (36 cycles, the
       depth of ``cover_q2_r4``, instead of 40, and 28 instead of 32). The ring tasks
       ``abort_owner``, ``dispatch_entry``, ``record_owner``, ``dispatch_enabled``,
       ``fetch_enabled`` and ``abort_forward`` are unbounded only
       together with lemma assertions on ev_csr's internal state, which are proved in
       the same task. ``dispatch_order``, ``fetch_slot``, ``dispatch_due``, ``fetch_due``
       and ``ack_due`` are bounded only (32 cycles in ``bmc_q2_r2``, 24 in
       ``bmc_q3_r2`` and 40 in ``bmc_q2_r4``, 36 in ``make formal-ci``). Twelve more
       lemmas on ev_csr's heads, tails, fetch register, buffered entries, enables,
       record engine and completion ring let abc pdr prove ``dispatch_order`` (749 s of
       process time, ``make formal-ring-pdr_q2_r2_dispatch_order``), but not the other
       four, and k-induction (smtbmc bitwuzla, depth 4) failed its induction step on the
       lemmas for all five. With those lemmas in the harness, though left out of the
       task, ``pdr_q2_r2_fetch_enabled`` ran into its limit of 1,800 s of process time
       in a ``.ci/run`` (333 and 1,209 s in earlier runs without them), so the
       lemmas and the unbounded ``dispatch_order`` were taken out again and are not in
       the repository. ``make formal-fix`` runs in ``make formal-ci`` (8 s and 9 s of
       process time there). The ev_wdma proof is
       bounded (20 cycles, and 13 for the record data). In the ``make formal-ci`` of the last ``make ci`` every task passed in
       1,873 s with 8 jobs beside the tests (load 8 to 10), against the aim of about 15
       minutes. ``record_order`` alone took 1,568 s there (1,167 s of process time), and
       it started only after ten other tasks, so it now starts first. A run of
       ``make formal-ci`` on its own, at nice 10 while other work kept the load average
       at 14 to 37, passed every task in 3,889 s with 8 jobs, ``record_order`` in 204 s
       of process time but ``fetch_enabled`` in 1,209 s (333 s in ``make ci``). On the
       current tree, beside one engine build and unit mutant rows (load 10 to 14), ``make formal-ci FORMAL_CI_JOBS=6``
       passed every task in 672 s, and inside the ``.ci/run`` of ``6856268`` in 779 s with
       8 jobs beside the tests, both within the aim (see CI time). The process time of one task changes a lot from
       run to run (``record_order`` 180, 833, 1,167 and 204 s, ``abort_owner`` 256, 25
       and 33 s and once past its 1,800 s limit), and we do not know why. A task that
       ends with no result therefore runs once more, which makes a CI failure from one
       slow run unlikely but does not rule it out. Lemmas that tie ev_csr's head and dispatched slot
       to the harness's next record index held to 20 cycles and in the q2_r2 run of
       ``make ring-sva``, but abc pdr had not closed ``record_order`` with them after 2
       to 4 minutes of process time in four tries, so they were left out. A bounded
       ``record_order`` at 46 cycles, the depth of its covers, had reached cycle 30
       after 16 minutes at a load of 30 to 40, so bounding it would not be cheaper.
   * - smtbmc with yices on the ring harness
     - Yices 2.7.0 returns wrong models on the ring harness. ``quick_q2_r2`` with
       smtbmc yices in place of bitwuzla reports ``record_slot`` failing at step 19 in
       about 35 s of process time, alike with the six lemmas of the abort and entry
       groups, with twelve more lemmas on ev_csr's ring state added and with every
       lemma removed. In
       each trace a fetch-error record of queue 1 is offered with address 2^63 while the
       completion ring base and ``CQ_PROD`` are zero. The trace starts in reset, and
       replayed from its own initial state with ``sim`` in Yosys it offers the same
       record at address 0 and no assertion fails. With every input fixed to the trace
       (``yosys-smtbmc --yw --check-witness``), bitwuzla 0.8.2 and Z3 find no failure and
       yices still reports one, and the SMT-LIB query that smtbmc wrote for yices is
       unsat at its last check for bitwuzla and Z3 but sat for yices. The trace is
       therefore not reachable and the failure is the solver's. ``formal-wdma-cover``
       and ``formal-bank-map`` run yices, and both results stand with bitwuzla. The
       ev_wdma cover task run with smtbmc bitwuzla reaches all three covers, the record
       taken after the acknowledgement at step 9 and the other two at step 11 (248 s of
       process time against 51 to 72 s with yices), and the bank-map proofs pass 10 of
       10 with bitwuzla. Both targets still run yices. A wrong model there would show
       as a failed proof or as a cover reached on a trace that cannot happen, so a
       change of either target should be checked with bitwuzla as well.
   * - ev_wdma stop proof
     - Bounded at 20 cycles (abc bmc3), and the record-data check at 13, because abc
       pdr had not decided it after 900 s. It tells a record write from a data write by
       address. Its cover reaches the answer to a record taken after the
       acknowledgement at step 9.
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
       reached at the top level only by ``make sweep`` and ``sweep-ci``, which run
       every job type. ``make sweep`` ran to its end on ``062986b`` and all 216 runs
       passed, one seed each (see the verification plan, Configuration sweep). That
       tree is before the registers added to ev_spad's DMA readys and ev_seq's buffer
       port, and on the tree with them only the three points of ``sweep-ci`` and the
       five job runs at ``m8-l4-g7`` have run. ``make sweep`` was not run on the
       current tree, because its 36 engine builds would have shared the machine with
       the layout parts.
   * - Sweep time limits
     - The sweep runs keep the wall-clock limits of the top-level tests (900 s, and
       3,600 s for ``verify_random``). At lg N = 12 on a loaded machine the margin is
       small: ``recover_sweep`` at ``m16-l16-g12`` took 487 s of its 900 s for 167 s
       of CPU time, at a load of about 30 on 8 cores, so a busier machine can fail a
       run by time-out with no fault in the design.
   * - Write checks of the testbench
     - The write check takes each job's buffers from its descriptor and the running
       job from the host interface's ordering, and holds every line of a read burst
       to the same order.
       While no transfer is open, a write into or a read of the job queued directly
       behind the last running one cannot be told apart from that job's start, and is
       flagged only when the earlier job moves data again. No top-level run plants an
       engine write into, or a read of, a queued job. A read marks as started only
       the job that it is charged to. While no transfer is open, a read of a line
       that the last running job and a job that may be dispatched next both may read
       is charged to neither, because the next job can start before the bus shows
       the earlier one's record, so such a job counts as started only from a
       transfer of its own. A write burst still marks every live job with an output
       byte in its lines. The line-by-line read check and the narrower started flag
       passed ``tb-selftest`` and 21 top-level tests run on one engine build (among them
       ``all_queues``, ``abort_prefetched``, ``abort_all``, ``repair_prefetch``,
       ``reset_loaded`` and ``mixed_random``), and the whole of ``make test`` in CI.
   * - Checks the top-level tests do not make
     - The stop-state tests fail below a minimum of states stopped in, which leaves
       room for the one-cycle states that took a second try to be missed (see the
       verification plan, Stop-state tests). ``power_idle_gating`` requires the first
       of the RECOVER job's six stalls with writes and no read in flight, and lets the
       other five go when the job ends first (all six came in the run of
       ``make tb-test-power_idle_gating``). The minimum was shown to fire by
       ``stop_states_delta`` run with ``+attempts=0``, which stops in no state. No
       design fault has shown the stall requirement firing, only a run with the test
       argument ``+skip_stall=2``, which never makes the stall (see the verification
       plan, Checks of the testbench). ``encode_perf`` and
       ``host_write_out`` print MISSED for a missed target without failing, as the
       verification plan states. Mutant row 69 (the busy flag of ev_wdma's issue stage)
       survives and is waived. It also survives ``wdma-unit-m16-stop_burst``, which stops
       ev_wdma while a started burst waits in its issue stage with nothing else busy,
       and we found no state in which the fault changes ``idle_o`` (see the mutant
       table's README).
   * - Host-interface rules without a top-level test
     - A review of the top-level tests against the host interface found rules that no
       test drives, among them an abort of a queue whose fetch error has been
       dispatched. They are listed in the verification plan (Not covered yet).
       Addresses above 4 GiB, the scheduler enable, the register rules around an
       abort, DELTA read errors on shard j and a parity shard, and a VERIFY stopped
       after locating suspects are driven by ``host_addresses``,
       ``scheduler_enable``, ``abort_rules``, ``delta_read_errors`` and
       ``decode_read_errors``.
   * - Constant tables and flop arrays
     - ev_kes's s_r table (``Images`` in ev_kes_ctrl) is exactly 4,096 bits, the
       platform's memory limit, and the largest constant table that the memory check of
       ``synth-unit-kes`` lists on ``d93955c`` and on ``c34f7f3``. A scan of the flops
       of ``d93955c`` finds three registers of 4,096 bits in the default build,
       ev_rdma's bad and located bitmaps and ev_seq's live-row bitmap, each a row bitmap read whole every cycle
       (see the implementation notes, Flop arrays). The layout build has none, because
       there they are 256 bits. The next largest is ev_id_ctx at 2,240 bits. The bitmaps
       of ev_rdma also make its pointer table the slowest module for ABC (about 16
       minutes).
   * - Assumptions that only simulation checks
     - ev_seq and ev_seq_dec_tile take ``bad_count_i`` a cycle early. This is right only
       while the count does not move in the cycle of a pass handshake with ev_fix on, or
       while a solve is offered, which the simulation assertions at the end of both
       modules check and no proof does. We argue that a mark cannot land there in the
       decode flow, because a tile reload comes between the marks and the next solve or
       fix pass. ``ext_pass_q`` and ``ext_done_q`` in ev_seq_route have no reset, so in a
       four-state simulation the pass done toward ev_loc and ev_kes is X until the
       first pass ends. With the clock running through reset they are loaded before
       reset ends.
   * - A tail written back to the head
     - The host interface (Descriptor rings) defines a ``Q_TAIL`` written back to
       ``Q_HEAD``, also in the cycle that the head is dispatched, where the descriptor
       runs and the ring ends empty, so the head never passes the tail. A tail moved
       backward is otherwise a new tail like any other: written one cycle or more after
       the head's dispatch, the old head leaves the tail one behind the head, which is
       how software fills a ring, and the engine runs the slots that the ring then
       holds. This is the interface's rule, not a fault, and the interface tells
       software to withdraw descriptors by clearing the enable instead. The row stays
       here because the rule is easy to misuse.
       ``csr-test-tail_rewind`` checks the write with the head buffered (mutant row
       83), ``csr-test-tail_race`` places it from four cycles before to four after
       the dispatch (mutant row 84), and ``tb-test-tail_rewind`` sweeps it across the
       dispatch from the host ports. The ring proof of it (``dispatch_queued``, no
       dispatch without a descriptor submitted and not withdrawn) is unbounded for one
       and two active queues (``pdr_q1_r2_dispatch_queued`` in ``make formal-ci``,
       ``pdr_q2_r2_dispatch_queued`` in ``make formal`` only), with lemmas on
       ev_csr_queue and ev_csr_sched in the same assertion. With write-backs on, the
       other ring properties are bounded only, at 32 cycles for two queues
       (``bmc_q2_r2_rewind``, 28 in ``make formal-ci``), and never simulated. A
       write-back that lands a cycle or more after the dispatch is assumed away there,
       since the interface lets it make the ring look full.
   * - Refill and write-out rows
     - ``ev_top_rows_check`` lets a refill write a row of B through when ev_loc marked
       the row while that half was away from the array, so a refill fault that writes
       such a row is not seen by it. Its write-out checks against rows written by the
       refill and against a write-out command without ``only_bad`` have not been seen
       to fire on a planted fault.
   * - Assertions that restate their logic
     - About twenty assertions of ev_csr, ev_rdma, ev_wdma and ev_fifo restate the
       logic that they check (a count of a vector no wider than its limit, a ready that
       is the FIFO's own ready, a dispatch term that is part of the dispatch), so they
       cannot fire and catch no fault. The Assertions sections of the ev_csr, ev_rdma
       and ev_wdma chapters name them. They are kept as statements of intent and are not
       counted as checks.
   * - Assertions that have not been seen to fire
     - ev_rdma's ``a_ctx_for_lookup`` has not been seen to fire, and it checks only
       that the lookup register's context was read for the beat's ID, not the context
       itself. The beat carries no field of the context, and ev_rdma_ret does not see
       the allocation, so a check of the context there would need a copy of the ID
       context table in the RTL. The ev_rdma unit testbench binds
       ``ev_rdma_ctx_check`` into ev_rdma instead. It pairs each context that enters
       the AR queue with the ID of its AR when the bus takes it, and in every cycle
       that a beat is in the lookup register compares the context the lookup uses with
       that of the beat's ID. On a scratch copy whose holding register took the context
       a cycle early it fired first in ten of the eleven ``rdma-unit-m16`` tests, and
       in ``aligned`` and ``random``, run on with the error limit raised,
       ``a_ctx_for_lookup`` never fired. The top-level tests do not bind the check, so
       there only the data checks see a wrong context. ``a_free_busy_id`` is the first
       check to fire on mutant row 77 (a last beat frees the ID at the head of the R
       FIFO) in ``rdma-unit-m16-pages``, where the freed ID is busy and its AR still
       queued. In the other ten tests another check fires first: ev_rdma's check that
       every R beat has a busy ID, the context check, or ev_id_ctx's own check, which
       also fails on a free of an idle ID and is evaluated first in the same cycle.
       ``a_count_no_wrap`` of ev_rdma and ev_wdma, which now checks the count of every
       command slot instead of the head slot's alone, has not been seen to fire on a
       planted fault. A mutant row is killed only by a line that
       a testbench check, an assertion or a cycle watchdog printed, and a crash is a
       result of its own that fails ``make mutants``. Classified again with that rule,
       the logs of ``make ci`` on ``6856268`` keep every result (67 rows killed, row 69
       waived). Rows 18 and 70 are killed by ev_wdma's assertions
       ``a_spad_rsp_expected`` and ``a_strobe_nonempty``. A crash that a unit recipe does
       not show (the ev_seq recipes show no runtime ``%Error``) counts as an error, which
       is not a kill either.
