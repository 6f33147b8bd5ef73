ev_xform
========

ev_xform is the butterfly array. It has LANES lanes, and each lane holds one
GF(2^m) multiplier with its XORs. ev_seq hands it one pass at a time. A pass sweeps
a region of the scratchpad or the parity buffer once, runs up to three
consecutive layers of an additive FFT on every access group and writes the group
back, so a transform of 2^l points costs ceil(l / 3) sweeps instead of l. Two groups
are kept in flight at once, because a layer's result comes out of the lane two cycles
after it went in, and with them the lanes complete LANES butterflies every cycle.

Passes
------

A pass (``pass_t``) names its rows, columns and layers. It covers rows
``row_base`` to ``row_base + 2^lg_size - 1`` and columns 0 to ``col_count - 1`` of a
tile of 2^``lg_cols`` columns, and runs layers ``first_layer`` to
``first_layer + num_layers - 1`` of a transform of 2^``lg_size`` points on the coset
``beta + V_lg_size``. We call i = row - row_base the row offset. The butterfly of
layer j pairs offsets i and i + 2^j (bit j of i clear) with the factor
s_j-hat(omega_b + beta), where b is i with bits j and below cleared, exactly as the
reference model's ``ev_fft`` does:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Mode
     - Butterfly on (a, b) = (x[i], x[i + 2^j])
     - Layer order inside the pass
   * - ``XfForward``
     - a = a + w b, then b = b + a
     - descending (top layer first)
   * - ``XfInverse``
     - b = b + a, then a = a + w b
     - ascending
   * - ``XfXor``
     - b = b + a (no multiply)
     - ascending
   * - ``XfScale``
     - every symbol of row r times the factor of r from the scale port, or with
       ``scale_accum`` the symbol plus that factor times row 0 of the buffer
       port at the same column
     - no layers (two lane steps, a side then b side)

A pass with ``num_layers`` = 0 copies its rows. ev_seq uses it (with ``XfXor``) for
T = 1, where a chunk is a single row. The coset offset must have bits ``lg_size`` - 1
to 0 clear, as every coset offset of the design has, because ev_twid ignores the
bits of a point at and below each factor's layer.

The source is the scratchpad half ``half`` (``XfSrcSpad``) or the parity buffer
(``XfSrcPbuf``). The destination is one of these:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``dst``
     - Result goes to
   * - ``XfDstSpad``
     - the scratchpad half ``half``, at the source addresses when the source is
       the scratchpad (in place)
   * - ``XfDstPbuf``
     - the parity buffer, overwritten
   * - ``XfDstPbufAccum``
     - the parity buffer, XORed into what it holds (read ahead of the write at
       the same addresses)
   * - ``XfDstWrite``
     - the write stream to ev_wdma, as row beats

The scratchpad is addressed at row ``row_base + i`` and the parity buffer at row
i, so a chunk that sits at rows cT to cT + T - 1 of a tile accumulates into parity
rows 0 to T - 1. Write-stream beats carry row ``row_base + i``.

Access groups
-------------

An access is eight slots of LANES/4 adjacent columns, 2 x LANES symbols in all, and
touches every bank of the half once (symbol s is slot s / (LANES/4), column offset
s mod (LANES/4)). We write c = lg(LANES/4), and a column block is LANES/4 columns
starting at a multiple of LANES/4. The pass's layers decide which rows and blocks
share an access. Each shape below is one of those proven conflict-free for the bank
map, and every slot is always enabled.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Shape (L = first_layer)
     - Used for
     - Slot q = (q2 q1 q0)
   * - three-layer
     - ``num_layers`` 3
     - row bits L, L + 1, L + 2 = q0, q1, q2, one column block
   * - two-layer
     - ``num_layers`` 2, L >= 1
     - row bits L, L + 1 = q0, q1 and row bit L - 1 = q2, one column block
   * - two-layer at 0
     - ``num_layers`` 2, L = 0
     - row bits 0, 1 = q0, q1, column bit c + 2 = q2
   * - one-layer
     - ``num_layers`` 1
     - row bit L = q0, column bits c + ((L + 1) mod 3), c + ((L + 2) mod 3) =
       q1, q2
   * - copy
     - ``num_layers`` 0
     - one row, column bits c, c + 1, c + 2 = q0, q1, q2 (2 x LANES adjacent
       columns)

Layer k of the pass (k = 0 for ``first_layer``) pairs the slots that differ in q
bit k, so every lane sees the same routing whatever the shape. The two-layer shape
reads four rows more than its two layers need (row bit L - 1), and the two-layer at
0 and one-layer shapes read several column blocks, to fill the eight slots. All
columns of an access share the same factors, which ev_twid forms from the group's
first row: at most 7 for three layers.

The group address generator walks the groups with the column blocks fastest and
the rows outermost, so the eight (or four, or two) rows of one group are finished
across a whole beat of columns before the next rows start. It steps through the
row and block bits that the shape leaves free with a masked increment (the next
value is ((x | shape_bits) + 1) & ~shape_bits), so there is no search and no divide.
A three-layer or two-layer pass at L >= 1 covers ceil(col_count / (LANES/4))
column blocks, the other shapes the same count rounded up to a multiple of eight.
Columns from ``col_count`` up to that limit are transformed and written back like
the others. The tile must be at least 2 x LANES columns wide.

For example, with 16 lanes a three-layer pass at L = 3 of a 64-point transform over
10 columns has eight row sets (row bits 0 to 2) of three accesses each (blocks 0, 1
and 2), 24 groups in all. The first group reads rows 0, 8, 16, ..., 56 of columns 0
to 3.

Lanes and routing
-----------------

Lane l works on column offset e = l mod (LANES/4) and slot pair u = l / (LANES/4),
which at pairing bit k is the slot pair (qa, qa + 2^k), qa being u with a zero
inserted at bit k. A lane has two stages. Stage one registers a, the sum a + b (or
b, or zero), the multiplier operand and the factor. Stage two forms p = w x operand
and the two outputs:

.. list-table::
   :header-rows: 1
   :widths: 16 24 30 30

   * - Step
     - Operand
     - a out
     - b out
   * - forward
     - b
     - a + p
     - (a + b) + p
   * - inverse
     - a + b
     - a + p
     - a + b
   * - XOR
     - not loaded
     - a
     - a + b
   * - scale a
     - a
     - p
     - b
   * - scale b
     - b
     - a
     - p
   * - accumulate a
     - d
     - a + p
     - b
   * - accumulate b
     - d
     - a
     - b + p

Precomputing a + b in stage one leaves one multiply and one XOR in stage two, the
amount a 360 MHz stage on ASAP7 can take. The operand and factor registers load
only when their step multiplies, and no lane register loads without a group, so an
idle lane does not toggle.

The lane inputs come through a fixed routing network. The first step of a group
takes its symbols from the read data, and every later step takes them from the
stage-two registers of the previous step, regrouped from one pairing bit to the
next (for a forward three-layer pass the pairing bits are 2, 1, 0, for an inverse
one 0, 1, 2). After the last step the result is put back in slot order. A scale pass
uses two steps on pairing bit 0, the first scaling the a side and the second the b
side, with the eight factors of the access's rows. An accumulating scale step takes
its operand from a third lane input d, the added row, which comes straight from the
buffer-port read data in the first step and from the phase's accumulate hold in the
second.

Factors
-------

Factor slots follow ev_twid's heap order. At pairing bit k of a pass of n layers, the
lane with slot pair u uses factor 2^(n - 1 - k) - 1 + (u >> k), with the bits of
u >> k above n - 2 - k dropped (they are row or column bits outside the pass). The
twiddle request carries the lowest layer, n and the point omega(i0) + beta, where i0
is the row offset of the group's first row (pass bits clear). ev_xform sends no
twiddle request for ``XfXor``, ``XfScale`` or zero layers.

Schedule
--------

The array port of a half and the parity-buffer port are one-port banks, and every
access touches every bank, so a port can take one read or one write per cycle. We run
each pass on a fixed frame of F = 2S cycles, where S is the number of lane steps per
access rounded up to two (S = 3 for three layers, otherwise 2). Two groups, phase 0
and phase 1, start in the first two cycles of each frame. With their reads in frame
cycles 0 and 1 and their writes in frame cycles 2 and 3, the ports never see a read
and a write in one cycle:

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - Pass
     - Frame
     - Reads, writes
     - Butterflies
   * - three layers
     - 6 cycles
     - 2, 2
     - LANES per cycle
   * - two layers, scale
     - 4 cycles
     - 2, 2
     - LANES per cycle (scale: 2 x LANES symbols per 2 cycles)
   * - one layer, copy
     - 4 cycles
     - 2, 2
     - LANES per 2 cycles (the port is the limit)

A group's timing is fixed by its start cycle g (the cycle its context leaves the
address generator), the read latency R and the twiddle latency Tw = ``TwidLatency``
(and Ts = ``ScaleLatency``). The two array ports can have different latencies, R_s =
``SpadReadLatency`` for the scratchpad and R_b = ``BufReadLatency`` for the buffer
port, and R is the larger of the two. The group's read age is a = max(1, Tw + 2 - R,
Ts + 2 - R), so the factors arrive one cycle before the data. A port with latency
R_p reads at g + a + (R - R_p), so the data of either port arrives at g + a + R and
the first step issues in that cycle. Step t issues at g + a + R + 2t, and the result
of the last of the n steps (n = 0 for a copy) is captured in the phase's result
register at the end of cycle g + a + R + 2n. A write to a port leaves at
g + a + (R - R_p) + D_p, with D_p the smallest value of at least R_p + 2n + 2 for
which D_p mod F = 2, so each port sees its writes two frame cycles after its own
reads. With R_s = R_b = 3 and Tw = 2 (the values of ev_spad and ev_twid) this gives
a = 1 and:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Three-layer pass, group A at g = 0, group B at g = 1
   * - 0, 1
     - Groups A and B leave the address generator.
   * - 1, 2
     - Reads of A and B, twiddle requests of A and B.
   * - 3, 4
     - Factors of A and B arrive and are held per phase.
   * - 4, 5
     - Data of A and B arrive. A and B issue their first step (pairing bit 0 for an
       inverse pass).
   * - 6, 7
     - Second steps of A and B. Groups C and D leave the address generator.
   * - 8, 9
     - Third steps of A and B. Reads of C and D.
   * - 10, 11
     - Results of A and B captured in the result registers. First steps of C and D.
   * - 15, 16
     - Writes of A and B (frame cycles 3 and 4, reads are in 1 and 2).

D is 14 for three layers and 10 for two layers, one layer and scale, and 6 for a
copy, so a three-layer group takes 15 cycles from address to write. At most one group
issues a step in any cycle, because two groups that start in one frame issue one
cycle apart and groups of different frames are F cycles apart.

When ev_fix sits on the scratchpad path, ev_top builds ev_xform with R_s = 7 and a
scratchpad write latency of 5 (ev_fix's four stages), and the buffer port with 5 and
2 (ev_seq's request and answer registers around every store behind it). Then R = 7,
the buffer port reads two cycles after the group's read age, and a three-layer group
writes the scratchpad 21 cycles after its address and the buffer port 17 cycles after
it.
The frames and the butterfly rate stay the same, and every pass takes about ten
cycles longer to drain and settle.

For ``XfDstPbufAccum`` the parity buffer is read at the group's addresses x frames
after the buffer port's read age, in the frame cycles of its reads, with
x = floor((D_b - 2 - R_b) / F) (1 for three or two layers at R_b = 3, 0 for a copy), and
the data waits in the phase's accumulate register for the write. So the parity
buffer sees two reads and two writes per frame in separate cycles. A source in the
parity buffer cannot be combined with accumulation, because that would need four
parity-buffer reads per frame.

Write stream
------------

With ``XfDstWrite`` the results go to the transposer instead of a bank. A beat is
``beat_syms`` = 512/m adjacent columns of one row, starting at a multiple of
``beat_syms``. ev_wdma writes best when the beats of one row come back to back, so the
transposer collects a block, that is, every access of one row set over a window of
columns, and once the block is complete it sends the block row by row. A block has the
rows of the shape's row set (eight for the three-layer and two-layer shapes, four for
the two-layer shape at 0, two for one layer, one for a copy). Its window is
``XformRunBeats`` beats wide, at least one beat and at least 2 x LANES columns, and a
pass with fewer columns gets a narrower window. The address generator walks the column
blocks of a row set fastest, so the accesses of one block follow each other.

Runs
~~~~

The order of the beats is the contract with ev_wdma. Beat b of a row (columns b x
``beat_syms`` onwards) belongs to group b / ``XformRunBeats``. The transposer sends the
rows of a block one after another and the beats of each row in column order, and
because every window starts at a multiple of its width, which is a multiple of
``XformRunBeats`` beats, every group arrives whole, with no other beat between its
beats. Beats whose first column is at or beyond ``col_count`` are not sent, and the last
beat of a row has ``sym_en`` low for the columns from ``col_count`` on, so a pass sends
exactly 2^``lg_size`` x ceil(``col_count`` / ``beat_syms``) beats. ev_wdma writes each
group as one burst, cut only at the end of the shard and at 4 KiB pages.

For example, ev_top builds the default configuration with ``XformRunBeats`` = 32. The
last forward pass of a (1024, 960) tile with 4 KiB shards (64 rows by 1,024 columns,
three layers at layer 0) has eight row sets, and the whole width of a row set, 32 beats,
is one block. Each of its rows leaves as 32 consecutive beats, which ev_wdma writes as
one 2 KiB burst. A tile of N = 4,096 rows at 4 KiB shards has 32 columns, so each of its
rows is a single beat, and no block depth can give it longer bursts.

Block buffer
~~~~~~~~~~~~

Blocks are kept in eight one-port RAM banks (``ev_ram_1p`` tiles onto macros in the
layout build). A word is the LANES/4 symbols that one slot of an access carries for one
row (64 bits in the default build), so a slot is always written whole, which suits the
macros, which have no write mask. Within a block, let r be the row index in the row set
(0 to 7, slot q's row index is q masked to the shape's rows) and c the column block
counted from the start of the window. The word of (r, c) goes to bank (c mod 8) XOR
skew(r) at word row c / 8 of row r, where skew(r) = 7 r0 XOR 2 r1 XOR 4 r2:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Shape
     - The eight slots of an access
   * - three-layer, two-layer
     - one column block, rows 0 to 7. skew is one-to-one on three bits.
   * - two-layer at 0
     - rows 0 to 3 and column block bit 2. skew(0..3) = 0, 7, 2, 5 differ in bits
       0 and 1, and bit 2 separates the blocks.
   * - one layer
     - rows 0 and 1 and two of the three low column block bits. skew(1) = 7 lies
       outside the span of any two of them.
   * - copy
     - row 0 and column blocks 8a to 8a + 7.

So every access writes each bank exactly once, all in one cycle. A beat of row r is
``beat_syms`` / (LANES/4) consecutive words, which lie in different banks at one address
when there are at most eight of them. With fewer than 16 lanes at m = 16 (fewer than 32 at
m = 8) a beat is read in parts of eight words, and the parts are gathered into a
register. With 32 lanes at m = 16 a word row holds two beats and a read touches four
banks. For example, in the default build the word of row index 3 (skew 5) and window
column block 10 is in bank 2 XOR 5 = 7 at word row 1 of row 3.

The word address is ((block x 8 + r) x 2^d) + c / 8, where 2^d word rows per row is the
pass's block depth, the smallest power of two that holds the pass's columns (one word
row is 2 x LANES columns), within the window. Each bank has room for two blocks of the
greatest depth, and for as many shallower blocks as a three-layer pass needs to run
at full rate, up to four. A pass uses as many blocks as fit at its depth, up to four:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Default build, ``XformRunBeats`` = 32
     - Columns of the pass
     - Blocks
   * - depth 32 word rows (32 beats per row)
     - 513 or more
     - 2
   * - depth 16 word rows or less
     - up to 512
     - 4

The RAM is then 512 words of 64 bits per bank, 256 Kib in all.

The address generator reserves a block before it starts the first access of a block, and
a block is free again once its last line has been read, so backpressure on
``beat_ready_i`` stalls the pass only at the start of a block and nothing in the lane
pipeline ever waits. Which block is written next and which is read next follow a ring,
and both restart at the first block whenever no block is reserved, so a pass of another
depth starts from a clean ring.

Timing
~~~~~~

A write-stream group's result is captured in the phase's result hold, as for the other
destinations, and written to the banks from there one cycle later, which keeps the bank
select off the lane output. Writes have the banks first. A line is read in a cycle
without a write, and its words come back one cycle later, are put back in column order
(the same skew) and go into a beat FIFO of two entries (three at 32 lanes and m = 16,
where each access brings two beats). A line is only read while its FIFO entry is free,
counted from the read to the beat's handshake, so a full FIFO holds the reads and never
drops a beat. A three-layer pass brings one access every three cycles and leaves four of
every six cycles for reads, which is at least as fast as the beats come, and the spare
blocks absorb the drain of the last one.

Masking and scaling
-------------------

With ``mask_bad_rows``, a symbol whose row is set in ``bad_rows_i`` reads as zero.
RECOVER sets it on the first inverse pass of each chunk, whose rows differ only in
row bits 0 to 2, so the eight mask bits of an access come from one byte of the
bitmap. The byte is selected and registered before the data arrive. A masked pass
must have every pass row bit below bit 3. ``bad_rows_i`` must not change while a
masked pass runs.

An ``XfScale`` pass asks for the factors of its eight slot rows on the scale port
(``scale_req_valid_o``, ``scale_req_row_o``) and takes them from ``scale_factor_i``
exactly ``ScaleLatency`` cycles later. The rows are scratchpad rows
(``row_base + i``). ev_top connects the port to ev_loc's scale table, which holds
the locator's values on the beta* coset after LocBuild and g_j after LocDelta. The
Forney factors do not use this port, because ev_fix applies them on the scratchpad
request path. The unit testbench drives the port itself. A scale pass uses the
access shape of its ``num_layers`` and ``first_layer``, and three layers at 0 is the
natural choice when ``lg_size`` >= 3.

DELTA uses an accumulating scale pass (``scale_accum``). Each symbol x at (row,
column) becomes x + factor(row) d(column), where d is row 0 of the buffer port (the
store that ``buffer`` selects, ev_seq's parity buffer for DELTA, which holds new - old
there). The factors come from the scale port as above (g_j from ev_loc). The source
must be the scratchpad and the destination the scratchpad or the write stream, so the
buffer port carries only the reads of d. For each group, d is read at the buffer
port's read age as one access of row 0 over the aligned window of eight column blocks
that holds the group's blocks, one block per slot. That access touches every bank
once whatever the shape, because row 0 has fold3 = 0 and the slots cover eight
consecutive blocks. Slot q of the group then takes its d from window slot (block of
q) mod 8, a select registered with the read mask, and the phase's accumulate hold
keeps the selected row for the second lane step. The pass has the scale pass's frame
and rate. For example, at 16 lanes a three-layer accumulating pass over rows 0 to 7
reads d at columns 0 to 31 of row 0 for the group of columns 8 to 11 and gives all
eight slots window block 2.

Pass completion
---------------

``pass_ready_o`` is high only when ev_xform is idle. A pass takes one cycle to be
registered and one for setup, and then its groups start. After the last group,
ev_xform waits until every write has left (and, for a write-stream pass, every beat
has been accepted), then the larger of ``SpadWriteLatency`` and ``BufWriteLatency``
more cycles, and then pulses ``pass_done_valid_o`` for one cycle. A write presented
to a port in cycle t is seen by any read presented to the memory behind it in cycle
t + its write latency or later (1 for ev_spad and the parity buffer, 5 for the
scratchpad through ev_fix and 2 for a store behind ev_seq's request register), so
whatever ev_seq issues after ``pass_done_valid_o`` sees the whole pass.
Passes never overlap, which costs about 20 cycles per pass, a fraction of a
percent of a pass over a tile. ``busy_o`` is high from the accepted pass to its
``pass_done_valid_o``.

During reset, and in the first cycle after it, ``pass_ready_o`` is low, and every
valid output is low during reset. A reset in mid-pass drops the pass without a
``pass_done_valid_o``. The writes it had already issued stay in the memories.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Registers
     - Size
     - Default build (m = 16, 16 lanes)
   * - lane stage one and two
     - LANES x 6 x m
     - 1,536
   * - factor hold, two phases
     - 2 x 8 x m
     - 256
   * - result and accumulate hold, two phases each (the accumulate hold also
       keeps d of an accumulating scale pass)
     - 4 x 2 x LANES x m
     - 2,048
   * - d window select
     - 8 x 3
     - 24
   * - group context pipeline
     - a + D stages (three layers) of a group's row, block and place in its
       block
     - 15 x 32
   * - request registers (scratchpad, parity buffer)
     - 2 x ``arr_req_t``
     - about 1,500
   * - transposer beat FIFO, and row, column and enables of the line being read
     - 2 x ``row_beat_t`` (3 at 32 lanes and m = 16), plus about 60
     - 1,210
   * - transposer block state (row, window, beats, full) of four blocks
     - 4 x 34
     - 136
   * - transposer part gather (fewer than 16 lanes at m = 16)
     - (parts - 1) x 8 words
     - 0

The transposer's blocks are in RAM (see Write stream): eight ``ev_ram_1p`` banks
of LANES/4 x m bits, 512 words each in the default build with ``XformRunBeats`` = 32
(256 Kib, two 256 x 64 macros per bank), and 512 words of 16 bits in the
layout build (4 lanes, ``XformRunBeats`` = 8, two 512 x 8 macros per bank). By the
rows above, the default build has about 7,700 flops, against about 14,500 when the
blocks were kept in flops.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``ev_xform``
     - Unit top: request registers, read mask, routing network, factor, result
       and accumulate holds.
   * - ``ev_xform_ctrl``
     - Pass controller: pass register and setup, frame counter, group start,
       context pipeline and its event taps, drain and ``pass_done``.
   * - ``ev_xform_agen``
     - Group address generator: row set and column block counters.
   * - ``ev_xform_lane``
     - One lane: two stages around one multiplier.
   * - ``ev_gf_mul``
     - GF(2^m) multiplier: carry-less product and reduction as balanced XOR
       trees.
   * - ``ev_xform_transpose``
     - Write-out transposer: the block RAM in eight skewed banks, the block ring,
       the line walk and the beat FIFO.
   * - ``ev_xform_pkg``
     - Shape and lane-step encodings, slot pairing and the group read age, shared
       by the modules above.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``EvCfgDefault``
     - Build configuration (m, LANES, lg_n_max, sizes).
   * - ``SpadReadLatency``
     - 3
     - Cycles from a scratchpad read to its data (7 with ev_fix on the path, as
       ev_top builds it).
   * - ``SpadWriteLatency``
     - 1
     - Cycles from the last scratchpad write to the earliest
       ``pass_done_valid_o`` (5 with ev_fix on the path).
   * - ``BufReadLatency``
     - 3
     - Cycles from a buffer-port read to its data (5 in ev_top, with ev_seq's
       request and answer registers).
   * - ``BufWriteLatency``
     - 1
     - Cycles from the last buffer-port write to the earliest
       ``pass_done_valid_o`` (2 in ev_top).
   * - ``TwidLatency``
     - 2
     - Cycles from a twiddle request to its factors.
   * - ``ScaleLatency``
     - 2
     - Cycles from a scale request to its factors (``TwidLatency`` by default).
   * - ``XformRunBeats``
     - 1
     - Widest block window in beats, and the group of beats of a row that is sent
       back to back. A power of two, the same value as ev_wdma's (32 from ev_top at
       the default build).
   * - ``arr_req_t``, ``arr_rsp_t``, ``row_beat_t``, ``twid_req_t``,
       ``twid_rsp_t``, ``pass_t``, ``pass_done_t``
     - ``logic``
     - Structs from ``EV_TYPEDEF_ALL(Cfg)``.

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
   * - ``pass_valid_i``, ``pass_ready_o``, ``pass_i``
     - in, out, in
     - One pass (``pass_t``) per transfer, executed in order.
   * - ``pass_done_valid_o``, ``pass_done_o``
     - out
     - One-cycle pulse with the pass's tag once its last write has landed.
   * - ``spad_req_valid_o``, ``spad_req_o``
     - out
     - Scratchpad array access (``arr_req_t``), no backpressure.
   * - ``spad_rsp_i``
     - in
     - Scratchpad read data, ``SpadReadLatency`` cycles after the read.
   * - ``pbuf_req_valid_o``, ``pbuf_req_o``, ``pbuf_rsp_i``
     - out, out, in
     - Buffer-port access (the store named by ``buffer``), same protocol
       (``half`` is 0), data ``BufReadLatency`` cycles after the read.
   * - ``twid_req_valid_o``, ``twid_req_o``
     - out
     - Twiddle request to ev_twid (``twid_req_t``).
   * - ``twid_rsp_i``
     - in
     - Seven factors, ``TwidLatency`` cycles after the request.
   * - ``scale_req_valid_o``, ``scale_req_row_o``
     - out
     - Rows of the eight slots of a scale access.
   * - ``scale_factor_i``
     - in
     - Their factors, ``ScaleLatency`` cycles after the request.
   * - ``beat_valid_o``, ``beat_ready_i``, ``beat_o``
     - out, in, out
     - Write stream to ev_wdma (``row_beat_t``).
   * - ``bad_rows_i``
     - in
     - One bit per row, 2^lg_n_max bits, read by masked passes.
   * - ``busy_o``
     - out
     - A pass is in progress.

Assertions
----------

Every module ends with its concurrent assertions, checked in simulation with
``--assert``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Property
   * - ``ev_xform``
     - An accepted pass is legal: ``row_base`` a multiple of 2^``lg_size``,
       ``beta`` with bits ``lg_size`` - 1 to 0 clear, the layers inside
       ``lg_size``, ``col_count`` from 1 to 2^``lg_cols``, 2^``lg_cols`` >= 2 x
       LANES, no accumulation from a parity-buffer source, a masked pass with its
       row bits below 3, a one-layer write-out at first layer 0, ``scale_accum``
       only in a scale pass from the scratchpad to the scratchpad or the write
       stream. No read and write of one port in one cycle, at most one
       buffer-port access per cycle, every
       scratchpad access in the pass's half, no lane step on unknown data.
   * - ``ev_xform_ctrl``
     - The pass input holds valid and payload until ready. Groups start only in
       the first two frame cycles, at most one lane step issues per cycle and the
       registered step matches the pipeline. ``pass_done_valid_o`` lasts one cycle
       and comes with an empty pipeline, which is also empty whenever the
       controller is idle.
   * - ``ev_xform_agen``
     - No group is taken after the last one, the counters never hold a shape bit
       and the column block stays below the pass's limit.
   * - ``ev_xform_lane``
     - The operand and factor registers hold when a step does not multiply, and
       a step always has a known operation.
   * - ``ev_xform_transpose``
     - No block is written while it drains or without a reservation, no more
       blocks are reserved than fit at the pass's depth, no block is released
       twice, every access writes each bank exactly once, the beat FIFO never
       overflows and sends no beat that no read counted, and ``beat_o`` holds
       valid and payload until ready.

Verification
------------

The testbench in ``dv/unit/xform`` connects ev_xform to the design's own
``ev_bank_array`` (one per scratchpad half and one for the parity buffer) and
``ev_twid``, and to a beat sink with random backpressure. In the configurations with
a fix latency, the scratchpad requests go through ev_fix in ``FixForney`` mode with
every row in B, whose Forney factors the testbench serves as 1 exactly two cycles
after each request and as random data in every other cycle, so that the scratchpad
port has latencies 7 and 5 and the buffer port 3 and 1. Behavioural models of the
array ports and of ev_twid run beside them. The array model stores symbols per bank
through ``ev_pkg::bank_of`` and ``ev_pkg::bank_word_of``, checks every access for bank
conflicts, tile bounds and the pass's half, and its read data and the twiddle model's
factors (from the reference model's ``ev_fft::factor``) are compared with the units'
on every read and every request. Configurations with other latencies than the
package's run on the models alone.

A pass planner splits each transform with the rule that ev_seq uses (l = 3a + b: a
three-layer passes for b = 0, plus a two-layer pass at the top for b = 2, a - 1
three-layer passes plus two two-layer passes at the top for b = 1, one one-layer pass
for l = 1, inverse passes bottom-up and forward passes top-down). Expected values
come from the reference model's layer functions (``ev_fft::fft_layer`` and
``ifft_layer``) applied to every column that a pass touches, and the whole
transform is also compared with the model's ``fft`` and ``ifft`` on the columns below
``col_count``. An accumulating scale adds the model's product of the row factor and
the parity buffer's row 0 at that column. After every job the whole of both halves
and the parity buffer must
match the expected image, so a write to a wrong place is caught too.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Contents
   * - ``smoke``
     - An inverse and a forward transform in place, an accumulating inverse and a
       write-out from the parity buffer.
   * - ``sizes``
     - For every size from 2 to 2^lg_n_max points: chunk inverse to the parity
       buffer, accumulating inverse, parity forward with write-out under
       backpressure, forward in place, masked inverse, forward write-out.
   * - ``modes``
     - XOR transforms, inverses from the parity buffer to the scratchpad, scale
       and copy passes on every legal shape and destination, one-layer passes
       above layer 0.
   * - ``accum``
     - Accumulating scale passes on every shape a scale pass can take for
       2^``lg_size`` from 1 to 2,048 (up to 2^lg_n_max), in place and to the
       write stream, with and without the read mask, under backpressure.
   * - ``random``
     - 40 jobs with random mode, size, source, destination, mask, coset offset,
       tile width, column count, accumulating scale, pass gaps and beat
       backpressure.
   * - ``reset``
     - Reset in mid-pass (in place and write-out), idle outputs during reset, and
       a new pass presented in the cycle the reset ends.
   * - ``perf``
     - Butterflies per cycle of long passes, which must be LANES for three-layer
       and two-layer passes and LANES/2 for one-layer passes.
   * - ``runs``
     - Write-out of every shape (three layers at 0 and 3, two layers at 1 and at
       0, one layer, copy) at column counts around one beat, one run and several
       runs, under four levels of backpressure down to 5 %. Besides the data, the
       testbench checks every beat against the run rule: a beat that is not the
       first of its group must follow the previous beat of its row, and a group
       must be complete before another starts. With ``XformRunBeats`` above 1 it
       also requires a run of full length to have been seen.

Every configuration runs every test (``make test-xform-<config>``). ``make test``
runs the default build (m = 16, 16 lanes) with and without ev_fix on the path, each
with ``XformRunBeats`` = 1 and 32. ``make sweep-xform`` runs m = 16 and m = 8 at 4, 8,
16 and 32 lanes, three configurations with other read, twiddle and scale latencies
(5, 4, 3 and 1, 1, 1 and 2, 4, 1), seven with ev_fix on the path (m = 16 at 4, 8, 16
and 32 lanes, m = 8 at 4 and 32 lanes, and 8 lanes with latencies 1, 1, 1), all of
these with single beats, and ten with runs: 32 beats at 16 lanes with and without
ev_fix, 2, 8 and 64 beats at 16 lanes, 8 beats at 4, 8 and 32 lanes (the last with
ev_fix) at m = 16 and at 4 and 32 lanes at m = 8, 28 in all.

Measured results
----------------

Butterflies per cycle in the default build with ``XformRunBeats`` = 32, the value that
ev_top sets, in steady state (over the span of the reads) and including setup and
drain, on passes over a whole scratchpad half, measured by
``make test-xform-m16_l16_runs32`` and, with ev_fix on the scratchpad path, by
``make test-xform-m16_l16_fix_runs32``:

.. list-table::
   :header-rows: 1
   :widths: 32 14 14 14 14 12

   * - Pass
     - Steady
     - Whole pass
     - Steady, ev_fix
     - Whole pass, ev_fix
     - Expected
   * - three layers, in place
     - 16.00
     - 15.98
     - 16.00
     - 15.97
     - 16
   * - three layers, write-out
     - 16.00
     - 15.50
     - 16.00
     - 15.49
     - 16
   * - two layers at 0 and at 1
     - 16.00
     - 15.97
     - 16.00
     - 15.95
     - 16
   * - one layer
     - 8.00
     - 7.97
     - 8.00
     - 7.95
     - 8
   * - two layers at 0, write-out
     - 15.77
     - 15.39
     - 15.66
     - 15.27
     - not specified
   * - one layer, write-out
     - 7.88
     - 7.69
     - 7.77
     - 7.57
     - not specified

A write-out pass now ends with the drain of its last block, up to 256 beats, which
costs about 3 % of a pass over a whole half. The write-out passes of the narrow shapes
reached only 12.81 and 5.34 (10.67 and 4.00 with ev_fix) when the blocks were two or
three flop buffers of one beat per row, and come close to the full rate now, because
their blocks are deeper and there are up to four of them. With single beats
(``make test-xform-m16_l16`` and ``test-xform-m16_l16_fix``) the same passes give 16.00
and 8.00, or 13.72 and 6.00 with ev_fix, and the three-layer write-out 16.00 (15.97 and
15.96 whole pass). In the 27 sweep configurations that have been run with this
transposer, the three-layer passes (in place and write-out) and the two-layer passes
reach LANES butterflies per cycle in steady state, and the one-layer passes LANES/2. The
one with ev_fix at 8 lanes and latencies 1, 1, 1 has not been run with it.

At the top level, with ev_top's ``XformRunBeats`` = 32, ``make tb-test-encode_perf``
gives 4.911 data symbols per cycle on (1024, 960) (4.552 with single beats), and
``make tb-test-host_write_out`` gives 0.519 write-out beats per cycle while write-out
runs (0.198 before) with a mean burst of 19.87 beats (1.00 before). Its rows are 32
beats, and the bursts of rows that cross a 4 KiB page are split there.
