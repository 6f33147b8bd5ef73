ev_loc
======

ev_loc does the stripe-level arithmetic of the decode jobs. For RECOVER and REPAIR it
builds the erasure locator Lambda_B of the bad set B and turns it into two tables: the
values of Lambda_B on the coset beta* + V_r, which ev_xform's scale port multiplies
into every column, and the Forney factor F_e of every row e in B, which ev_fix applies
to the rebuilt rows. For REPAIR it also checks the roots of an error locator solved by
ev_kes and marks the new bad shards, and for DELTA it computes the parity g_j of a unit
symbol. The formulas are those of the `Code and algorithms <../algorithm.rst>`__
chapter (sections RECOVER, Erasure locator and DELTA) and of the `Key equation, REPAIR
and VERIFY location <../repair.rst>`__ chapter (section The solver).

ev_loc has no butterflies of its own. Every transform runs on ev_xform, with passes
that ev_loc hands to ev_seq's pass port and that work on ev_loc's own store through
ev_xform's buffer port (``pass.buffer`` = ``BufLocator``). Between passes ev_loc reads
and writes its store itself for the steps that are not transforms: forming the bottom
of the product tree, the point-by-point products, the derivative and the coset fold,
and the table fills. A command (``loc_cmd_t``) runs to its done pulse one step at a
time, and ev_loc issues passes only inside a command.

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Command
     - Work
     - Result
   * - ``LocBuild``
     - Lambda_B of B (``bad_rows_i``, ``bad_count_i``) by a product tree, its coset
       values on beta* + V_r and the Forney factors of B. With f = 0 the coset values
       are 1 and there is no Forney factor.
     - Scale table rows 0 to T - 1, Forney table rows of B.
   * - ``LocRoots``
     - Takes t_i from ev_kes, evaluates it at every position with FFT_N at 0 and
       applies the four failure rules of the solver. An accepted solve marks every
       new root on the mark port.
     - ``fail``, ``roots``, ``new_roots``.
   * - ``LocDelta``
     - g_j = FFT_T(IFFT_T(unit vector at j - cT, omega_cT), 0), with j =
       ``delta_row`` the code position and c = j >> r.
     - Scale table rows 0 to T - 1.

The caller issues ``LocBuild`` again after a ``LocRoots`` that marked rows, so that
the tables follow the grown B.

Store and tiles
---------------

The store is four ev_bank_arrays of M x max(LANES/4, 4) symbols each, M = 2^lg_n_max,
so that a step can read one tile and write two others in the same cycle (for example
the products of a tree level go to the next level's work tile and its saved copy
together). A pass reaches exactly one array, the one holding the tile it transforms.

A tile holds polynomials as columns, one node of the product tree per column, so one
pass transforms every node of a level at once. There are two layouts:

* A wide tile is addressed by the bank map of ``ev_bank_array`` with the tile width
  of the pass (at least 2 x LANES columns). Levels with more nodes than one column
  block holds (LANES/4) use it.
* A narrow tile is a single column block, with rows packed eight to a row of the bank
  array: row i, column e of the block sits at bank-array row i / 8, column
  (i mod 8) LANES/4 + e. This keeps the bank key of every slot (it is fold3(i)), so
  every access shape of ev_xform stays conflict-free. A pass on a narrow tile names a
  tile width of 2 x LANES, and the slots outside column block 0 are neither written
  nor read (they read as zero). The root, the coset and derivative tiles, and the tiles
  of LocRoots and LocDelta are narrow, which is what lets an N-point transform fit in
  M x LANES/4 symbols instead of M x 2 x LANES.

ev_loc's own accesses always cover eight rows (8a to 8a + 7) of one column block, in
either layout, so slot s is row 8a + s. This one shape serves every step.

Tables
------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Table
     - Rows
     - Contents
   * - scale
     - 2^(lg_n_max - 1)
     - Lambda_B(beta* + omega_i) after LocBuild, g_j[i] after LocDelta, for i < T.
       Read on the scale port. A row is taken modulo the table size.
   * - Forney
     - 2^lg_n_max
     - After LocBuild, F_e for a row e in B and one for every other row below N.
       Read on the Forney port. ev_fix multiplies every slot of a Forney write by
       its factor, so the ones leave the rows outside B unchanged.

Each table is eight ``ev_ram_1p`` banks selected by row bits 2:0. A read presents the
rows of the eight slots of an access. Every bank takes the address of the slots that
fall in it, the RAM output is steered back to the slots, and the factors leave a
register exactly two cycles (``ScaleLatency``) after the request, so ev_fix can use
them without a further stage. Rows of one read that share bits 2:0 must be the same
row, so a bank's address is the OR of the addresses of its matching slots. That is an
AND-OR of depth four instead of a chain of eight selects, on the path from ev_xform's
request register through ev_fix to the RAM address. The pass shapes that read the
tables (the scale pass at layer 0 and the last pass of a forward transform, which runs
layer 0) only repeat rows. Tables are written only between passes and read only
during them.

LocBuild
--------

With f = ``|B|``, L = ceil(lg f) and F = min(L, 2), the product tree has 2^L leaves, the
rows of B in row order and then the constant 1.

1. Formation. The bitmap is scanned a byte at a time and one leaf is taken per cycle.
   Eight multipliers, one per point omega_0 to omega_7, multiply the values of x +
   omega_e into the node of 2^F leaves, so a node is finished every 2^F cycles and
   written as one column (rows 0 to 2^(F+1) - 1) of the level-F work tile and of its
   saved copy. Forming level 2 directly saves the level-1 transforms of the chapter's
   count. The scanner fetches the byte after the current one a cycle ahead, from a
   register that holds its index, so the byte select (512 to 1 at lg_n_max = 12) runs
   from a register to a register. The scan also keeps the lowest and the highest row of B.
2. Table fill. From the start of formation, the Forney table is set to one, eight rows
   per cycle for the N rows, while the following steps run. The Forney step waits for
   it, which never costs a cycle in practice, because N/8 cycles are far fewer than
   the transforms in between.
3. Tree levels q = F to L - 2. The work tile is transformed by IFFT at 0 and FFT at
   v_(q+1), both of 2^(q+1) points, which turns each node's values on V_(q+1) into its
   values on v_(q+1) + V_(q+1). The saved copy still holds the values on V_(q+1).
   Parent j is the point-by-point product of nodes 2j and 2j + 1, which share a column
   block, so one read of eight rows and one block gives the products of half a block
   of parents. (At 4 lanes a block is one column, and the two reads of neighbouring
   blocks are multiplied slot by slot.) Parent rows below 2^(q+1) come from the saved
   copy and the others from the work tile. The products are written to the next
   level's work tile and saved copy at once, and the arrays alternate between levels.
4. Root product. The top level needs no transform. The root has degree f <= 2^L, and
   Lambda_B - c s_L(x), with c = 1 when f = 2^L and c = 0 otherwise, has degree below
   2^L. It equals Lambda_B on V_L, where s_L vanishes, so the values on V_L, which the
   two children's saved copies already give, fix its coefficients. The coefficient of
   X_(2^L) is c s_L(v_L), because X_(2^L) = s_L(x) / s_L(v_L). The products of the two
   children are written as root rows 0 to 2^L - 1, and rows 2^L to 2^(L+1) - 1 get
   c s_L(v_L) and zeros. For L <= 2 the formation writes the root directly, with its
   values on V_(L+1).
5. Root. IFFT at 0 of 2^L points (2^(L+1) for L <= 2) gives the coefficients of
   Lambda_B.
6. Derivative and fold. For each group of eight coefficients, ev_loc reads its own
   group and the group 2^t above for every clear bit t of the group index. The terms
   of the derivative inside the group use the constants Dh_0 to Dh_2 and the others
   Dh_(t+3), so the sum is one multiply and one XOR per read and slot. lambda_T
   enters coefficient 0 of the derivative (times Dh_r) and of the folded coset input
   (times s_r-hat(beta*)). The rest of both tiles, as far as their transforms read, is
   then zeroed.
7. FFT_T at beta* on the coset tile. Lambda_B' is only needed at the rows of B. When B
   lies in one chunk c and T >= 8, FFT_T at omega_cT on the derivative tile gives
   Lambda_B'(omega_cT + omega_i) in row i, and the Forney step reads row e at row e
   mod T. Otherwise FFT_N at 0 gives Lambda_B' at every position. Both give the same
   values, because the coefficients above T are zero.
8. The coset values are copied into the scale table, eight rows per cycle.
9. Forney. The walk visits one group of eight rows per cycle, with the next group's
   bitmap byte in a register a cycle ahead, and reads each group with a bit of B set
   once. The reads run up to four groups ahead of the emitter, and their values wait
   in a four-entry FIFO. The emitter sends the rows in B into a pipeline one per
   cycle: the coset term s_r-hat(omega_e) + s_r-hat(v_lgN) (an XOR of basis images
   selected by the row bits), the product with Lambda_B'(omega_e), a six-stage
   inverter (four at m = 8), and the product with Dh_r.

In the layout ``ev_loc_deriv`` and ``ev_loc_forney`` are parts of their own, and a path
from one port of a part to another has no share of the cycle. Both engines therefore
take their sizes, tiles and group mask into registers at their start, and form their
accesses and their done from registers only. The controller holds these inputs for
the whole step, which an assertion in each engine checks.

For example, with (16, 8) and B = {0, 1, ..., 7} (f = 8 = 2^3, so c = 1 and L = 3),
formation builds two nodes of four leaves on V_3, the root product writes their
products as rows 0 to 7, s_3(v_3) as row 8 and zeros in rows 9 to 15, and an IFFT of
eight points gives the coefficients. B lies in chunk 0, so FFT_8 at omega_0 gives the
values of Lambda_B'.

The inverter raises to 2^m - 2 with the Itoh-Tsujii chain on the bits of m - 1: each
stage is a fixed power-of-two map (XORs) and one multiply, and there is no divide.
Dh_j is computed at elaboration from the field polynomial, and the basis images come
from ``ev_twid_table_pkg``, so the unit has no generated table of its own.

For (4096, 2048) with chunk 0 erased (f = T = 2,048, L = 11) at 16 lanes, the passes
are:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Transform
     - Points
     - Count
     - Passes each
   * - tree, levels 2 to 9, IFFT and FFT
     - 8 to 1,024
     - 16
     - 1 to 4, 40 in all
   * - root IFFT
     - 2,048
     - 1
     - 4
   * - coset FFT_T at beta*
     - 2,048
     - 1
     - 4
   * - FFT_T of Lambda_B' at omega_0
     - 2,048
     - 1
     - 4

That is 52 passes. Levels with at most LANES/4 nodes are narrow. With B spread over
both chunks, the last transform is FFT_N at 0 of 4,096 points, also in four passes.

LocRoots
--------

The coefficients of t_i arrive on the coefficient port, index 0 first, and are
written eight at a time into column 0 of a narrow tile, which is zero up to N. One
FFT_N at 0 gives t_i at every position. A first sweep reads the tile eight rows at a
time and counts the zeros, the zeros at padding rows (n to N - 1) and the zeros at
rows outside B. The command fails when the zero count differs from ``degree``, a
zero is a padding row, no zero lies outside B, or ``|B|`` plus the new zeros exceeds
T (``|B|`` is ``bad_count_i`` at the command). Otherwise a second sweep reads the
tile again and marks the new roots in row order, one per handshake. ``roots`` and
``new_roots`` report the counts in either case. LocRoots uses lg T only for the
bound on ``|B|`` plus the new zeros, so it also takes lg T = lg N, which lifts that
bound (LocBuild and LocDelta need lg T < lg N). ev_seq never sends lg T = lg N.
VERIFY sends the job's own lg T, so a LocRoots that would take the suspects past T
fails and marks nothing, as the host interface requires.

LocDelta
--------

The unit vector at row j mod T is written into a narrow tile, transformed by IFFT_T
at omega_cT and FFT_T at 0, and copied into the scale table. For T = 1 there is no
pass and g_j = 1.

Cycles
------

Measured by ``make loc-unit-m16_l16`` (test ``big``, the ``perf`` and ``build`` lines of
its log), from the command handshake to the done pulse, with every pass forwarded at
once:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Cycles
     - Target
   * - (4096, 2048), chunk 0 erased (f = 2,048), 16 lanes
     - 32,184
     - 60,000
   * - (4096, 2048), 1,500 random rows, 16 lanes
     - 35,021
     - not specified

The chunk 0 case spends its cycles as follows (the ``perf: step`` lines):

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Cycles
     - Butterflies / 16
   * - formation (2,048 leaves, 512 nodes)
     - 2,051
     - none
   * - tree transforms, levels 2 to 9 (40 passes)
     - 14,016
     - 13,312
   * - tree products, levels 2 to 9
     - 2,096
     - none
   * - root product
     - 518
     - none
   * - root IFFT, 2,048 points
     - 2,884
     - 704
   * - derivative and fold
     - 2,317
     - 704 (XOR)
   * - coset FFT_T at beta*, 2,048 points
     - 2,884
     - 704
   * - FFT_T of Lambda_B' on chunk 0, 2,048 points
     - 2,884
     - 704
   * - scale table fill, and the wait for the Forney table fill
     - 261
     - none
   * - Forney factors (2,048 rows)
     - 2,272
     - none

The root, coset and derivative transforms each hold one polynomial, in one column of
a LANES/4-column block, so at 16 lanes they take four times their butterfly count.
Their work cannot be spread over the block's columns. A pass has one shift (beta) for
all its columns, while the lower layers of a transform split into columns run at a
different shift in every column, and the three transforms run at different shifts
(0, beta*, omega_cT) with each needing the result of the one before. The locator
instead does less transform work than the chapter's count: the top tree level has no
transforms, the root IFFT has half the points, and Lambda_B' is transformed on one
chunk when B lies in one. With the Forney reads overlapped as well, the two cases
went from 45,916 and 46,107 cycles (same target, before these changes) to 32,184 and
35,021. The random rows keep the 4,096-point transform of Lambda_B', because B
touches both chunks.

The requirement for this case is at most about 60,000 cycles at 16 lanes. The
chapter's butterfly count of the locator is 21,120 cycles at 16 per cycle. The
locator runs while the first tile loads, and the RECOVER target for the stripe is 1.3
x 5,788,288 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - Command (``loc_cmd_t``). Ready only when idle.
   * - ``done_valid_o``, ``done_o``
     - out
     - One-cycle pulse at the end of a command, with ``fail``, ``roots`` and
       ``new_roots`` of LocRoots (zero for the others).
   * - ``bad_rows_i``, ``bad_count_i``
     - in
     - B and ``|B|`` from ev_rdma. The count is sampled with the command. The bitmap must
       not change during LocBuild.
   * - ``pass_valid_o``, ``pass_ready_i``, ``pass_o``
     - out, in, out
     - Passes toward ev_seq, with the handshake of ev_xform's pass port.
   * - ``pass_done_valid_i``, ``pass_done_i``
     - in
     - Completion of the pass in flight.
   * - ``buf_req_valid_i``, ``buf_req_i``, ``buf_rsp_o``
     - in, in, out
     - ev_xform's buffer port during a pass of ev_loc, from ev_seq's request
       register. Read data follows ``SpadReadLatency`` cycles after the request.
   * - ``scale_req_valid_i``, ``scale_req_row_i``, ``scale_factor_o``
     - in, in, out
     - Scale table, eight rows per request, factors two cycles later.
   * - ``forney_req_valid_i``, ``forney_req_row_i``, ``forney_factor_o``
     - in, in, out
     - Forney table for ev_fix, same timing.
   * - ``kes_coef_valid_i``, ``kes_coef_ready_o``, ``kes_coef_i``, ``kes_coef_last_i``
     - in, out, in, in
     - Coefficients of t_i from ev_kes, index 0 first, ``last`` at the degree. Ready
       only during LocRoots.
   * - ``mark_valid_o``, ``mark_ready_i``, ``mark_row_o``
     - out, in, out
     - New roots of an accepted solve, toward ev_rdma.
   * - ``busy_o``
     - out
     - High from the accepted command to its done pulse.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Memory
     - Size
     - Default build (m = 16, 16 lanes, lg_n_max = 12)
   * - store
     - 4 x M x max(LANES/4, 4) symbols, in 4 x 2 x LANES banks
     - 65,536 symbols (1 Mbit)
   * - scale table
     - M/2 symbols in 8 banks
     - 2,048 symbols
   * - Forney table
     - M symbols in 8 banks
     - 4,096 symbols

The largest tiles are the N-point derivative tile (M x LANES/4), the root (2^(L+1) x
LANES/4, of which the IFFT reads half) and, below eight lanes, a wide level whose nodes fill only part of 2 x LANES
columns (at most 4 x 2^(L+1)).

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ev_loc``
     - Engines, the store and the two tables, and the selection of the running
       step's own accesses.
   * - ``ev_loc_ctrl``
     - Command sequencer: steps, tile plan of each level, transform of each step,
       root coefficient c s_L(v_L), the choice between the chunk and the N-point
       transform of Lambda_B'.
   * - ``ev_loc_xf``
     - Pass program of one transform (the split of ev_seq), one pass at a time.
   * - ``ev_loc_store``
     - The four bank arrays, narrow-tile translation of the pass port, own accesses.
   * - ``ev_loc_table``
     - Eight RAM banks with the eight-row read port.
   * - ``ev_loc_form``
     - Bitmap scanner and the eight node multipliers.
   * - ``ev_loc_prod``
     - Products of one tree level, and the root rows from 2^L up.
   * - ``ev_loc_deriv``
     - Derivative, coset fold and zero fill.
   * - ``ev_loc_copy``
     - Scale table fill from a tile, or with ones.
   * - ``ev_loc_forney``
     - Forney factors, with ``ev_loc_inv``, and the fill of the Forney table with
       ones.
   * - ``ev_loc_inv``
     - Pipelined inverter.
   * - ``ev_loc_fill``
     - Unit vector and streamed coefficients into a tile.
   * - ``ev_loc_roots``
     - Root count, checks and marks.
   * - ``ev_loc_pkg``
     - Field constants at elaboration (products, Dh_j, basis images) and the pass
       split.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Property
   * - ``ev_loc``
     - Done lasts one cycle, passes only inside a command, coefficients and marks only
       in LocRoots, ``|B|`` <= T at LocBuild, lg T < lg N <= lg_n_max (lg T = lg N
       allowed for LocRoots), the bitmap stable
       while a command reads it, no table read while a table is written.
   * - ``ev_loc_ctrl``
     - No transform done outside a transform step, no Forney walk while the Forney
       table is filled.
   * - ``ev_loc_xf``
     - The pass holds valid and payload until ready, no start while a transform runs,
       no pass done without a pass.
   * - ``ev_loc_store``
     - No own access while a pass of ev_loc runs, no buffer-port access outside one,
       own accesses of one cycle in distinct arrays, reads only on port 0.
   * - ``ev_loc_table``
     - Rows of one read that share a bank are one row, no read and write in one cycle,
       no unknown row.
   * - ``ev_loc_inv``
     - No unknown input value, and every value leaves the pipeline after its stages.
   * - engines
     - No start while active. ``ev_loc_roots``: the mark holds until taken, no mark
       after a failed check. ``ev_loc_forney``: no zero denominator for a row in B, no
       walk or fill started during the fill, no factor written during it, read tile
       and group mask stable during the walk. ``ev_loc_deriv``: sizes and tiles
       stable during the step.
       ``ev_loc_fill``: no more coefficients than the tile holds.

Verification
------------

The testbench in ``dv/unit/loc`` connects ev_loc to the design's ev_xform and ev_twid
through a small forwarder in ev_seq's place: passes go through when a random gate
allows (70 % of cycles, 100 % in ``big``), and ev_xform's buffer port goes to ev_loc
for a ``BufLocator`` pass. It plays ev_rdma on the mark port (random ready, a mark
adds its row to B) and ev_kes on the coefficient port (random gaps). Expected values
come from the reference model: ``ev_code.set_erasures`` for the coset values and the
Forney factors, the model's transform of a locator built by ``set_erasures`` for the
root rules, and ``ev_code.delta_vector`` for g_j. Every coset value is read back
through the scale port, and the Forney table at every position below N through the
Forney port, eight rows per read: F_e from the model for a row in B and one for any
other row.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Test
     - Contents
   * - ``build``
     - (2, 1), (4, 2), (16, 8) with every f from 0 to 8, (24, 16), (12, 8), (64, 32)
       with f = 0, 1, 2, 9, 17, 31, 32, (128, 64), (100, 68), (1024, 960) with f = 1,
       17, 63, 64, chunk 0 erased on (16, 8), (64, 32) and (1024, 960), and B inside
       one chunk other than 0 on (16, 8) (f = 3 and a full chunk), (64, 32), (100, 68)
       and (1024, 960) (chunk 7, and the full last chunk), as far as lg_n_max allows.
   * - ``big``
     - (4096, 2048) with chunk 0 erased and with 1,500 random rows, with the cycle
       count and the cycles per step.
   * - ``roots``
     - On (16, 8), (24, 16), (48, 32), (128, 64) and (1000, 936): an accepted solve
       with roots in and outside B, a spoiled locator (wrong root count), nothing
       new, B past T, a padding root (where n < N) and a locator of degree 0. The
       verdict, the counts and the marked rows are checked, and the accepted solve is
       followed by a LocBuild of the grown B, as in REPAIR.
   * - ``delta``
     - g_j for the first, the last and a random data position of (2, 1), (4, 2),
       (16, 8), (24, 16), (128, 96) and (1024, 960).
   * - ``random``
     - 40 commands on random codes (n from N/2 + 1 to N, lg N up to 10, any T with
       2T <= n): LocBuild with a random f, LocDelta at a random position and LocRoots
       with random roots, some locators spoiled, under random pass and mark gating.
   * - ``reset``
     - Four resets at random points of a LocBuild of (1024, 960) (or (64, 32)), with
       the outputs idle during reset and a complete LocBuild after each, then a
       LocDelta.

``make loc-unit`` runs the default build (m = 16, 16 lanes, lg_n_max = 12), and
``make loc-unit-<build>`` runs another (``m16_l4``, ``m16_l8``, ``m16_l32``,
``m8_l4``, ``m8_l8``, ``m8_l16``, ``m8_l32``). ``make loc-sweep`` runs them all.
``make loc-lint`` lints the unit with Verilator and slang at six builds, and ``make
loc-elab`` elaborates it with Yosys at the default build and at 4 lanes with lg_n_max
8.

Every build of the sweep passes every test (``big`` runs where lg_n_max is 12). The
(4096, 2048) locator with chunk 0 erased takes, by ``make loc-unit-<build>`` (test
``big``):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Lanes (m = 16)
     - Cycles
     - Passes
   * - 4
     - 78,776
     - 52
   * - 8
     - 47,544
     - 52
   * - 16
     - 32,184
     - 52
   * - 32
     - 25,912
     - 52

The m = 8 builds (lg_n_max 7, or 6 at 32 lanes) run the other tests on the codes
that fit. Building the testbench takes about three and a half
minutes with two compile jobs (about 30 MB of C++, most of it ev_xform and the field
multipliers), and the six tests of the default build run in about 25 s.
