# Eaves-RS

Eaves-RS is a systematic Reed-Solomon offload engine over GF(2^16) for a storage DPU.
It takes jobs from eight descriptor rings in host memory, moves shard data through a
512-bit AXI4 manager, runs the additive FFT of Lin, Al-Naffouri and Han on an array of
16 butterfly lanes, and reports each job in a completion ring. Codes have up to 4,096
shards, n - k a power of two and k/n of at least 0.5.

```
  AXI4-Lite --> ev_csr --jobs--> ev_seq --passes--> ev_xform <--> ev_twid
     irq_o <--'   |  ^   ev_pwr    |  |   ev_loc,     |  ^   ev_fix (Omega check,
  Q-channel <---> |  |  (enables)  |  |   ev_kes      v  |   Forney values)
   descriptors    v  | completions v  v            ev_spad (2 halves x 32 banks)
               ev_rdma          ev_wdma               parity buffer (in ev_seq)
                  |                |
                  +---- AXI4 manager, 512-bit, 64 reads / 32 writes in flight
```

## Status

| Feature | State |
| --- | --- |
| ENCODE, doorbell to completion, default build (m = 16, 16 lanes, n up to 4,096) | built, tested at the top level |
| RECOVER (erasures, up to n - k) | built, tested at the top level (random erasure sets, all parity erased, exactly n - k, errors, an unmarked bad shard that makes it FAILED with every earlier tile written in full, also while the tile before it is still written out, an abort or an error in that drain, abort, reset) |
| DELTA (parity update after one shard is rewritten) | built, tested at the top level |
| REPAIR (errors and erasures, n - k up to 256) | built, tested at the top level (within and beyond the bound, beyond it while the tile before is still written out, solve limit, abort and reset in a solve) |
| VERIFY (syndromes, suspects located per failing column, n - k above 256 from the top 256 syndromes) | built, tested at the top level (clean stripes, bad shards within and beyond the bound, a solve that would take the suspects past n - k, abort in a solve); JOBS reads 0x3E |
| Eight rings, weighted round-robin, completion ring, interrupt coalescing, abort | built, tested |
| Descriptor validation, read and write errors, fetch errors, reset in traffic | built, tested; every top-level test checks that no read or new write burst of a job starts more than 16 cycles after its first error response or the ABORT write's B |
| Clock enable per unit, idle gating, Q-channel quiesce with retention, wake on doorbell | built (ev_pwr, QREQn through a two-flop synchronizer), tested at the top level with the clock stopped, every handshake count checked exactly |
| m = 8 and 16, 4 to 32 lanes, maximum lg n 6 to 12 | ENCODE, DELTA, VERIFY, RECOVER, REPAIR and descriptor validation pass at the three points of `sweep-ci`. `make sweep` ran to its end on `062986b`: all 216 runs at its 36 points passed; that tree is before the registers added to ev_spad's DMA readys and ev_seq's buffer port, on which `sweep-ci` and the `m8-l4-g7` job runs pass |

The known-issues list is [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| ENCODE (1024, 960), 4 KiB shards, memory latency 300 to 400 cycles | at least 4.0 data symbols per cycle | 4.911 | `make tb-test-encode_perf` |
| Scratchpad symbol reads per butterfly, same workload | at most 0.7 | 0.625 | `make tb-test-encode_perf` |
| Parity-buffer reads per butterfly, same workload | reported | 0.333 | `make tb-test-encode_perf` |
| RECOVER (4096, 2048), 2,048 erased, 4 KiB shards, latency 300 to 400 cycles | within 1.3x of the model's bound of 5,788,288 cycles | 6,127,725 cycles, 1.059x | `make tb-test-recover_perf` (bound: `make model-count`) |
| Erasure locator of (4096, 2048), 2,048 erased | about 60,000 cycles (plan) | 32,184 cycles | `make loc-unit` |
| REPAIR solve at n - k = 256, 1, 16 and 128 errors | none | 2,078, 26,403 and 214,269 cycles (model: 1,440, 23,040 and 184,320 solver cycles at 16 butterflies per cycle) | `make kes-unit` |
| Abort during a REPAIR or VERIFY solve | none | ABORT_DONE 204 to 271 cycles after the ABORT write, ev_kes idle after 174 to 219 | `make tb-test-repair_stop`, `make tb-test-verify_stop` |
| Idle clock gating and quiesce | enables low 64 cycles after idle, quiesce accepted within 256 cycles | every enable low 64 cycles after the last unit activity, which is the last write response; idle quiesce accepted after 11 cycles | `make tb-test-power_idle_gating`, `make tb-test-power_quiesce` |
| Small-job throughput: ENCODE (16, 8), 64-byte shards, rung back to back | reported, no target | 4.30 jobs per 1,000 cycles on one queue and 4.31 on eight queues with near memory (2 to 12 cycles); 0.59 and 0.59 with memory latency 300 to 400 cycles | `make tb-test-host_small_jobs` |
| Parity write-out of ENCODE (1024, 960), 4 KiB shards | reported, no target | one 32-beat burst per tile row (mean 32.00 beats); 0.356 write beats per cycle during write-out | `make tb-test-host_write_bursts` |
| Line and branch coverage of the unit and top-level tests | 90 % per unit and for the whole block, every cover point hit | whole block 97.3 % of lines and 97.8 % of branches, every unit at 93.4 % or more; 62 of 63 cover points hit (`invalid_lg_n_c` cannot be reached in the default build); from the 374 runs of one CI run (the `make ci` of `.ci/run`) on `c6b1055` | `make coverage` |
| Clock, full-size design after synthesis, ASAP7 | 360 MHz | met on `d93955c`, before the registers added at the layout cuts: 827,244 cells, 80,163 flops, 1,664 macros, 410,833 um2; +767.8 ps worst setup slack at the slow corner (+1,029.9 ps register to register), +1.4 ps worst hold slack at the fast corner after the pre-placement hold repair, ideal clock and no wire model, no slew or capacitance violation | `make synth` |
| Layout through the OpenROAD flow | every part routed, no DRC, no negative slack at both corners | 15 of 22 parts routed under the current SDC, which times the reset of every part but the top one as a cut input with its recovery and removal checks, each passing with no DRC error and no unrouted net (cells, WC setup, BC hold, WC recovery and BC removal slack): twid (4,936, +788 ps, +22 ps, +1,163 ps, +22 ps), fix (11,835, +565 ps, +19 ps, +1,070 ps, +31 ps), loc_forney (12,554, +450 ps, +17 ps, +949 ps, +24 ps), loc_deriv (10,786, +430 ps, +20 ps, +1,040 ps, +20 ps), loc_forney_table (22,885, +249 ps, +24 ps, +1,153 ps, +24 ps), rdma_align (15,577, +158 ps, +18 ps, +726 ps, +21 ps), xform_transpose (10,556, 16 macros, +310 ps, +14 ps, +1,036 ps, +33 ps), kes_lambda (22,432, +699 ps, +10 ps, +980 ps, +10 ps), kes (23,732, 16 macros, +44 ps, +12 ps, +1,146 ps, +27 ps), wdma_addr (24,141, +131 ps, +17 ps, +677 ps, +19 ps), xform (24,924, +47 ps, +20 ps, +939 ps, +34 ps), wdma_issue (24,723, +391 ps, +8 ps, +824 ps, +22 ps), loc_scale_table (13,103, +268 ps, +24 ps, +1,149 ps, +26 ps), rdma_ret (20,007, +243 ps, +14 ps, +687 ps, +25 ps), seq (37,791, 16 macros, +216 ps, +14 ps, +627 ps, +33 ps, laid out again on `bf48529`). The partition of the current tree gives the netlists that these parts were routed from. wdma and rdma stopped when their detailed routers passed the machine's 24 GB; spad, loc_store, csr, loc and the top part not routed; `make pnr` not run as a whole and the parts not assembled (see the known-issues list) | `make pnr-part-PART` for each part named, `make pnr-report` |
| Gate-level checks of the synthesized netlist | one ENCODE and one RECOVER top-level test pass; every control output known in the first cycle after reset, starting from X | layout build's netlist only (`make synth-layout` on `d93955c`, 383,540 cells; not run again since the FAILED-drain change of ev_seq_job and ev_rdma): both tests pass (23,255 and 34,772 cycles, one seed each), every control output is known in each of the 32 cycles after reset, and the check fails on a copy with the reset of the `aw_valid` flop removed. The full-size netlist of `make synth` (811,544 cells) has not been simulated: its Verilator build was not tried (the layout build's took 22 minutes at under half the size), and its reset check was not started because the machine was too loaded | `make gate GATE_BUILD=layout` (`gate-test-half_rate`, `gate-test-recover_random`, `gate-reset`, `gate-reset-selftest`) |

The synthesis figures use an ideal clock and no wire model (see Implementation on
ASAP7, How timing is measured). The layout build (4 lanes, n up to 256, small halves, from
the same configuration struct as the default build) is far larger than the flow routes
here in a few hours, because the 512-bit AXI beat sets most of its size, so `make pnr`
lays it out unit by unit, in parts of at most about 40,000 cells, from the same
configuration and SDC, and `make pnr-report` puts every part's routed figures in one
table.

## Using it

The design is in `rtl/` with one file list per unit and `rtl/ev_top.f` for the whole
block. The register header for software is `sw/ev_regs.h`. The specification is in
`doc/`, starting at `doc/specification.rst`, and the host interface is
`doc/interface.rst`.

| Command | What it does |
| --- | --- |
| `make test` | reference-model proofs, galois cross-check, unit tests, top-level tests |
| `make lint` | Verilator `-Wall` and slang on each unit and on both shipped builds |
| `make elab` | Yosys elaboration of both builds: no unintended latch, loop, undriven or multiply driven net |
| `make -j8 mutants` | deliberate one-line RTL faults (test bugs planted in a copy of the tree), each run against the test that must catch it |
| `make coverage` | runs `make test` with line, branch and cover-point collection and reports each unit and the whole block against 90 %; a shortfall fails unless `dv/cov/known_shortfalls.txt` lists it |
| `make formal` | every SymbiYosys proof: bank map, ev_seq_route ownership, the ev_wdma stop proof (bounded at 20 cycles, record data at 13), its write-error stop (bounded at 20 cycles) and its cover, the busy of ev_fix, ev_seq_job's stop of ev_wdma in a FAILED job and its status-array check (unbounded) and their cover, and every ring task |
| `make formal-ci` | the same proofs, with `bmc_q2_r4` bounded at 36 cycles instead of 40, eight at a time with the longest first, each with a CPU-time limit; a failed, undecided or timed-out task fails it |
| `make sweep` | top-level ENCODE, DELTA, VERIFY, RECOVER, REPAIR and descriptor validation on random stripes sized to the build, at every point of m in {8, 16}, lanes in {4, 8, 16, 32} and maximum lg n 6 to 12 (6 to 7 for m = 8); `make test` runs the subset `sweep-ci`: m = 8 with 4 lanes and lg n 7, m = 16 with 32 lanes and lg n 9, m = 16 with 8 lanes and lg n 6, and `sweep-fail-drain`: the write-out after a failed check at m = 16 with 4 lanes and lg n 8 (the layout build) and m = 8 with 4 lanes and lg n 6 |
| `make synth`, `make pnr` | synthesis of the default build module by module, and the layout build laid out part by part through the OpenROAD flow on ASAP7, outside CI |
| `make gate`, `make gate-reset` | the synthesized netlist in one ENCODE and one RECOVER top-level test (Verilator), and its exit from reset from X (Icarus); `GATE_BUILD=layout` takes the layout build's netlist from `make synth-layout`; outside CI |

`.ci/run` installs what the tests need (galois from PyPI, z3 and ccache when missing) and runs
`make ci`, which is `make lint`, `make test`, `make elab`, `make formal-ci`, `make coverage` and
`make mutants` in one make. On a clean clone of `c6b1055` with an empty HOME and a cold compiler cache
it passed in 3,071 s (51.2 minutes) on eight cores with nothing else running, against
the aim of half an hour: `make formal-ci` took 452 s of it, and 101 of the 102 mutant
rows were killed, the other one waived (see the known-issues list, CI time).
It expects Verilator 5.052, Yosys with read_slang, SymbiYosys, slang and Verible on the
PATH.
