Code and algorithms
===================

Every Eaves-RS job treats a stripe as a set of independent columns. Column p holds
symbol p of every shard, and each column is a codeword of one shortened Reed-Solomon
code over GF(2^m). All arithmetic on a column is the additive FFT of the reference
paper (FFT Algorithm for Binary Extension Finite Fields and its Application to
Reed-Solomon Codes), done in chunks of n - k positions, so that one butterfly array
serves ENCODE, DELTA, VERIFY and RECOVER alike. This chapter defines the code, the
transforms and each job's formula. The reference model in ``dv/model`` implements
every formula here, and its proofs (listed at the end) check each one by test.
The key equation, REPAIR and VERIFY location are in
`Key equation, REPAIR and VERIFY location <repair.rst>`__.

Field and positions
-------------------

The field is GF(2^m) with galois's default polynomial, and the element with bit j
set is the basis element v_j.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - m
     - Polynomial
     - Use
   * - 16
     - x^16 + x^5 + x^3 + x^2 + 1 (0x1002D)
     - default build
   * - 8
     - x^8 + x^4 + x^3 + x^2 + 1 (0x11D)
     - regression build, lg N of 6 and 7

Position i of a stripe is the point omega_i, the element whose bit pattern is i. V_j
is the subspace spanned by v_0 to v_(j-1), which is exactly omega_0 to
omega_(2^j - 1), and the set omega_b + V_j is a coset of it whenever b is a multiple
of 2^j.

The code
--------

We write T = n - k, r = lg T and N for the smallest power of two that is at least n.
T must be a power of two, k must be at least T, and lg N must be at most m - 1.

Parity shards sit at positions 0 to T - 1, data shards at positions T to n - 1, and
positions n to N - 1 are padding that always reads as zero and is never stored. A
column is a codeword when its padded word of N symbols is the evaluation at
omega_0 to omega_(N-1) of a polynomial of degree below N - T. For n = N this is the
plain RS(n, k) evaluation code. For n < N it is that code shortened by the padding,
which keeps it MDS with distance T + 1.

Chunk c is the T positions cT to cT + T - 1, the coset omega_cT + V_r. There are
ceil(n/T) chunks that hold a stored row. Because lg N <= m - 1, the point
beta* = omega_N = v_lgN lies outside every position, and so does its coset
beta* + V_r, which the decoder uses.

For example, (1024, 960) has T = 64, r = 6 and N = 1024. Chunk 0 is the parity,
chunks 1 to 15 are data and beta* = v_10. The shortened (20, 12) code has T = 8 and
N = 32. Its chunk 2 holds data at positions 16 to 19 and padding at 20 to 23, and
chunk 3 is all padding.

Subspace polynomials and the novel basis
----------------------------------------

The subspace polynomial of V_j is s_j(x), the product of (x - a) over all a in V_j.
It follows from s_0(x) = x and

    s_(j+1)(x) = s_j(x) (s_j(x) + s_j(v_j)).

s_j is F2-linear, so s_j(x + y) = s_j(x) + s_j(y), and its formal derivative is a
constant (reference paper, Section II, Theorem 1). We use the normalized
s_j-hat(x) = s_j(x) / s_j(v_j), which is 1 at v_j and zero on V_j. The novel basis
is

    X_i(x) = product of s_j-hat(x) over the set bits j of i,

so X_i has degree i, and a polynomial of degree below h is a vector of h novel-basis
coefficients. Because v_0 = 1, X_1(x) = s_0-hat(x) = x.

The derivative of s_j is a constant D_j, and that of s_j-hat is
Dh_j = D_j / s_j(v_j). From the recursion, the linear coefficient of s_(j+1) is that
of s_j times s_j(v_j), so D_j is the product of s_i(v_i) over i < j. The decoder
needs Dh_r, and the model derives both rows from the field polynomial. For m = 16:

.. list-table::
   :header-rows: 1
   :widths: 10 11 11 11 11 11 11 11 11

   * - j
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - s_j(v_j)
     - 0001
     - 0006
     - 0168
     - 47BE
     - B444
     - 4C35
     - E9F1
     - 73AD
   * - Dh_j
     - 0001
     - 7FF2
     - DC6F
     - C041
     - FE55
     - 2D47
     - 3F2D
     - BE74
   * - j
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - s_j(v_j)
     - 368F
     - D8F6
     - 254A
     - 4E55
     - D28F
     - 5BFE
     - 9458
     - 0006
   * - Dh_j
     - 75ED
     - 1A8A
     - 9E47
     - D966
     - EAF4
     - 200E
     - C67D
     - 1557

For m = 8, s_j(v_j) for j = 0 to 7 is 01, 06, 75, 72, E1, 12, 36, 02 and Dh_j is 01, 7A,
20, 29, 1F, C2, E8, 47.

The formal derivative of a novel-basis polynomial follows from the product rule,
because each factor s_j-hat has the constant derivative Dh_j. Coefficient k of the
derivative is

    d'_k = sum over the clear bits j of k (with k + 2^j < h) of Dh_j d_(k + 2^j).

If coefficient i is first multiplied by the product of Dh_j over the set bits j of i,
and result k is divided by the same product for k afterwards, the sum in between is
plain XORs, which is how ev_loc runs it. We count it as (h/2) lg h
XOR butterflies.

Transforms
----------

FFT_h(g, beta) takes the h = 2^l novel-basis coefficients of g and returns its values
at omega_i + beta for i = 0 to h - 1, in that order. IFFT_h(v, beta) is its inverse.
Every job uses offsets whose low l bits are zero (omega_cT, beta*, and v_(q+1) in the
locator), so the points form the coset beta + V_l.

The derivation is the one in the reference paper's section on the FFT in the new
basis. Split g = g_0 + s_(l-1)-hat(x) g_1, where g_0 and g_1 hold the lower and
upper h/2 coefficients. On beta + V_(l-1), s_(l-1)-hat is the constant
w = s_(l-1)-hat(beta), and on the other half of the coset it is w + 1. So the lower
half of the points sees g_0 + w g_1 and the upper half sees that plus g_1, and both
are transforms of size h/2 at offsets beta and beta + v_(l-1).

In place, this gives the butterfly of the hardware. Layer j pairs rows i and
i + 2^j for every i whose bit j is clear, and the pair's block base b is i with bits
0 to j cleared. Its factor is

    w = s_j-hat(omega_b + beta),

the XOR of s_j-hat(v_t) over the set bits t > j of the block's point, because
s_j-hat is F2-linear and zero on V_j. The forward butterfly is a <- a + w b, then
b <- b + a. The inverse butterfly is b <- b + a, then a <- a + w b.

The forward transform runs layers l - 1 down to 0 and the inverse runs 0 up to
l - 1. Each layer works in place, so the layers may be grouped into passes of three
or two in any way that keeps this order. A forward pass over layers L to L + 2 runs
L + 2 first. The m(m - 1)/2 basis images s_j-hat(v_t), t > j, are the constant table
of ev_twid (see the ev_twid chapter, Basis-image table). A transform of h points is (h/2) lg h
butterflies.

For example, FFT_8 on chunk 2 of the (24, 16) code at m = 16 has beta = omega_16 = v_4.
Layer 2 has one block with factor s_2-hat(v_4) = 017C. Layer 1 has blocks at rows 0
and 4, with factors s_1-hat(v_4) = 0078 and s_1-hat(v_4) + s_1-hat(v_2) = 007E.
Layer 0 has blocks at rows 0, 2, 4 and 6, and since s_0-hat(x) = x its factors are
0010, 0012, 0014 and 0016.

Chunks and the syndrome
-----------------------

For a column c, let G_c be IFFT_T(chunk c, omega_cT), the polynomial of degree below
T that matches the column on chunk c (padding rows read as zero). The syndrome is

    S = sum over all chunks c of G_c.

S is exactly the top T coefficients of IFFT_N of the padded column, with constant 1.
The first r layers of the N-point inverse transform are the chunk transforms,
because their factors are s_j-hat(omega_(cT + b)) for j < r. Above layer r every
inverse butterfly writes a + b into its upper row, so after the last layer row
N - T + i holds the plain sum of row i of every chunk. This gives a simple test. A column
is a codeword exactly when S = 0, because the interpolating polynomial of degree
below N then has no coefficients at N - T and above. The model checks S against the
N-point form on random words of every tested size.

ENCODE
------

Chunk 0 is the parity, so S = 0 requires G_0 = sum over the data chunks of G_c, and
the parity is

    parity = FFT_T(sum over c >= 1 of IFFT_T(chunk c, omega_cT), 0).

This is the reference paper's encoding for k/n >= 0.5 (its section on encoding),
extended to shortened codes by reading padding as zero. Chunks that hold only
padding are skipped. A column costs one transform per data chunk plus one, so
(1024, 960) needs 15 inverse and one forward transform of 64 points, which is
3,072 butterflies.

DELTA
-----

The code is linear, so replacing the symbol at data position j by a new value changes
every parity symbol by a fixed multiple of the difference. With g_j the parity of a
column that holds 1 at position j and zeros elsewhere,

    g_j = FFT_T(IFFT_T(unit vector at j - cT, omega_cT), 0),    c = floor(j / T),

and the update of parity row p is

    parity_p <- parity_p + g_j[p] (new - old).

g_j costs two T-point transforms once per job, and each column then needs T
multiplies in the scale stage.

VERIFY
------

VERIFY computes S for every column, chunk by chunk, with the parity chunk included.
A column with S = 0 is a codeword. Locating suspects from a nonzero S is described in
`Key equation, REPAIR and VERIFY location <repair.rst>`__.

RECOVER
-------

RECOVER rebuilds the rows in the erased set B of f <= T shards, in every column. It
works from the syndrome of the received column with the erased rows read as zero.
The stripe part (locator and Forney factors) is computed once, and every column then
takes four kinds of step:

1. S = sum of IFFT_T(chunk c, omega_cT) over every chunk that holds a row that is
   neither erased nor padding, with erased rows read as zero.
2. Omega = IFFT_T(FFT_T(S, beta*) times Lambda_B on beta* + V_r, beta*), with the
   product taken point by point.
3. FFT_T(Omega, omega_cT) for every chunk c that holds an erased row.
4. v_e = F_e Omega(omega_e) for every erased row e.

Derivation
~~~~~~~~~~

Take a codeword, and let e_a be the negative of its symbol at erased position a. The
column with erased rows read as zero is the codeword plus e on B, and since
S(codeword) = 0 we get S = S(e). IFFT_T of a single value e_a on its chunk is the
interpolating polynomial that is zero on the rest of the coset, so

    S(x) = sum over a in B of e_a (s_r(x) - s_r(omega_a)) / (D_r (x - omega_a)),

where D_r is the constant derivative of s_r. On beta* + V_r, s_r(x) is the constant
s_r(beta*). Multiplying by Lambda_B(x), the product of (x - omega_b) over B, gives at
each point of that coset

    Lambda_B(x) S(x) = sum over a in B of e_a (s_r(beta*) - s_r(omega_a)) / D_r times Lambda_B(x) / (x - omega_a).

The right side is a polynomial of degree below f. Omega is the polynomial of degree
below T that matches Lambda_B S on the T points of the coset, so Omega equals the
right side and has degree below f. In other words,
Omega = Lambda_B S mod (s_r(x) - s_r(beta*)). At an erased point omega_e every term
but one vanishes, and the remaining one holds Lambda_B'(omega_e). Since the erased
symbol is v_e = -e_e,

    v_e = F_e Omega(omega_e),    F_e = Dh_r / (s_r-hat(omega_e + beta*) Lambda_B'(omega_e)).

The denominator never vanishes. omega_e + beta* has bit lg N set, and lg N > r,
so it is not in V_r. The coset term s_r-hat(omega_e + beta*) only depends on the
chunk of e, and it is s_r-hat(omega_cT) + s_r-hat(v_lgN). For (4096, 2048) at m = 16,
Dh_11 = D966 and s_11-hat(v_12) = 7D0B, so an erased row e in chunk 0 has
F_e = D966 / (7D0B Lambda_B'(omega_e)).

Erasure locator
~~~~~~~~~~~~~~~

Lambda_B has degree f and so up to T + 1 coefficients. On the beta* coset X_T(x) =
s_r-hat(x) is the constant s_r-hat(beta*), so its coefficient T is folded into
coefficient 0 before the T-point transform:

    lambda_0 <- lambda_0 + lambda_T s_r-hat(beta*),    values = FFT_T(lambda_0 .. lambda_(T-1), beta*).

Lambda_B is built by a product tree of transform-domain products, with
L = ceil(lg f) and the leaves padded to 2^L with the constant 1:

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Step
     - Work
     - Butterflies
   * - level 1
     - values of (x + omega_a)(x + omega_b) on V_2, formed directly for each pair
     - none
   * - level q to q + 1, for q = 1 to L - 1
     - each child's values on V_(q+1) are brought back with IFFT at 0 and evaluated
       on v_(q+1) + V_(q+1) with FFT, both of 2^(q+1) points, then the pair is
       multiplied point by point
     - 2^(q+1) (q + 1) per child
   * - root
     - IFFT of 2^(L+1) points at 0 gives the coefficients
     - 2^L (L + 1)
   * - coset values
     - fold as above, then FFT_T at beta*
     - (T/2) r
   * - derivative
     - formal derivative of the lowest min(2^(L+1), T) coefficients, plus
       lambda_T Dh_r into coefficient 0
     - (h/2) lg h XOR
   * - values of Lambda_B'
     - one FFT_N at 0 over all positions
     - (N/2) lg N
   * - Forney factors
     - one inversion per erased row
     - none

A child that is all padding stays the constant 1 and needs no transform. With a
single erasure, Lambda_B = omega_b X_0 + X_1 directly. Note that the forward
transform of Lambda_B' only has T nonzero coefficients, so its layers above r just
copy, and per-chunk transforms of the chunks holding erasures would give the same
values for less. The count above keeps the one N-point transform.

Omega check
~~~~~~~~~~~

After RECOVER has written the rows in B, the corrected column is a codeword exactly
when Omega has degree below f, that is, when coefficients f to T - 1 of Omega are
zero. This is the post-correction check, and it needs no second syndrome pass.

If Omega has degree below f, the values v_e written for B have a syndrome whose Omega
is again Omega (by Lagrange interpolation over the f erased points), so the two
syndromes agree on the beta* coset, where Lambda_B has no root. Both have degree
below T, so they are equal, and the corrected column has S = 0. Conversely, if the
corrected column has S = 0, then S of the received column equals the syndrome of the
written values alone, whose Omega has degree below f by the derivation above. With
f = T the check always passes, as it must for an MDS code, and with f = 0 it requires
S = 0.

Butterfly counts
----------------

The model counts every butterfly of its transforms and the XOR butterflies of the
derivative. The bound is the count over 16 butterflies per cycle. Columns of one
stripe cost the same whatever their data, so the RECOVER total is the locator plus
2,048 times one column. Shards are 4 KiB, which is 2,048 columns at m = 16.

.. list-table::
   :header-rows: 1
   :widths: 46 22 18

   * - Workload
     - Butterflies
     - Cycles at 16
   * - ENCODE (1024, 960), whole stripe
     - 6,291,456
     - 393,216
   * - RECOVER (4096, 2048), chunk 0 erased, locator
     - 337,920
     - 21,120
   * - RECOVER (4096, 2048), one column
     - 45,056
     - 2,816
   * - RECOVER (4096, 2048), whole stripe
     - 92,612,608
     - 5,788,288

A RECOVER column here is one syndrome transform (chunk 1, since chunk 0 is all
erased), the two transforms at beta* and one forward transform on chunk 0, each of
2,048 points. The locator is 266,240 butterflies of product tree, 24,576 for the
root, 11,264 for the coset values, 11,264 XOR butterflies of derivative and 24,576
for the values of Lambda_B'. The RECOVER target of 1.3 times the bound is measured
against 5,788,288 cycles.

Proofs
------

``make test`` runs the model proofs. They are compiled once into
``build/model/ev_model_proof``, each run prints its own PASS or FAIL line, and a
crash, a time-out, a nonzero exit or a missing PASS line fails the target. Seeds are
fixed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - What it shows
   * - ``model-fft``
     - Table products equal schoolbook products, and the basis images match s_j
       evaluated directly. FFT then IFFT is the identity and FFT agrees with direct
       evaluation of the novel-basis polynomial, for every size up to 1,024 at
       m = 16 and 128 at m = 8, at offset 0, aligned cosets and arbitrary offsets.
       Monomial conversion and the formal derivative agree with the monomial basis.
   * - ``model-encode``
     - ENCODE is systematic with S = 0 and S equals the N-point form, for n a power
       of two, shortened n and n not a multiple of T, T from 1 to 2,048, at m = 8
       and m = 16 up to (4096, 2048). Parity equals that of codewords built by
       direct monomial evaluation of Q(x) Z(x), with Z zero on the padding. Up to T
       random errors always give S != 0. DELTA equals re-encoding.
   * - ``model-recover``
     - Every erasure pattern of up to T rows is recovered exactly and passes the
       check, at m = 8 on (16, 8), (16, 12), (16, 14), (9, 8), (12, 8), (10, 6) and
       (14, 10), and at m = 16 on (16, 8). Random patterns up to (4096, 2048),
       including all parity erased, exactly T erased and T = 1, 2 and 4, and three
       columns of a (4096, 2048) stripe with chunk 0 erased. The Omega check equals
       S = 0 of the corrected column on random columns with errors outside B (both
       outcomes occur, and some columns miscorrect to another codeword and pass), and
       a corrupted corrected row, decoded again without it in B, always fails.
   * - ``model-count``
     - Prints the counts above and checks that the ENCODE count is one transform per
       chunk and that every RECOVER column costs the same.
   * - ``model-galois``
     - ``dv/model/galois_check.py`` checks with galois's own arithmetic that the
       ENCODE and RECOVER words with n <= 64 written by the two runs above are
       evaluations of a polynomial of degree below N - T, that ENCODE keeps the data
       and that RECOVER keeps every row outside B. A missing galois or word file
       fails.

The whole set takes about 50 s on eight cores, compile included. The compile is most
of it, then the galois check (galois compiles its kernels on first use) and the
exhaustive RECOVER patterns.
