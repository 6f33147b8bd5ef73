ev_spad
=======

ev_spad is the scratchpad. It has two halves, and each half is one ev_bank_array of
2 x LANES one-port banks of m-bit words. The array port of ev_xform works on the half
selected by ``array_half_i``, while the DMA write port (ev_rdma) and the DMA read
port (ev_wdma) share the other half. ev_seq flips ``array_half_i`` between passes, so
a half that the DMA has just filled is transformed next while the other one is
refilled. The parity buffer in ev_seq is a third ev_bank_array with the same
request and response format.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``ev_spad``
     - Two ev_bank_array halves, the per-half mux between the array port and the
       DMA side, the DMA beat sequencer with its write/read arbiter, the DMA read
       response FIFO and the read counters.
   * - ``ev_bank_array``
     - The banks of one half, the bank map, the request crossbar, the return
       crossbar and the symbol read counter. Also used for the parity buffer.
   * - ``ev_ram_1p``
     - One bank. A behavioural RAM in simulation, tiled onto ASAP7 ``fakeram``
       macros when ``EV_ASAP7_MACROS`` is defined.
   * - ``ev_fifo``
     - The DMA read response FIFO.

Bank map
--------

With c = lg(LANES/4) and 2 x LANES = 2^(c+3) banks, the bank of symbol (row,
column) is the column's low c + 3 bits with fold3(row) XORed into the top three of
them, where bit q of fold3(row) is the XOR of the row bits whose index is q modulo
3 (``ev_pkg::bank_of``). The word inside the bank is the linear index
row x 2^lg_cols + column with its low c + 3 bits dropped (``ev_pkg::bank_word_of``).
Because a tile is at least 2 x LANES columns wide (lg_cols >= c + 3), the word is the
row followed by the column bits above c + 3, and (bank, word) names every symbol of
the half exactly once.

An access has eight slots. Slot q covers columns ``col[q]`` to ``col[q]`` +
LANES/4 - 1 of row ``row[q]``, so its symbols differ only in the low c column bits
and land on LANES/4 banks that differ only in the low c bank bits. The whole slot
lands on the bank group (the top three bank bits)

   key[q] = col[q][c+2:c] XOR fold3(row[q])

and uses one word address. Two slots conflict exactly when their keys are equal,
which is what the assertion in ev_bank_array checks. ``col[q]`` must be a multiple
of LANES/4.

For example, at 16 lanes (c = 2) a three-layer group at first layer 4 reads rows
r, r + 16, ..., r + 112 of one column block. Row bits 4, 5 and 6 have the residues
1, 2 and 0, so the eight rows have eight different fold3 values, and with a common
column block the eight keys are all different.

Proven access shapes
~~~~~~~~~~~~~~~~~~~~

ev_seq and ev_xform issue only the shapes below. The proof in
``dv/formal/bank_map`` (``make formal-bank-map``) shows that every enabled symbol of
each shape lands on its own bank, for LANES = 4, 8, 16 and 32, beats of 32 and 64
symbols, every lg_size up to 15, every first layer allowed by lg_size, every row and
every column. The check is combinational, so the proof is unbounded (k-induction
closes at step one), and a cover run shows that each shape is reachable under the
constraints. Slot order is free, because the bank map does not depend on it.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Shape (L = first_layer)
     - Rows
     - Columns
   * - Three-layer group, L + 3 <= lg_size
     - 8 rows that differ in row bits L, L + 1, L + 2
     - one column block of LANES/4 columns
   * - Two-layer group, L >= 1, L + 2 <= lg_size
     - 8 rows that differ in row bits L, L + 1 and L - 1
     - one column block
   * - Two-layer group, L = 0, lg_size >= 2
     - 4 rows that differ in row bits 0 and 1
     - 2 column blocks that differ in column bit c + 2
   * - One-layer group, L + 1 <= lg_size
     - 2 rows that differ in row bit L
     - 4 column blocks that differ in column bits c + ((L + 1) mod 3) and
       c + ((L + 2) mod 3), which are bits c + 1 and c + 2 at L = 0
   * - Zero-layer access (copy, accumulate or write-out at n - k = 1)
     - 1 row
     - 8 column blocks, 2 x LANES adjacent columns aligned to 2 x LANES
   * - DMA write step
     - 1 row
     - min(2 x LANES, beat) adjacent columns starting at a beat boundary plus a
       multiple of that width
   * - DMA read step (write-out)
     - 1 row
     - as the DMA write step

Note that a one-layer group with column bits c + 1 and c + 2 conflicts whenever L
mod 3 is 1 or 2. The pass split only produces a one-layer pass at L = 0, where it is
proven.

Operation
---------

Array port
~~~~~~~~~~

A request on ``arr_req_valid_i`` is taken in the cycle it appears, as there is no
backpressure. It goes to the half named by ``array_half_i``, and a read returns its
2 x LANES symbols on ``arr_rsp_o`` exactly ``SpadReadLatency`` = 3 cycles later, in
the symbol order of the request (symbol s belongs to slot s / (LANES/4), column
offset s mod (LANES/4)). Only the symbols of enabled slots are defined. A write has
no response. Requests to one half are performed in order, so a read issued in the
cycle after a write to the same symbol returns the new value.

DMA ports
~~~~~~~~~

Both DMA ports always work on the half that the array does not own. A beat is 512/m
symbols of one row (``beat_syms``), starting at a column that is a multiple of
``beat_syms``. ev_spad cuts a beat into steps of min(2 x LANES, ``beat_syms``)
symbols and issues one step per cycle, so a beat takes this many cycles:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - m
     - 4 lanes
     - 8 lanes
     - 16 lanes
     - 32 lanes
   * - 16 (32-symbol beats)
     - 4
     - 2
     - 1
     - 1
   * - 8 (64-symbol beats)
     - 8
     - 4
     - 2
     - 1

The steps of one beat are issued back to back, and the beat's ready is high in the
cycle of its last step, so a one-step beat can be taken in the cycle it is offered.
With one step per beat (16 and 32 lanes at m = 16, 32 lanes at m = 8) both readys
are formed in that cycle from both valids, because the arbiter decides between the
two ports there, so each DMA port's ready also depends on the other port's valid.
When a beat has more than one step, its last step never comes in the cycle the beat
is first seen, so both readys are formed from the beat registers alone and no valid
reaches a ready within a cycle. The layout build (4 lanes, four steps) relies on
this at its part cut. When a write beat and a read beat are both waiting, the port
that was not served last goes first. A write step writes only the symbols whose
``sym_en`` bit is set. Steps (or parts of them) that fall at or beyond column
2^lg_cols touch no bank, which covers a tile narrower than a beat (the layout build
has 16-column tiles and 32-symbol beats). The symbols of a read beat past the tile
edge are undefined.

A read beat reserves a place in the five-entry response FIFO when its first step is
issued, and the place is returned when the response leaves on ``dma_rd_rsp_*``. With
five places a read beat can be issued every cycle while ``dma_rd_rsp_ready_i``
stays high. From the request handshake of a one-step beat to
``dma_rd_rsp_valid_o`` takes four cycles.

Both DMA readys are low during reset and in the first cycle after it. The array
port takes requests from the first cycle after reset.

Half swap
~~~~~~~~~

Every request is steered to a half in the cycle it is issued, and each half
performs its requests in order. A write issued in cycle t is therefore seen by a
read issued to the same half in cycle t + 1 or later, whichever port issues it, and
a write that the DMA issued just before a flip is seen by the array's first read of
that half after the flip. Responses follow the half they were issued to, so array
reads and DMA reads that are still in flight at a flip return normally. ev_seq must
not flip the halves while a DMA beat is waiting or half issued (asserted).

Reset
~~~~~

Reset clears every control register but not the banks, which keep their contents.
Accesses in flight when reset asserts are lost: a write that has not reached its
bank is dropped, and read data and DMA read beats still in the pipeline or the
response FIFO are discarded. Both DMA readys are low during reset and in the first
cycle after it, and ``dma_rd_rsp_valid_o`` is low during reset. The array port takes
requests from the first cycle after reset.

Read counters
~~~~~~~~~~~~~

``count_arr_reads_o`` and ``count_dma_reads_o`` count the symbols read from the
banks by each client (LANES/4 per enabled slot of a read access or read step, so
the symbols of a DMA beat beyond the tile edge are not counted). They reset to zero,
wrap at 2^32, and a read issued in cycle t shows in cycle t + 2. The
reads-per-butterfly figure is their sum over the butterfly count.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - t
     - Request at the port. The half mux picks the array request or the DMA step.
       Per slot, the key and the word address are formed, and the request
       crossbar routes each slot to its bank group (an 8:1 select per bank).
       Bank enables, write enables, addresses and write data are registered.
   * - t + 1
     - The banks read or write.
   * - t + 2
     - Read data leaves the bank registers. The return crossbar puts each
       symbol back in request order (an 8:1 select per symbol), using the keys
       delayed from cycle t. The result is registered.
   * - t + 3
     - ``arr_rsp_o`` holds the read data, or the step joins its DMA read beat,
       whose last step pushes the whole beat into the response FIFO.

Each stage is a few levels of logic. The longest is the word address (a shift by
lg_cols) and the 3-bit key compare feeding the AND-OR select of cycle t, well within
the 2.78 ns of 360 MHz. Bank enables are only raised for enabled symbols, and the
address, data and response registers load only when they carry a request, so idle
banks neither toggle nor read.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Build
     - Bank
     - Banks
     - ASAP7 macros per bank
   * - Default (m = 16, 16 lanes, 128 Ki halves)
     - 4,096 x 16
     - 2 x 32
     - 16 of 512 x 8 (8 deep, 2 wide)
   * - Layout (m = 16, 4 lanes, 4 Ki halves)
     - 512 x 16
     - 2 x 8
     - 2 of 512 x 8
   * - Parity buffer, default (64 Ki)
     - 2,048 x 16
     - 32
     - 8 of 512 x 8
   * - Parity buffer, layout (2 Ki)
     - 256 x 16
     - 8
     - 2 of 512 x 8, half filled

The 512 x 8 macro is the densest ASAP7 fakeram per bit and fits 8- and 16-bit
words exactly, which matters because the macros have no write mask. ev_ram_1p
tiles a RAM as ceil(Words / 512) rows by ceil(Width / 8) columns, enables only the
addressed row of tiles, and selects the read data with the tile row registered at
the read. Words of 64 bits or more use the 256 x 64 macro instead, which has the
same density (the ev_rdma pointer table is the user). Under ``EV_ASAP7_MACROS``
every RAM of 1,024 bits or more is built from macros, because smaller ones are
cheaper as flops, and without the define every RAM is behavioural. Read data of
ev_ram_1p is defined only in the cycle after a read.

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
   * - ``array_half_i``
     - in
     - Half owned by the array port. The DMA ports use the other half.
   * - ``arr_req_valid_i``, ``arr_req_i``
     - in
     - Array access (``arr_req_t``), no backpressure. ``arr_req_i.half`` must
       equal ``array_half_i``.
   * - ``arr_rsp_o``
     - out
     - Read data (``arr_rsp_t``), ``SpadReadLatency`` cycles after the read.
   * - ``dma_wr_valid_i``, ``dma_wr_ready_o``, ``dma_wr_i``
     - in, out, in
     - Row beat write from ev_rdma (``spad_wr_t``).
   * - ``dma_rd_req_valid_i``, ``dma_rd_req_ready_o``, ``dma_rd_req_i``
     - in, out, in
     - Row beat read request from ev_wdma (``spad_rd_req_t``).
   * - ``dma_rd_rsp_valid_o``, ``dma_rd_rsp_ready_i``, ``dma_rd_rsp_o``
     - out, in, out
     - Row beat read data (``spad_rd_rsp_t``), in request order.
   * - ``count_arr_reads_o``, ``count_dma_reads_o``
     - out
     - Symbols read by the array port and by the DMA read port, 32 bits.

ev_bank_array has ``clk_i``, ``rst_ni``, ``req_valid_i``, ``req_i``
(``arr_req_t``), ``sym_en_i`` (one write enable per request symbol, tied high by
array clients), ``rsp_o`` (``arr_rsp_t``, 3 cycles after the read) and
``count_reads_o`` (symbols read, 32 bits). Its parameter ``Symbols`` sets the size
(``half_symbols`` for a scratchpad half, ``pbuf_symbols`` for the parity buffer).

Assertions
----------

ev_bank_array asserts that the enabled slots of every request have distinct keys
(the property of the formal proof, checked on every access in simulation), that
every enabled slot starts at a multiple of LANES/4, that lg_cols is at least c + 3,
and that every enabled row and column lies inside the array. ev_spad asserts that
the DMA ports name the half that the array does not own and the array port the half
it owns, that DMA beats start at a beat boundary, that ``array_half_i`` does not
change while a DMA beat is waiting or half issued, that the DMA inputs hold valid
and payload until ready, that ``dma_rd_rsp_*`` holds valid and payload until ready,
that a beat never returns to a full response FIFO, and that the reservations never
exceed the FIFO depth or go below zero. ev_fifo asserts no overflow, no underflow,
and stable valid and data on both sides until the transfer. ev_ram_1p asserts that
every address is inside the RAM and that no request has an unknown direction or
address.

Verification
------------

The testbench in ``dv/unit/spad`` keeps a reference memory per half, indexed by row
and column, and so never uses the bank map. It runs random array reads and writes
of every proven shape, in random slot order and with random slot enables, on one
half while DMA writes (random ``sym_en``) and reads (random response backpressure)
run on the other. Each phase refills the DMA half with a new tile geometry, the
narrowest and the widest among them, and then flips the halves with array reads in
flight and reads back the last DMA write through the array. A reset in mid-traffic
is followed by an array write and a DMA write in the first cycle after it. The
array read counter is compared in every cycle and the DMA read counter whenever
the DMA is idle, together with the sum of the two bank arrays' own counters. A last
check sends DMA writes and then DMA reads back to back and expects one beat per
step count of cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Configuration
   * - ``test-spad-l4``, ``test-spad-l16``
     - m = 16, 4 and 16 lanes, 128 Ki-symbol halves
   * - ``test-spad-layout``
     - layout build, with the ASAP7 macro tiling and its simulation model
   * - ``test-spad-l8``, ``test-spad-l32``, ``test-spad-m8``
     - 8 lanes, 32 lanes with 256 Ki-symbol halves, and m = 8 at 16 lanes. These
       run in ``test-spad-sweep``, not in ``make test``, to keep its run time down
   * - ``test-bank-array-layout``, ``test-bank-array-l16``
     - ev_bank_array at parity-buffer size (2 Ki and 64 Ki symbols) with random
       shapes, random write enables, its read counter, and a reset in mid-traffic.
       The 16-lane run is part of ``test-spad-sweep``
   * - ``test-ram-macros``
     - ev_ram_1p tiled onto macros at 4,096 x 16, 512 x 16, 1,536 x 8, 300 x 24,
       4,096 x 64 and 100 x 70, and as flops at 64 x 8, against a reference array
   * - ``test-fifo``
     - ev_fifo at depths 1, 2 and 5 with random valid and ready
   * - ``formal-bank-map``
     - the proof of the access shapes (``make formal``)
