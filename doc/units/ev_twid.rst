ev_twid
=======

ev_twid gives ev_xform the butterfly factors of one access group. The factor of a
layer-j butterfly whose block starts at row b of a transform at coset offset beta is
s_j-hat(omega_b + beta). Because s_j-hat is F2-linear and vanishes on V_j, that is the
XOR of s_j-hat(v_t) over the set bits t > j of the element omega_b + beta. We keep
these basis images in a constant table and form every factor as an AND-XOR of at
most m - 1 of them, instead of reading an n-entry table.

Request and factors
-------------------

A request names the lowest layer L of the pass, the number of layers n (1 to 3) and
the point p, the element omega_b + beta of the group's first row with the pass's row
bits L to L + n - 1 cleared. The seven factors come back in heap order, top layer
first:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Factor
     - Layer
     - Point used
   * - 0
     - L + n - 1
     - p
   * - 1, 2
     - L + n - 2
     - p with bit L + n - 1 equal to 0 and 1
   * - 3, 4, 5, 6
     - L + n - 3
     - p with bits L + n - 1 and L + n - 2 set to the block index k (0 to 3, bit
       L + n - 2 is bit 0 of k)

A layer below L does not exist in the pass, so a two-layer request uses factors 0 to
2 and a one-layer request factor 0 only. The unused factors are zero. Within a layer
the blocks are in ascending row order, which is the order ev_xform meets them.

For example, a three-layer pass at L = 3 of a transform at beta = 0 with group row
b = 0x405 sends p = 0x405 (bits 3 to 5 are clear). Factor 0 is s_5-hat(0x405), the
XOR of s_5-hat(v_10), and factor 6 is s_3-hat(0x435), the XOR of s_3-hat(v_4),
s_3-hat(v_5) and s_3-hat(v_10). Bit 0 and bit 2 of p lie below every layer and are
ignored.

Basis-image table
-----------------

The table holds s_j-hat(v_t) for 0 <= j < t < m, m(m - 1)/2 images, with zeros for
t <= j so that no mask is needed. It is the package ``ev_twid_table_pkg``, written
by ``rtl/twid/gen_twid_table.py`` with galois for m = 8 and m = 16 and galois's
default polynomials (0x11D and 0x1002D). The script builds s_j from s_0(x) = x and
s_(j+1)(x) = s_j(x)(s_j(x) + s_j(v_j)) and divides by s_j(v_j). ev_twid picks the
table by ``Cfg.sym_width`` and stops elaboration if ``Cfg.field_poly`` differs from
the table's polynomial. ``make test-twid-table`` regenerates the package and
compares it with the committed one.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - t
     - Request. For each factor, its layer and its point (p with the block bits
       set) are formed and registered, together with a flag for factors that the
       request does not use.
   * - t + 1
     - The table rows of the (up to) three layers are selected. Each factor ANDs
       its point bits with its layer's row and XORs the m terms in a tree of depth
       lg m (four at m = 16). The factors are registered.
   * - t + 2
     - ``twid_rsp_o`` holds the seven factors.

``TwidLatency`` is 2 and a new request can be taken every cycle. The registers
load only on a valid request, so the factors hold their value while ev_xform is
idle or between groups. Reset clears the valid pipeline, so requests in flight are
lost and ``twid_rsp_o`` keeps its old (or, after power-up, unknown) value until the
first request after reset has passed through. A request in the first cycle after
reset is served normally.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low reset.
   * - ``twid_req_valid_i``, ``twid_req_i``
     - in
     - Request (``twid_req_t``: ``layer``, ``num_layers``, ``point``). No
       backpressure.
   * - ``twid_rsp_o``
     - out
     - The seven factors (``twid_rsp_t``), ``TwidLatency`` cycles after the
       request.

Assertions
----------

A valid request has ``num_layers`` from 1 to 3, its top layer L + n - 1 below m, and
the pass bits of its point clear.

Verification
------------

The testbench in ``dv/unit/twid`` draws random transforms (lg_size, coset offset
beta with its low lg_size bits clear), passes from the split rule and random groups,
plus the top layers m - 2 and m - 1 and all-zero and all-one points. For every
factor it takes the butterfly's block base row as ev_fft's forward layer does and
compares with the reference model's ``ev_fft::factor(j, omega_base + beta)``. It runs
for m = 8 and m = 16 with random idle cycles, from a random initial state, with a
reset in mid-traffic and a request in the first cycle after it.
