ev_kes
======

ev_kes solves the key equation of REPAIR and VERIFY. ev_seq streams it r_0 (Omega_B of
the failing column, or the top min(T, ``kes_max_t``) coefficients of S), and it runs the Euclidean
algorithm in the novel basis on r_(-1) = s_r(x) - s_r(beta*) and r_0 until the first
remainder with 2 deg r_i < T + f. It then reports the degree of the Bezout factor t_i
and whether the solve failed, and streams t_i to ev_loc, which finds its roots. The
algorithm, the division by the Newton form and the stop and fail rules are those of
`Key equation, REPAIR and VERIFY location <../repair.rst>`__. This page describes how
the unit maps them onto ev_xform, and one shortcut: the quotient of degree 1 that
almost every step has comes straight from the leading coefficients, and a longer one
starts its Newton steps from two correct coefficients. The results are exactly the
model's.

All polynomials live in the unit's own store, an ``ev_bank_array`` that ev_seq puts
behind ev_xform's buffer port for the solver's passes (``pass.buffer = BufSolver``).
Each polynomial is one column of the store, coefficient i in row i, so a pass over the
first columns transforms several polynomials at once. The point-by-point products, the
shifts and the fills run on the unit's own eight multipliers with its own access to
the store, while no pass runs. A solve can be cut short by ``stop_i``.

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
request path. ev_seq registers a buffer-port request before it reaches the unit
(``BufReqLatency``), so the request goes straight into the multiplexer and the map,
and the store answers it with the bank array's three cycles. The own clients come
from registers of their own and have the same latency.

Euclid step
-----------

At the start of a step the window holds r_(i-1) (a), r_i (b) and t_i, all as
coefficients and zero above their degree. With d = deg b, q = deg a - d and
h = max(16, smallest power of two >= deg a), every transform has 2h points (32 to
512). The lower bound of 16 keeps every transform at five layers or more, so the pass
split needs no shape that covers eight column blocks. Any h >= deg a gives the same
quotient.

In almost every step the remainder's degree drops by one, so q = 1. The quotient
q1 X_1 + q0 then follows from the two top coefficients of a and b (see Leading terms
below), and its values at the 2h points are q1 omega_j + q0, because X_1 = x and
omega_j has the bit pattern of j. The own sweeps form them on the fly, so the step
needs no transform of mu at all:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Step
     - Action
     - Work
   * - 1
     - second coefficient
     - read b_(d-1), one access of b's column
   * - 2
     - leading terms
     - q1 and q0 from a_(d+1), a_d, b_d and b_(d-1)
   * - 3
     - forward transform of the window
     - a, b and t_i to values at 2h points
   * - 4
     - updates in values
     - sweeps a <- a + q b and mu <- q t_i, with q = q1 omega_j + q0 formed per row
   * - 5
     - inverse transform of the window
     - a is r_(i+1), b is r_i again, t_i is t_i again and mu is q t_i. The degree
       and leading coefficient of r_(i+1) are taken from the last pass's writes.
   * - 6
     - locator
     - sweeps mu <- t_(i-1) + mu (now t_(i+1), degree taken as written),
       tp <- t_i and column 3 <- mu, over the rows up to deg t_(i+1) only
   * - 7
     - rotate
     - a and b swap columns, and a_(d+1), a_d of the next step are this step's b_d
       and b_(d-1)

A step with q >= 2 (a leading coefficient that cancels, or a first r_0 of low
degree) divides by the Newton form. The leading terms give the top two coefficients
of mu = floor(X_h / b) instead of one, so the model's ceil(lg(q + 1)) Newton steps
drop by one:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Step
     - Action
     - Work
   * - 2
     - leading terms
     - lambda and the next coefficient of mu, then a fill of the mu column with them
       at rows h - d and h - d - 1
   * - 3
     - forward transform of the window
     - a, b, t_i and mu to values at 2h points
   * - 3a
     - Newton step, ceil(lg(q + 1)) - 1 times
     - sweep mu <- mu^2 b, inverse transform of mu, shift of the upper half of mu
       down (and zeros above), forward transform of mu
   * - 3b
     - quotient
     - sweep mu <- a mu, inverse transform of mu, shift (mu is now q), forward
       transform of mu
   * - 4
     - updates in values
     - sweeps a <- a + q b and mu <- q t_i with q read from the mu column

Steps 1 and 5 to 7 are those of the usual step. The mu column holds t_i up to its
degree from the step before, so its fill only clears the rows up to the higher of
deg t_i and h - d. Where a block holds mu and other window columns (at 8 lanes and
more), the transforms of mu carry them through an inverse and a forward transform,
which returns them exactly, so they stay valid in values until step 4.

A usual step therefore takes two transforms of the window (three passes each at 512
points), against ten single transforms in the model's count. Every action waits for
the previous one, because each uses the previous result.

The first step is preceded by a clear of the window and tp blocks over the rows of
the first step, the fill of r_(-1) = gamma X_0 + s_r(v_r) X_T into column 1 and of
t_0 = 1 into column 3, and the load of r_0 into column 2. gamma = s_r(v_lgN) and
s_r(v_r) come from a table of s_r on the basis, both computed at elaboration by the
functions of ``ev_kes_pkg``. The first dividend's top coefficients are s_r(v_r) and 0.

The solve stops before a step when r_i is zero or 2 deg r_i < T + f, and fails when
deg r_i >= f + deg t_i. The remainder's degree drops in every step, so a solve takes
at most T steps and always ends.

Leading terms
-------------

Write kappa_i for the monomial leading coefficient of X_i (the product of
1 / s_j(v_j) over the set bits j of i), and e_i for the x^(i-1) coefficient of
X_i / kappa_i. The subspace polynomial s_j is linearized, so its only terms are
powers x^(2^k), and the only factor of X_i with an x^(2^j - 1) term is
s_1(x) = x^2 + x. So e_i is simply bit 1 of i. With D = b_d kappa_d,
B1 = b_(d-1) kappa_(d-1), A = a_(d+1) kappa_(d+1) and A1 = a_d kappa_d, comparing
the two top monomial coefficients of a = q b + r gives, for q = 1,

    q1 = A / D,    q0 = (c' A + A1 + q1 B1) / D,    c' = e_d + e_(d+1),

and comparing those of X_h = mu b + r gives the top two coefficients of mu,

    lambda = kappa_h / (kappa_(h-d) D),
    mu_(h-d-1) = kappa_h / (kappa_(h-d-1) D) (c + B1 / D),    c = e_h + e_d + e_(h-d).

Only the top q + 1 coefficients of mu matter for the quotient, and the Newton step
doubles the correct ones, so starting from two loses nothing. For example, in the
first step of a solve with T = 256 and a generic r_0, a = r_(-1) has a_256 = s_8(v_8)
and a_255 = 0, b = r_0 has degree 255, and q = 1.

ev_kes_lambda forms all four values from one inversion of D. It reads kappa at d,
d - 1, d + 1 and the reciprocals of kappa at h - d and h - d - 1 from two small
tables each (index bits 4 to 0 and 8 to 5), joins the halves with one product, and
then scales, one product level per stage. The inverter forms x^(2^m - 2) as the
product of x^(2^j) for j = 1 to m - 1, one multiplier per stage with the squaring
beside it. The whole computation takes 23 cycles at m = 16.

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

The affine form of the product and of the product and sum replaces x by
q1 omega_j + q0. A ninth multiplier forms q1 times the group's first row as the
group's reads arrive, and the first stage adds q1 times the slot (eight values
formed at the start of the sweep) and q0.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Sweep
     - Result
     - Used for
   * - fill
     - two given rows set, the rest zero (or a whole block zero)
     - clear, r_(-1), t_0, mu's leading terms
   * - Newton
     - x^2 y
     - mu^2 b
   * - product
     - x y, or (q1 omega_j + q0) y
     - a mu, q t_i
   * - product and sum
     - z + x y, or z + (q1 omega_j + q0) y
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
four-stage maximum over each access. The second coefficient b_(d-1) is read with one
access through the locator stream's read path.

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

Stop
----

``stop_i`` is a level from ev_seq. ``cmd_ready_o`` is a register, so it falls in the
second cycle of a stop, and an idle unit takes no command from then on while
``stop_i`` stays high. A command taken in the first cycle of a stop starts a solve
that is stopped from its first cycle, so no action starts and the solve ends as below.
ev_seq raises ``stop_i`` only while a solve is in progress, so this case does not
arise at the top level. In a solve, the first cycle with ``stop_i`` high ends it:

* No new action starts, and no pass request rises from the next cycle on. The pass
  port sees the stop through a register, so a request can still rise in the first
  cycle of the stop. A request that is up stays up until ``pass_ready_i``, as the
  handshake requires, and the unit waits for that pass's ``pass_done_valid_i``.
* An own sweep is dropped with everything in its pipeline, and an inversion in flight
  and the degree tracker run out (23 and 3 cycles at most). ev_kes_lambda, like the
  pass port, sees the stop through a register, so an inversion can still start in the
  first cycle of the stop, and the stop then waits for it to run out.
* The rest of the r_0 column is taken and dropped up to ``coef_last_i``, with
  ``coef_ready_o`` high, also when the stop comes before the column's first
  coefficient. This relies on ev_seq sending the whole column after every accepted
  command.
* Then ``done_valid_o`` pulses once with ``fail`` set, no t_i stream follows, and
  ``busy_o`` falls with it.

``done_o`` comes from registers, so a stop that first rises in the done cycle is too
late for that solve. The done keeps the solve's own ``fail``, and after a successful
solve the t_i stream follows, as for a stop during the stream. ev_seq takes that
stream into LocRoots in either case. A done without a fail comes before the t_i stream, and that stream always runs to its last
coefficient, whatever ``stop_i`` does, with no second done. So every accepted command
ends in exactly one ``done_valid_o``. ``done_valid_o`` comes at most 64 cycles after
the latest of the rise of ``stop_i``, the done of the pass in flight and the column's
last coefficient. The longest wait is a stop just after an inversion starts, about 25
cycles. The ``stop`` test measures 17 cycles for a stop eight cycles into one.

Output
------

``done_valid_o`` pulses once with ``fail`` and the degree of t_i. After a solve that
did not fail, ev_kes streams t_i on the ``loc_coef`` port, coefficient 0 first and
``loc_coef_last_o`` on the coefficient at the degree, so ev_seq can start ev_loc's
LocRoots with the degree before the stream. ``busy_o`` is high from the accepted
command to ``done_valid_o``, and after a solve that did not fail until the last
coefficient has been taken. A new command is only accepted when the unit is idle, so
ev_seq must take the stream after every successful solve.

Timing
------

The unit is pipelined for 360 MHz on ASAP7 with a GF(2^16) product and no more per
stage. Two paths needed changes:

* The kappa table read. A 512-entry table of 16-bit constants was read in the cycle
  that also subtracted d from h. The index subtraction now has a stage of its own,
  and the table is split into a 32-entry and a 16-entry table per value, joined by a
  product in the next stage. This also keeps every constant table at or below
  4,096 bits, the synthesis flow's limit on inferred memories.
* The store request path (ev_seq's router, the unit's own multiplexer, the packing
  map, the bank array's crossbar). ev_seq registers the buffer-port request, as it
  does for the parity buffer and ev_loc's store, and ev_xform is built with a
  buffer-port latency to match. The path starts at that register, so in the layout
  the unit's part has its share of the cycle from its input port to the bank
  array's request registers. The packed request carries the
  store's constant tile width, so the bank array's word address is wiring instead of
  a shifter, and the packing map itself is two fold3 XOR levels.
* ``stop_i`` to ``cmd_ready_o``, ``pass_valid_o`` and ``done_o`` were combinational.
  The ready is now a register, and the pass port and the done see the stop a cycle
  late (see Stop). In the layout a path from one port of the unit's part to another
  has no share of the cycle. The same holds for the start of ev_kes_lambda, which is
  a part of its own, so it too sees only the registered stop.

The new leading-term and affine paths follow the same rule: every product has a
stage of its own, and the XOR that follows a product goes into the next stage.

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
     - 2,078
     - 1,440
     - 1.44
   * - 16
     - 16
     - 26,403
     - 23,040
     - 1.15
   * - 128
     - 128
     - 214,269
     - 184,320
     - 1.16

A 512-point step takes about 1,670 cycles. The two window transforms take 1,260 of
them (ev_xform busy, measured by the same test), and the own sweeps, the read of
b_(d-1) and the leading terms the rest. The solve also pays about 400 cycles once for
the clear and the load of r_0. With a transform of mu in every step, as the Newton
form alone needs, the same solves took 5,103, 74,803 and 601,469 cycles, because
each transform of mu costs as much as a transform of the whole window (a pass moves
a block of LANES/4 columns, used or not).

At 4 lanes (``make kes-unit-m16_l4``, test ``perf``) the same three solves take
5,925, 84,985 and 681,539 cycles, against 5,760, 92,160 and 737,280 for the model's
butterflies at four per cycle. A column block is one column there, so a window
transform costs what four single transforms cost, and the usual step's eight single
transforms take fewer cycles than the model's ten.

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
   * - ``stop_i``
     - in
     - Level from ev_seq: end the solve in progress with a fail, take no command
       from its second cycle on (see Stop).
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
     - ev_xform's buffer-port requests while the selection is ``BufSolver``, from
       ev_seq's request register, read data ``SpadReadLatency`` cycles later.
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
     - Load of r_0, stream of t_i and the read of a single coefficient.
   * - ``ev_kes_lambda``, ``ev_kes_inv``
     - Leading terms of the reciprocal and of a degree-1 quotient, and the
       pipelined inverter.
   * - ``ev_kes_pkg``
     - Sweep encodings and the elaboration-time field functions (products, inverse,
       s_r on the basis, the kappa part tables).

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
     - A command is legal (lg_t 1 to 8, f <= T, lg_t < lg_n < m, and 2T at most
       the store's 2 max(16, T_max) rows) and holds until ready. Every step lowers the remainder's degree, and
       t_(i+1) has the degree that Euclid predicts (deg r_(i-1) - deg r_i + deg t_i).
       The leading term is nonzero and below h, the divisor's degree is below the
       dividend's, and ``done_valid_o`` lasts one cycle. After a stop no action
       starts, and r_0 coefficients are only taken in the load or after a stop.
       ``cmd_ready_o`` is high only when idle and low after a cycle of ``stop_i``,
       and a command taken under a stop starts a stopped solve.
   * - ``ev_kes_sweep``
     - No start while busy and no empty sweep, a shift moves exactly the upper half,
       done comes with the sweep idle, no result is left in the queue when the sweep
       ends, and the operation is known.
   * - ``ev_kes_pass``
     - A transform starts idle with 32 to 512 points, the pass request holds until
       ready, and a pass done only comes for a pass of the solver.
   * - ``ev_kes_track``
     - No clear while observed writes are in flight, no unknown row on an observed
       write.
   * - ``ev_kes_io``
     - Both coefficient streams hold valid and data until ready, no more than T
       coefficients come in, a load write never meets a stream read, and a stream or
       a read of one coefficient starts only on an idle read path.
   * - ``ev_kes_lambda``, ``ev_kes_inv``
     - One value in flight, a nonzero divisor's leading coefficient, 1 <= d < h <= 256,
       a known operand.

Verification
------------

The testbench in ``dv/unit/kes`` connects ev_kes to the design's ev_xform and
ev_twid through a small forwarder in ev_seq's role, which grants the pass port on
random cycles and steers the buffer port by the buffer of the pass in flight, with
ev_seq's request and answer registers. Any
buffer-port access outside a solver pass, and any scratchpad, write-stream or scale
access, is an error. Inputs come from the reference model: a random codeword of an
(n, k) code gets f random erasures and e errors outside them, and Omega_B is the
model's ``ev_code::omega`` of that column. The coefficients arrive with random
gaps, and the locator stream is taken under random backpressure.

Every solve that runs to its end is compared with the model's
``ev_kes::solve_key_equation`` on the same input: the same fail flag and, when it does not fail, the same degree and exactly the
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
   * - ``gaps``
     - r_0 of random coefficients and degree T - g for g = 2, 3, 4, 5, 8, 9, 16 and
       17, so the first step takes one to four Newton steps. At m = 16 on
       (1024, 768) and (64, 48) with three erasures, at m = 8 on (128, 64) and
       (64, 48). Compared with the model only, because such an r_0 belongs to no
       column.
   * - ``reset``
     - Reset in mid-solve (T = 64, 32 errors): busy, every valid and both readys
       low during reset, idle and ready after it, then two solves from a clean start.
   * - ``stop``
     - ``stop_i`` raised as ev_seq drives it and held until the done: while idle
       with a command waiting (raised a cycle ahead of it and held 40 cycles, not
       taken), with the command in the same cycle (taken, then stopped), during the
       t_i stream, before
       its first coefficient and after two (it ends, no second done), on the first to third entry into every phase of the
       controller (the Newton and quotient phases with an r_0 of degree T - 5), in
       the middle of the r_0 column and before its first coefficient, with an
       inversion and a coefficient read in flight, with a pass in
       flight (six cases and one at 512 points), and with a pass request waiting
       for a grant that is held back 30 cycles (it must stay up). Each stopped
       solve must give exactly one done with a fail within 64 cycles of the latest
       of the stop, the pass in flight and the column, then no stream, not busy and
       ready, and a normal solve follows it. The monitor fails a withdrawn request, and a pass
       request that rises or a ready command in the second cycle of a stop or
       later.
   * - ``perf``
     - T = 256 with 1, 16 and 128 errors, printed beside the model's count.

``make kes-unit`` builds the default configuration and runs all seven tests.
``make kes-sweep`` runs ``kes-unit-<build>`` for m = 16 at 4, 8, 16 and 32 lanes
and m = 8 at 4 and 16 lanes (T = 16 at m = 8 and at 4 lanes among them), with
``smoke``, ``sizes``, ``gaps`` and ``verify`` on the builds other than the default,
and ``stop`` and ``perf`` at 4 lanes as well.
``make lint-kes`` lints the unit with Verilator and slang at six builds, and
``make elab-kes`` runs the Yosys structural check on the default build.
