Eaves-RS design specification
=============================

Eaves-RS is a systematic Reed-Solomon erasure and error-correction engine over
GF(2^16) for a storage DPU. It encodes, updates, checks and repairs stripes of up to
4,096 shards whose parity count n - k is a power of two with k/n of at least 0.5.
The arithmetic is the additive FFT of the reference paper (FFT Algorithm for Binary
Extension Finite Fields and its Application to Reed-Solomon Codes), so encoding costs
O(n lg(n - k)) butterflies per column, and one array of 16 butterfly lanes does all
the transform work of every job.

We work column by column. Column p of a stripe is symbol p of every shard, every
column is an independent codeword, and all columns share the same positions. Erasure
sets, locators and correction factors are therefore computed once per stripe, while
the data passes through the array one tile of columns at a time. One job runs in the
datapath at a time. The DMA fills one scratchpad half while the array transforms
the other, and the next descriptor is prefetched while the current job runs.

Chapters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - Code and algorithms (``algorithm.rst``)
     - The field, positions and shortening, the novel basis, transforms, and the
       ENCODE, DELTA, VERIFY and RECOVER formulas with their derivations.
   * - Key equation and REPAIR (``repair.rst``)
     - The Euclidean solver in the novel basis, the REPAIR steps and solve rules,
       and VERIFY location.
   * - Host interface (``interface.rst``)
     - Ports, registers, rings, descriptors, completions, errors, abort, quiesce and
       reset. This is what the testbench verifies against.
   * - Units (``units/ev_*.rst``)
     - One section per unit: operation, pipeline, storage, ports and assertions.
   * - Verification plan (``verification_plan.rst``)
     - Tests, cover points and measured targets.
   * - Design review (``design_review.rst``)
     - Faults found in the plan and the test that covers each.
   * - Known issues (``known_issues.rst``)
     - Failing tests, missed targets and features not yet built.

Block diagram
-------------

::

                 AXI4-Lite                                   Q-channel
                     |                                           |
                +---------+   jobs    +---------+          +---------+
     irq_o <----| ev_csr  |---------->| ev_seq  |          | ev_pwr  |
                +---------+<----------+---------+          +---------+
                  |     ^   job ends    |  |  |   clock enables to every unit
      descriptor  |     | completion    |  |  +-----------------------+
      fetch       v     |               |  | passes                   |
                +---------+ loads  +----------+   +---------+    +---------+
                | ev_rdma |<-------|          |-->| ev_xform|<-->| ev_twid |
                +---------+        |          |   +---------+    +---------+
                  |  beats         |          |     |     ^
                  v                |          |     v     |
                +-------------------------+   |   parity buffer (ev_seq)
                |  ev_spad: half A, half B |<--+
                +-------------------------+
                  |  write-out                      ev_loc, ev_kes, ev_fix
                  v                                 (decode, on ev_xform)
                +---------+
                | ev_wdma |----> AXI4 manager (512-bit, shared with ev_rdma)
                +---------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Job
     - Storage
   * - ev_csr
     - AXI4-Lite registers, eight descriptor rings with doorbells, weighted
       round-robin, one prefetched descriptor per ring, completion ring, interrupt
       coalescing, abort
     - register file, eight descriptor entries
   * - ev_rdma
     - AXI4 reads with 64 in flight: descriptors, pointer lists, shard data with
       realignment, 4 KiB splits, zero fill, all-zero detection, discard of a
       stopped job's beats
     - pointer table (2^lg_n_max x 64 bits), ID context table
   * - ev_wdma
     - AXI4 writes with 32 in flight: parity and corrected rows, status arrays,
       completion records, WSTRB realignment, SLVERR propagation, drain on abort
     - staging, outstanding table
   * - ev_spad
     - two halves of 2 x LANES one-port banks with the XOR-skewed bank map and a
       per-half mux between the array and the DMA
     - 2 x 128 Ki symbols
   * - ev_twid
     - butterfly factors of each group as XORs of stored basis images
     - m(m-1)/2 images, a constant table
   * - ev_xform
     - LANES butterfly lanes, forward, inverse, XOR and scale modes, up to three
       layers per scratchpad pass
     - operand and group registers
   * - ev_seq
     - job decode and validation, tile and chunk planning, pass programs, the
       parity buffer and its accumulate path
     - parity buffer, 64 Ki symbols
   * - ev_loc
     - erasure locator, its derivative and its values at every position, Forney
       factors, root search, the DELTA vector g_j
     - working store of 64 Ki symbols, Forney and scale tables
   * - ev_kes
     - Euclidean key-equation solver in the novel basis for n - k up to 256
     - polynomial store of 4,096 symbols
   * - ev_fix
     - the per-column Omega check, Forney values written in place, tile pass or fail,
       on ev_xform's scratchpad request path
     - pipeline registers
   * - ev_pwr
     - clock enables, idle detection, Q-channel quiesce, wake on doorbell
     - none

ev_csr and ev_pwr form the always-on part. Every other unit sits behind its own
clock enable. The shared definitions (configuration struct, descriptor and
completion layouts, unit-to-unit structs and the bank map) are in one package,
``ev_pkg``, and the structs whose widths follow the configuration are declared by
one macro, ``EV_TYPEDEF_ALL``, that the top level expands and passes to the units as
type parameters.

Configuration
-------------

One struct, ``ev_pkg::ev_cfg_t``, sets every size. Two builds are shipped.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Field
     - Default build
     - Layout build
     - Rule
   * - ``sym_width`` (m)
     - 16
     - 16
     - 8 or 16
   * - ``field_poly``
     - 0x1002D
     - 0x1002D
     - 0x11D at m = 8, 0x1002D at m = 16
   * - ``lanes``
     - 16
     - 4
     - 4, 8, 16 or 32
   * - ``lg_n_max``
     - 12
     - 8
     - 2 to m - 1, and at least 5 for ev_kes
   * - ``half_symbols``
     - 131,072
     - 4,096
     - at least 2 x lanes x 2^lg_n_max
   * - ``pbuf_symbols``
     - 65,536
     - 2,048
     - ``half_symbols`` / 2 to ``half_symbols``, and at least lanes x 2^lg_n_max
   * - ``kes_max_t``
     - 256
     - 256
     - a power of two, at most 256
   * - AXI data, address, ID
     - 512, 64, 6
     - 512, 64, 6
     - fixed
   * - reads, writes in flight
     - 64, 32
     - 64, 32
     - 2 to 2^ID width (64), one AXI ID each
   * - ``num_queues``
     - 8
     - 8
     - 8

The rule on ``half_symbols`` keeps every tile at least one bank row wide. Below it
two rows of a narrow tile would share a bank word, which is why the 32-lane
regression builds use 256 Ki-symbol halves.

A decode tile keeps S in the parity buffer, up to N / 2 rows at the tile's width of
min(half_symbols / N, 32,768) columns, so the buffer holds at least half of a half.
The last bound on ``pbuf_symbols`` keeps an ENCODE chunk of N / 2 rows at least one
bank row wide. ``kes_max_t`` is the largest n - k that REPAIR solves and sizes
ev_kes's store.

``ev_pkg::cfg_legal`` checks every rule of the table except the polynomial, the lower
bound of 5 on ``lg_n_max`` and the AXI address and ID widths. ev_twid stops elaboration when it has no basis-image table for the polynomial,
and ev_kes when ``lg_n_max`` is below 5, because its store needs the rows of a
32-point transform. The AXI address and ID widths are constants of ``ev_pkg``, whatever
the struct holds.

Storage and the bank map
------------------------

A scratchpad half holds one decode tile of N rows by P = min(half_symbols / N, 32,768)
columns (32 columns for N = 4,096 and 128 for N = 1,024). RECOVER, REPAIR and VERIFY
use such tiles. ENCODE never holds the stripe. It streams chunks of T rows by
P_e = min(pbuf_symbols / T, 32,768) columns, so the parity buffer always holds a
chunk's worth of accumulated coefficients.

An array access reads or writes 2 x LANES symbols in eight slots, each slot being
LANES/4 adjacent columns of one row. With c = lg(LANES/4), the bank of (row, column)
has column bits c-1:0 as its low bits and column bits c+2:c XORed with fold3(row) as
its top three bits, where bit q of fold3(row) is the XOR of the row bits whose index
is q modulo 3. Any three consecutive row bits have distinct residues, so the eight
rows of a three-layer group fall into eight distinct values of fold3, and the
columns of a slot into distinct low bits. A DMA beat of 32 adjacent columns of one
row covers every bank once at 16 lanes, and takes several cycles at fewer lanes.
The word inside a bank is the linear symbol index without its low lg(2 x LANES)
bits. Every shape that ev_seq issues is proven conflict-free (see the ev_spad
section).

Data flow
---------

ENCODE streams each data chunk into the half that the DMA owns while the array
transforms the previous chunk in the other half. The chunk's inverse transform runs
in place, and its last pass adds the result into the parity buffer, except for the
first chunk of a tile that actually enters the array, which overwrites it. A per-tile
flag decides this, not the chunk index, so a tile whose leading chunks were all zero
and skipped still starts from a clean buffer. A tile whose chunks were all skipped
gets zero parity with no transform. After the last chunk a forward transform at
offset 0 runs in the parity buffer, and its last pass feeds ev_wdma. For example,
(1024, 960) with 4 KiB shards has n - k = 64, so a tile is 64 rows by 1,024 columns
and each tile takes 15 data chunks of two three-layer inverse passes each, then two
forward passes.

RECOVER and REPAIR load whole decode tiles of N rows by P columns.
ev_loc builds the erasure locator of the bad-shard set B once per stripe, in its own
store, while the DMA loads the first tile. Each tile then goes through these steps on
ev_xform:

1. The inverse transform of every chunk that holds a live row (neither in B nor
   padding) at its coset offset, in place, with the rows in B read as zero in the first
   pass. The last pass of each chunk writes or adds its result into the parity buffer,
   which ends up holding the syndrome S of every column of the tile.
2. The forward transform of S at beta* in the parity buffer, a scale pass by the
   locator's values on the beta* coset (ev_loc's coset table on ev_xform's scale port),
   and the inverse transform at beta*, which gives Omega. ev_fix watches the writes of
   that last pass and fails every column with a nonzero coefficient from f to T - 1.
3. If every column passes, the forward transform of Omega at each chunk that holds a row
   in B, read from the parity buffer into that chunk's rows of the tile. ev_fix multiplies
   each write of a row in B by its Forney factor on the way to the scratchpad.
4. The halves swap, and ev_wdma writes the rows in B of the tile while ev_rdma refills
   the same half with the live rows of the tile after next.

These rules hold for the decode jobs:

* Rows in B are never loaded. The first inverse pass of every chunk forces them to zero
  at its read mux from the bad-row bitmap, so a tile prefetched before B grew is still
  decoded correctly.
* The refill of a half and the write-out of its corrected rows touch disjoint rows,
  because loads skip rows in B and the write-out reads only rows in B. ev_spad cannot
  see B, so the check sits in ``ev_top_rows_check``, which the top-level testbench binds
  into ev_top at every configuration. In a RECOVER or REPAIR job it asserts that every
  scratchpad write of ev_rdma lands in a row outside B and every scratchpad read of
  ev_wdma is of a row in B, with B as the bitmap holds it in that cycle, that no
  write-out reads a row that the refill has written since its half left the array, and
  that every write-out from the scratchpad has ``only_bad`` set. The refill check lets
  through a row that ev_loc marked while the half was away from the array. A REPAIR
  solve waits for the write-out but not for the refill, so a beat that ev_rdma walked
  before its row was marked can still land, and the reload after the solve replaces
  the half's contents.
* When a REPAIR solve grows B, the root search and the locator rebuild run in ev_loc's
  own store, so neither scratchpad half is touched. The other half may hold the
  prefetched next tile or corrected rows not yet written out, and the failed tile is
  reloaded afterwards. The plan put this work in the failed tile's half; the separate
  store (64 Ki symbols at the default build) costs area but lets the locator run while
  both halves are busy with the DMA.
* After every solve the tile is decoded again before the next failing column is
  solved, because a second column that shares a bad shard would otherwise locate
  nothing new and fail the stripe inside the bound.
* A tile is written only after every column in it passes the Omega check, so every
  written column is a codeword, and because B only grows, tiles written earlier stay
  correct.

DELTA computes g_j, the parity of a unit symbol at the changed position, once per job
with one single-column transform pair in ev_loc's store, and keeps it in ev_loc's scale
table. Each tile then holds the old parity rows and, in parity-buffer row 0, the
difference of the new and old data. One scale pass with accumulation adds g_j[p] times
the difference into parity row p of every column, and the write stream takes the
result to ev_wdma.

Budgets
-------

The figures in this table are the plan's estimates. Measured figures, with the make
target that measured each one, are in the README.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Target
     - How it is met
   * - ENCODE (1024, 960), 4 KiB shards, memory latency 300 to 400 cycles: at
       least 4.0 data symbols per cycle (ideal 5.0)
     - 15 IFFTs and one FFT of 64 points per column, 3,072 butterflies, 192
       cycles per column at 16 butterflies per cycle. A 64 x 1,024 chunk is
       128 KiB, so the DMA needs about 0.17 beats per cycle and about 60 beats in
       flight to cover the latency.
   * - At most 0.7 scratchpad symbol reads per butterfly on that workload
     - Every ev_spad read by any client over every butterfly of the workload. Two
       three-layer passes per data chunk read 64 symbols per column, 1,920 reads
       per 3,072 butterflies, 0.625. Parity-buffer reads are reported beside it.
   * - RECOVER (4096, 2048) with 2,048 erased: within 1.3x of the model's
       butterfly-count bound
     - The bound is the model's count over 16 per cycle. With chunk 0 erased a
       column costs four 2,048-point transforms.
   * - 64 idle cycles to every datapath enable low, idle quiesce accepted within
       256 cycles
     - an activity flag and a six-bit counter per unit, no drain when idle
   * - 360 MHz on ASAP7
     - GF multiply and XOR over two stages, registered SRAM outputs, the bank
       crossbar in its own stage
