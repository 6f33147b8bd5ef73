Key equation, REPAIR and VERIFY location
========================================

REPAIR and VERIFY find bad shards that nobody marked. Both start from a column whose
syndrome is not zero, solve a key equation in the novel basis for the error locator,
and find its roots with one forward transform over every position of the stripe.
REPAIR then treats the located shards as erasures and decodes the tile again, while
VERIFY only reports them as suspects. Everything here runs on the transforms, the
syndrome S and the RECOVER pipeline of `Code and algorithms <algorithm.rst>`__,
which also defines the field, the positions and the notation. The reference model
holds the solver in ``dv/model/ev_kes.svh`` and the stripe-level jobs in
``dv/model/ev_repair.svh``.

We write T = n - k, r = lg T, N for the padded length, beta* = omega_N for the spare
coset offset, and gamma = s_r(beta*). B is the set of shards treated as erasures
(marked erased, or located so far) and f is its size. A column's errors outside B
are at the set E of e shards.

The key equation
----------------

S is the sum over chunks of IFFT_T(chunk, omega_cT). The inverse transform of a chunk
is its interpolating polynomial on the coset omega_cT + V_r, so an error value e_i at
position i adds

    e_i (s_r(x) - s_r(omega_i)) / (D_r (x - omega_i))

to S, where D_r is the constant formal derivative of s_r (the reference paper, FFT
Algorithm for Binary Extension Finite Fields and its Application to Reed-Solomon
Codes, Theorem 1). On the coset beta* + V_r we have s_r(x) = gamma, so there

    S(x) = sum over i of w_i / (x - omega_i),    w_i = e_i (gamma - s_r(omega_i)) / D_r.

The coset beta* + V_r holds no stripe position, so w_i is zero exactly when e_i is.
Multiplying by the errata locator Lambda(x), the product of x - omega_i over B and E,
gives a polynomial Omega*(x) of degree below f + e, at all T points of the coset.
Two polynomials that agree on the coset are congruent modulo s_r(x) - gamma, which
gives the key equation

    Lambda_E(x) Omega_B(x) = Omega*(x)  mod  s_r(x) - s_r(beta*),

with Omega_B = Lambda_B S mod (s_r(x) - s_r(beta*)), the Omega that RECOVER already
forms for its check. In the novel basis the modulus is s_r(v_r) X_T + gamma X_0, so it
takes two coefficients.

Note that Omega*(omega_i) = w_i times the product of omega_i - omega_j over the other
errata positions, which is not zero for i in E. So Lambda_E and Omega* have no common
factor, which the solver below relies on.

Polynomial arithmetic in the novel basis
----------------------------------------

Every polynomial in ev_kes is a vector of novel-basis coefficients, and its degree is
the index of its last nonzero coefficient because X_i has degree i.

A product goes through transforms. Both factors are evaluated with FFT_L at offset 0,
multiplied point by point, and brought back with IFFT_L, which is exact whenever the
product has degree below L.

The reference paper derives a fast division in the new basis (its section on
polynomial division). We use the following form, which needs nothing but products
and shifts. Let h be a power of two at least deg a. Then

    floor(a / b) = floor(a mu / X_h),    mu = floor(X_h / b),

which holds in any basis because the fractional part of X_h / b, times a / X_h, has
negative degree. For i < h the index h + i has bit h alone above i, so
X_(h+i) = X_h X_i, and floor(c / X_h) of a polynomial c of degree below 2h is simply
the upper h coefficients of c. Every product in the division stays below degree 2h,
so every floor is the upper half of a 2h-point inverse transform.

mu is found by Newton steps, mu <- floor(b mu^2 / X_h). If mu = X_h / b + eta as a
Laurent series, the step gives X_h / b + b eta^2 / X_h, because the cross term
vanishes in characteristic 2. So the number of correct top coefficients doubles. It
starts at one from the leading term lambda X_(h-d), with d = deg b and

    lambda = kappa_h / (b_d kappa_d kappa_(h-d)),

where kappa_i, the product of 1 / s_j(v_j) over the set bits j of i, is the monomial
leading coefficient of X_i. The quotient only needs the top deg a - d + 1
coefficients of mu to be right, so ceil(lg(deg a - d + 1)) Newton steps suffice. The
remainder is a - q b.

The model checks every quotient and remainder against a schoolbook division in the
monomial basis, after converting both operands with the basis conversion of the
`Code and algorithms <algorithm.rst>`__ chapter.

The solver
----------

ev_kes runs the Euclidean algorithm on r_(-1) = s_r(x) - gamma and r_0 = Omega_B,
keeping the Bezout factor t_i of Omega_B (t_(-1) = 0, t_0 = 1), so that
t_i Omega_B = r_i modulo the modulus at every step. It stops at the first i with

    2 deg r_i < T + f.

At that point deg t_i = T - deg r_(i-1) <= (T - f) / 2. Multiplying the key equation
by t_i and the Bezout relation by Lambda_E gives t_i Omega* = Lambda_E r_i modulo
s_r(x) - gamma. When 2e + f <= T both sides have degree below T, so they are equal.
Lambda_E has no common factor with Omega*, so it divides t_i, and because t_i and the
other Bezout factor are coprime, t_i is Lambda_E times a constant. The constant does
not matter because only the roots are used. The reference paper also finds its error
locator with the extended Euclidean algorithm in the new basis (its section on
decoding).

Each Euclid step is one division and two updates, all at 2h points, with h the
smallest power of two at least deg r_(i-1). The transforms of r_i and of the quotient
are shared, so a step costs 8 transforms plus 2 per Newton step. In the usual step the
quotient has degree 1 and takes one Newton step. Besides the four Euclid polynomials,
the step needs mu and the quotient, and at T = 256 the transforms have 512 points.

The solver's result is then checked. A solve fails, and the failure is reported, when
any of these holds:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - deg r_i >= f + deg t_i
     - The errata evaluator Omega* has degree below f + e.
   * - the root count differs from deg t_i
     - A true locator splits into distinct factors at stripe positions.
   * - a root is a padding position (n to N - 1)
     - Padding rows are zero and can hold no error.
   * - no root lies outside B
     - The solve located nothing new. This includes a locator of degree 0.

The roots come from one forward transform of t_i, padded to N coefficients, at
offset 0, which gives its values at omega_0 to omega_(N-1). Positions whose value is
zero are the roots.

REPAIR
------

REPAIR works on the tiles of a stripe in stripe order. A tile is a fixed number of
adjacent columns. The model takes the build's tile width (see Jobs in the Host
interface) as its parameter ``tile_width``, and the proofs give their own. For each
tile:

1. Every column is erasure-decoded with the current B, and its Omega check is taken.
2. If every column passes, the rows in B are written for the tile, and REPAIR moves
   to the next tile.
3. Otherwise the first failing column is solved, with f the current size of B, and
   the located shards join B.
4. The tile is decoded again from step 1 with the new B, so columns that still fail
   get a solve of their own.

A stripe with more than T shards marked erased is rejected as invalid before any
shard data is read. The stripe fails at once when a solve fails, when B grows past T
shards, or when a solve is needed after the solve limit has been used. The limit
counts every solve of the stripe. A descriptor limit below floor((T - f)/2), with f
the count of shards marked erased, is raised to it. A failed stripe leaves its
failing tile and every later tile unwritten. Tiles written earlier stay as they are,
and each of their columns passed the check, so each is a codeword.

Within the bound 2e + f <= T every step works as intended. B only ever holds marked
shards and shards that are really bad, so a column's errors outside B satisfy
2 e_col + f <= T. Its check fails exactly when e_col is not zero, because a
corrected column that passes differs from the true codeword in at most f + e_col <= T
positions, and the code has distance T + 1. Its solve then returns exactly those
e_col shards. Every solve therefore adds at least one bad shard, and at most e solves
are needed, which is why the raised limit keeps the guarantee whatever the descriptor
says. Shards that go bad only in a later tile join B there. Earlier tiles passed
without them, so they were correct in those tiles.

Note that each solve is followed by a new decode of the whole tile. Solving several
failing columns against the same B would be cheaper, but two columns that share a
bad shard would then have the second solve locate nothing new, and the stripe would
fail inside the bound.

Beyond the bound REPAIR either writes the whole stripe or fails. Every written column
passed its check, so it is a codeword. It need not be the original codeword. When
the corrupted stripe is close to another codeword, no decoder can tell. The proofs
count how often each outcome happens on random stripes with one to three errors too
many, spread over some or all of their columns:

.. list-table::
   :header-rows: 1
   :widths: 16 16 12 14 14 28

   * - Code
     - Symbols, tile
     - Stripes
     - Corrected
     - Failed
     - Another codeword
   * - m = 8, (16, 8)
     - 12, 4
     - 400
     - 89
     - 271
     - 40
   * - m = 8, (24, 16)
     - 8, 4
     - 200
     - 39
     - 132
     - 29
   * - m = 16, (64, 32)
     - 4, 2
     - 60
     - 42
     - 14
     - 4

A stripe counts as another codeword when any of its columns decoded to a codeword
other than the original. This is more common at small T, where a column beyond the
bound more often lies within T/2 of another codeword.

VERIFY location
---------------

VERIFY computes S for every column. A column with S = 0 is a codeword. For the others
it locates suspects from S with B empty.

For T up to ``kes_max_t`` (256 in both shipped builds) the solver takes S directly.
For a larger T it takes the top ``kes_max_t`` coefficients of S, indices
T - ``kes_max_t`` to T - 1. This works because S equals the top T
coefficients of the padded column's N-point inverse transform, with no constant. To
see this, write y = s_r(x). Then s_lgN(x) is a monic polynomial of degree N/T in y,
and X_(N-T) is the product of s_t-hat(x) for t from r to lg N - 1, a polynomial of
degree N/T - 1 in y with leading coefficient 1 over the product of s_t(v_t). An error
at position i gives the N-point interpolant e_i s_lgN(x) / (D_lgN (x - omega_i)),
which is e_i / D_lgN times (s_r(x) - s_r(omega_i)) / (x - omega_i) times a monic
polynomial of degree N/T - 1 in y. Only the leading term of that polynomial reaches
degree N - T, so the quotient by X_(N-T) is the chunk term above times
D_r / D_lgN times the product of s_t(v_t). Since s_(t+1)(x) = s_t(x) (s_t(x) +
s_t(v_t)), the derivatives obey D_(t+1) = D_t s_t(v_t), and the factor is exactly 1.
The same holds for every power of two, so the top 256 coefficients of S are exactly
the S of the nested code with n - k = 256. That code contains ours, because its
polynomials only need degree below N - 256. Its key equation, with modulus
s_8(x) - s_8(beta*), locates up to 128 bad shards per column, and ev_kes never sees
more than 256 coefficients.

A bad shard may fail only one column, and different shards may fail different
columns of the same tile. Solving only the first failing column would then miss
shards. So VERIFY keeps every failing column. It first tests the column against the
suspects found so far, treated as erasures, with the Omega degree check at the full
T. A column that passes is explained by them (as is every column once there are T
suspects). A column that is not explained is solved, and its roots join the
suspects. When the bad shards number at most min(T, 256) / 2, a column is explained
exactly when all of its bad shards are already suspects, by the same distance
argument as for REPAIR, so VERIFY reports exactly the bad shards.

For example, in a (1024, 960) stripe where shard 3 is wrong only at symbol 0 and
shard 9 only at symbol 1, column 0 locates shard 3, column 1 is not explained by
{3} and locates shard 9, and the suspects are {3, 9}.

A failing column that is neither explained nor located (its solve failed or found
nothing new) is counted as unlocated, which the completion reports as UNLOCATED.

Cost
----

The model counts the butterflies of every transform. A REPAIR solve on (1024, 768),
T = 256 and no erasures, measured by the count section of the proofs:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Errors
     - Euclid steps
     - Transforms
     - Butterflies
     - Cycles at 16
   * - 1
     - 1
     - 11
     - 28,160
     - 1,760
   * - 16
     - 16
     - 161
     - 373,760
     - 23,360
   * - 128
     - 128
     - 1,281
     - 2,954,240
     - 184,640

Every Euclid step runs at 512 points here, and the root search adds one
1,024-point transform (5,120 butterflies).

Proofs
------

``make repair-proof`` compiles ``dv/model/proofs/ev_repair_proof.sv`` once and runs
its sections in parallel. Each run prints its own PASS or FAIL line, and a crash, a
time-out or a missing PASS line fails the target. The seeds are fixed.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - What it shows
   * - ``repair-proof-division``
     - Quotient and remainder in the novel basis equal schoolbook division after
       conversion to the monomial basis, for every pair of degrees up to 63 at m = 8
       and 40 at m = 16. Products equal schoolbook products. Padding roots, roots
       outside the stripe and repeated roots are rejected.
   * - ``repair-proof-exhaustive-0`` to ``-3``
     - At m = 8, every set of erasures and errors with 2e + f <= T on (8, 4),
       (12, 8) and (16, 8), with random values, is corrected and the bad set is
       exactly the erasures and errors. (16, 8) has 428,247 sets, 258,570 of them on
       2e + f = T. The sets are split over four runs.
   * - ``repair-proof-random``
     - Random stripes within the bound, at least half of them on 2e + f = T, at
       m = 8 and m = 16 up to (1024, 768), with errors spread over several columns
       and tiles and descriptor limits below floor((T - f)/2). Includes two bad
       shards in different columns of one tile with limit 1 and T = 8, which needs
       two solves.
   * - ``repair-proof-beyond``
     - Random stripes beyond the bound. The status is OK or failed, every written
       column is a codeword, and nothing past the last written tile changes. The run
       prints how many stripes were corrected, decoded to another codeword or failed,
       and by which rule.
   * - ``repair-proof-verify``
     - VERIFY reports exactly the bad shards within the bound over several columns,
       at m = 8 and m = 16, including the (1024, 960) example. For (1024, 512) the
       top 256 coefficients of S equal the nested code's S, and 128 bad shards in one
       column and 100 over four columns are located.
   * - ``repair-proof-count``
     - Prints the butterfly counts in the table above.

The whole target takes about 45 s on eight cores, compile included, most of it the
exhaustive runs.
