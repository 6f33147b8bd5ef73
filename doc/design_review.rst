Design review
=============

The architecture plan was reviewed before any design work, by reviewers who had only
the requirements and the plan, and later again by reading the plan against the
requirements. Each finding below is a case that breaks the plan as it was written.
The plan and this specification were corrected for every one. The last column names
the test, proof or run that covers the case in this repository, or says that the
part is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A job stops with reads in flight, the next job reuses the IDs and a late beat
       lands in its scratchpad half. A reset with a write burst half sent lets the
       interconnect take the missing beats from the first write after reset.
     - high
     - A job ends only when every read has returned its last beat and every write its
       B response. Beats of a stopped job are accepted and discarded. Engine, fabric
       and memory share one reset.
     - ``rdma-unit-*-stop`` (no beat of a stopped job reaches the scratchpad),
       ``tb-test-abort_busy``, ``tb-test-reset_traffic`` (all eight queues loaded),
       ``tb-test-recover_abort``, ``tb-test-recover_reset``
   * - R2
     - A doorbell arrives while a quiesce is being decided, or the completion ring
       drains while quiesced. QACTIVE never rises and the work waits forever.
     - high
     - QACTIVE is a level of runnable work and outstanding transactions, ORed with
       the AXI4-Lite AWVALID and ARVALID inputs. A quiesce is denied while any ring
       has runnable work.
     - ``pwr-unit``, ``tb-test-power_wake`` (doorbell and register access with the
       clock stopped), ``tb-test-power_deny``, ``tb-test-power_race``
   * - R3
     - An unaligned 64-byte row at offset 0xFC2 of a page becomes a two-beat burst
       across the 4 KiB boundary.
     - high
     - Reads and writes split at 4 KiB boundaries, with an assertion on every AR and
       AW.
     - ``rdma-unit-*-pages``, ``wdma-unit-*-pages``, the AR and AW assertions,
       ``tb-test-unaligned_page``
   * - R4
     - VERIFY on (4096, 2048) with one bad symbol starts a solve on 2,048
       coefficients, and the solver holds 257.
     - medium
     - VERIFY locates from the top min(T, 256) coefficients of S, the syndromes of the
       nested n - k = 256 code.
     - ``repair-proof-verify`` (model), ``kes-unit`` (the top 256 coefficients of a
       (1024, 512) syndrome), ``tb-test-verify`` ((4096, 2048) with one bad symbol),
       ``tb-test-verify_bound`` (128 bad shards in one column and 100 over four
       columns at n - k = 512)
   * - R5
     - T = 8, f = 0, two bad shards in different columns need two solves, and a limit
       of one fails the stripe inside the bound. A solve that adds nothing repeats.
     - medium
     - A solve that fails or adds no new shard fails the stripe. A limit below
       floor((T - f)/2) is raised to it.
     - ``repair-proof-exhaustive-*``, ``repair-proof-random`` (model),
       ``tb-test-repair``, ``tb-test-repair_limit``
   * - R6
     - REPAIR locates shard s and reloads the tile, but s is read back and the error
       pattern is written into s with the check passing.
     - high
     - Rows in B are never loaded and are forced to zero at the first inverse pass.
     - ``test-xform`` (passes with ``mask_bad_rows`` on random bad rows),
       ``tb-test-recover_masked``, ``tb-test-repair_prefetch``
   * - R7
     - ENCODE of a tile whose data chunks are all zero keeps the previous tile's
       parity buffer and writes it as parity.
     - high
     - The first chunk of a tile that enters the array overwrites the parity buffer.
       A tile with every chunk skipped gets zero parity with no transform.
     - ``tb-test-zero_chunks``
   * - R8
     - A descriptor fetch of queue 0 fails while queue 0 runs a job, and its error
       completion is written first, out of queue order.
     - medium
     - The fetch error stays in the queue's descriptor entry and is completed in
       queue order with its own slot.
     - ``csr-test-fetch_error``, ``tb-test-fetch_error``, ring-order proof
   * - R9
     - RECOVER (4096, 2048): the refill of the tile after next zero-fills rows that
       the write-out is still reading.
     - high
     - The DMA never writes rows in B, and refill and write-out touch disjoint rows.
     - ``tb-test-recover_refill`` (slow reads and writes), ``tb-test-recover_perf``,
       and the disjoint-rows assertions of ``ev_top_rows_check``, bound into ev_top
       (mutant rows 77 and 78)
   * - R10
     - The bank map works only at 16 lanes; at 4, 8 and 32 lanes accesses collide.
     - high
     - The low c = lg(LANES/4) bank bits are column bits and the top three are
       column bits XORed with fold3(row), at every lane count.
     - ``formal-bank-map`` at 4, 8, 16 and 32 lanes, ``test-spad-l4``,
       ``test-spad-l16``
   * - R11
     - The two-layer pass of an 11-layer transform has no conflict-free 4-row by
       8-column shape and runs at half rate.
     - medium
     - The two-layer pass reads eight rows (its two bits and the row bit below) and
       sits at the top of the transform.
     - ``formal-bank-map``, ``test-xform``
   * - R12
     - Three completions are pending coalescing when an idle quiesce is accepted, the
       clock stops and the interrupt never comes.
     - medium
     - Pending coalesced interrupts are raised before the accept.
     - ``csr-test-coalescing`` (the flush input), ``tb-test-power_flush``
   * - R13
     - The reads-per-butterfly budget mixed memories.
     - medium
     - The figure is every scratchpad read over every butterfly of the workload, and
       parity-buffer reads are reported beside it.
     - ``tb-test-encode_perf``
   * - R14
     - REPAIR rebuilds the locator in the idle half, which holds the prefetched next
       tile, so that tile is decoded from locator data and fails.
     - high
     - The root search and locator rebuild run in ev_loc's own store, so neither
       half is touched, and the failed tile is reloaded afterwards. (The first fix put
       them in the failed tile's half. The separate store was chosen when ev_loc was
       built, so that the locator can also run while both halves are busy.)
     - ``tb-test-repair_prefetch`` (next tile prefetched, slow write responses)
   * - R15
     - A register write is accepted by a stopped clock during quiesce, because the
       ready outputs were left high, and the access hangs.
     - high
     - Before accepting, every AXI4-Lite ready is driven low and the request is denied
       if an access is pending. They stay low until the block runs again.
     - ``csr-test-hold``, ``pwr-unit``, ``tb-test-power_wake``,
       ``tb-test-power_deny``
   * - R16
     - VERIFY locates only the first failing column of a tile, so a shard that is bad
       in another column is reported good.
     - medium
     - Every failing column is tested against the suspects so far with the Omega
       check, and every column they do not explain is solved.
     - ``repair-proof-verify`` (model), ``tb-test-verify_bound`` (bad shards over
       several columns, within and beyond the bound), ``tb-test-verify_random`` (one to
       three columns per shard, every column of a tile, several tiles)
   * - R17
     - A stopped DELTA is resubmitted, the difference cancels in tiles already
       written, and the stripe is silently not a codeword.
     - medium
     - The completion flag DATA_WRITTEN tells the host that parity was partly
       updated, and such a stripe must be rebuilt with ENCODE.
     - ``tb-test-delta_stopped`` (DATA_WRITTEN set after a partial parity update,
       clear when nothing was written)
   * - R18
     - An abort leaves the prefetched descriptor valid, so after software rewrites
       the ring slot the old descriptor runs.
     - high
     - An abort invalidates the prefetched entry and discards a fetch in flight. The
       queue fetches again from its head when re-enabled.
     - ``csr-test-abort``, ``tb-test-abort_prefetched``, ring-order proof
