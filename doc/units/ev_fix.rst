ev_fix
======

ev_fix sits on ev_xform's scratchpad request path and does the two per-column steps
of RECOVER that need no transform of their own. Every array request from ev_xform,
read or write, goes through ev_fix in exactly ``FixLatency`` (4) cycles on its way to
ev_spad, and the read data goes from ev_spad straight back to ev_xform. ev_xform
therefore only sees a longer scratchpad latency, and ev_top builds it with
``SpadReadLatency`` + 4 and ``SpadWriteLatency`` + 4 for that port. ``FixLatency`` is
defined in ev_pkg, so ev_fix, ev_top and the testbenches use the same value. Beside this path
ev_fix watches the buffer-port writes of ev_xform for the Omega check.

ev_seq sets the mode in ``cfg_i`` (``fix_cfg_t``) and holds it for a whole pass:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Effect
   * - ``FixOff``
     - Requests pass unchanged, 4 cycles late.
   * - ``FixForney``
     - In a scratchpad write, every enabled slot has its LANES/4 symbols
       multiplied by its row's Forney factor. That factor is F_e for a row e in
       B and one for any other row (see below), so only rows in B change.
       Reads pass unchanged.
   * - ``FixCheck``
     - Every buffer-port write is checked. A nonzero symbol at a row from
       ``erasures`` (f) to ``rows`` - 1 (T - 1) and a column below
       ``col_count`` fails its column.

ev_seq uses ``FixForney`` for the last pass of each FFT_T(Omega, omega_cT) that writes
the chunks holding rows in B, and ``FixCheck`` for the last pass of the inverse
transform at beta* that leaves Omega in the parity buffer (see the RECOVER
section of Code and algorithms).

Access layout
-------------

ev_fix handles every access that ev_xform issues. An access has eight slots, and slot
q holds LANES/4 adjacent columns starting at ``col[q]`` (a multiple of LANES/4) of row
``row[q]``. Symbol s of ``wdata`` belongs to slot s / (LANES/4) and column
``col[q]`` + s mod (LANES/4). The slots of one access may share rows (the copy,
one-layer and two-layer-at-0 shapes) or columns (the three-layer and two-layer
shapes), and ev_fix treats each slot on its own, so the shape does not matter. A slot
with ``slot_en`` low is neither scaled nor checked.

Forney pipeline
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - t
     - The request arrives from ev_xform and is registered. For a write in
       ``FixForney`` mode the Forney request is registered with it.
   * - t + 1
     - ``forney_req_row_o`` carries the eight slot rows to ev_loc
       (``forney_req_valid_o`` high).
   * - t + 2
     - The request moves on.
   * - t + 3
     - ``forney_factor_i`` holds the eight factors. Each symbol of an enabled slot
       of a ``FixForney`` write is multiplied by its slot's factor and the result
       is registered.
   * - t + 4
     - ``spad_req_valid_o`` and ``spad_req_o`` present the request to ev_spad.

ev_fix does not look up B. ev_loc's Forney table holds one at every row below N that
is not in B, because LocBuild sets the whole table to one before it writes the factors
of B (see ev_loc, Tables). The product with one leaves a symbol as it was, so ev_fix
multiplies every enabled slot and has no bitmap select at all, where a lookup would
take eight 4,096-to-1 selects at the default build. When the lookups were removed,
``make synth-unit-fix`` gave 33,831 cells (4,315 um2) after synthesis, against 95,488
cells (9,918 um2) with them. The current figure is in the implementation notes. This relies on a LocBuild for the
current B before any ``FixForney`` pass, which the decode program of ev_seq issues
after every change of B. The input ``bad_rows_i`` is kept so that the port list stays
as ev_top wires it, and only a simulation assertion reads it (a row outside B must
get the factor one).

In the layout, a path that enters ev_fix's part at one port and leaves it at another
has no share of the cycle, because the parts on either side use it all. The rows
therefore leave ev_fix from its first request register, and ev_loc answers two cycles
after ``forney_req_valid_o``, in the last stage. The factors go from the input straight
into the multiply and a 2-to-1 select that end at ``spad_req_o``, which fits in the
share of the cycle that a part has behind an input port. After synthesis,
``make synth-part-fix`` leaves this path +656 ps of setup slack at the slow corner,
the least in the part, and finds no path from one port of the part to another.
Three copies of the request are in flight, and a request can enter every cycle. The
data registers load only with a request, and a read keeps the previous write data on
``spad_req_o.wdata``, so the write data lines of ev_spad only toggle on writes. The pipeline holds 2 x LANES multipliers, 32 in the
default build.

Omega check
-----------

A buffer-port write seen in ``FixCheck`` mode goes down a check pipeline of three
stages, and the result registers take it in the fourth cycle:

1. For each symbol, fail = slot enabled, f <= row < T, column < ``col_count`` and
   symbol nonzero. The column test compares the slot's first column with
   ``col_count`` once and the offset within the slot separately.
2. For each slot, the lowest failing column at or above ``col_from``. Because the
   slot's columns are consecutive, this is the slot's first column plus a priority
   encode of its LANES/4 fail bits.
3. The eight slot candidates are reduced to two.
4. The result takes the lower of the two and of its own value, and ORs in the
   access's fail.

The result (``fix_result_t``) is live:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``fail``
     - Some column below ``col_count`` has failed since the last ``clear_i``.
   * - ``first_col``
     - The lowest failing column at or above ``col_from``, or all ones when
       there is none.

All ones is never a real column here. A check pass runs on a decode tile of N rows,
so its columns lie below ``half_symbols`` / N, which is at most half of
``half_symbols`` because N is at least 2, and all ones is ``half_symbols`` - 1.
``clear_i`` resets the result and drops the writes in the check pipeline, and a
write seen in the same cycle as ``clear_i`` counts for the new check.
ev_seq pulses it before the check pass. After that pass's ``pass_done``, ev_seq
waits until ``busy_o`` is low and then reads ``result_o``, which is final from the
first cycle with ``busy_o`` low. ev_seq sets ``col_count`` to the tile width, so the
columns that a pass transforms beyond it (up to the end of its last access block),
which hold stale data, never fail.

For example, with LANES = 16, f = 3 and T = 8, a write of slot 5 at row 4, columns 40
to 43, with nonzero symbols at columns 41 and 43, fails both columns. With
``col_from`` = 42 the slot's candidate is 43, and the result becomes ``fail`` = 1 and
``first_col`` = 43 unless a lower column at or above 42 failed earlier. The same
write at row 2 (below f) or row 8 (at T) is ignored.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cfg_i``
     - in
     - ``fix_cfg_t``: ``mode``, ``erasures`` (f), ``rows`` (T), ``col_from``,
       ``col_count``. Must not change while ``busy_o`` is high.
   * - ``clear_i``
     - in
     - Starts a new check.
   * - ``xf_req_valid_i``, ``xf_req_i``
     - in
     - Scratchpad request of ev_xform (``arr_req_t``).
   * - ``spad_req_valid_o``, ``spad_req_o``
     - out
     - The same request to ev_spad, ``FixLatency`` cycles later.
   * - ``buf_req_valid_i``, ``buf_req_i``
     - in
     - Buffer-port request of ev_xform, observed only.
   * - ``forney_req_valid_o``, ``forney_req_row_o``
     - out
     - Rows of the eight slots of a write in ``FixForney`` mode, registered, one
       cycle after the request entered.
   * - ``forney_factor_i``
     - in
     - Their factors from ev_loc, two cycles after ``forney_req_valid_o``.
   * - ``bad_rows_i``
     - in
     - B, one bit per row. Read only by a simulation assertion.
   * - ``result_o``
     - out
     - ``fix_result_t``: ``fail``, ``first_col``.
   * - ``busy_o``
     - out
     - A request or a checked write is in flight.

Parameters are ``Cfg`` and the types ``arr_req_t``, ``arr_rsp_t``, ``fix_cfg_t`` and
``fix_result_t`` from ``EV_TYPEDEF_ALL(Cfg)``. ``FixLatency`` is a local parameter.

Reset clears the valid bits of both pipelines and the result. Requests in flight
are lost, as they are in ev_xform, which a reset also stops.

Assertions
----------

``cfg_i`` holds while ``busy_o`` is high, a Forney request comes only in
``FixForney`` mode, a scaled slot whose row is outside B gets the factor one, ``fail`` stays set and ``first_col`` never rises until
``clear_i``, ``first_col`` below all ones implies ``fail``, an output request has a
known direction, and the Forney factors are known when they are used.

Verification
------------

The testbench in ``dv/unit/fix`` drives random request streams into ev_fix and
checks every cycle against a behavioural reference written from the rules above.
Each pass picks a mode, T = 2^r below 2^lg_n_max, f from 0 to T, ``col_from`` (zero,
random, near the start and near the end of the tile), ``col_count`` (the tile width,
or random in one pass of three), B (empty, full or random) and a
Forney table that is random for the rows in B and one elsewhere, as ev_loc leaves it,
which the testbench serves two cycles after each Forney request, with random data in
every other cycle. The reference leaves rows outside B unchanged without using the table. Requests follow ev_xform's access shapes (three-layer,
two-layer, two-layer at 0, one-layer, copy) or scatter their slots at random, with
random ``slot_en`` in one request of ten, random gaps, and buffer rows up to 2T so
that rows at and above T occur. Buffer data is zero except at a few places. The
reference expects each request exactly ``FixLatency`` cycles after it went in, with the
Forney products from the reference model's ``ev_gf``, and checks the Forney request
and its rows one cycle after the request went in, ``busy_o`` (high with anything in flight, low once both pipelines are empty)
and, in every cycle with ``busy_o`` low, ``result_o``. ``clear_i`` comes at the start
of most passes and in mid-stream, once in 8 or once in 200 cycles.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Contents
   * - ``smoke``
     - A failing write with ``clear_i`` 2 cycles before to 5 cycles after it, each
       followed by a drain, then one pass of each mode with three-layer and copy
       shapes.
   * - ``shapes``
     - Every shape in every mode, dense and sparse.
   * - ``random``
     - 60 passes with random mode, shape mix, length and density.
   * - ``reset``
     - Reset with requests and checked writes in flight, quiet outputs and a
       cleared result during reset.

``make fix-unit`` runs the four tests at m = 16 with 16 and 4 lanes and at m = 8 with
32 lanes, and ``make sweep-fix`` at m = 16 and m = 8 with 4, 8, 16 and 32 lanes.
``make lint-fix`` and ``make elab-fix`` check the unit alone. The ev_xform testbench
also runs its own tests through ev_fix, with every row in B and every factor one (see
ev_xform's Verification). Forney values from ev_loc's real table reach ev_fix only in
the top-level RECOVER and REPAIR tests.
