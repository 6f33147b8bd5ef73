Implementation on ASAP7
=======================

We synthesize and lay out Eaves-RS with the OpenROAD flow scripts on the ASAP7 PDK,
at one 360 MHz clock (2,778 ps) on ``clk_i`` for the engine and both AXI ports. Two
builds come from the one configuration struct, the one flow configuration
(``syn/config.mk``) and the one SDC (``syn/constraints.sdc``):

* The full-size design, ``ev_top`` at ``ev_pkg::EvCfgDefault`` (16 lanes, n up to
  4,096), is synthesized and timed at both corners.
* The layout build, ``ev_top_layout``, is ``ev_top`` at ``ev_pkg::EvCfgLayout``
  (4 lanes, n up to 256, halves of 4,096 symbols). It is too large to lay out whole,
  so it is laid out in parts (see Layout partition).

Every RAM sits behind ``ev_ram_1p``. With ``EV_ASAP7_MACROS`` defined, which the flow
always does, a RAM of 1,024 bits or more is tiled onto the platform's
``fakeram_512x8`` or ``fakeram_256x64`` macros. The flow refuses an inferred memory over
4,096 bits (see Flow settings). A packed vector is not a memory to the flow, though, so
the large flop arrays are listed by hand below (see Flop arrays).

Every clock gate sits behind ``ev_clock_gate``. With ``EV_ASAP7_CELLS`` defined, which
the flow also always does, the wrapper places the platform's integrated clock gate
``ICGx1_ASAP7_75t_R`` (enable on ``ENA``, test enable on ``SE``). The tools then see a
real clock-gating cell, time its enable against the clock and let clock tree synthesis
build the gated trees behind it. Simulation and the structural checks keep the
behavioural latch model. ``make lint-top-asap7`` lints the layout build with both
defines and the simulation models of the macros and the clock gate
(``rtl/common/asap7/ev_asap7_sim.f``).

Running the flow
----------------

The targets need ``FLOW_HOME`` set to the flow scripts, with ``yosys`` and
``openroad`` on the path. They are not part of CI. Every step runs under ``nice``
with at most ``SYN_THREADS`` threads (4 unless set), and all output goes to
``build/syn``. A tool, report or figure that is missing fails the target, and so does
a step of the flow that stops.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes the full-size ``ev_top``, times it at both corners and prints the
       summary and a table of size and timing per unit. Fails on a negative setup or
       hold slack.
   * - ``make synth-layout``
     - Synthesizes the layout build alone, for the gate-level checks.
   * - ``make gate``
     - The gate-level checks (see Gate-level checks) on the netlist of ``make synth``,
       or of ``make synth-layout`` with ``GATE_BUILD=layout``.
   * - ``make synth-unit-UNIT``
     - The same for one unit alone (``xform``, ``spad``, ``seq``, ``rdma``,
       ``wdma``, ``csr``, ``twid``, ``pwr``, ``loc``, ``kes``, ``fix``). The unit's
       lint top gives it the struct types of the default build.
   * - ``make pnr-part-netlist-PART``
     - Cuts one part of the layout build out (see Layout partition) and lists its
       pass-through ports (see Budgets at a cut). Both files are left alone when they
       have not changed, so the flow does not synthesize the part again.
   * - ``make synth-part-PART``
     - Cuts one part out, synthesizes and times it at both corners, and prints its
       size.
   * - ``make pnr-part-PART``
     - Takes one part through the whole flow to a routed design, then runs
       ``make pnr-part-timing-PART``.
   * - ``make pnr-part-timing-PART``
     - Times a routed part with extracted parasitics at both corners, writes its
       summary and checks it. Fails on an unrouted net, a router DRC violation, or a
       negative setup or hold slack at either corner.
   * - ``make synth-parts``, ``make pnr-parts``
     - Every part in turn.
   * - ``make pnr``
     - Takes every part through the flow, going on past a part that fails, then runs
       ``make pnr-report``.
   * - ``make pnr-report``
     - Reads the summary of every part into one table (``syn/pnr_report.sh``). Fails on
       a missing summary, a missing figure or a line it does not parse, and on any
       violation in a part.

Extra flow variables go in ``SYN_ORFS_ARGS``, for example
``make synth SYN_ORFS_ARGS=ABC_AREA=1``.

Flow settings
-------------

Synthesis reads the RTL with the slang frontend and ``SYNTH_ARGS = -noabc -noshare``.
With ``-noabc`` ABC maps the whole design once, with the speed script at the slow
corner. ``-noshare`` skips the SAT-based resource sharing of Yosys, which had not
finished on the default build after 70 minutes. Without it the coarse pass of
``make synth`` takes about five minutes. The platform's
adder map is switched off (an empty ``ADDER_MAP_FILE``) because it places HAxp5 half
adders, which the platform otherwise keeps out of the design. Macros get a 2 um
halo (6 um in the layout parts with macros, see Floorplan of a part), and ``GDS_ALLOW_EMPTY`` covers the fakeram macros, which have no layout. The
power grid (``syn/pdn.tcl``) is the platform's with the M5 straps at a 2.16 um pitch
instead of 5.4 um. A ``fakeram_512x8`` is 4.18 um wide, and at the platform pitch one
can sit between two M5 straps, where its M4 power rails get no via and the grid step
stops.

The flow refuses an inferred memory over ``SYNTH_MEMORY_MAX_BITS`` bits, and it counts
constant tables as well, which Yosys turns into read-only memories before it maps them
to logic. ``syn/config.mk`` does not set the limit, so the flow's default of 4,096
bits applies. The largest constant table holds exactly 4,096 bits and passes. RAMs
never reach the check, since the wrapper tiles every RAM of 1,024 bits or more onto
macros, and flop arrays are not memories to the flow (see Flop arrays).

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Corner
     - Libraries
     - Used for
   * - WC
     - SS, 0.63 V, 100 C
     - Setup. Also the corner ABC and the placer optimize for.
   * - BC
     - FF, 0.77 V, 25 C
     - Hold

The fakeram libraries have one corner only, so they are read at both.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - ``clk_i`` period
     - 2,778 ps
   * - Input delay, maximum and minimum
     - 833 ps (30 %) and 139 ps (5 %)
   * - Output delay, maximum and minimum
     - 833 ps (30 %) and 0 ps
   * - Maximum input and output delay of a port between layout parts
     - 1,528 ps (55 %) at a part's own ports and 1,250 ps (45 %) at the ports that a
       part gets for the parts nested in it, 1,389 ps (50 %) at either end of a wire
       that passes straight through a part. Minimum input and output delay 0. Every
       delay at a cut is taken from the clock at a reference flop of the part (see
       Budgets at a cut).
   * - Output port of a layout part that passes ``clk_i`` on to a part cut out of it
     - No delay
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF
   * - ``rst_ni`` of the block (``ev_top`` and the top layout part)
     - False path. It is asynchronous and is released only through the reset
       synchronizer.
   * - ``rst_ni`` of every other layout part
     - A cut input like any other, with the cut budget. It is the synchronizer's output,
       and the recovery and removal checks of the part's reset pins are timed from it.

The port budgets assume the AXI fabric and the register bus are registered on their
side. A path from an input straight to an output gets the 1,111 ps left between the
two budgets. A path between two units' parts crosses the part that holds both, so its
cycle is shared three ways: 45 % inside each unit's part and 10 % for the wiring between
them (see Layout partition, Budgets at a cut).

How timing is measured
----------------------

After synthesis the clock is ideal and wires are not modelled. Yosys leaves
high-fanout nets unbuffered. Each bank array's write register in ev_spad drives every
macro row, and one bank write enable of the parity buffer drives 256 macro pins, so
these nets must be buffered before the timing means anything (unbuffered, the first
gave -19,375 ps on the full-size netlist). The resizer builds its buffer trees from pin
locations, so before placement a plain ``repair_design`` finds such nets but inserts no
buffer, and a fanout limit (``set_max_fanout``) does not change that. Its
``-pre_placement`` mode gain-buffers and sizes every net of the design instead, which
took an hour on the full-size netlist without finishing its first pass. In OpenROAD
26Q2 ``-buffer_gain`` is only a deprecated spelling of ``-pre_placement``, and its value
is ignored.

So we build the trees ourselves (``syn/fanout.tcl``). A signal net with more than 16
loads, or with more than 20 fF of load, gets a row of ``BUFx4f_ASAP7_75t_R``, each
buffer with at most 16 loads and 40 fF, and the row is split again until the driver is
within both. A macro pin counts as 5 fF (the fakeram libraries) and any other input as
1 fF, so at most eight macro pins hang on one buffer, and a net of 4,096 loads gets
three levels of buffers. The load bound is needed because many nets into the macros
have 16 loads or fewer but are driven by gates whose largest size is x1 (an
``OAI21x1_ASAP7_75t_R`` in ev_rdma's pointer table drives 16 macro pins, 80 fF against
its limit of 46 fF). Clock nets stay ideal and nets from tie cells are left alone. A
plain ``repair_design`` then sizes up any driver that is still over its slew limit.
The summary gives the number of pins over their slew and capacitance limits after
this, and the check fails unless both are zero. Nothing is made ideal and no limit is
relaxed. The trees take no account of slack, so a critical load sits behind as many
buffers as any other load of its net.

Hold is then repaired by the resizer (``repair_timing -hold``), as the layout flow does
after clock tree synthesis. With an ideal clock a flop that drives a macro pin directly
meets the macro's 50 ps hold on its clock-to-output delay alone, and on the full-size
netlist 2,560 such write-data paths failed by up to 2.0 ps at the fast corner before the
repair.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - ``synth-unit-spad`` netlist, 89,148 cells
     - ``repair_design -pre_placement``
     - ``syn/fanout.tcl`` and ``repair_design``
   * - Buffers inserted
     - 25,647 in 16,393 nets
     - 5,058 in 2,404 nets
   * - Buffering and sizing
     - about 3.5 min
     - 42 s
   * - Whole timing step
     - 8 min 10 s
     - 1 min 58 s
   * - WC setup, reg to reg, BC hold (ps)
     - 724, 1,620, 23
     - 754, 1,763, 18

On the ``synth-unit-seq`` netlist (115,144 cells) the first version of the trees,
which split only the nets over 16 loads, took 4.5 s. Recovery and removal checks are
left out before placement, so the reset tree is buffered like any other net but only
data pins are timed. Register-to-register paths are reported on their own, beside the
worst path of any kind.

After routing, the clock is propagated through the real tree and the parasitics come
from OpenRCX extraction of the routed design. Every check is on. In every layout part
but the top one the reset input is timed like a data input, so the recovery and removal
checks of every asynchronous reset pin are in the figures.

Results after synthesis
-----------------------

Slack is in ps, area in um^2 and includes the macros. WC setup is the worst setup slack
of any path at the slow corner, and BC hold the worst hold slack at the fast corner.
Cells are counted after the buffering of How timing is measured, and flops are every
register of the netlist that is not a macro. Every figure comes from one run of the
target in the first column on the RTL in the second. ``560b336`` is the tree of the
ev_xform and ev_wdma rows, and the other unit rows ran on the main line as it stood just
before each run. ``c34f7f3`` has the RTL of ``560b336``. ``be6fc42`` differs from it
only in ev_csr_queue (a tail written back in the head's dispatch cycle), and
``c89bc15`` also in a configuration rule of ``ev_pkg``. "Before decode" is the RTL
before ev_loc, ev_kes, ev_fix and ev_pwr were added.
``synth-unit-xform`` and ``synth-unit-wdma`` build their units with write-out runs of
32 beats, as ev_top does at the default build, and ``synth-unit-rdma`` and
``synth-unit-loc`` synthesize their units module by module (``SYN_UNIT_PARAMS`` and
``SYN_UNIT_HIER`` in ``syn/synth.mk``, see Synthesis of ev_rdma and ev_loc). Later RTL
changes will move every figure.

.. list-table::
   :header-rows: 1
   :widths: 20 16 9 8 7 8 8 9 7

   * - Target
     - RTL
     - Cells
     - Flops
     - Macros
     - Area
     - WC setup
     - WC setup, reg to reg
     - BC hold
   * - ``make synth`` (``ev_top``)
     - before decode
     - 356,392
     - not counted
     - 1,296
     - 282,237
     - 521
     - 521
     - 26
   * - ``synth-unit-xform``
     - ``560b336``
     - 135,154
     - 7,276
     - 16
     - 26,085
     - 1,330
     - 1,936
     - 37
   * - ``synth-unit-spad``
     - ``c34f7f3``
     - 94,206
     - 7,426
     - 1,280
     - 235,463
     - 754
     - 1,763
     - 18
   * - ``synth-unit-seq``
     - ``c89bc15``
     - 118,030
     - 10,187
     - 256
     - 58,813
     - 1,149
     - 1,761
     - 18
   * - ``synth-unit-rdma``
     - ``c34f7f3``
     - 115,578
     - 19,086
     - 16
     - 26,932
     - 1,143
     - 1,233
     - 31
   * - ``synth-unit-wdma``
     - ``560b336``
     - 75,553
     - 12,605
     - 0
     - 10,287
     - 829
     - 1,026
     - 37
   * - ``synth-unit-csr``
     - ``c89bc15``
     - 29,141
     - 5,572
     - 0
     - 4,292
     - 1,147
     - 1,659
     - 31
   * - ``synth-unit-twid``
     - ``c34f7f3``
     - 4,431
     - 616
     - 0
     - 645
     - 1,501
     - 2,269
     - 47
   * - ``synth-unit-pwr``
     - ``c34f7f3``
     - 305
     - 65
     - 0
     - 46
     - 832
     - 2,469
     - 31
   * - ``synth-unit-loc``
     - ``be6fc42``
     - 184,549
     - 10,230
     - 288
     - 71,384
     - 1,029
     - 1,029
     - 1.4
   * - ``synth-unit-kes``
     - ``c34f7f3``
     - 67,746
     - 6,351
     - 64
     - 19,959
     - 1,260
     - 1,902
     - 1.4
   * - ``synth-unit-fix``
     - ``c34f7f3``
     - 36,484
     - 3,422
     - 0
     - 4,756
     - 1,257
     - 1,965
     - 47

The ``make synth`` row was timed with the resizer's pre-placement buffering, before the
trees of ``syn/fanout.tcl``. Every unit row was timed with the trees and the hold repair
of How timing is measured. Every unit passes its target's checks with no pin over its
slew or capacitance limit, and meets 360 MHz at the slow corner with at least
829 ps (ev_wdma, 30 % of the cycle) left before wires are added.

``synth-unit-xform`` and ``synth-unit-wdma`` ran on ``560b336`` with the trees of
``syn/fanout.tcl``, one after the other with one thread each (``SYN_THREADS=1``), niced,
beside two layout runs at a load average of 7 to 13. Both pass the target's checks with
no pin over its slew or capacitance limit, and the hold repair found no path to repair in
either. The Yosys figures come from the flow's log of the synthesis step. The flow logs
give no memory figure for the timing step, so the largest resident size of any process
of the target was taken with GNU ``time -v``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``560b336``, one thread
     - ``synth-unit-xform``
     - ``synth-unit-wdma``
   * - Wall time of the target
     - 4 min 29 s
     - 2 min 11 s
   * - Yosys synthesis, wall time and peak
     - 3 min 3 s, 474 MiB
     - 1 min 25 s, 350 MiB
   * - Largest process of the target
     - 1,054 MiB
     - 704 MiB
   * - Fanout trees
     - 12 buffers on one net
     - 359 buffers on one net
   * - Buffering, sizing and hold repair
     - 35 s
     - 13 s

ev_xform keeps the 7,276 flops it had on ``41faa79``. Its earlier row was timed with the
resizer's pre-placement buffering, which buffers every net of the design, so the cell
counts of the two rows are not comparable. ev_wdma has grown since ``4fb3d85`` from
9,005 to 12,605 flops, and its worst slack has gone from +44 ps to +829 ps.

The other units ran the same way, one target at a time with one thread each, niced,
beside two layout runs and other builds at a load average of 10 to 18. A target was
started only at a load average under 15.

.. list-table::
   :header-rows: 1
   :widths: 16 11 12 19 12 18 12

   * - Target
     - RTL
     - Wall time
     - Yosys synthesis, wall time and peak
     - Largest process
     - Fanout trees
     - Buffering, sizing and hold repair
   * - ``synth-unit-spad``
     - ``c34f7f3``
     - 2 min 54 s
     - 1 min 54 s, 398 MiB
     - 858 MiB
     - 5,058 buffers on 2,404 nets
     - 20 s
   * - ``synth-unit-seq``
     - ``c89bc15``
     - 9 min 44 s
     - 6 min 27 s, 2,964 MiB
     - 2,964 MiB
     - 1,393 buffers on 618 nets
     - 2 min 19 s
   * - ``synth-unit-rdma``
     - ``c34f7f3``
     - 7 min 45 s
     - 6 min 38 s, 711 MiB
     - 1,002 MiB
     - 1,244 buffers on 75 nets
     - 21 s
   * - ``synth-unit-csr``
     - ``c89bc15``
     - 1 min 14 s
     - 45 s, 235 MiB
     - 460 MiB
     - 201 buffers on one net
     - 6 s
   * - ``synth-unit-twid``
     - ``c34f7f3``
     - 23 s
     - 8 s, 164 MiB
     - 313 MiB
     - none
     - 1 s
   * - ``synth-unit-pwr``
     - ``c34f7f3``
     - 14 s
     - 2 s, 159 MiB
     - 302 MiB
     - 5 buffers on one net
     - under 1 s
   * - ``synth-unit-loc``
     - ``be6fc42``
     - 7 min 55 s
     - 4 min 25 s, 444 MiB
     - 1,337 MiB
     - 165 buffers on 40 nets
     - 2 min 13 s, 2,048 hold buffers
   * - ``synth-unit-kes``
     - ``c34f7f3``
     - 3 min 4 s
     - 1 min 53 s, 356 MiB
     - 633 MiB
     - 20 buffers on 2 nets
     - 31 s, 512 hold buffers
   * - ``synth-unit-fix``
     - ``c34f7f3``
     - 2 min 1 s
     - 53 s, 229 MiB
     - 518 MiB
     - 2 buffers on one net
     - 41 s

These rows replace earlier ones on ``d93955c``, a tree from before the registers added
at the layout cuts. ev_twid, ev_pwr, ev_fix and ev_spad give the figures of their
``d93955c`` rows to the last cell and picosecond. The one change to ev_spad since then
applies only where a DMA beat takes more than one step, which it does not in the
default build. The RTL of ev_loc has not changed either (the package has only gained a
parameter and configuration rules), and its 5,600 more cells include the 2,048 hold
buffers that the ``d93955c`` run did not have (it ended at -1.9 ps of hold). ev_kes has
738 fewer flops than on ``d93955c`` and 1,937 fewer cells with its 512 hold buffers,
and its worst slack has gone from +1,466 ps to +1,260 ps. ev_rdma has grown from
104,141 to 115,578 cells and from 17,260 to 19,086 flops, and its worst slack from
+878 ps to +1,143 ps. ev_seq has grown from 8,794 to 10,187 flops, and its worst slack
from +525 ps to +1,149 ps. ev_csr keeps its 5,572 flops, and its worst slack has gone
from +954 ps to +1,147 ps.

.. list-table::
   :header-rows: 1
   :widths: 14 34 34 18

   * - Unit
     - Worst path, from
     - To
     - WC slack (ps)
   * - ev_xform
     - ``bad_rows_i[3011]``
     - ``u_xform.mask_q[6]``
     - 1,330
   * - ev_xform, reg to reg
     - ``u_xform.slot_block_q[106]``
     - ``u_xform.u_agen.row_q[0]``
     - 1,936
   * - ev_spad
     - ``dma_rd_req_valid_i``
     - ``dma_rd_req_ready_o``
     - 754
   * - ev_spad, reg to reg
     - ``u_spad.read_reserved_q[0]``
     - ``u_spad.g_half[1].u_bank_array.bank_addr_q[239]``
     - 1,763
   * - ev_seq
     - a register that synthesis named ``u_seq.u_decode.last_tile_o[0]`` (``last_tile_q``)
     - ``pass_valid_o``
     - 1,149
   * - ev_seq, reg to reg
     - ``u_seq.u_pbuf.u_array.count_reads_o[2]``
     - ``u_seq.u_pbuf.u_array.count_reads_o[31]``
     - 1,761
   * - ev_rdma
     - ``desc_req_valid_i``
     - ``u_rdma.u_walk.credit_q[0]``
     - 1,143
   * - ev_rdma, reg to reg
     - a register that synthesis named ``u_rdma.job_n[0]`` (``ctx_q.n``)
     - ``u_rdma.u_ptab.bad_rows_o[2699]``
     - 1,233
   * - ev_wdma
     - ``u_wdma.u_front.take_slot_o[0]``
     - ``status_ready_o``
     - 829
   * - ev_wdma, reg to reg
     - a register that synthesis named ``u_wdma.u_addr.placed_line[2]``
     - ``u_wdma.u_addr.run_line_q[57]``
     - 1,026
   * - ev_csr
     - ``hold_i``
     - ``u_fetch.fetch_req_o[16]``
     - 1,147
   * - ev_csr, reg to reg
     - ``g_queue[7].u_queue.fetch_slot_o[1]``
     - ``g_queue[7].u_queue.fetch_addr_o[63]``
     - 1,659
   * - ev_twid
     - ``twid_req_i[19]``
     - a register that synthesis renamed (``_8381_``)
     - 1,501
   * - ev_twid, reg to reg
     - ``u_twid.point_q[63]``
     - ``u_twid.twid_rsp_o[55]``
     - 2,269
   * - ev_pwr
     - ``unit_active_i[8]``
     - ``qactive_o``
     - 832
   * - ev_pwr, reg to reg
     - ``linger_q[48]``
     - ``linger_q[52]``
     - 2,469
   * - ev_loc
     - a register that synthesis named ``u_loc.u_ctrl.step_o[1]`` (``state_q``)
     - ``u_loc.u_store.g_array[0].u_array.bank_addr_q[144]``
     - 1,029
   * - ev_loc, reg to reg
     - ``u_loc.u_ctrl.step_o[1]``
     - ``u_loc.u_store.g_array[0].u_array.bank_addr_q[144]``
     - 1,029
   * - ev_kes
     - ``buf_req_bits_i[599]``
     - ``u_kes.u_store.bank_wdata_q[326]``
     - 1,260
   * - ev_kes, reg to reg
     - ``u_kes.u_sweep.req_valid_o``
     - ``u_kes.u_store.bank_wdata_q[409]``
     - 1,902
   * - ev_fix
     - ``cfg_bits_i[21]``
     - ``u_fix.candidate_q[40]``
     - 1,257
   * - ev_fix, reg to reg
     - ``u_fix.pair_q[18]``
     - ``u_fix.first_col_q[12]``
     - 1,965

The worst ev_wdma paths are long chains. The path to ``status_ready_o`` passes 6 gates
and 15 ``BUFx2_ASAP7_75t_R`` that synthesis inserted for fanout, 11 of them in a row on
the net of ``take_slot_o[0]``. The register-to-register path is the 58-bit increment
``placed_line + 1`` into ``run_line_q`` of ev_wdma_addr, 26 cells in all: a ripple chain
of 21 OR gates, 2 buffers, and 3 gates for the top sum bit and its select (the
platform's adder map is switched off, see Flow settings). In ev_xform the worst path
selects a mask bit from the 4,096 bits of ``bad_rows_i`` through 12 gates, and the worst
register-to-register path has 16 cells, 4 of them buffers.

The slowest register-to-register paths of the other units are in ev_loc and ev_rdma. In
ev_loc the state register of ev_loc_ctrl reaches a bank address register of the store
through ev_loc_fill and the store, 38 cells of which 10 are buffers. In ev_rdma the
job's n (``ctx_q.n``) goes through 13 gates in ev_rdma and 18 cells of the pointer
table, 5 of them buffers, into a bit of the bad-row bitmap.

On ``d93955c``, before the hold repair, ``synth-unit-loc`` and ``synth-unit-kes``
failed their hold check at the fast corner by 1.9 ps. In both, the write-data register
of a store bank (``u_loc.u_store.g_array[0].u_array.bank_wdata_q`` and
``u_kes.u_store.bank_wdata_q``, a ``DFFHQx4_ASAP7_75t_R`` with 48.1 ps from clock to
output) drives a ``fakeram_512x8`` write-data pin directly, and the fakeram library asks
for 50 ps of hold at every corner. The hold repair now buffers 2,048 endpoints in ev_loc
and 512 in ev_kes. The worst hold path of both is then a bank address register that
drives three macro address pins directly, with 51.4 ps from clock to output and +1.4 ps
of slack. In ev_seq and ev_spad a write-data register of the parity buffer drives a
macro pin through one buffer of the trees, with +18 ps. The clock is ideal at this
stage, so these figures only say that the paths have little margin of their own. The
layout flow repairs hold after clock tree synthesis with 20 ps to spare (see Floorplan
of a part). The RTL is not changed for it, because a register that feeds a RAM pin
directly is the intended structure and no register or stage split adds hold margin.

On ``d93955c`` the timing step of ``synth-unit-seq``, with the first version of the
trees, took 52 minutes, 27 of them in the first arrival search. Its lint top has about
21,000 input bits, each with its own input delay, and a sample of that run (``perf``)
showed OpenSTA comparing tags under the seeding of those input delays
(``sta::Tag::cmp`` under ``Search::findTag``). On ``c89bc15`` the same step took
3 min 1 s, 139 s of it in the buffering, sizing and hold repair, with 21,163 input bits
in the netlist's port list. We have not found what made the search fast again.

Full-size synthesis by modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` keeps every module over 2,000 gate equivalents as a module of its own
(``SYNTH_HIERARCHICAL=1``, ``SYNTH_MINIMUM_KEEP_SIZE=2000``, overridable as
``SYN_TOP_HIER``) and flattens only the rest. The flow then runs the coarse passes of Yosys
module by module before it flattens, and ABC maps each kept module on its own. After
timing, ``syn/units.tcl`` prints one row per unit: cells, flops, macros and area counted
by instance path before the buffering, and the worst WC setup slack (all paths and
register to register) and BC hold slack of the paths that end in the unit. Every path to
an endpoint counts for the endpoint's unit, and a path that starts in another unit also
goes into the row ``between``. Cells that ABC made in logic that was flattened into
``ev_top`` carry no unit in their name and count as ``top``, with the clock gates and the
reset synchronizer.

On ``d93955c`` the synthesis step took 1 h 25 min with a peak of 4.2 GB and gave 813,208
cells. The timing step (see How timing is measured) split 4,486 nets with 11,476 buffers,
and its hold repair added 2,560 hold buffers, in 788 s in all. Every one of those hold buffers sits on
a write-data flop that drives a ``fakeram_512x8`` pin directly. With the clock still
ideal, such a flop meets the macro's 50 ps hold on its clock-to-output delay alone, which
is 48 ps at the fast corner, so the paths failed by 2.0 ps before the repair. The whole
block meets 360 MHz:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``make synth``, ``d93955c``
     - Figure
   * - Cells, flops, macros
     - 827,244, 80,163, 1,664
   * - Area with the macros
     - 410,833 um^2
   * - Worst setup slack, slow corner, all paths
     - +767.8 ps (``s_axil_req_i`` through ev_pwr to ``qactive_o``)
   * - Worst setup slack, slow corner, register to register
     - +1,029.9 ps
   * - Worst hold slack, fast corner
     - +1.4 ps
   * - Slew and capacitance violations
     - 0 and 0

Per unit (the table of ``syn/units.tcl``, with the same buffering and hold repair), and
``make synth`` passes its checks:

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 12 16 10 10 10

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area um^2
     - Setup WC
     - Reg WC
     - Hold BC
   * - ev_csr
     - 35,153
     - 5,769
     - 0
     - 4,850.7
     - 1,677
     - 1,677
     - 31
   * - ev_rdma
     - 102,410
     - 17,260
     - 16
     - 25,141.4
     - 1,044
     - 1,044
     - 33
   * - ev_wdma
     - 77,281
     - 12,594
     - 0
     - 10,480.9
     - 1,161
     - 1,161
     - 33
   * - ev_spad
     - 64,451
     - 5,923
     - 1,024
     - 187,619.4
     - 1,073
     - 1,073
     - 30
   * - ev_twid
     - 4,485
     - 616
     - 0
     - 666.3
     - 2,220
     - 2,220
     - 41
   * - ev_xform
     - 132,226
     - 7,695
     - 16
     - 25,978.6
     - 1,460
     - 1,460
     - 32
   * - ev_seq
     - 110,456
     - 9,403
     - 256
     - 58,102.0
     - 1,443
     - 1,443
     - 18
   * - ev_loc
     - 180,352
     - 10,230
     - 288
     - 71,058.1
     - 1,030
     - 1,030
     - 1
   * - ev_kes
     - 73,000
     - 7,184
     - 64
     - 20,853.7
     - 1,483
     - 1,483
     - 1
   * - ev_fix
     - 33,056
     - 3,422
     - 0
     - 4,505.1
     - 1,908
     - 1,908
     - 37
   * - ev_pwr
     - 65
     - 65
     - 0
     - 24.6
     - 1,556
     - 1,635
     - 31
   * - top
     - 273
     - 2
     - 0
     - 26.5
     - 768
     - 2,649
     - 31
   * - between
     - 
     - 
     - 
     - 
     - 1,044
     - 1,044
     - 33

Slacks are in ps. The figures were taken with an ideal clock and wire-load models only,
so they leave out the clock tree and routed wires.

Synthesis of ev_rdma and ev_loc
-------------------------------

Flattened, neither unit got through ABC. ``synth-unit-rdma`` was stopped after 50
minutes in ABC, and ``synth-unit-loc`` after 35 minutes, 20 of them in ABC. Neither was
hung. ABC's speed script computes structural choices by SAT sweeping (``&dch`` once and
``&synch2`` after each of its five mapping rounds), and that work grows faster than the
netlist, so one ABC run over a whole unit of this size takes far longer than the same
logic in pieces. Both units are therefore synthesized module by module, as
``make synth`` does (``SYN_UNIT_HIER_rdma`` and ``SYN_UNIT_HIER_loc`` in
``syn/synth.mk``, which are ``SYN_TOP_HIER``). Every module over 5,000 gate equivalents
is kept and mapped by its own ABC run, and the rest is flattened. On ``d93955c`` the
Yosys step then takes 23 minutes for ev_rdma (813 s of CPU time) and 17 minutes for
ev_loc (636 s) on the loaded machine.

In ev_rdma one module takes most of it. The pointer table (``ev_rdma_ptab``) holds the
4,096-bit bad and located bitmaps in flops (see Flop arrays), each bit set through one
of two 12-bit row decoders, and reads a bit back through a 4,096-to-1 select for the
mark check. That is 52,169 gates for ABC (78,661 AIG nodes, 9,462 inputs and 17,066
outputs, since every flop cuts the netlist). Its ABC run took about 16 minutes on the
loaded machine. Run alone on the same input, ``&dch`` took 92 s of CPU time and each
``&synch2`` 61 to 118 s, against a few seconds for every mapping step. The rest of
ev_rdma, flattened into its lint top, mapped in about 30 s. In ev_loc no module stands
out. The four bank arrays of the store took one to four minutes each, and ev_loc's own
logic and each of the steps a minute or less. Elaborated from ``6c7f056`` and mapped to
generic gates module by module (165,208 in all), ev_loc divides as follows:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Part of ev_loc
     - Generic gates
     - Note
   * - Store (``u_store``)
     - 83,400
     - Four bank arrays of 15,300 each, and 22,300 of request and response selects.
       The 64 Ki symbols are 256 ``fakeram_512x8``.
   * - ev_loc's own logic
     - 25,800
     - Mostly the command and access selects.
   * - 42 GF multipliers
     - 23,000
     - In the product, form, derivative and Forney steps.
   * - Root search, Forney, form, derivative
     - 21,900
     -
   * - Coset and Forney tables
     - 5,200
     - Eight 512 x 16 banks each, two ``fakeram_512x8`` a bank.
   * - Product, fill, copy, inverter and the rest
     - 5,900
     -

Gate-level checks
-----------------

``make gate`` runs the synthesized netlist, outside CI, in two simulators. For the
Verilator tests Yosys reads the netlist as the flow wrote it, replaces every standard
cell by its function from the libraries (``read_liberty``), flattens the result and
renames its top (``dv/gate/gate_netlist.tcl``). The macros and the clock gate stay
instances of the project's models (``rtl/common/asap7``), and X propagates as it does
through the cells. A stand-in for ``ev_top`` (``dv/gate/ev_top_gate_wrap.sv``) gives the
netlist the parameters and struct ports of the RTL, so the top-level testbench builds
against it unchanged, with the probes of internal nets left out. These runs collect no
coverage.

The reset check in Icarus takes the flow's netlist as it is, every flop a cell instance,
with the platform's ASAP7 cell models where they lie and the project's macro models
(``dv/gate/gate_reset.sh``). We do not flatten it for Icarus, because Icarus names the
event of each ``always`` block by searching every event of its module, so its
elaboration of one flat module with all the flops grows with the square of their
number. Before compiling, the script fails on any ``initial`` block or initialized
declaration in the netlist or the models, and on any two-state variable in the models.
The platform's clock-gate model replaces the project's in this run, because both have
the same name.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Check
   * - ``gate-test-half_rate``
     - ENCODE, the top-level test ``half_rate`` in Verilator.
   * - ``gate-test-recover_random``
     - RECOVER, ``recover_random`` with two random stripes (``+jobs=2``) in Verilator.
   * - ``gate-reset``
     - The netlist in Icarus from X through reset. Two cycles clocked before reset must
       leave at least one control output at X, to show that the flops do start
       unknown. Every AXI and AXI4-Lite valid and ready, every interrupt line,
       ``qacceptn_o``, ``qdeny_o`` and ``qactive_o`` must then be 0 or 1 in each of the 32
       cycles after reset ends. Icarus cannot read ``ev_pkg``, so the bit positions of
       these controls in the struct ports come from a small Verilator program
       (``dv/gate/ev_gate_controls.sv``).
   * - ``gate-reset-selftest``
     - The same check on a copy of the netlist in which one control's flop has its
       reset and set tied off (``dv/gate/gate_plant.py``, ``aw_valid`` by default,
       ``GATE_PLANT_CONTROL`` for another). It passes only if ``gate-reset`` fails on
       that copy.

``GATE_BUILD=top`` (the default) takes the netlist of ``make synth``, and
``GATE_BUILD=layout`` the one of ``make synth-layout``. The testbench is then built at the
layout build's configuration (m = 16, 4 lanes, lg N up to 8), which both tests fit. A
missing netlist or tool fails the target.

Only the layout build's netlist has been simulated. On ``d93955c`` (the RTL of the
gate-level files is unchanged since), ``make synth-layout`` took 31.5 minutes with two
threads and gave 383,540 cells, of which 55,594 are flops.

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - Target (``GATE_BUILD=layout``)
     - Result
     - Cycles
     - Run time
   * - ``gate-test-half_rate``
     - PASS
     - 23,255
     - 4.8 s
   * - ``gate-test-recover_random``
     - PASS
     - 34,772
     - 6.8 s
   * - ``gate-reset``
     - PASS
     - 
     - 153 s (compile 63 s at 4.3 GB, run 70 s)
   * - ``gate-reset-selftest``
     - PASS
     - 
     - 92 to 109 s

The Verilator build for the two tests takes 2.5 minutes of flattening and 22 minutes of
compile with two jobs. Each test ran once, on one seed, and the cycle counts were not
compared with an RTL run of the same commit. The full-size netlist of ``make synth``
(811,544 cells in 352 modules, 80,163 flops) has not been simulated in either simulator,
because the machine had no room for it beside the other runs.

The reset check holds every input idle, so it says nothing of a control that goes X only
once traffic starts. It also misses a flop without a reset that loads a known value
while reset is held: with ``GATE_PLANT_CONTROL=qacceptn_o`` the planted flop is known
by the end of reset and ``gate-reset-selftest`` fails.

Layout build
------------

On the RTL before the decode units the layout build synthesized to 214,072 cells
(228,688 after the flow's buffering), 36,382 flops and 49 macros (48
``fakeram_512x8`` and one ``fakeram_256x64``), with 38,663 um^2 of cells and macros.
That is more than five times the 40,000 cells past which a block is laid out in parts,
and most of it does not shrink with the lane count, because the 512-bit AXI beat sets
the size of the DMA FIFOs and realigners. The whole build is therefore not laid out.
Its two earlier runs stopped in detailed placement and at the power grid, and two
settings come from them: the macros are kept off the die edge
(``RTLMP_BOUNDARY_WT = 0``), where the AXI ports would trap port logic behind them, and
the M5 straps of the power grid are closer (see Flow settings).

Layout partition
----------------

The layout build is laid out in parts of at most about 40,000 cells, all from the one
configuration (``EvCfgLayout``), the one flow configuration and the one SDC. A unit is
a part on its own when it fits, and a unit that does not is split into its largest
submodules and the rest. ev_pwr and the clock gates stay with the top-level logic. The
list is ``PNR_PARTS`` in ``syn/synth.mk``, each part a name and an instance path.

``syn/partition.tcl`` cuts a part out of the elaborated ``ev_top_layout``. It keeps
every part as a module of its own, flattens the chosen one, and turns each part nested
inside it into ports (Yosys ``expose -evert``). For example, the ``rdma`` part is
``u_top.u_rdma`` with ``u_ret`` and ``u_align`` removed and their connections made
ports of it. The part is written out as elaborated RTL and then goes through the whole
flow like any design.

Budgets at a cut
~~~~~~~~~~~~~~~~

A part has two kinds of port. Its own ports face the part that holds it, and in the
top part they are the block's ports, with the budgets in Constraints. The ports that
stand for a part nested in it are named after that part's instance path, with a dot
(``u_top.u_csr.irq_o`` in the top part, ``u_forney.start_i`` in the ``loc`` part). A path
from a flop in one part to a flop in a sibling leaves the first part through an own
port, crosses the parent's wiring between two nested ports and enters the second part
through an own port. So an own port has 55 % of the cycle outside and a nested port
45 %. Each unit keeps 45 % of the cycle and the parent's wiring 10 %, and
45 + 10 + 45 = 100. A path from the parent's own flops into a nested part has 55 % in
the parent.

Some wires run from the top part through a unit's part straight into a part nested in
it, with no flop on the way. The ``loc`` part passes the Forney and scale table
requests and factors, the buffer port of its store and the bad-row map between the top
part and its sub-parts like this. With every port of ``loc`` at 55 % such a wire was
10 % of the cycle over its budget, because the path crosses two levels of wiring and
only one had a share. We split the parent's 10 % between the two levels, 5 % for the
wire through ``loc`` and 5 % for the top part:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Path from ev_fix into the Forney table
     - Share
     - Port
     - Delay outside
   * - ``fix`` part, flop to its own port
     - 45 %
     - ``forney_req_row_o``
     - 1,528 ps
   * - Top part, between two nested ports
     - 5 %
     - ``u_top.u_loc.forney_req_row_i``
     - 1,389 ps
   * - ``loc`` part, own port to nested port
     - 5 %
     - ``forney_req_row_i``, ``u_forney_table.rd_row_i``
     - 1,389 ps, 1,250 ps
   * - ``loc_forney_table`` part, own port to flop
     - 45 %
     - ``rd_row_i``
     - 1,528 ps

So a pass-through port has 50 % outside at both ends of the cut that it belongs to,
and the nested end inside the passing part keeps its 45 %. ``syn/partition.tcl`` finds
these wires before it flattens the part. A port of a part that is wired to a pin of a
part nested in it, with no cell in between, passes through. It lists the part's own
pass-through ports and its nested ports that lead to a pass-through port of the nested
part in ``ev_part_PART.pass`` beside the netlist, and the SDC reads that list
(``EV_PART_PASS``) and fails without it. A bus that passes only some of its bits counts
whole, which only moves 5 % from the parent to the wire. The ``loc`` part has ten
pass-through ports besides the clock and reset (``make pnr-part-netlist-loc``). In the
top part 20 buses lead to pass-through ports (``make pnr-part-netlist-top``): those ten,
the AXI ports of ``rdma`` and ``wdma``, which pass them on to ``rdma_ret``,
``rdma_align`` and ``wdma_issue``, the descriptor response of ``rdma`` and the beat port
of ``xform``, which comes from the transposer. After synthesis ``loc`` meets its
pass-through wires with +87 ps and ``xform`` its beat port with +100 ps at the slow
corner.

The reset is timed at a cut like data. ``ev_top`` wires the output of the reset
synchronizer, a flop in the top part, to ``rst_ni`` of every unit, so a part's
``rst_ni`` has the budget of an own port, and the pass-through share where the part
passes it on to a nested part. Its release must then meet the recovery and removal
checks at every reset pin of the part, as a data input meets setup and hold. Only the
block's own ``rst_ni``, at ``ev_top`` and the top part, is a false path.

Every cut port of a part is timed against the clock at one of the part's own flops,
the first standard-cell flop by name (``-reference_pin`` in the SDC), and not against
``clk_i`` at the part's pin. The block's own ports, at the top part, keep their budgets
against ``clk_i``. Before clock tree synthesis the two are the same. After it, the
reference flop sees the clock as late as the other flops of the part, give or take the
part's skew, so the depth of the part's tree counts on neither side of a cut, at either
corner. Timed against the pin instead, a cut input had the whole tree to cross before
the capturing flops: ``seq``'s tree is 316 ps deep at the fast corner and 459 ps at the
slow one, its flops behind ``kes_done_i`` failed hold by 160 ps and 281 ps, and the
hold repair of ``seq`` and ``wdma`` stopped at its buffer limit (RSZ-0060) with
-170 ps and -420 ps left. With the reference flop the same paths of ``seq`` start at
-26 ps and -14 ps, the skew of its tree, before any repair.

Hold at a cut has a minimum delay of 0 on both sides. The sending part's data must not
change before its reference edge, and the receiving part assumes no more than that. The
flow repairs hold with 20 ps to spare on each side, which leaves 40 ps for the skew
between the reference flops of two parts. The budgets assume that the assembly brings
the reference flops of all parts to the same clock arrival, which is the usual
balancing of the block's top-level tree. The parts have not been assembled.

A path that enters a part and leaves it again through logic, with no flop, has no share
and fails at both corners whatever the flow does. Two kinds turned up under an earlier
budget of 50 % on every cut:

* A wire in ``ev_top`` from one unit to another. It passes through the top part from
  port to port, with only the port buffers on it.
* A combinational path from an input to an output of a unit, such as a request valid
  passed on to the next unit in the same cycle.

A combinational path through a unit needs a flop on one side of the cut in the RTL,
and the wires through the top part now have their 10 % share. The paths found under
the 50 % budget are all registered now:

.. list-table::
   :header-rows: 1
   :widths: 14 46 14 26

   * - Part
     - Path
     - WC setup slack
     - Measured
   * - ``top``
     - ``u_top.u_xform.twid_req_valid_o`` to ``u_top.u_twid.twid_req_valid_i``, a wire
       in ``ev_top`` (every other wire between two units is the same)
     - -56 ps
     - ``make synth-part-top``, ideal clock, no wires
   * - ``fix``
     - ``xf_req_valid_i`` to ``forney_req_valid_o``, two AND gates
     - -165 ps
     - ``make pnr-part-fix``, after clock tree synthesis
   * - ``fix``
     - ``xf_req_i`` to ``forney_req_row_o``, 64 bits
     - -93 ps
     - as above
   * - ``loc_forney``
     - ``start_i`` to ``done_o``, three AND gates
     - -256 ps
     - ``make pnr-part-loc_forney``, after clock tree synthesis
   * - ``loc_forney``
     - ``read_mask_i`` and ``tile_i`` to ``acc_o``, 140 bits
     - -103 ps
     - as above
   * - ``wdma``
     - ``cpl_req_valid_i`` to ``beat_ready_o``
     - -616 ps
     - ``make synth-part-wdma``, ideal clock, no wires
   * - ``wdma``
     - ``spad_rd_rsp_valid_i`` to ``u_addr.item_i``, into the ``wdma_addr`` part
     - -554 ps
     - as above

Floorplan of a part
~~~~~~~~~~~~~~~~~~~

A part is a square core at 40 % utilization with a 2 um margin, placed at a density of
0.55. Two kinds of part get more room:

* Parts with many small macros (``spad``, ``seq``, ``xform_transpose``, ``loc_store``
  and ``kes``, whose RAMs are ``fakeram_512x8`` tiles of 4 by 42 um) get a fixed core
  and a grid of macros from ``syn/config.mk`` (``EV_PART_MACRO_GRID_PART``, the core
  side and the number of macro rows). ``syn/macro_rows.tcl`` places and locks the
  macros before the macro placer runs: the first row 6 um above the bottom of the core,
  the last 6 um below its top, the others evenly between, and each row spread evenly
  across the width, so that every gap holds standard-cell rows. The macro placer then
  leaves them where they are. The platform's 2 um halo stays around each macro.

  .. list-table::
     :header-rows: 1
     :widths: 22 14 14 14 36

     * - Part
       - Macros
       - Core side
       - Rows
       - Gap between neighbours
     * - ``xform_transpose``
       - 16
       - 120 um
       - 2
       - 10.8 um
     * - ``kes``
       - 16
       - 140 um
       - 2
       - 13.3 um
     * - ``seq``
       - 16
       - 150 um
       - 2
       - 14.6 um
     * - ``spad``
       - 32
       - 200 um
       - 2
       - 8.3 um
     * - ``loc_store``
       - 64
       - 240 um
       - 4
       - 10.8 um

  We came to this after two failures of the transposer. The macro placer lines such
  macros up along one edge. With the platform's 2 um halos two neighbours are 4 um
  apart, and since the rows start 2 um from a macro the gap holds no row, so a clock
  buffer placed there cannot be legalized (the ``seq`` part stopped in clock tree
  synthesis with DPL-0036). With 6 um halos the macros and their halos cover the
  whole core at 30 % (MPL-0065 on the transposer's 118 um core), and at 20 % the
  larger core was routed with some 2,000 violations left around the packed macros.
  The grid routes the transposer clean at 30 % (see Routed parts).
* The other part with a macro (``rdma``, one ``fakeram_256x64``) gets a 6 um halo and
  30 % utilization (``EV_PART_MACRO_HALO``, ``EV_PART_MACRO_UTILIZATION``), which
  ``syn/config.mk`` gives to every part whose netlist instantiates a macro and that has
  no grid, so a part that gains or loses its RAMs needs no list kept by hand.
* Parts with many ports get a larger core from ``syn/floorplan.tcl``, which runs before
  the floorplan. The pin placer puts a pin on every second M4 or M5 track, about ten
  to a micron of die edge, and the hook lowers the utilization until the pins fill at
  most three quarters of the edge. The top part has 21,437 ports and gets a 715 um die
  at 0.17 % utilization. Of the other parts synthesized on the current RTL, ``seq``
  has the most ports (4,014), and its core at 30 % already holds them.

The flow repairs timing after placement and after clock tree synthesis, where hold is
repaired with 20 ps to spare, but not after global route. That repair reroutes after
every move, and on the loaded machine it took 38 and 37 minutes on the ``fix`` and
``loc_forney`` parts without improving their worst slack, which is one of the paths
above in each part.

Part sizes
~~~~~~~~~~

The parts on ``b0e5b16`` were synthesized and timed by ``make synth-part-PART`` one at
a time, with two threads, beside the full-size synthesis, and the rows on later commits
the same way. Their cells are counted after
the pre-placement buffering, and WC setup is the worst setup slack in ps at the slow
corner, with an ideal clock and no wires. The other rows are older and were counted
before any buffering unless the last column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 30 10 7 9 26

   * - Part
     - Instance
     - Cells
     - Macros
     - WC setup
     - Measured
   * - ``top``
     - ``ev_top_layout`` less the parts
     - 11,542
     - 0
     - 
     - ``synth-part-top``, ``b940b75``, before buffering
   * - ``csr``
     - ``u_top.u_csr``
     - 30,240
     - 0
     - +494
     - ``synth-part-csr``, ``58c06f5``
   * - ``spad``
     - ``u_top.u_spad``
     - 27,558
     - 32
     - +445
     - ``synth-part-spad``, ``61e573f``
   * - ``seq``
     - ``u_top.u_seq``
     - 30,013
     - 16
     - +528
     - ``synth-part-seq``, ``433e325``
   * - ``twid``
     - ``u_top.u_twid``
     - 5,948
     - 0
     - +861
     - ``synth-part-twid``, ``b0e5b16``
   * - ``xform``
     - ``u_top.u_xform`` less the transposer
     - 26,580
     - 0
     - +100
     - ``synth-part-xform``, ``b0e5b16``
   * - ``xform_transpose``
     - ``u_top.u_xform.u_transpose``
     - 11,010
     - 16
     - +641
     - ``synth-part-xform_transpose``, ``b0e5b16``
   * - ``rdma``
     - ``u_top.u_rdma`` less ret and align
     - 34,326
     - 1
     - -421
     - ``synth-part-rdma``, ``b0e5b16``
   * - ``rdma_ret``
     - ``u_top.u_rdma.u_ret``
     - 14,434
     - 0
     - -525
     - ``synth-part-rdma_ret``, ``b0e5b16``
   * - ``rdma_align``
     - ``u_top.u_rdma.u_align``
     - 10,209
     - 0
     - -789
     - ``synth-part-rdma_align``, ``b0e5b16``
   * - ``wdma``
     - ``u_top.u_wdma`` less addr and issue
     - 31,688
     - 0
     - +75
     - ``synth-part-wdma``, ``62d5710``
   * - ``wdma_addr``
     - ``u_top.u_wdma.u_addr``
     - 23,301
     - 0
     - +494
     - ``synth-part-wdma_addr``, ``b0e5b16``
   * - ``wdma_issue``
     - ``u_top.u_wdma.u_issue``
     - 23,268
     - 0
     - +745
     - ``synth-part-wdma_issue``, ``62d5710``
   * - ``loc``
     - ``u_top.u_loc`` less its five parts
     - 20,317
     - 0
     - +87
     - ``synth-part-loc``, ``b0e5b16``
   * - ``loc_store``
     - ``u_top.u_loc.u_store``
     - 28,916
     - 64
     - 
     - working tree before ``6c7f056``, before buffering
   * - ``loc_scale_table``
     - ``u_top.u_loc.u_scale_table``
     - 14,883
     - 0
     - +610
     - ``synth-part-loc_scale_table``, ``b0e5b16``
   * - ``loc_forney_table``
     - ``u_top.u_loc.u_forney_table``
     - 27,586
     - 0
     - 
     - working tree before ``6c7f056``, before buffering
   * - ``loc_deriv``
     - ``u_top.u_loc.u_deriv``
     - 12,027
     - 0
     - +575
     - ``synth-part-loc_deriv``, ``b0e5b16``
   * - ``loc_forney``
     - ``u_top.u_loc.u_forney``
     - 13,716
     - 0
     - +637
     - ``synth-part-loc_forney``, ``b0e5b16``
   * - ``kes``
     - ``u_top.u_kes`` less the lambda update
     - 23,823
     - 16
     - +719
     - ``synth-part-kes``, ``433e325``
   * - ``kes_lambda``
     - ``u_top.u_kes.u_lambda``
     - 25,606
     - 0
     - +683
     - ``synth-part-kes_lambda``, ``b0e5b16``
   * - ``fix``
     - ``u_top.u_fix``
     - 11,862
     - 0
     - +636
     - ``synth-part-fix``, ``b0e5b16``

ev_wdma has gained its read-data and burst FIFOs, and whole it came to 57,460 cells
(``make synth-part-wdma`` with only ``u_addr`` cut out), so its issue stage
(``u_issue``, with the W FIFO and the ID contexts) is now a part as well. We tried
the front end (``u_front``) first. It took the rest down to 31,388 cells but has
combinational paths from the slot table to its item output 1,360 ps over budget, against
775 ps for the worst such path of the issue stage, and the rest with the issue stage cut
out is 40,185 cells, at the limit. ev_kes with its lambda update cut out is 24,567
cells and the lambda update 25,606, so the split made on estimates holds.

A path that enters a part and leaves it again through logic, with no flop, fails under
any placement (see Budgets at a cut). ``make synth-part-PART`` on ``b0e5b16`` found such
paths in eight parts. Every one of them in ``csr``, ``kes``, ``rdma``, ``rdma_ret``,
``rdma_align``, ``wdma``, ``wdma_issue`` and ``seq`` now has a flop at the cut, and each
part's worst setup slack after synthesis (slow corner, every path) is positive:

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 12 28

   * - Part
     - Path on ``b0e5b16`` and the change
     - Before (ps)
     - After (ps)
     - Tree
   * - ``csr``
     - ``axil_req_i`` to ``axil_pending_o``, now from flops only, the raw VALIDs are
       ORed in at the top level
     - -435
     - +493.5
     - ``synth-part-csr``, ``58c06f5``
   * - ``kes``
     - ``stop_i`` to ``u_lambda.start_i``, the start sees the registered stop
     - -237
     - +781.9
     - ``synth-part-kes``, ``3dc012a``
   * - ``rdma``
     - ``m_axi_rsp_i`` to ``desc_req_ready_o`` and ``job_stop_i`` to
       ``load_done_valid_o``, a two-entry AR queue and a registered context read
     - -421
     - +100.0
     - ``synth-part-rdma``, ``4cbd0f7``
   * - ``rdma_ret``
     - ``ctx_rd_i`` to ``free_valid_o``, a lookup register and registered outputs
     - -525
     - +535.4
     - ``synth-part-rdma_ret``, ``4cbd0f7``
   * - ``rdma_align``
     - ``slots_i`` to ``wr_o``, a one-beat skid register
     - -789
     - +579.6
     - ``synth-part-rdma_align``, ``572bf56``
   * - ``wdma``
     - ``u_issue.mid_burst_o`` to ``write_done_valid_o``, issue flags through
       registers, B registered
     - -204
     - +75.0
     - ``synth-part-wdma``, ``62d5710``
   * - ``wdma_issue``
     - ``burst_i`` to ``aw_event_valid_o`` and ``ctx_rd_id_i`` to ``ctx_rd_o``, the
       burst FIFO moved in, events and context read registered
     - -775
     - +745.4
     - ``synth-part-wdma_issue``, ``62d5710``
   * - ``seq``
     - ``kes_buf_rsp_i`` and ``loc_buf_rsp_i`` to ``pbuf_rsp_o``, and ``pbuf_req_i``
       to ``kes_buf_req_o``, the answer and the ev_kes request registered in ev_seq
     - -387
     - +527.5
     - ``synth-part-seq``, ``433e325``

The worst paths left in ``rdma`` and ``wdma`` are wires that pass through the part (the
descriptor response and the B ID), at +100 ps and +75 ps, a thin margin for layout.
``wdma_issue`` grew by the burst FIFO from 16,645 to 23,268 cells and ``wdma`` shrank
from 36,861 to 31,688.

``seq`` failed on its buffer port alone after its pass port was registered
(``make synth-part-seq`` on ``fffc88b``, -387.4 ps). ev_xform's request went on to
ev_kes's store without a flop (-352 ps), and the answers of ev_loc's and ev_kes's
stores reached ev_xform through the router's response multiplexer (-387 ps). ev_seq
now registers the request toward ev_kes, and ev_kes takes it without a register of
its own, so ev_kes's store sees it in the same cycle as before. The answer is
registered after the multiplexer, which adds a cycle to every buffer-port read
(``BufRspLatency``, 5 cycles in all), and ev_top builds ev_xform with that latency.
ev_xform's scratchpad reads take 7 cycles through ev_fix, so the buffer port is still
the faster port and only its read and write ages move. Its pipeline depth stays at 21
cycles, and a pass takes as many cycles as before (worked out from ev_xform_ctrl's
ages, not measured against the old RTL). The router's own outputs are left
unregistered, because its checker (see the verification plan, Pass and buffer ports)
states them that way, and both registers sit beside it in ev_seq. After the change
``make synth-part-seq`` on ``433e325`` gives +527.5 ps at the slow corner, worst from
``last_tile`` to ``pass_valid_o``, and +1.5 ps of hold at the fast corner after the
hold repair, with 30,013 cells, of which 4,375 are flops.

The parts add up to more than the whole build they came from, because nothing is
optimized across a cut. A constant tied at the top level, for example, no longer
reaches the logic it fed. The two ev_loc tables are banked into eight ``ev_ram_1p``
each, and in the layout build every bank is below the wrapper's 1,024-bit macro
threshold (the Forney table has 256 rows of 16 bits, 512 bits a bank), so they are
flops with their read multiplexers.

Routed parts
~~~~~~~~~~~~

``make pnr-report`` reads the summary that ``make pnr-part-timing-PART`` writes for
every part after routing (timing with the propagated clock and parasitics extracted by
OpenRCX) and prints one row per part. Utilization is cells and macros over the core
area, and the DRC count is the detailed router's last. The summary gives the worst
recovery and removal slack of the asynchronous reset pins at both corners, and a part
whose reset was never timed has no such path, so its row lacks the figures and fails.
The script also checks that the routed timing report holds paths of both corners and
that the router's own violation report (``5_route_drc.rpt``) lists as many violations
as the summary counts. A part without a summary gets a row of dashes. Any missing
report or figure, unparsed line, negative slack, unrouted net or DRC violation makes
the row and the target fail. We checked this on hand-made summaries: a part with none,
one with -158 ps of WC setup, one with two DRC violations and an extra line, one
without its BC hold figure and one whose timing report had no BC paths each failed,
and a clean one passed. The routed summary of ``twid`` without its WC recovery line,
and with -3 ps of BC removal, failed as well.

The parts below ran under the SDC of ``173786f``, in which ``rst_ni`` of every part
but the top one is a cut input and the recovery and removal checks at every
asynchronous reset pin are on (see Constraints). Their netlists come from
``173786f``, ``650848d``, ``9ed9c49`` or ``08b7157``, that of ``seq`` from ``bf48529``, and
their figures from the timing script of the current tree. The partition of the current tree (``make
pnr-part-netlist-PART``) gives the netlist that each of them was routed from, line for
line, except that the lines of ``kes``, ``kes_lambda`` and ``loc_forney`` come out in
another order. Two parts ran at a time with ``SYN_THREADS=3``, beside simulation builds
that kept the load at 5 to 12 on eight cores. ``make pnr-report`` gives:

.. list-table::
   :header-rows: 1
   :widths: 13 7 6 6 7 7 7 7 8 8 5 7 12

   * - Part
     - Cells
     - Macros
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - WC recovery
     - BC removal
     - DRC
     - Unrouted
     - Result
   * - ``twid``
     - 4,936
     - 0
     - 38.5 %
     - +788
     - +53
     - +1,039
     - +22
     - +1,163
     - +22
     - 0
     - 0
     - PASS
   * - ``fix``
     - 11,835
     - 0
     - 43.0 %
     - +565
     - +38
     - +935
     - +19
     - +1,070
     - +31
     - 0
     - 0
     - PASS
   * - ``loc_forney``
     - 12,554
     - 0
     - 40.6 %
     - +450
     - +38
     - +886
     - +17
     - +949
     - +24
     - 0
     - 0
     - PASS
   * - ``loc_deriv``
     - 10,786
     - 0
     - 40.2 %
     - +430
     - +47
     - +880
     - +20
     - +1,040
     - +20
     - 0
     - 0
     - PASS
   * - ``loc_forney_table``
     - 22,885
     - 0
     - 41.0 %
     - +249
     - +55
     - +768
     - +24
     - +1,153
     - +24
     - 0
     - 0
     - PASS
   * - ``rdma_align``
     - 15,577
     - 0
     - 43.9 %
     - +158
     - +37
     - +750
     - +18
     - +726
     - +21
     - 0
     - 0
     - PASS
   * - ``xform_transpose``
     - 10,556
     - 16
     - 29.9 %
     - +310
     - +80
     - +795
     - +14
     - +1,036
     - +33
     - 0
     - 0
     - PASS
   * - ``kes_lambda``
     - 22,432
     - 0
     - 39.1 %
     - +699
     - +29
     - +994
     - +10
     - +980
     - +10
     - 0
     - 0
     - PASS
   * - ``kes``
     - 23,732
     - 16
     - 31.5 %
     - +44
     - +43
     - +92
     - +12
     - +1,146
     - +27
     - 0
     - 0
     - PASS
   * - ``wdma_addr``
     - 24,141
     - 0
     - 43.3 %
     - +131
     - +35
     - +666
     - +17
     - +677
     - +19
     - 0
     - 0
     - PASS
   * - ``xform``
     - 24,924
     - 0
     - 33.9 %
     - +47
     - +41
     - +95
     - +20
     - +939
     - +34
     - 0
     - 0
     - PASS
   * - ``wdma_issue``
     - 24,723
     - 0
     - 42.2 %
     - +391
     - +15
     - +821
     - +8
     - +824
     - +22
     - 0
     - 0
     - PASS
   * - ``loc_scale_table``
     - 13,103
     - 0
     - 40.9 %
     - +268
     - +59
     - +801
     - +24
     - +1,149
     - +26
     - 0
     - 0
     - PASS
   * - ``rdma_ret``
     - 20,007
     - 0
     - 32.7 %
     - +243
     - +41
     - +778
     - +14
     - +687
     - +25
     - 0
     - 0
     - PASS
   * - ``seq``
     - 37,791
     - 16
     - 33.4 %
     - +216
     - +37
     - +765
     - +14
     - +627
     - +33
     - 0
     - 0
     - PASS

Slack is in ps. Every part has its hold, recovery and removal repaired by the flow
after clock tree synthesis, with the same 20 ps margin. In ``xform_transpose``, for
example, the resizer put three hold buffers on the reset input, and its worst removal
path at the fast corner has +33 ps. The reset budget at a cut is the data budget, 55 % of the
cycle outside the part, and every part meets recovery with more than 600 ps to spare.

Each part took 13 to 71 minutes from synthesis to the routed timing (``xform`` the
longest, ``wdma_addr`` about 80 beside a ``make ci``). Its detailed router peaked between
2.8 GB (``twid``) and 11.5 GB (``kes``), except in ``xform`` (14.7 GB) and ``seq``. The
``seq`` run on ``bf48529`` took 76 minutes with the machine to itself for most of it.
Its router took 54 minutes and 15.2 GB, and went from 11,676 violations after the first
iteration to none.

The worst WC setup paths of ``kes`` (+44 ps) and ``xform`` (+47 ps) both carry
``rst_ni`` through the part to a nested part (``u_lambda.rst_ni`` and ``u_transpose.rst_ni``), through two buffers in
the 5 % of the cycle that a pass-through wire has in its parent.

Not routed: ``wdma`` and ``rdma``, whose detailed routers grew past the machine's
24 GB in their first iteration on ``789cf7b`` and were killed by the kernel (23.9 GB
and 24.3 GB; 7,371 and 8,078 ports on dies of 246 and 269 um at 7 and 8 %
utilization), ``rdma`` also with -180 ps of setup after global routing on the AXI read
data that passes through it to ``rdma_ret`` (``u_ret.r_i``, 5 % of the cycle for a wire
across the die); ``spad``, stopped in detailed routing at 18.9 GB with 12,763
violations, and ``loc_store``, whose router was killed for memory beside it, both on
``1ba65a7``; ``csr``, whose first layout with the reference flop was stopped in its
second router iteration to free memory; and ``loc`` and the top part, which have not
been laid out on the current configuration. We have not found what makes the routers
of the parts with many ports so large.

Flop arrays
-----------

The flow's memory check sees only inferred memories, so a packed array of flops passes
it. We look for every register of 4,096 bits or more outside ``ev_ram_1p`` by
elaborating the whole default build (``ev_top``) and the layout build
(``ev_top_layout``) with Yosys (``read_slang`` with ``EV_ASAP7_MACROS`` defined, the
macros and the clock gate as black boxes and the hierarchy kept, then ``proc``) and
adding up the flop bits of each register in each instance. The last scan was made on
the RTL of ``d93955c``. It finds the same three registers in the default build as the
scans before it on ``ccd5c78`` and ``41faa79``, and none in the layout build:

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Register
     - Bits (default, layout)
     - Why it is in flops
   * - ``ev_rdma_ptab.bad_q``, ``located_q``
     - 4,096 each, 256 each
     - One bit per row, read whole by other units (``bad_rows_o``).
   * - ``ev_seq_chunks.live_q``
     - 4,096, 256
     - One bit per row, read by the chunk OR trees every cycle.

The row bitmaps are read in parallel, so no RAM fits them, and in the layout build they
are small. The next largest register of the default build is the ID context table of
ev_rdma (2,240 bits, 1,664 in the layout build). Arrays that Yosys keeps as memories
are small as well, the largest being the read FIFO of ev_spad (5 x 512 bits), the W FIFO
of ev_wdma (4 x 577 bits) and the request stages of ev_fix (3 x 758 bits). The
transposer's block store is in eight ``ev_ram_1p`` banks (256 Kib at the default build,
16 ``fakeram_256x64``, and 16 ``fakeram_512x8`` in the layout build). ev_loc, ev_kes and
ev_fix have none of 4,096 bits or more.

Continuous integration time
---------------------------

The CI script installs what the tests use and runs ``make ci``, which is ``make lint``,
``make test``, ``make elab``, ``make formal-ci``, ``make coverage`` and ``make mutants``
in one make with one job per core. The aim is half an hour on an eight-core machine.

Almost all of the time is the C++ compile of the Verilator models, 20 to 250 CPU seconds
each, and one long run. ``tb-test-recover_perf`` simulates RECOVER (4096, 2048) with 4 KiB
shards, 6.1 million cycles, in about 570 CPU seconds. A profile of that run shows the
reference model at work for the first 100 seconds or so (GF multiplies, FFT layers and
the map of expected bytes), and after that the evaluation of the engine itself, not the
testbench. The engine build followed by this run is the longest chain.

The test now builds its stripe from eight encoded columns, each column of the stripe
one of them times a nonzero factor of its own. The code is linear, so every column is a
codeword, and the RECOVER result is the stripe as it was before the parity was erased.
The model therefore neither encodes nor decodes the stripe. It decodes one column for
the butterfly count, since every column costs the same. The map of expected bytes and
the codeword check of every written column remain.

The following changes cut the CPU time and shorten the chain:

* ``make ci`` starts the engine build first, on every core (``TB_BUILD_JOBS``), then the
  three sweep builds and the unit models that the mutants need, and the short targets
  fill the cores beside them.
* Each mutant row is a make target of its own (``mutant-ID``). It runs only after its test
  has passed on the unmutated tree, and its copy compiles through the same compiler cache,
  so the mutants run beside the tests and compile little of their own.
* Verilator concatenates the generated C++ of a model into one file per compile job, so
  a one-line fault used to change half the objects of its model. The unit models are now
  compiled file by file (``--output-groups 0``). The csr model then takes 77 CPU seconds
  instead of 70, and a csr mutant 7 instead of 70, because 43 of its 44 compiles come from
  the cache. The engine builds keep the grouping. Each of their files reads the header of
  the whole design, and file by file a threaded ``tb_top`` took 930 CPU seconds against
  350 for the grouped build.
* Coverage is collected from the runs of ``make test`` themselves, so ``make coverage`` adds
  no build or run of its own, only the instrumentation and a report of under a second. The
  instrumented csr model took 125 user CPU seconds against 101 for a plain one, about a
  quarter more, measured one after the other on the shared machine under load. If the
  engine build and the mutant copies grow alike, ``make ci`` takes about 3,000 CPU seconds
  more, some six minutes on eight cores. The run time of the instrumented engine was not
  measured.
* Verilator's push-down of selects (``-fno-dfg-push-down-sels``) is left out of the engine
  builds and of the Verilator lint of the whole engine. ``lint-top`` falls from 84 to 48
  CPU seconds with the same result, and the conversion of ``tb_top`` from 89 to 70 (the
  latter measured on the threaded build).
* ``tb-test-recover_perf`` runs on a build of its own in ``build/verif/perf``, without
  coverage instrumentation and with its fast code at -O2 (``TB_PERF_OPT_FAST``).
  ``TB_PERF_THREADS`` spreads its evaluation over threads, but stays at one (see below).
  The build and the run are one recipe, so the run starts as soon as the build is done.
  Every other top-level test runs on the one instrumented build in ``build/verif/top``,
  which also gives the coverage figures.
* ``make sweep`` builds its points in order, each after the point two places before it,
  so that at ``-j2`` the runs of a point follow its build. It collects no coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step (cold compiler cache)
     - CPU seconds before
     - CPU seconds after
   * - ``lint-top``
     - 84
     - 48
   * - csr model build (``csr-test``)
     - 70
     - 77
   * - csr mutant row 1, after ``csr-test``
     - 70
     - 7

With coverage collected from every run, ``tb-test-recover_perf`` took 1,602 CPU
seconds (1,838 s of wall time) in a ``make -k ci`` of the current tree, which took 45
minutes on a partly cached tree with layout and synthesis runs beside it. The figures
below are from before coverage joined CI.

These CPU figures were taken on the shared machine with a load of 15 to 35. The final
``.ci/run`` on a clean clone with an empty home folder, with a layout run of two
threads beside it, took 36 minutes (12,838 CPU seconds, 6.2 cores busy on average).
The engine build finished about ten minutes in, and ``tb-test-recover_perf`` then ran
for about 17 minutes beside the other tests. The aim of ten minutes is missed.

The engine builds of ``make ci`` are now these, and no two of them are the same model.
``build/verif/top`` is instrumented and serves every top-level test and the coverage
figures. ``build/verif/perf`` has no instrumentation and serves
``tb-test-recover_perf`` alone. The instrumented run of that test reaches 2,271 coverage
points, and every one of them is also reached by 40 of the other top-level tests, so
leaving it out of the data changes no figure. The three ``sweep-ci`` points each build the engine at
their own configuration, instrumented, because their m = 8 and lane counts add to the
figures. Each of the eight mutant rows named with a top-level test (31, 32, 36, 37, 59 to 61 and 64)
builds its faulted copy, which converts the whole engine again and compiles only the
grouped files that the fault changes.

The figures below were measured on the shared machine, with three compile jobs, a cold
compiler cache and a load of 12 to 34 on eight cores, so the wall times are long.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - CPU seconds
     - Wall seconds
   * - Engine build, instrumented, one thread
     - 972
     - 1,450
   * - Engine build, no instrumentation, four threads
     - 771
     - 1,066
   * - ``recover_perf``, instrumented, one thread
     - 1,738
     - 5,933
   * - ``recover_perf``, no instrumentation, four threads
     - over 2,000 (stopped unfinished)
     - over 4,300

The threaded run could not be timed fairly here, because its four threads waited on
each other for most of the run.

RECOVER performance build
~~~~~~~~~~~~~~~~~~~~~~~~~

In the last ``.ci/run`` on a clean clone, ``tb-test-recover_perf`` at -O1 took 1,446
CPU seconds and 1,999 s of wall time, after a build of 562 s, so it ended 43 minutes
in. Its fast code is now compiled at -O2, while every other model keeps -O1. The
figures below were measured one setting beside the other on the shared machine at a
load of 25 to 30 on eight cores, each build with two compile jobs and a cold compiler
cache. The rates cover the engine's part of ``recover_perf``, from cycle 262,144 to
1,310,720, after the model has built the stripe. A progress line every 262,144 cycles
was bound into the measurement builds for this and is not part of the repository.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Perf build
     - Build, CPU seconds
     - CPU seconds to cycle 262,144
     - Cycles per CPU second
     - Cycles per second
   * - -O1, one thread
     - 836
     - 83
     - 5,090
     - 4,290
   * - -O2, one thread
     - 1,508
     - 59
     - 8,920
     - 7,440
   * - -O2, two threads
     - 1,388
     - 304
     - 1,050
     - 990

The time to cycle 262,144 holds the model's part, about 30 CPU seconds in both one-thread
builds, and the first cycles. With the settings chosen, ``make tb-test-recover_perf``
passed with the same figures as before (6,127,617 cycles, 1.059 times the bound). Its
run took 621 CPU seconds and 745 s of wall time at a load of about 30, after a build of
1,491 s at two jobs, where the -O1 rates above give about 1,240 CPU seconds for the run.
That costs some 670 CPU seconds more of compile, which the eight compile jobs of ``make
ci`` spread over the cores. The two-thread model was far slower at this load. Its two
threads used less than one core between them, so they spent most of the run waiting
for each other, and ``TB_PERF_THREADS`` stays at one. Its rate covers cycles 262,144 to 524,288 only, and a
one-thread -O2 run beside it went at 8,170 cycles per second. A four-thread build was
not measured, and neither was -O3.

Order of make ci
~~~~~~~~~~~~~~~~

Make starts a target whose prerequisites were still being made only after it has started
every other job it can, so ``make ci`` runs in rounds: the builds and lints, then the
tests, then the mutant rows. In the last ``.ci/run`` the first top-level test ended 20
minutes in, although the shared engine build was done after 12, because the last unit
builds and lints were still being started. The mutant rows began only when every top-
level test had started, and the first ended 43 minutes in. Rows 42 and 57 each ended 900
s (the mutant time-out) after another row had ended, and they ended the run 6 and 11
minutes after every other job. The ``ci`` target now names the long chains first, so
that each round starts them first: ``make formal-ci``, the RECOVER performance build and
run, the shared engine build, mutant rows 57, 42, 31, 36, 32 and 37 (31, 32, 36 and 37
convert the whole engine again), and the top-level tests of 150 CPU seconds or more,
longest first. No target was added or left out, and ``make -n ci`` lists the same
commands as before apart from the -O2 of the RECOVER performance build.

The order cannot bring ``make ci`` near half an hour, because the machine is busy for
most of it. In that run the simulations took 7,850 CPU seconds (6,660 of them top-level
tests), the formal tasks 4,800 s of process time, and the C++ compiles of 41 models ran
for 6,700 s of wall time at two or eight jobs each. With the lints, the elaborations
and the 50 mutant rows, the whole is some 25,000 CPU seconds or more (an estimate, the
C++ compiles and mutant rows were not timed in CPU), about 52 minutes of eight busy
cores. The ``tb_selftest`` model alone compiled its 362 files one by one for 1,239 s at
two jobs, because it takes the file-by-file default of the unit models.

Under ``.ci/run`` every recipe line of ``make ci`` runs through ``.ci/timed``, which
prints a ``ci-time`` line for each line of two minutes or more: the target, its start
and end in seconds from the start of the run, and the CPU time of its processes. The
next CI log therefore shows where the time went.

What has not been run
---------------------

* Of the 22 layout parts, 15 have been routed under the current SDC, with the reset
  timed at the cuts (see Routed parts). Seven have not been routed, and ``make pnr``
  has not been run as a whole.
* The parts are not assembled into one layout, and the budgets between them are the
  SDC's port budgets, not figures from a placed neighbour.
* ``spad``, ``loc_store``, ``loc_forney_table`` and the top part have no size after
  buffering (see Part sizes).
* ``make gate`` has run on the layout build's netlist only, and each top-level test
  once, with one seed (see Gate-level checks).
* Timing after synthesis has no wire model, and hold at that stage is measured with an
  ideal clock, so neither is a sign-off figure.
