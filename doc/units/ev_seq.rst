ev_seq
======

ev_seq runs one job at a time. It takes a descriptor from ev_csr, validates it,
broadcasts the job context to the DMA units, and then drives the whole datapath:
load commands to ev_rdma, passes to ev_xform, commands to ev_loc and ev_kes, the
check and correction modes of ev_fix, write commands and the status stream to
ev_wdma, and the scratchpad half select to ev_spad. It holds the parity buffer, in
which ENCODE accumulates the transformed data chunks and the decode jobs keep the
syndrome and Omega of a tile. It also owns ev_xform's pass port and buffer port and
lends them to ev_loc and ev_kes. When every read and write of the job has its
response, ev_seq hands the job end back to ev_csr, which writes the completion
record.

This build carries all five job types: ENCODE, DELTA, VERIFY, RECOVER and REPAIR.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ev_seq``
     - Unit top. Connects the modules below and shares the load and write command
       ports between the job state machine, the runners and the status stream.
   * - ``ev_seq_engine``
     - The runners of the job types, and the selection of the running one's
       loads, writes, transforms, ev_loc and ev_kes commands, column request and
       ev_fix settings onto the shared ports.
   * - ``ev_seq_decode``
     - Descriptor validation and the derived job geometry (k, lg N, chunk count,
       tile width and count, last tile width), registered over two cycles.
   * - ``ev_seq_job``
     - Job state machine: start, pointer list, run, stop, drain, status array
       and job end. Keeps the first error.
   * - ``ev_seq_load``
     - ENCODE chunk loader. Walks tiles and data chunks, issues one LoadRows per
       chunk into the half that the DMA owns, and keeps that half's state.
   * - ``ev_seq_tile``
     - ENCODE runner. Takes loaded chunks in order, skips the all-zero ones,
       swaps the halves, asks for the chunk transforms and, at the end of each
       tile, for the parity transform and its write command.
   * - ``ev_seq_dec``
     - Decode runner of RECOVER and REPAIR: tile loads, halves, the write-out of the
       rebuilt rows, and the ev_loc commands.
   * - ``ev_seq_dec_tile``
     - Decode program of one tile and the REPAIR solves, with the chunk flags.
   * - ``ev_seq_verify``
     - VERIFY runner: tile loads and halves, the syndrome of each tile, the check
       of every column against the suspects, and the solves of the columns that
       they do not explain.
   * - ``ev_seq_chunks``
     - Chunk flags of a decode tile (holds a bad row, holds a live row) from two
       OR trees over the bad set.
   * - ``ev_seq_delta``
     - DELTA runner: the three loads of a tile, the two one-row passes that form
       the difference, and the scale pass that streams the new parity.
   * - ``ev_seq_pass``
     - Pass program generator. Splits one transform into passes and issues them,
       one at a time.
   * - ``ev_seq_route``
     - Pass port shared by ev_seq, ev_loc and ev_kes, the buffer-port router, and
       the ev_fix configuration held with each pass.
   * - ``ev_seq_coef``
     - Column streamer from the parity buffer to ev_kes.
   * - ``ev_seq_status``
     - Status store and the status-array stream toward ev_wdma.
   * - ``ev_seq_pbuf``
     - Parity buffer, an ``ev_bank_array`` of ``pbuf_symbols`` symbols with its
       array port toward ev_xform and a read counter.

Job flow
--------

The job state machine of ``ev_seq_job`` has the states below. The RTL names them
``StIdle``, ``StDecode`` and so on, and this chapter uses the short names.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action
   * - ``IDLE``
     - ``job_ready_o`` is high. A job is registered on its handshake.
   * - ``DECODE``
     - Two cycles of validation. An invalid descriptor, or a job type that is not
       built, goes to ``END`` as INVALID with nothing issued.
   * - ``START``
     - One cycle. ``job_ctx_o`` takes the new context and ``job_start_o`` pulses.
   * - ``POINTERS``
     - One LoadPointers command for n entries. ev_seq waits for its done before
       any data read, so an error here is reported as a pointer-list error
       (error index 0xFFFE) and no status array is written. A later load done
       that carries the index 0xFFFE counts as the same error, because ev_rdma
       may find the failing pointer beat only after the LoadPointers done.
   * - ``COUNT``
     - Four cycles, so that ev_rdma's bad-set count has settled when the last of
       them reads it. A RECOVER or REPAIR job with more than T erased shards then
       drains and ends as INVALID, with only the pointer list read.
   * - ``RUN``
     - The runner of the job type works until every tile is written and every
       write command has its done.
   * - ``STOP``
     - Entered on an abort, the first read or write error during ``POINTERS``,
       ``COUNT`` or ``RUN``, or a decode tile that fails for good (FAILED).
       Nothing new is offered, and a command already offered is left to complete
       its handshake. A successful solve done counts as an offered LocRoots. Then
       ``job_stop_o`` pulses for one cycle.
   * - ``DRAIN``
     - Wait until no pass is in flight, ev_loc and ev_kes have answered every
       command, and both ``rdma_idle_i`` and ``wdma_idle_i`` are high.
   * - ``STATUS``
     - When STATUS_EN is set and the outcome writes a status array (OK, FAILED,
       WRITE_ERROR, or READ_ERROR on a shard), one WriteStatus command and
       ceil(n / 64) status beats, then its done.
   * - ``END``
     - ``job_end_valid_o`` until ev_csr takes it, then ``IDLE``.

The abort input is a level that ev_csr holds until it has taken the job end. It is
looked at only in ``POINTERS``, ``COUNT`` and ``RUN``. Once the data work has finished
normally, an abort no longer changes the outcome, which the host interface allows
(the record then carries the job's own status). A job that has already stopped on
an error keeps its error status.

Validation
----------

``ev_seq_decode`` applies the rules of the host interface chapter (Descriptor,
Validation) and nothing else. The reserved bytes arrive folded into bit 0 of the
reserved field by ev_csr, so the check is an OR over that field. The first cycle
registers the descriptor, the second evaluates every rule in parallel and the
derived geometry, and registers both. Nothing here is on a long path. The
arithmetic is two 16-bit subtractions (k = n - T and n - 1), one 20-bit decrement
(shard symbols - 1), a leading-one search for lg N and three shifts by lg T or by
lg P. The last chunk is (n - 1) >> r, the last tile (S - 1) >> lg P and the last
tile's width ((S - 1) mod P) + 1, where S is the shard length in symbols and P the
tile width of the job type:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Job
     - Tile width P (capped at 2^15)
   * - ENCODE
     - P_e = ``pbuf_symbols`` / T, a chunk of T rows fills the parity buffer
   * - DELTA
     - the smaller of P_e and ``half_symbols`` / 2^max(r + 1, 2), so that rows T
       and T + 1 of a half are free for the new and the old data
   * - VERIFY, RECOVER, REPAIR
     - ``half_symbols`` / N, a whole tile of N rows fills a half

An INVALID job end carries the tag, ring index, queue and status, error index
0xFFFF and zero in every other field.

Built job types
~~~~~~~~~~~~~~~

A descriptor whose opcode is not built completes as INVALID without reading the
pointer list, as the host interface states for an opcode whose ``JOBS`` bit is
clear. ev_seq exports the mask of built opcodes as the constant ``jobs_built_o``
(bit i for opcode i), and ev_csr shows it in ``JOBS``. Every opcode from 1 to 5 is set
in this build.

ENCODE
------

With T = n - k = 2^r, the positions of a stripe fall into chunks of T rows.
Chunk 0 (positions 0 to T - 1) is the parity, and the data chunks are 1 to
C - 1 with C = ceil(n / T). When T does not divide n, ev_rdma fills the rows of the
last chunk that lie at or beyond n with zeros. The parity of every column is

    parity = FFT_T( sum over c = 1 .. C-1 of IFFT_T(chunk c, omega_cT), 0 )

so the parity buffer accumulates one inverse transform per data chunk and ends
with one forward transform at offset zero. The chapter Code and algorithms derives
it (section ENCODE). The columns of a shard are split into
tiles of P_e = pbuf_symbols / T columns (capped at 2^15 for T = 1, because a tile
row pitch is at most 2^15), with a narrower last tile when the shard length is not
a multiple. A chunk of one tile is then exactly one parity buffer of data, and k is
never held whole.

For the (1024, 960) workload with 4 KiB shards we have T = 64, r = 6, 16 chunks of
which 15 carry data, P_e = 1,024 and two tiles of 1,024 columns each.

Chunk loading and the halves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``array_half_o`` names the scratchpad half that ev_xform works in. The other half
belongs to the DMA, and ``ev_seq_load`` keeps its state: free, loading, or holding
a loaded chunk. When it is free and chunks remain, the loader issues a LoadRows
command for the next (tile, chunk) in order: positions cT to cT + T - 1, tile
columns 0 to width - 1 taken from shard columns tile x P_e onward, row pitch
2^lg(P_e), zero detection on. The walk goes over every data chunk of tile 0, then
tile 1, and so on, so the next tile's first chunk is fetched while the current tile
still transforms.

``ev_seq_tile`` takes the loaded chunk when it arrives:

* An all-zero chunk is dropped at once. The DMA half is free again and the next
  chunk loads into it, and the array is not disturbed.
* Any other chunk waits until the pass generator is idle. Then, in one cycle, the
  halves swap (``array_half_o`` flips), the old array half becomes the free DMA
  half, and the chunk's inverse transform is handed to the pass generator.

The last pass of a chunk's inverse transform writes the parity buffer. A per-tile
flag, set when a chunk of the tile first enters the array, decides between
overwrite (``XfDstPbuf``, flag clear) and accumulate (``XfDstPbufAccum``). The flag
and not the chunk index is used because the first chunks of a tile may all have
been skipped.

After the last chunk of a tile the runner issues the write command and hands the
forward transform of the parity buffer to the pass generator. Its passes run in
place in the parity buffer, except the last, which streams to ev_wdma
(``XfDstWrite``) and matches a WriteRows command for positions 0 to T - 1 of the
tile's columns. A tile whose chunks were all skipped gets a WriteZeroRows command
instead and no transform at all. Either way the flag is cleared for the next tile.

Pass program
~~~~~~~~~~~~

``ev_seq_pass`` splits a transform of lg size r into passes of at most three
layers. Write r = 3a + b. For b = 0 there are a three-layer passes. For b = 2 there
are a three-layer passes and one two-layer pass on the top layers r - 2 and r - 1.
For b = 1 there are a - 1 three-layer passes and two two-layer passes at the top,
or a single one-layer pass for r = 1. An inverse transform runs its passes bottom
up and a forward transform top down.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - r
     - Passes, bottom up, as first layer : number of layers
   * - 0
     - one ``XfXor`` pass (copy, accumulate or write-out of one row)
   * - 1
     - 0:1
   * - 2
     - 0:2
   * - 3
     - 0:3
   * - 4
     - 0:2, 2:2
   * - 5
     - 0:3, 3:2
   * - 6
     - 0:3, 3:3
   * - 7
     - 0:3, 3:2, 5:2
   * - 8
     - 0:3, 3:3, 6:2
   * - 9
     - 0:3, 3:3, 6:3
   * - 10
     - 0:3, 3:3, 6:2, 8:2
   * - 11
     - 0:3, 3:3, 6:3, 9:2

The table is a constant that the module computes at elaboration. Every pass of a
transform carries the same lg_size, beta, half, row base, lg_cols and column count.
A transform request names three places: the source of its first pass, the work
store in which the intermediate passes run in place (the scratchpad half or the
parity buffer), and the destination of its last pass, which also carries
``last_of_transform``. An ENCODE chunk reads and works in the scratchpad and ends in
the parity buffer. The decode correction reads the parity buffer and works and ends
in the scratchpad.

A request may also ask for ``mask_bad_rows`` on its first pass, for a single
``XfScale`` pass (with the access shape of min(r, 3) layers at layer 0, and
``scale_accum`` for DELTA), and for an ev_fix mode on its last pass. Every other
pass runs with ev_fix off. Every pass goes to ``ev_pkg::BufParity``.

One pass is in flight at a time. Each pass reads what the one before it wrote, so
the next one may start only after ``pass_done``, and the half swap and the parity
overwrite also need the array to be clear. The cost is ev_xform's drain once per
pass, which is tens of cycles against 6,144 cycles for a three-layer pass of the
(1024, 960) workload.

DELTA
-----

ev_loc first puts g_j, the parity of a unit vector at position j + T, into its scale
table (LocDelta, issued when the job starts running). The tiles are then walked in
order, each with three loads into the DMA half:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Load
     - Rows of the half
   * - LoadRows, positions 0 to T - 1
     - old parity in rows 0 to T - 1
   * - LoadDelta, one row
     - new data of shard j in row T
   * - LoadRows, position j + T, one row
     - old data of shard j in row T + 1

Once the three are done and the array is free, the halves swap and the tile runs
three passes. A one-row copy (``XfXor``, lg_size 0, row base T) puts the new data
into row 0 of the parity buffer, and a one-row accumulate (row base T + 1) adds the
old data, so row 0 holds d = new - old. The write command for positions 0 to T - 1
goes next, and then one ``XfScale`` pass with ``scale_accum`` over rows 0 to T - 1
of the half, which streams x + g_j[p] d to ev_wdma (``XfDstWrite``). The next tile
loads while the current one runs, as in ENCODE.

ev_rdma reports a read error on the new data with the index 0xFFFD, and
``DATA_WRITTEN`` is set by ev_wdma's first parity write burst. A DELTA that stops
after a burst has left the parity partly updated, which the record shows.

Decode program
--------------

RECOVER and REPAIR share one runner. A decode tile is N rows by P = ``half_symbols``
/ N columns and fills one scratchpad half. Every tile is loaded with one LoadRows
command for positions 0 to N - 1 with ``skip_bad``, so rows in the bad set B are
never read and padding rows n to N - 1 are zero-filled by ev_rdma.

When the job starts running, ev_seq sends LocBuild to ev_loc and the load of tile 0
to ev_rdma at once. ev_loc builds the locator with passes that it issues through
ev_seq while the tile loads. The halves swap when the array is free, ev_loc has
finished, the DMA half is loaded, and no write-out still reads the DMA half. Then the
array half's tile is decoded while the next tile loads into the other half.

The program of one tile, for T = 2^r and chunks c of T rows:

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - Step
     - Transform
   * - 1
     - For every chunk c that holds a live row (neither in B nor padding):
       IFFT_T at omega_cT in place at row base cT, bad rows masked on the first
       pass, the last pass into the parity buffer (overwrite for the first such
       chunk, accumulate after it). The parity buffer then holds S.
   * - 2
     - FFT_T at beta* = omega_N in the parity buffer.
   * - 3
     - One ``XfScale`` pass over parity-buffer rows 0 to T - 1, row i times
       Lambda_B(beta* + omega_i) from ev_loc's coset table.
   * - 4
     - IFFT_T at beta* in the parity buffer, Omega. ev_fix checks the writes of
       its last pass (``FixCheck``), after a clear pulse.
   * - 5
     - For every chunk c that holds a row in B: FFT_T at omega_cT from the parity
       buffer into the scratchpad at row base cT, ev_fix in ``FixForney`` on the
       last pass, so every row in B is written as F_e Omega(omega_e).

Between steps 4 and 5 ev_seq waits for the pass to finish and for ev_fix's busy
output to fall, and then reads its result. ev_fix checks whole column blocks, so
columns at or past the tile width hold stale data, and a tile fails only when the
first failing column lies inside its width. The chunk flags come from two OR trees
in ``ev_seq_chunks``, one over B and one over the live rows (taken when the locator
is built), with the chunk of T rows at index c as node N / T + c of the tree. The
walk takes two cycles per chunk.

After step 5 the tile waits for the next swap. In the swap cycle ev_seq issues the
write-out of the decoded tile, from the half that the array has just left: WriteRows
from the scratchpad for positions 0 to n - 1 with ``only_bad``, so only rows in B are
read and written. The refill of that half, with ``skip_bad``, runs at the same time
on the other rows. The next swap waits for the write-out's done. After the last tile
one more swap sends its write-out, and the job ends with that write's done.

For RECOVER a failing tile cannot happen within the code's bound, since f <= T is
checked after the pointer list. If it does happen (the kept shards are themselves
corrupt), the stripe stops as FAILED. Tiles written before it stay written.

REPAIR solves
~~~~~~~~~~~~~

A REPAIR tile that fails step 4 is solved instead. ev_seq waits until the write-out
of the previous tile has finished, because that tile passed without the shards about
to be located and its rows of them must not be written. Then:

1. KES command to ev_kes (lg T, lg N, f = ``|B|``), and the failing column's Omega, T
   coefficients from parity-buffer rows 0 to T - 1, streamed from the parity buffer's
   own port by ``ev_seq_coef``.
2. On ev_kes's done: FAILED if the solve failed, otherwise LocRoots to ev_loc with
   the degree of t_i. ev_kes streams t_i to ev_loc directly.
3. On ev_loc's done: FAILED if it failed or found no new root. Otherwise ev_loc has
   marked the new roots in ev_rdma's bad set.
4. Four cycles later (the bad set is updated two cycles after each mark), LocBuild
   with the grown B, and the live-row map is taken again.
5. The tile is loaded again. Whatever the DMA half held is dropped, and the tile after
   it is loaded again later. The array half's data of the failing tile is dead.

The tile is then decoded again from step 1, so a second column that shares the new
shard passes. Every KES command counts as a solve, including one that fails, and the
record carries the count. A solve needed when the solves already equal the limit fails
the stripe. The limit is the descriptor's, raised to floor((T - f) / 2) with f the count
of erased shards after the pointer list. ev_loc fails a solve that would push ``|B|``
past T. The ownership of the pass port moves to ev_kes from the KES command to its
done and to ev_loc from each ev_loc command to its done.

At T = 1 no KES command is sent, because ev_kes takes lg T from 1 and a key equation
with one coefficient locates nothing. Once the write-out of the previous tile has
finished, the solve is counted and fails at once, so the stripe stops as FAILED. The
limit is checked first, as for any solve, so a limit of 0 fails the stripe with no
solve counted.

VERIFY
------

VERIFY reads every shard and writes none. It reports the shards that it locates as
suspects, and ``ev_seq_verify`` visits the columns in the same order as the reference
model's ``verify()``, so the suspects, the solves and UNLOCATED are the model's, also
beyond the code's bound, with one exception given below the table.
The suspects live in ev_rdma's bad set B, which starts empty. ev_loc's LocRoots marks
them there as it does for REPAIR, so the status array, the record's bad-shard count,
ev_fix's erasure count and ev_loc's LocBuild all see the same set.

Tiles are the decode tiles (N rows by ``half_symbols`` / N columns) and are walked in
stripe order, the next one loading while the current one is worked on. Each is loaded
with one LoadRows for positions 0 to N - 1 and ``skip_bad`` clear, because a suspect is
still read. ev_loc builds the locator of the empty set when the job starts running, and
the first swap waits for it. Per tile:

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - Step
     - Action
   * - 1
     - For every chunk c from 0 to (n - 1) >> r: IFFT_T at omega_cT in place at row
       base cT, no mask, the last pass into the parity buffer (overwrite for chunk 0,
       accumulate after it). The parity buffer then holds S of every column, the
       ENCODE sum with the parity chunk included.
   * - 2
     - FFT_T at beta* from the parity buffer into scratchpad rows 0 to T - 1 of the
       array half. These values of S on the coset stay there for the rest of the tile.
   * - 3
     - With f = ``|B|`` above zero, one ``XfScale`` pass from those rows into the parity
       buffer, row i times Lambda_B(beta* + omega_i). With f = 0 the factors are all
       one and the pass is left out.
   * - 4
     - IFFT_T at beta* into the parity buffer (from the scaled rows, or straight from
       the scratchpad rows when f = 0), ev_fix in ``FixCheck`` on its last pass with
       erasures f, T rows, the tile width and ``col_from`` the current column. The
       result is Omega_B, and ev_fix gives the first column at or after ``col_from``
       whose Omega has a nonzero coefficient at a row from f to T - 1.
   * - 5
     - No such column inside the tile: the tile is done. Otherwise the column is the
       next one that the suspects do not explain. The job's outcome becomes
       MISMATCH.
   * - 6
     - With f = 0 the parity buffer holds S itself. Otherwise IFFT_T at beta* from the
       scratchpad rows into the parity buffer rebuilds S.
   * - 7
     - KES command with no erasures and lg_t = min(r, max(1, lg ``kes_max_t``)), and
       the column's top 2^lg_t coefficients of S streamed by ``ev_seq_coef``. That
       is all of S when T is at most ``kes_max_t`` (256 in both shipped builds), and
       rows T - ``kes_max_t`` to T - 1 otherwise. The ev_kes store is sized from
       ``kes_max_t``, so a VERIFY solve always fits it.
   * - 8
     - On a successful solve, LocRoots, which marks the new roots in B. Four cycles
       after its done, LocBuild with the grown B. A failed solve, or a LocRoots that
       fails or finds nothing new, sets UNLOCATED and leaves B as it was. At T = 1
       steps 7 and 8 send nothing. The solve is counted as a failed one and sets
       UNLOCATED, because ev_kes takes lg T from 1 and one coefficient locates
       nothing.
   * - 9
     - The current column moves past the solved one. The tile is done after its last
       column, and otherwise goes back to step 3.

A column with S = 0 has Omega = 0 for any B, so ev_fix never reports it. Columns
before the one that step 4 reports pass the check with the suspects as they stand,
which is the model's test for them, and the column it reports fails that test. No pass
of a solve or a LocBuild touches the scratchpad, so the coset rows survive every solve
and the tile is never loaded again. A LocRoots that is not accepted marks nothing and
leaves ev_loc's coset table as the last LocBuild wrote it, so the next check uses that
table without a new LocBuild. Once ``|B|`` reaches T every column is explained, so
steps 3 to 9 are skipped for the rest of the stripe and no LocBuild follows the last
LocRoots. ev_loc fails a LocRoots that would take ``|B|`` past T, and the column counts
as unlocated, as the host interface specifies and the reference model does.

The job ends OK when no tile reported a column, and MISMATCH otherwise. The record
carries ``|B|`` as the bad-shard count, the number of KES commands as the solves (counted
up to 255, with each failing column at T = 1 counted as one) and UNLOCATED. Aborts and
errors stop the runner in any state as for the other jobs, and a solve in progress is
cut short (see Errors, abort and drain).

For example, in the (1024, 960) stripe where shard 3 is wrong only at symbol 0 and
shard 9 only at symbol 1, the first check (f = 0) reports column 0, whose solve marks
position 67. The check from column 1 with f = 1 reports column 1, whose solve marks
position 73, and the tile ends after it with two solves and suspects {3, 9}.

Pass and buffer ports
---------------------

ev_loc and ev_kes issue their own passes (product trees, root search, g_j, Euclid
steps) through ev_seq. ``ev_seq_route`` forwards the passes of one owner at a time:
ev_loc from each ev_loc command handshake to its done, ev_kes from the KES command to
its done, and ev_seq otherwise. The owner only changes while its predecessor has
nothing in flight, because every command is issued with the pass generator idle, and
pass dones go back to the owner of the pass in flight.

A pass of ev_loc or ev_kes goes through a one-entry register in the router. Their
readys depend only on that register and on the owner, the register offers the pass to
ev_xform from the next cycle on, and it takes the next pass once ev_xform has taken
the last. Their pass dones are registered on the way back, so ev_loc and ev_kes see
``pass_done`` one cycle after ev_xform gives it. A pass of ev_loc or ev_kes thus
spends two cycles more in the router than a pass of ev_seq. ev_seq is a layout part of
its own, and a path from one of its ports to another through logic has no share of
the cycle there, so the pass port must not pass ``pass_ready_i``, a valid, a pass or a
done straight through.

At each pass handshake the router registers the pass's ``buffer`` field and steers
ev_xform's buffer port by it until the next handshake: ``BufParity`` to the parity
buffer, ``BufLocator`` and ``BufSolver`` to the ports toward ev_loc and ev_kes. A
request is registered on its way to every store (``BufReqLatency``, 1) and the chosen
answer on its way back (``BufRspLatency``, 1), so a read is answered five cycles after
ev_xform issued it: the request register, the bank array's three stages and the answer
register. Every store has that latency, and the response mux selects by the held
buffer field with no delay line. ev_xform is built with a buffer-port read latency of 5
and a write latency of 2 to match.

The router registers the request of the parity buffer and of ev_loc's store itself.
Its request toward ev_kes and the output of its response mux are unregistered, as the
router's checker (see the verification plan, Pass and buffer ports) expects, and ev_seq
registers both next to the router. Both directions of the buffer port thus leave the
``seq`` layout part from a flop, and no path runs from one of its ports to another
through logic. By ev_xform's pass formulas the extra cycle of the answer costs a pass
nothing, which has not been measured. ev_xform's scratchpad reads go through ev_fix and
take 7 cycles, so the buffer port is still the faster of its two ports and only the
age at which ev_xform reads it moves (see the ev_xform chapter).

The parity buffer has a second requester, ``ev_seq_coef``, which reads one column for
ev_kes while no pass uses the parity buffer. Each of its reads fetches
eight rows of the column, which the bank map places in eight different bank groups.

The router also registers ev_fix's configuration with each pass: the mode of the
pass (off for every pass of ev_loc and ev_kes and for every pass of a transform but
its last), ``|B|``, T, the tile width and the first column to check. A pass whose configuration differs from the
held one waits while ev_fix was busy in the cycle before or a pass is in flight.
ev_fix only turns busy on the requests of a pass in flight, so these two cover every
cycle in which it is busy, and the configuration never changes under a request that
ev_fix still holds. ``fix_busy_i`` itself does not reach the pass port. Consecutive
passes with ev_fix off do not wait. The erasure count of the configuration is
``bad_count_i`` of the cycle before, and an assertion checks at every handshake with
ev_fix on that it has not moved since. The KES command likewise carries the count
that was registered when the solve was offered.

Errors, abort and drain
-----------------------

A load or write done with its error bit set records the status (READ_ERROR or
WRITE_ERROR) and the list index that ev_rdma or ev_wdma reports, unless a status is
already recorded. A read error does not wait for the load done either. ev_rdma pulses
``read_fail_valid_i`` with the index as soon as it fails the job's commands, and ev_seq
takes it as an error on a load done. A shard-write error does not wait for its command's
done. ev_wdma
pulses ``write_fail_valid_i`` with the shard's list index two cycles after the error
response, and ev_seq takes it exactly as it would take an error on a write done: the
status becomes WRITE_ERROR with that index, the shard gets its WRITE_ERROR mark in the
status array, and the next state is ``STOP``. The failing command and every data
command after it are cancelled by ev_wdma itself, so no done comes for them. The error
bit of a write done is still taken, which is how a status-array error is reported.
Which error was first is decided by arrival, with a read error winning a tie. The job
then goes through ``STOP``. The loader, runner and pass
generator offer nothing new, a load or write command that is already offered
waits for its ready (a valid never drops without a handshake), and then
``job_stop_o`` pulses, which cancels every command that the DMA units still hold.
``job_halt_o`` is high in every cycle of ``STOP``, and ev_wdma cancels its data
commands and ev_rdma its loads on it already, so an offered write command that waits
for a command slot keeps neither the write-out nor the job's reads going until a slot
retires.
A pass that is offered is also handed over, and any pass in ev_xform runs to its
``pass_done``. ev_wdma keeps taking and discarding the beats of
a write-out pass after the stop. Dones that arrive after the stop are ignored, and
the job leaves ``DRAIN`` once no pass is in flight and both DMA units report idle.
Since every unit returns to idle only when nothing of the job is queued, executing
or outstanding, no response of the job can arrive after its end.

ev_loc has no stop input, so a command that it has taken runs to its done, with its
passes, and ``DRAIN`` waits for it. ev_kes has one, ``kes_stop_o``. It is high from the
first cycle of ``STOP`` while a solve is in progress (from the KES command handshake to
its done) and falls with that done. ev_kes then issues no new pass, waits for a pass
already taken, drops the rest of the coefficient column, and ends the solve with a
failed done within 64 cycles of the later of those, so an abort during a solve is
acknowledged about a pass later instead of after the whole solve. ev_seq keeps
granting the pass port to ev_kes until that done. A solve that had already ended
successfully when the stop came is still followed by its LocRoots, because ev_kes
holds t_i until ev_loc takes it and would otherwise refuse the next job's solve. The
located rows of such a late LocRoots join the bad set and show as UNRECOVERED in a
REPAIR status array. Nothing is written after the stop in either case.

The LocRoots of a successful done is raised in the cycle after the done, and ev_kes
may give that done in the first cycle of ``STOP``, because its done comes from
registers and does not see a stop that rises in the same cycle. The REPAIR and
VERIFY runners therefore report the done cycle itself as offering a command, so
``STOP`` waits for the LocRoots handshake before ``job_stop_o``, as it does for a done
that came a cycle earlier. The rule is the same in every case: a command that the
runner has offered or has committed to offer is handed over before the stop pulse,
and no command is offered in the pulse or after it.

A decode tile that fails for good (RECOVER's check, or a REPAIR solve that fails,
finds nothing new or exceeds the limit) records FAILED with the error index 0xFFFF
and stops the job the same way toward ev_rdma and the runners. ev_wdma is not stopped,
because the tiles before the failing one passed, and the runner offers a write command
only for a tile that passed. ev_wdma takes its stop and halt from ``write_stop_o`` and
``write_halt_o``, which equal ``job_stop_o`` and ``job_halt_o`` for every outcome but
FAILED and stay low for FAILED, so the write-out of the tile before the failing one
runs to its end, and ``DRAIN`` waits for it. The status array then follows, as for an
error.

In ``STOP`` or ``DRAIN`` of a FAILED job the first abort, read error or write error is
taken as in a running job. Its status, error index and status-array mark replace
FAILED, because the write-out can now be left in part, and ``write_halt_o`` rises in
the next cycle (the register ``write_cut_q``) and stays up to the end of ``DRAIN``, which
cancels ev_wdma's commands as the halt of any other stop does. A shard-write error has
already stopped ev_wdma from inside. The state machine goes on as before, and once the
status is no longer FAILED a later event changes nothing. The last cycle of
``DRAIN`` (``drain_done``, every response collected) is left out, so an abort there
keeps FAILED and its status array. ev_rdma reports a read error
on a load that the stop cancelled too, so a read error anywhere in the drain stops the
write-out.

Abort and error cases at the ports, with the records and status arrays they give, are
listed in the host interface chapter (Errors, Outcomes of the data jobs).

Status array
------------

There is at most one shard-level event per ENCODE or DELTA job, the first error, so
the status store keeps the failing list index and its code rather than a byte per
shard. The stream produces beat i from that record in one cycle: byte j of the beat
is the error code when 64 i + j is the recorded index and ShardOk otherwise.

The decode jobs also report the bad set, which ev_rdma keeps as bitmaps by code
position (B, and the located rows within it). Their beats are filled one byte per
cycle. A counter walks the list index L and, beside it, the code position p, which
starts at T and wraps to 0 when L reaches k. Byte L is the recorded error code when L
is the recorded index. Otherwise it is OK when p is not in B, ERASED or LOCATED (by
the located bitmap) when the job ended OK, and UNRECOVERED when it did not. VERIFY
uses the same walk and writes LOCATED for every suspect, whatever the outcome,
because it rebuilds nothing. A status
array of n shards takes about n cycles, against the thousands of cycles of any decode
tile.

DATA_WRITTEN comes from ev_wdma's ``data_written_o``, which is set by the first
shard write burst of the job.

Timing
------

Consecutive passes of one transform follow each other closely. The next
``pass_valid_o`` rises in the cycle after ``pass_done``, which is the first cycle in
which ev_xform takes a pass again. A chunk enters the array in three cycles:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Event
   * - t
     - ev_xform pulses ``pass_done`` for the last pass of the previous transform.
   * - t + 1
     - The pass generator is idle. The runner takes the loaded chunk, flips
       ``array_half_o`` and offers the chunk's transform.
   * - t + 2
     - The pass generator takes the transform. The loader sees its half free.
   * - t + 3
     - The first pass is offered to ev_xform, and the next chunk's LoadRows to
       ev_rdma, into the half that the array has just left.

The table below follows one ENCODE (1024, 960) job with 4 KiB shards and about 400
cycles of memory latency. Cycle numbers are approximate and assume ev_xform needs
6,144 cycles for a three-layer pass of 64 rows by 1,024 columns.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - 0
     - Job handshake.
   * - 2
     - Decode done.
   * - 3
     - ``job_start_o`` pulses.
   * - 4
     - LoadPointers offered (1,024 entries, 128 beats).
   * - about 550
     - Pointers in. LoadRows for tile 0, chunk 1 into half 1.
   * - about 3,000
     - Chunk 1 loaded. Halves swap, the IFFT's first pass starts in half 1, and
       LoadRows for chunk 2 goes to half 0.
   * - about 9,200
     - Second pass, spad to parity buffer (overwrite).
   * - about 15,400
     - Chunk 2 has long been loaded. Halves swap and its IFFT starts, ending in
       an accumulate.
   * - ...
     - Chunks 3 to 15 of tile 0 in the same rhythm of 12,300 cycles. While chunk
       15 transforms, tile 1's chunk 1 loads.
   * - about 187,000
     - WriteRows for tile 0, then the parity FFT: one pass in place, one pass to
       the write stream.
   * - about 199,000
     - Tile 1 starts with its first chunk already loaded.
   * - about 395,000
     - Last write-out pass done, then the last B responses, job end.

That is 983,040 data symbols in about 395,000 cycles, 4.9 symbols per cycle
against the ideal of 5.0, provided ev_wdma drains the write-out at the pass rate.
The unit testbench's ``perf`` run models ev_xform's pass time in the same way and
ends the job in 398,094 cycles, 4.94 symbols per cycle.

The proviso matters. With one write burst per row beat, 32 writes in flight and 300
to 400 cycles until each B response, ev_wdma takes 0.08 to 0.11 beats per cycle,
against the third of a beat per cycle that the write-out pass produces. The 2,048
beats of a tile's parity then hold the array for about 20,000 cycles instead of
6,144. The second ``perf`` run models that drain and ends the job in 430,614 cycles,
4.57 symbols per cycle. ev_top therefore has ev_xform send the beats of one row in
runs of ``XformRunBeats`` (32) and ev_wdma write each run as one burst. With the
runs ``tb-test-encode_perf`` measures 4.911 data symbols per cycle on the current
tree, against the target of 4.0. It gave 4.552 when every beat was a burst of its
own.

RECOVER timing
~~~~~~~~~~~~~~

For RECOVER (4096, 2048) with chunk 0 erased and 4 KiB shards, a tile is 4,096 rows
by 32 columns and a stripe has 64 tiles. Each tile runs 17 passes: four for the
inverse transform of chunk 1, four at beta*, one scale pass, four for Omega and four
for the correction of chunk 0. A 2,048-point transform is three three-layer passes
of 6,144 cycles and one two-layer pass of 4,096 cycles at 16 lanes, 22,528 cycles,
so the four transforms of a tile take 90,112 cycles, the same as the model's bound
per tile (5,788,288 / 64 is about 90,400 with the locator). The scale pass, the pass
drains, the check wait and the walk add a few thousand cycles, and the loads (2,048
rows of 64 bytes) and the write-out of the previous tile run under the transforms.
Counted this way a stripe takes about 6.1 million cycles. ``tb-test-recover_perf``
measures 6,127,725 cycles on the current tree, 1.059 times the bound of 5,788,288,
against the target of 1.3, in the testbench's far-memory setting.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Storage
     - Size
   * - Parity buffer
     - ``pbuf_symbols`` of m bits in 2 x LANES one-port banks (64 Ki symbols in
       32 banks of 2,048 words at the default build), behind the RAM wrapper.
   * - Job registers
     - The descriptor fields that the job uses, the derived geometry, the first
       error, the loader and runner positions and the in-flight counters,
       about 600 flops.
   * - Live-row map
     - 2^lg_n_max flops (4,096 at the default build), the rows neither in B nor
       padding, taken when the locator is built. It stays in flops, because the OR
       tree reads every bit of it in every cycle, which no RAM port can serve.
   * - Status beat
     - 512 flops for the byte-filled beat of the decode jobs.

Ports
-----

Every struct type is a type parameter, filled by ev_top from
``EV_TYPEDEF_ALL(Cfg)``.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - Gated clock and synchronized reset.
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - Job from ev_csr (``ev_pkg::job_t``).
   * - ``job_end_valid_o``, ``job_end_ready_i``, ``job_end_o``
     - out
     - Job end to ev_csr (``ev_pkg::job_end_t``).
   * - ``job_abort_i``
     - in
     - Abort of the running job, a level held until the job end is taken.
   * - ``job_ctx_o``
     - out
     - Job context for ev_rdma and ev_wdma, stable from ``job_start_o`` to the
       next one.
   * - ``job_start_o``, ``job_stop_o``
     - out
     - One-cycle pulses at job start and at an abort or first error.
   * - ``job_halt_o``
     - out
     - High in every cycle of ``STOP``, the cycle before ``job_stop_o`` included.
   * - ``write_stop_o``, ``write_halt_o``
     - out
     - Stop pulse and halt of ev_wdma. Equal to ``job_stop_o`` and ``job_halt_o``
       except in a FAILED job, where only an abort or an error in its drain raises the
       halt.
   * - ``load_valid_o``, ``load_ready_i``, ``load_o``
     - out
     - Load commands to ev_rdma (``load_cmd_t``).
   * - ``load_done_valid_i``, ``load_done_i``
     - in
     - Load done from ev_rdma, one per command in order (``load_done_t``).
   * - ``rdma_idle_i``
     - in
     - ev_rdma has nothing queued, executing or outstanding.
   * - ``write_valid_o``, ``write_ready_i``, ``write_o``
     - out
     - Write commands to ev_wdma (``write_cmd_t``).
   * - ``write_done_valid_i``, ``write_done_i``
     - in
     - Write done from ev_wdma, one per command in order (``write_done_t``).
   * - ``read_fail_valid_i``, ``read_fail_index_i``
     - in
     - First read error of the job from ev_rdma, a one-cycle pulse with its index
       (16 bits).
   * - ``write_fail_valid_i``, ``write_fail_index_i``
     - in
     - First shard-write error of the job from ev_wdma, a one-cycle pulse with the
       shard's list index (16 bits).
   * - ``status_valid_o``, ``status_ready_i``, ``status_o``
     - out
     - Status-array beats to ev_wdma (``status_beat_t``).
   * - ``wdma_idle_i``, ``wdma_data_written_i``
     - in
     - ev_wdma idle, and a shard write burst of this job has been issued.
   * - ``pass_valid_o``, ``pass_ready_i``, ``pass_o``
     - out
     - Passes to ev_xform (``pass_t``), from the owner of the pass port.
   * - ``pass_done_valid_i``, ``pass_done_i``
     - in
     - Pass done from ev_xform (``pass_done_t``).
   * - ``loc_pass_*``, ``kes_pass_*``
     - in, out
     - Pass requests of ev_loc and ev_kes with the handshake of the pass port
       (``valid_i``, ``ready_o``, ``pass_i``, ``done_valid_o``, ``done_o``).
       ``ready_o`` comes from the router's pass register and the owner, and the done
       follows ``pass_done_valid_i`` by one cycle.
   * - ``loc_buf_req_valid_o``, ``loc_buf_req_o``, ``loc_buf_rsp_i``
     - out, out, in
     - ev_xform's buffer-port requests during a ``BufLocator`` pass, to ev_loc's
       store.
   * - ``kes_buf_req_valid_o``, ``kes_buf_req_o``, ``kes_buf_rsp_i``
     - out, out, in
     - The same for ``BufSolver`` and ev_kes's store. The requests toward both
       stores leave from registers, one cycle after ev_xform's.
   * - ``loc_cmd_valid_o``, ``loc_cmd_ready_i``, ``loc_cmd_o``
     - out
     - LocBuild, LocRoots and LocDelta commands (``loc_cmd_t``).
   * - ``loc_done_valid_i``, ``loc_done_i``
     - in
     - ev_loc done pulse (``loc_done_t``).
   * - ``kes_cmd_valid_o``, ``kes_cmd_ready_i``, ``kes_cmd_o``
     - out
     - Solve commands (``kes_cmd_t``).
   * - ``kes_done_valid_i``, ``kes_done_i``
     - in
     - ev_kes done pulse (``kes_done_t``).
   * - ``kes_stop_o``
     - out
     - Stop of the solve in progress, a level from the job's stop to ev_kes's done.
   * - ``kes_coef_valid_o``, ``kes_coef_ready_i``, ``kes_coef_o``, ``kes_coef_last_o``
     - out
     - Omega of the failing column toward ev_kes, or for VERIFY the top
       min(T, ``kes_max_t``) coefficients of S, index 0 first.
   * - ``fix_cfg_o``, ``fix_clear_o``
     - out
     - ev_fix mode with f, T, the tile width and the first column to check, held
       with the pass in ev_xform, and the clear pulse before a check.
   * - ``fix_result_i``, ``fix_busy_i``
     - in
     - ev_fix check result, and its busy output. No pass is handed over while
       ev_fix is busy, so its configuration never changes under a request.
   * - ``bad_rows_i``, ``bad_count_i``, ``located_rows_i``
     - in
     - Bad set B by code position, \|B\|, and the rows located by REPAIR, from
       ev_rdma.
   * - ``array_half_o``
     - out
     - Scratchpad half that ev_xform owns.
   * - ``pbuf_req_valid_i``, ``pbuf_req_i``, ``pbuf_rsp_o``
     - in, in, out
     - ev_xform's buffer port (``arr_req_t``, ``arr_rsp_t``), routed to the store
       that the pass names. The answer comes from a register, ``SpadReadLatency`` +
       ``BufReqLatency`` + ``BufRspLatency`` (5) cycles after the request.
   * - ``count_pbuf_reads_o``
     - out
     - Symbols read from the parity buffer since reset, 32 bits.
   * - ``jobs_built_o[5:1]``
     - out
     - Constant, bit i set when opcode i is built.
   * - ``idle_o``
     - out
     - No job in ev_seq.

Assertions
----------

Each module ends with its concurrent assertions:

* every outgoing valid (job end, pointer list, load, write, status command and
  beat, transform request, pass, ev_loc command, coefficient) holds with a stable
  payload until its ready;
* a load never targets the half on ``array_half_o``;
* every pass of ev_seq carries the half on ``array_half_o``, layers inside the
  transform, a one-layer pass only at layer 0, and no layers exactly when lg_size is
  0 (scale passes excepted);
* the buffer select and the pass owner do not change while a pass is in flight, the
  fix mode does not change while ev_fix is busy, and no column read of the parity
  buffer meets a pass that uses it;
* a decode tile transform starts only after the locator is built;
* a VERIFY load never skips rows, no VERIFY pass writes toward ev_wdma or into
  scratchpad rows other than the coset rows, and a VERIFY solve has no erasures and at
  most ``kes_max_t`` coefficients, streamed only while no pass runs;
* at most one pass in flight, ``pass_done`` only with a pass in flight and with
  its tag;
* load dones only with a LoadRows outstanding and with its tag, write dones only
  with a write outstanding and in command order;
* ``job_start_o`` lasts one cycle, and ``job_stop_o`` comes only when no command is
  offered and no successful solve done is given;
* once the job has failed, a command is offered only in ``STOP``, while
  ``job_halt_o`` is high;
* ``write_stop_o`` and ``write_halt_o`` equal ``job_stop_o`` and ``job_halt_o`` unless
  the status is FAILED or the write-out was cut, and in a FAILED drain an abort or an
  error raises ``write_halt_o`` in the next cycle and replaces FAILED;
* the two sources of each command port are never active together, and nothing is
  offered while ev_seq is idle;
* ``job_end_valid_o`` only with no pass in flight, the drain left only with both
  DMA units idle, and the job end holds until taken;
* a load done comes only inside a started job, and a write done only once data
  work has begun;
* a write fail event in ``POINTERS``, ``COUNT`` or ``RUN`` leads to ``STOP`` in the
  next cycle and, unless a read error comes in the same cycle, to WRITE_ERROR with
  the event's index and the shard's WRITE_ERROR mark;
* a recorded status index lies inside the stripe, and the status array is sent at
  most once per job.

The half flip has no assertion in ev_seq, because the enable of the flip is made of
exactly the terms that such a check would test, so it could never fire. ev_spad
checks the rule at its own DMA ports instead: ``array_half_i`` holds while a DMA
access is pending.

Verification
------------

The unit testbench in ``dv/unit/seq`` plays ev_csr, ev_rdma, ev_xform and ev_wdma
as transaction-level models around ev_seq, in a cycle loop that samples at the clock
edge and drives one time step later. The ev_xform model executes every pass on model
copies of the scratchpad halves and the parity buffer with the reference model's
butterflies, so the parity that reaches the ev_wdma model is compared with the
reference model's encoder, column by column. The halves and the parity buffer start
every job with random contents, so a missed overwrite shows as wrong parity. A
reference planner, written from this section, predicts every load, pass and write
command of a job, and each command is compared with it as it is issued. The models
add random ready backpressure and done latencies, inject read and write errors at
chosen list indices, report a write error either on the command's done or as ev_wdma's
fail event, cancel commands on the stop, the halt and the fail event as the DMA units
do, and check the ownership and ordering rules above at every command. The ev_wdma
model takes ``write_stop_o`` and ``write_halt_o``, the ev_rdma model ``job_stop_o``
and ``job_halt_o``. The ev_rdma model sends the read fail event of a load also when
the stop has cancelled that load, at most once per job, and keeps the load until the
event is out. No job of this testbench fails a check, so ``write_stop_o`` and
``write_halt_o`` must equal ``job_stop_o`` and ``job_halt_o`` in every cycle.

The ev_xform model keeps ev_xform's pass handshake. Its ready is high only while no
pass is in flight, so it is low in the cycle of ``pass_done_valid`` and a new pass
is taken one cycle later at the earliest. It is also low in the first cycle after
reset. The ev_seq_route checker (``ev_seq_route_props``) is bound into this
testbench as it is into tb_top, so its neighbour rules and its ownership rules
for the pass and buffer ports are checked on every unit test.

The ``perf`` run is the one exception to random timing. ev_rdma returns each load
after 300 to 400 cycles plus one cycle per beat, every ready is high, and a pass
lasts rows x columns x layers / (2 x LANES) cycles plus 24.

Every test runs on the default build and on the layout build (``perf`` on the
default build only), with seed 1, from random initial state and with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Test
     - Contents
   * - ``directed``
     - ENCODE for every lg T from 0 to 11 that the build holds, with partial last
       chunks, several tiles, narrow last tiles, T = 1 tiles of 2^15 columns, and
       (4096, 2048).
   * - ``zero``
     - Skipped chunks, tiles with every chunk skipped, and an all-zero stripe.
   * - ``random``
     - 16 jobs of random n, T, shard length and zero chunks, STATUS_EN random.
   * - ``invalid``
     - One descriptor per validation rule, legal descriptors of the job types not
       built, and the largest legal n and shard length. The layout build skips the
       rule on REPAIR with T above 256, which needs n of 1,024 or more.
   * - ``errors``
     - A pointer-list read error, reported on the LoadPointers done and on the
       next load's done, data read errors at random shards (with and
       without STATUS_EN), and parity write errors, one in a tile with every chunk
       skipped, and status-array write errors after an OK and a READ_ERROR job.
   * - ``write_fail``
     - Parity write errors reported by the fail event, 2 to 48 cycles after the
       failing command is taken or up to 6,000 cycles later, with and without
       STATUS_EN, one in a tile with every chunk skipped, and one in an ENCODE of
       1,024 shards (256 in the layout build) of 4 bytes. Each job must end as
       WRITE_ERROR with the event's index and mark, after exactly one stop.
   * - ``read_fail``
     - Ten jobs whose loads fail, two of them on the pointer list. The ev_rdma model
       pulses the read fail event 50 to 400 cycles before the failing load's done.
       ``job_halt_o`` must be high in the cycle after the event, and each job must end
       as READ_ERROR with the event's index and status array, after exactly one stop.
       Four more jobs are aborted in the cycle after the failing load is taken, so the
       event comes for a cancelled load 20 to 600 cycles later, after the stop. They
       must end ABORTED with no status array.
   * - ``abort``
     - Aborts from the first cycle of a job into its transforms.
   * - ``reset``
     - Reset in the middle of a job, then a job offered from the first cycle
       after reset.
   * - ``perf``
     - ENCODE (1024, 960) with 4 KiB shards, twice (see Timing). Fails below 4.0
       symbols per cycle.
   * - ``pbuf``
     - 4,000 random three-layer accesses to the parity buffer through its array
       port, reads checked after the read latency, and the read counter.

``make test-seq`` runs these 21 and the five runs of the stop testbench below.

The unit testbench does not reach the DELTA, VERIFY, RECOVER and REPAIR programs (the
stop testbench below runs RECOVER and REPAIR through a failed check). Its
ev_loc, ev_kes and ev_fix ports are tied off (commands always ready, no dones, no
failing check), and its ev_xform model has no scale, mask or Forney step, so those
programs are exercised only by the top-level tests of the verification plan.

The stop around the end of a solve has a small testbench of its own, because the
top-level tests cannot aim at a single cycle. ``ev_seq_stop_tb`` (``make
test-seq-stop``, part of ``test-seq``) puts ev_seq at the layout build among
behavioural neighbours. A load is taken 3 cycles after it is offered and done 6
cycles later, and the stop pulse cancels the loads still queued. A pass is done 8
cycles after its handshake, ev_loc answers every command 8 cycles after taking it with
one new root, and every ev_fix check fails from column 0. The ev_kes model gives a
successful done 24 cycles after the KES command, unless it has seen ``kes_stop_o``
before the done cycle, in which case it gives a failed done 4 cycles after the stop.
A REPAIR and then a VERIFY of (16, 12) with 64-byte shards are each run from reset
and aborted once in every cycle from dispatch to 6 cycles after the end of the first
solve (145 and 133 runs). Every run must end ABORTED, no load, write, ev_loc, ev_kes
or status command may be offered in the ``job_stop_o`` cycle, and each job type must
have a run that enters ``STOP`` in the cycle of a successful done (the aborts 137
and 125 cycles after dispatch). Any assertion message fails the run as well.

The same testbench runs four decode tests (``make test-seq-stop-NAME``) on a RECOVER
(16, 12) with one shard marked erased and a REPAIR (16, 12) with three marked and a
solve limit of 0, so that its first failing check fails the stripe. The shards hold
1,400 bytes, three tiles of 256, 256 and 188 columns, and STATUS_EN is set. The ev_fix
model fails every check from a chosen tile on. The ev_wdma model takes the write stop
and halt, gives a write-out's done a set number of cycles after it is taken, and can
hold its ready low so that the write-out is taken in ``STOP``. Every run starts from
reset, so a run without an event gives the cycles that the other runs aim at.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Contents
   * - ``failed_drain``
     - The check of tile 0, 1 or 2 fails. The write-out of the tile before it is done
       from a few cycles before the failing check to 400 cycles into the drain, or is
       held 1 to 12 cycles into ``STOP``. Each run must end FAILED with every earlier
       tile written in full, the status array (UNRECOVERED for B), DATA_WRITTEN set, and
       ``write_stop_o`` and ``write_halt_o`` low throughout.
   * - ``failed_cut``
     - Tile 1 fails its check while tile 0's write-out waits 400 cycles for its done,
       taken before ``STOP`` or 8 cycles into it. An abort, a read fail event, a write
       fail event and a write done with error are each sent once in every cycle from
       the one before the failing check to the one before the last of ``DRAIN``. For
       the read errors a load takes 100 cycles, and ev_rdma keeps the cancelled loads of
       tile 2 for 480 cycles, past the write-out's done. An event in ``STOP`` or
       ``DRAIN`` must end the job ABORTED with no status array, or READ_ERROR or
       WRITE_ERROR with the event's index and the shard's mark. ``write_halt_o`` must
       rise in the next cycle and stay high to the end of ``DRAIN`` (its register shows
       one cycle past it), and ``write_stop_o`` must pulse with the job's stop when the
       event came in ``STOP``. An event before the failing check stops the job as in
       any other. Then 176 runs send a second event one or two cycles after the first,
       which must change nothing.
   * - ``failed_cut_end``
     - Each event in the last two cycles of ``DRAIN`` and in the two after it, with and
       without the slow loads (128 runs). An event in the cycle before the last must
       cut as above. In the last cycle of ``DRAIN`` every response has been collected,
       and an abort there, like any event after ``DRAIN``, leaves the job FAILED with
       its status array. An ABORTED record must never come with a status array.
   * - ``other_stops``
     - No check fails. An abort, a read fail event while a load is in ev_rdma, and a
       write fail event while a write-out is in ev_wdma, each in every third cycle of
       the job. Each run must end with the event's record and status array, and
       ``write_stop_o`` and ``write_halt_o`` must equal ``job_stop_o`` and
       ``job_halt_o`` in every cycle.

In ``failed_cut`` each kind of event cuts the drain in 22 to 24 runs in ``STOP`` and in
1,431 to 1,902 runs in ``DRAIN``. The test fails when a kind has no cut in one of them.

The ``invalid`` test skips the legal descriptors of the built job types, which it reads
from ``jobs_built_o``. ``make lint-seq`` runs Verilator
``-Wall`` and slang on both builds, through a wrapper that fills the type
parameters, and passes with the waivers in ``dv/unit/seq/ev_seq_lint.vlt`` (package
items that this unit does not use, and the wrapper's generic ports).
