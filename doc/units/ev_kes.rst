ev_kes
======

ev_kes solves the key equation of REPAIR and VERIFY. ev_seq streams it r_0 (Omega_B of
the failing column, or the top 256 coefficients of S), and it runs the Euclidean
algorithm in the novel basis on r_(-1) = s_r(x) - s_r(beta*) and r_0 until the first
remainder with 2 deg r_i < T + f. It then reports the degree of the Bezout factor t_i
and whether the solve failed, and streams t_i to ev_loc, which finds its roots. The
algorithm, the division by the Newton form and the stop and fail rules are those of
`Key equation, REPAIR and VERIFY location <../repair.rst>`__. This page describes how
the unit maps them onto ev_xform.

All polynomials live in the unit's own store, an ``ev_bank_array`` that ev_seq puts
behind ev_xform's buffer port for the solver's passes (``pass.buffer = BufSolver``).
Each polynomial is one column of the store, coefficient i in row i, so a pass over the
first columns transforms several polynomials at once. The point-by-point products, the
shifts and the fills run on the unit's own eight multipliers with its own access to
the store, while no pass runs.

Store
-----

The store has 2 max(16, T_max) rows, where T_max is the smaller of ``kes_max_t`` and
2^(lg_n_max - 1). ev_xform addresses it as a tile of 2 x LANES columns, the narrowest
that the bank array takes, because a pass on the buffer port always starts at row 0
and column 0.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Column
     - Name
     - Content
   * - 0
     - mu
     - the reciprocal mu, later the quotient q and q t_i
   * - 1, 2
     - remainders
     - r_(i-1) and r_i, which swap columns from step to step
   * - 3
     - locator
     - t_i
   * - max(4, LANES/4)
     - tp
     - t_(i-1), in coefficients for the whole step
   * - others
     - spare
     - never written, except that the clear at the start of a solve zeroes those in
       the blocks of the window and tp

Columns 0 to 3 form the window. A pass moves whole column blocks of LANES/4 columns,
so the window is one block at 16 and 32 lanes, and t_(i-1) sits in the first block
after it, where no pass reaches. The transforms of the Newton steps and of the
quotient only need mu, so they cover column 0 alone, which at 4 and 8 lanes is a
smaller block than the window. Spare columns that share a block with the window are
transformed with it and hold zeros.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Build
     - Rows
     - Blocks kept
     - Symbols
   * - m = 16, 16 lanes (default)
     - 512
     - 2 of 8
     - 4,096
   * - m = 16, 4 lanes
     - 512
     - 8 of 8
     - 4,096
   * - m = 16, 8 lanes
     - 512
     - 4 of 8
     - 4,096
   * - m = 16, 32 lanes
     - 512
     - 2 of 8
     - 8,192
   * - m = 8 (lg_n_max = 7), 16 lanes
     - 128
     - 2 of 8
     - 1,024

Only the blocks of the window and tp are ever addressed, so the store keeps only those
(their count rounded up to a power of two). A small map in front of the bank array
packs each slot of a request: the slot keeps its bank (block XOR fold3 of the row),
and its word becomes its eight-row group and its block. Within a group of eight
aligned rows fold3 takes every value once, so every kept block has exactly one symbol
per bank and group, and the map needs no search. It adds two fold3 XORs to the
request path, and the read latency stays the bank array's three cycles.

Euclid step
-----------

At the start of a step the window holds r_(i-1) (a), r_i (b) and t_i, all as
coefficients and zero above their degree, and a free column for mu. With d = deg b,
q = deg a - d and h = max(16, smallest power of two >= deg a), every transform has
2h points (32 to 512). The lower bound of 16 keeps every transform at five layers
or more, so the pass split needs no shape that covers eight column blocks. Any
h >= deg a gives the same quotient.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Step
     - Action
     - Work
   * - 1
     - leading term
     - lambda = kappa_h / (b_d kappa_d kappa_(h-d)), then a fill of the mu column
       with lambda at row h - d
   * - 2
     - forward transform of the window
     - a, b, t_i and mu to values at 2h points
   * - 3
     - Newton step, ceil(lg(q + 1)) times
     - sweep mu <- mu^2 b, inverse transform of mu, shift of the upper half of mu
       down (and zeros above), forward transform of mu
   * - 4
     - quotient
     - sweep mu <- a mu, inverse transform of mu, shift (mu is now q), forward
       transform of mu
   * - 5
     - updates in values
     - sweeps a <- a + q b and mu <- q t_i
   * - 6
     - inverse transform of the window
     - a is r_(i+1), b is r_i again, t_i is t_i again and mu is q t_i. The degree
       and leading coefficient of r_(i+1) are taken from the last pass's writes.
   * - 7
     - locator
     - sweeps mu <- t_(i-1) + mu (now t_(i+1), degree taken as written),
       tp <- t_i and column 3 <- mu, over the rows up to deg t_(i+1) only
   * - 8
     - rotate
     - a and b swap columns

Where a block holds mu and other window columns (at 8 lanes and more), the
transforms of mu carry them through an inverse and a forward transform, which
returns them exactly, so they stay valid in values until step 5. A step with one
Newton step therefore takes six transforms (two or three passes each), two of the
window and four of mu, against ten single transforms in the model's count, and ten
own sweeps. Every action waits for the previous one, because each uses the previous
result.

The first step is preceded by a clear of the window and tp blocks over the rows of
the first step, the fill of r_(-1) = gamma X_0 + s_r(v_r) X_T into column 1 and of
t_0 = 1 into column 3, and the load of r_0 into column 2. gamma = s_r(v_lgN) and
s_r(v_r) come from a table of s_r on the basis, and kappa_i from a 512-entry table,
both computed at elaboration by the functions of ``ev_kes_pkg``.

The solve stops before a step when r_i is zero or 2 deg r_i < T + f, and fails when
deg r_i >= f + deg t_i. The remainder's degree drops in every step, so a solve takes
at most T steps and always ends.

Own sweeps
----------

A sweep works on eight rows per access (one slot per row), through eight pipelined
multipliers and squarers. A sweep with reads runs on a frame of one read per column
block that holds an operand, then one write, so the one-port banks never see a read
and a write in one cycle. At 16 and 32 lanes the window is one block, so every window
sweep reads its operands with one access and runs at two cycles per group. The sum
into t_(i+1) reads the tp block as well (three cycles), and the shift writes zeros
into the upper half in a cycle of its own (three cycles). Each read is tagged through
the read latency, the operands of a group go through the stages square, product and
sum, and the result waits in a two-entry queue for the write cycle of a later frame.
A fill writes one group per cycle. Writes are masked to the column with the bank
array's symbol enables.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Sweep
     - Result
     - Used for
   * - fill
     - two given rows set, the rest zero (or a whole block zero)
     - clear, r_(-1), t_0, mu's leading term
   * - Newton
     - x^2 y
     - mu^2 b
   * - product
     - x y
     - a mu, q t_i
   * - product and sum
     - z + x y
     - a + q b
   * - sum, copy
     - z + x, x
     - t_(i+1), t_i into tp, t_(i+1) into column 3
   * - shift
     - w[i] = x[i + h], then w[i + h] = 0
     - floor(. / X_h)

Degrees are never searched for. The load of r_0 and the sum that forms t_(i+1) keep
the highest nonzero row they write, and ev_kes_track keeps the highest nonzero row
of the new remainder's column among the writes of the last inverse pass, through a
four-stage maximum over each access.

Transforms
----------

ev_kes_pass issues a transform as passes of ev_xform at offset 0, source and
destination ``XfSrcPbuf``/``XfDstPbuf`` (in place), ``lg_cols`` = lg(2 x LANES),
``col_count`` = 4 for the window or 1 for mu, and ``buffer`` = ``BufSolver``, each
waited for before the next:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Points
     - Inverse passes (first layer, layers), the forward ones in reverse order
   * - 32
     - (0, 3), (3, 2)
   * - 64
     - (0, 3), (3, 3)
   * - 128
     - (0, 3), (3, 2), (5, 2)
   * - 256
     - (0, 3), (3, 3), (6, 2)
   * - 512
     - (0, 3), (3, 3), (6, 3)

Inverse and leading term
------------------------

ev_kes_inv forms x^(2^m - 2) as the product of x^(2^j) for j = 1 to m - 1, one
multiplier per stage with the squaring beside it, so it has m - 1 stages. ev_kes_lambda
reads kappa_d, kappa_(h-d) and kappa_h, multiplies b_d kappa_d kappa_(h-d) in two
stages, inverts it and multiplies by kappa_h, 20 cycles at m = 16.

Output
------

``done_valid_o`` pulses once with ``fail`` and the degree of t_i. After a solve that
did not fail, ev_kes streams t_i on the ``loc_coef`` port, coefficient 0 first and
``loc_coef_last_o`` on the coefficient at the degree, so ev_seq can start ev_loc's
LocRoots with the degree before the stream. ``busy_o`` is high from the accepted
command to ``done_valid_o``, and after a solve that did not fail until the last
coefficient has been taken. A new command is only accepted when the unit is idle, so
ev_seq must take the stream after every successful solve.

Measured cycles
---------------

Cycles from the accepted command to ``done_valid_o``, for a REPAIR solve on
(1024, 768) with no erasures and the coefficients offered every cycle, measured by
``make kes-unit`` (test ``perf``, 16 lanes, m = 16, pass port granted every cycle).
The model's count is the solver's butterflies over 16 from the reference model's
solver on the same input, without the 1,024-point root search that the Cost table of
`Key equation, REPAIR and VERIFY location <../repair.rst>`__ includes (320 cycles).

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 22 24

   * - Errors
     - Steps
     - Cycles
     - Model count
     - Ratio
   * - 1
     - 1
     - 5,103
     - 1,440
     - 3.5
   * - 16
     - 16
     - 74,803
     - 23,040
     - 3.2
   * - 128
     - 128
     - 601,469
     - 184,320
     - 3.3

A 512-point step takes about 4,700 cycles. The six transforms take 3,726 of
them (ev_xform busy, measured by the same test), because each one costs what four
single transforms cost (a pass moves a block of four columns at 16 lanes, used or
not), and the pass set-up adds about 15 cycles to each of the 18 passes. The own
sweeps and the leading term take about 970 cycles. The solve also pays about 400
cycles once for the clear and the load of r_0.

At 4 lanes (``make kes-unit-m16_l4``, test ``perf``) a column block is one column, so
the transforms of mu cover mu alone. The same three solves take 9,080, 135,465 and
1,085,379 cycles, against 5,760, 92,160 and 737,280 for the model's butterflies at four
per cycle, 1.5 to 1.6 times.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - Solve command (``kes_cmd_t``: lg_t from 1 to 8, lg_n, erasures f <= T).
   * - ``coef_valid_i``, ``coef_ready_o``, ``coef_i``, ``coef_last_i``
     - in, out, in, in
     - r_0, coefficient 0 first, at most T coefficients, last marked.
   * - ``done_valid_o``, ``done_o``
     - out
     - One-cycle pulse with ``kes_done_t`` (fail, degree of t_i).
   * - ``pass_valid_o``, ``pass_ready_i``, ``pass_o``
     - out, in, out
     - Pass request into ev_seq, ev_xform's handshake.
   * - ``pass_done_valid_i``, ``pass_done_i``
     - in
     - Completion of the solver's pass.
   * - ``buf_req_valid_i``, ``buf_req_i``, ``buf_rsp_o``
     - in, in, out
     - ev_xform's buffer-port requests while the selection is ``BufSolver``, read
       data ``SpadReadLatency`` cycles later.
   * - ``loc_coef_valid_o``, ``loc_coef_ready_i``, ``loc_coef_o``, ``loc_coef_last_o``
     - out, in, out, out
     - t_i toward ev_loc, coefficient 0 first, last at its degree.
   * - ``busy_o``
     - out
     - A solve or its output stream is in progress.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``ev_kes``
     - Unit top: store, its request mux and address packing, submodules.
   * - ``ev_kes_ctrl``
     - Step sequence, window roles, degrees, stop and fail rules, constant tables.
   * - ``ev_kes_sweep``
     - Own sweeps with eight multipliers and the written-degree register.
   * - ``ev_kes_pass``
     - Pass sequence of a transform.
   * - ``ev_kes_track``
     - Degree and leading coefficient of a column from ev_xform's writes.
   * - ``ev_kes_io``
     - Load of r_0 and stream of t_i.
   * - ``ev_kes_lambda``, ``ev_kes_inv``
     - Leading term of the reciprocal and the pipelined inverter.
   * - ``ev_kes_pkg``
     - Sweep encodings and the elaboration-time field functions (products, inverse,
       s_r on the basis, kappa).

Assertions
----------

Every module ends with its concurrent assertions, checked in simulation with
``--assert``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Property
   * - ``ev_kes``
     - At most one client on the store per cycle, every access inside the kept
       blocks, buffer-port accesses and pass requests only during a solve and never
       during an own sweep, buffer-port accesses with the store's tile width.
   * - ``ev_kes_ctrl``
     - A command is legal (lg_t 1 to 8, f <= T, lg_t < lg_n < m, 2T rows in the
       store) and holds until ready. Every step lowers the remainder's degree, and
       t_(i+1) has the degree that Euclid predicts (deg r_(i-1) - deg r_i + deg t_i).
       The leading term is nonzero and below h, the divisor's degree is below the
       dividend's, and ``done_valid_o`` lasts one cycle.
   * - ``ev_kes_sweep``
     - No start while busy and no empty sweep, a shift moves exactly the upper half,
       done comes with the sweep idle, and the operation is known.
   * - ``ev_kes_pass``
     - A transform starts idle with 32 to 512 points, the pass request holds until
       ready, and a pass done only comes for a pass of the solver.
   * - ``ev_kes_track``
     - No clear while observed writes are in flight, no unknown row on an observed
       write.
   * - ``ev_kes_io``
     - Both coefficient streams hold valid and data until ready, no more than T
       coefficients come in, and a load write never meets a stream read.
   * - ``ev_kes_lambda``, ``ev_kes_inv``
     - One value in flight, a nonzero divisor's leading coefficient and d < h, a
       known operand.

Verification
------------

The testbench in ``dv/unit/kes`` connects ev_kes to the design's ev_xform and
ev_twid through a small forwarder in ev_seq's role, which grants the pass port on
random cycles and steers the buffer port by the buffer of the pass in flight. Any
buffer-port access outside a solver pass, and any scratchpad, write-stream or scale
access, is an error. Inputs come from the reference model: a random codeword of an
(n, k) code gets f random erasures and e errors outside them, and Omega_B is the
model's ``ev_code::omega`` of that column. The coefficients arrive with random
gaps, and the locator stream is taken under random backpressure.

Every solve is compared with the model's ``ev_kes::solve_key_equation`` on the same
input: the same fail flag and, when it does not fail, the same degree and exactly the
same coefficients of t_i. Within the bound 2e + f <= T the solve must succeed with
degree e, and the model's transform of t_i at all N positions must be zero exactly
at the error positions. Beyond the bound the solve must end with a fail or an answer,
and the model decides which.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Contents
   * - ``smoke``
     - Three solves of (32, 24): one error, three errors with two erasures, no error.
   * - ``sizes``
     - Default build: T = 2, 8, 64 and 256 ((8, 6), (32, 24), (256, 192) and
       (1024, 768)), with e = 0, e = (T - f)/2 and random e within the bound, every
       fourth case without erasures, and one to four cases one to three errors
       beyond it per code. The T = 256 cases have at least 192 erasures, because
       ``perf`` covers 128 errors. Other builds: T = 2, 16 and 64 at m = 16, and
       T = 8, 16 and 64 at m = 8.
   * - ``verify``
     - VERIFY inputs with no erasures: the syndrome S of (64, 48) with 8 errors and
       of (64, 32) with 11 errors, and at m = 16 the top 256 coefficients of S of
       (1024, 512) with 24 errors, solved with lg_t = 8. The locator's roots must be
       exactly the errors.
   * - ``reset``
     - Reset in mid-solve (T = 64, 32 errors): busy, every valid and both readys
       low during reset, idle and ready after it, then two solves from a clean start.
   * - ``perf``
     - T = 256 with 1, 16 and 128 errors, printed beside the model's count.

``make kes-unit`` builds the default configuration and runs all five tests. With
``JOBS=2`` on a machine shared with other builds it took 2.6 to 3.5 minutes, of which
the compile was two to three minutes and the tests 40 to 50 s.
``make kes-sweep`` runs ``kes-unit-<build>`` for m = 16 at 4, 8, 16 and 32 lanes
and m = 8 at 4 and 16 lanes (T = 16 at m = 8 and at 4 lanes among them), with
``smoke``, ``sizes`` and ``verify`` on the builds other than the default, and ``perf``
at 4 lanes as well.
``make lint-kes`` lints the unit with Verilator and slang at six builds, and
``make elab-kes`` runs the Yosys structural check on the default build.
