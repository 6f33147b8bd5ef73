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
8,192 bits (see Flow settings). A packed vector is not a memory to the flow, though, so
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
to logic. In ``6c7f056`` ev_kes reads its 512 x 16 kappa table in three places, 8,192
bits each, so the limit is set to 8,192 in ``syn/config.mk``. At the platform's 4,096
the default build stops at that check. RAMs never reach it, since the wrapper tiles
every RAM of 1,024 bits or more onto macros, and flop arrays are not memories to the
flow (see Flop arrays).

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
       that passes straight through a part. Minimum as for the block's ports.
   * - Output port of a layout part that passes ``clk_i`` on to a part cut out of it
     - No delay
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF
   * - ``rst_ni``
     - False path. It is asynchronous and is released only through the reset
       synchronizer.

The port budgets assume the AXI fabric and the register bus are registered on their
side. A path from an input straight to an output gets the 1,111 ps left between the
two budgets. A path between two units' parts crosses the part that holds both, so its
cycle is shared three ways: 45 % inside each unit's part and 10 % for the wiring between
them (see Layout partition, Budgets at a cut).

How timing is measured
----------------------

After synthesis the clock is ideal and wires are not modelled. Yosys leaves nets that
end on macros unbuffered (one bank write enable of the parity buffer drives 256 macro
pins), so we let the resizer buffer every net over its slew, capacitance or fanout
limit first (``repair_design -pre_placement``), as the layout flow does. The reset
tree is not buffered before placement either, so recovery and removal checks are left
out at this stage and only data pins are timed. Register-to-register paths are
reported on their own, beside the worst path of any kind.

After routing, the clock is propagated through the real tree and the parasitics come
from OpenRCX extraction of the routed design. Every check is on, resets included.

Results after synthesis
-----------------------

Slack is in ps, area in um^2 and includes the macros. WC setup is the worst setup slack
of any path at the slow corner, and BC hold the worst hold slack at the fast corner.
Cells are counted after the pre-placement buffering, and flops are every register of the
netlist that is not a macro. Every figure comes from one run of the target in the first
column on the RTL in the second. ``ccd5c78`` is the current RTL, ``6c7f056``,
``41faa79``, ``4fb3d85`` and ``3a2b597`` are earlier commits, and "before decode" is the
RTL before ev_loc, ev_kes, ev_fix and ev_pwr were added. Flops were counted from
``41faa79`` on.
``synth-unit-xform`` and ``synth-unit-wdma`` build their units with write-out runs of
32 beats, as ev_top does at the default build (``SYN_UNIT_PARAMS`` in
``syn/synth.mk``). Later RTL changes will move every figure.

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
     - ``41faa79``
     - 153,104
     - 7,276
     - 16
     - 28,254
     - 1,319
     - 1,841
     - 37
   * - ``synth-unit-spad``
     - before decode
     - 114,795
     - not counted
     - 1,280
     - 238,160
     - 724
     - 1,620
     - 23
   * - ``synth-unit-seq``
     - ``6c7f056``
     - 124,780
     - not counted
     - 256
     - 59,107
     - 570
     - 1,552
     - 26
   * - ``synth-unit-rdma``
     - before decode
     - 77,335
     - not counted
     - 16
     - 22,027
     - 803
     - 1,288
     - 36
   * - ``synth-unit-wdma``
     - ``4fb3d85``
     - 64,999
     - 9,005
     - 0
     - 8,514
     - 44
     - 749
     - 36
   * - ``synth-unit-csr``
     - ``ccd5c78``
     - 29,725
     - 5,572
     - 0
     - 4,439
     - 954
     - 1,657
     - 31
   * - ``synth-unit-twid``
     - ``ccd5c78``
     - 4,816
     - 616
     - 0
     - 693
     - 1,441
     - 2,240
     - 47
   * - ``synth-unit-pwr``
     - ``ccd5c78``
     - 347
     - 65
     - 0
     - 50
     - 834
     - 2,466
     - 31
   * - ``synth-unit-loc``
     - not finished
     -
     -
     -
     -
     -
     -
     -
   * - ``synth-unit-fix``
     - ``3a2b597``
     - 40,005
     - 3,549
     - 0
     - 5,198
     - 931
     - 1,812
     - 47
   * - ``synth-unit-kes``
     - ``3a2b597``
     - 78,358
     - 7,089
     - 64
     - 21,322
     - 970
     - 1,738
     - 8

The units on ``ccd5c78`` were synthesized one at a time, niced, beside the full-size run
and other long jobs (a load average of 15 to 25 on eight cores). ev_xform, ev_wdma,
ev_fix, ev_kes and ev_loc keep the rows of their last runs, because their RTL was being
changed. ``synth-unit-rdma`` was stopped in ABC after 50 minutes, in which ABC had had
eight minutes of CPU time, and ``synth-unit-spad`` and ``synth-unit-seq`` were not started
in the time there was, so those three rows are still from older RTL. Every unit run on
``ccd5c78`` meets 360 MHz at both corners. ev_twid gives
exactly the figures of its run before the decode units, and ev_csr is a little smaller
(29,725 cells against 32,302). Their worst paths:

.. list-table::
   :header-rows: 1
   :widths: 14 34 34 18

   * - Unit
     - Worst path, from
     - To
     - WC slack (ps)
   * - ev_csr
     - ``axil_req_i``
     - ``axil_pending_o`` (combinational)
     - 954
   * - ev_csr, reg to reg
     - ``u_sched.last_q``
     - ``u_sched.job_o``
     - 1,657
   * - ev_twid
     - ``twid_req_i``
     - a flop of the twiddle pipeline
     - 1,441
   * - ev_twid, reg to reg
     - ``u_twid.point_q``
     - ``u_twid.twid_rsp_o``
     - 2,240
   * - ev_pwr
     - ``unit_active_i``
     - ``qactive_o`` (combinational)
     - 834
   * - ev_pwr, reg to reg
     - ``linger_q``
     - ``linger_q``
     - 2,466

In ev_fix on ``3a2b597`` the worst path is still the port-to-port request valid passed to
ev_loc (``xf_req_valid_i`` to ``forney_req_valid_o``, 931 ps), and the Forney multiply,
now fed from ``factor_q``, is not among the 20 worst register-to-register paths, whose
worst has 1,812 ps. In ev_kes on ``3a2b597``, with ``cmd_ready_o`` and the buffer-port
request registered, the worst path is ``stop_i`` to ``pass_valid_o`` (970 ps), which
stays combinational so that no pass request rises once a stop is seen. The BC hold of
8 ps in ev_kes is the store's write data into a macro, with an ideal clock.

The transposer of ev_xform has plenty of margin. Its write crossbar and the 8-to-1
unskew after the banks are not among the 20 worst register-to-register paths, whose
worst has 1,841 ps, and the worst path of the unit is the bad-row mask from
``bad_rows_i`` into ``mask_q`` (1,319 ps). ``synth-unit-loc`` was not started (see Synthesis of
ev_loc).

On ``41faa79`` the worst path of ev_wdma runs from ``spad_rd_rsp_valid_i`` through the
output selection of the front end and back through both of its stages to
``beat_ready_o``. That is the ready for beats that reuse their group's address, and it
had 926 ps of logic against the 1,111 ps that the port budgets leave (185 ps of margin,
7 % of the cycle). ``status_ready_o`` had 195 ps on the same chain. The front end now has
a skid register in front of its first stage, which takes both readys off that chain
(see the ev_wdma section, Pipeline). On ``4fb3d85`` neither ready is among the worst
paths any more, but the run has a new worst path of 44 ps, from ``job_stop_i`` through
the cancel check of the issue stage and a chain of about 20 OR gates that ABC built to
the AW register (``aw_o``). That path was not among the worst of the ``41faa79`` run,
where ``job_stop_i`` to ``spad_rd_rsp_ready_o`` came next at 579 ps, and the issue stage
was not changed, so the chain comes from a different mapping by ABC. It still meets
360 MHz but with less than 10 % of the cycle, and registering the stop input of the
issue stage or balancing that OR tree is the next step. The worst register-to-register
path, from the placed item's line to ``run_line_q`` in the address stage, has 749 ps
(723 ps before).

Before the decode units, every unit and the full-size design met 360 MHz at both corners
after synthesis. The worst path of that ``ev_top`` was the 64-bit descriptor-fetch address
add in ``ev_csr``, about 45 cells deep, with 521 ps of margin before wires are added.
There are no full-size figures with the decode units yet. On ``6c7f056`` a first
``make synth`` stopped at the memory check, with the platform's limit of 4,096 bits. A
second, with the limit of 8,192, passed the check after about five minutes of coarse
synthesis, finished the fine passes and handed 635,387 generic gates to ABC 42 minutes
after its start. It was stopped 63 minutes later, still in ABC, which had had only 19
minutes of CPU time on the loaded machine.

ev_fix is large at the default build because it holds the whole scratchpad request for
three stages and has a GF multiplier for every symbol of an access. The 64 macros of
ev_kes are its 4,096-symbol store.

ev_seq has grown more than three times with the decode programs. On ``6c7f056``,
``synth-unit-seq`` gives 124,780 cells after the pre-placement buffering (110,548 out of
Yosys), against 32,306 before, and its Yosys and ABC steps took 28 minutes on the loaded
machine. No path fails. Its worst setup path is combinational, from ``decode_bits_i`` to
``decode_bits_o`` through 12 cells (570 ps of margin), and its worst register-to-register
path is the 32-bit read counter of the parity buffer's bank array (1,552 ps).
``synth-unit-loc`` has no figures (see Synthesis of ev_loc).

The earlier full-size and ``ev_xform`` runs were made with ``SYNTH_MEMORY_MAX_BITS=8192``
on the command line, because the transposer of ``ev_xform`` then held its block buffers
in an unpacked array. That array is packed in ``6c7f056``, and the limit in
``syn/config.mk`` is there for the ev_kes tables (see Flow settings).

Full-size synthesis by modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` now keeps every module over 5,000 gate equivalents as a module of its own
(``SYNTH_HIERARCHICAL=1``, ``SYNTH_MINIMUM_KEEP_SIZE=5000``, overridable as
``SYN_TOP_HIER``) and flattens only the rest. The flow then runs the coarse passes of Yosys,
SAT sharing included, module by module before it flattens, and ABC maps each kept module
on its own. After timing, ``syn/units.tcl`` prints one row per unit: cells, flops, macros
and area counted by instance path before the pre-placement buffering, and the worst WC
setup slack (all paths and register to register) and BC hold slack of the paths that end
in the unit. Every path to an endpoint counts for the endpoint's unit, and a path that
starts in another unit also goes into the row ``between``. Cells that ABC made in logic
that was flattened into ``ev_top`` carry no unit in their name and count as ``top``, with
the clock gates and the reset synchronizer.

One run of this on the current RTL got through the coarse passes, the sharing pass
included, in about ten minutes, and was in the fine optimization of the memory-mapped
design after 90 minutes when the kernel stopped it for lack of memory on the shared
machine (peak 2.7 GB of its own, 755 s of CPU time at 17 % of one core). There are no
full-size figures from it.

Synthesis of ev_loc
-------------------

``synth-unit-loc`` has not finished on the default build. A run on the RTL before
``6c7f056`` was stopped after 35 minutes, 20 of them in ABC, and none has been started
since, because the machine was shared by other long runs (a load average of 25 to 34 on
eight cores). What it feeds to ABC is not unusually large, though. The netlist of the
stopped run has 130,049 gates (287,621 AIG nodes, 72 levels), against 97,555 for ev_seq,
which mapped in about 20 minutes on the same loaded machine. Elaborated from
``6c7f056`` and mapped to generic gates module by module (165,208 in all), ev_loc has no
large flop array and no large multiplexer:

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

ABC ran alone on the netlist of the stopped run with the flow's speed script, and its
first step (``&dch``, which computes structural choices by SAT sweeping) had used 3.7
minutes of CPU time in 17 minutes without finishing when it was stopped. So the stopped
run was most likely unfinished rather than hung, and ``synth-unit-loc`` needs a machine
that is not shared to give figures. No run was started on ``41faa79``, because the
machine was then at a load average of 40 to 50 with no free memory, and a run could not
have reached ABC in the time there was.

Gate-level checks
-----------------

``make gate`` runs the synthesized netlist, outside CI. Yosys reads the netlist as the flow
wrote it, replaces every standard cell by its function from the libraries
(``read_liberty``), flattens the result and renames its top (``dv/gate/gate_netlist.tcl``).
The macros and the clock gate stay instances of the project's models
(``rtl/common/asap7``). Only unused wires and the aliases of the cell pins are removed
after flattening, so X propagates as it does through the cells. A stand-in for
``ev_top`` (``dv/gate/ev_top_gate_wrap.sv``) gives the netlist the parameters and struct
ports of the RTL, so the top-level testbench builds against it unchanged, with the probes
of internal nets left out. The Verilator build and its runs collect no coverage.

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
     - The netlist in Icarus from X, with no initial value anywhere, through eight cycles
       of reset. Every AXI and AXI4-Lite valid and ready, every interrupt line,
       ``qacceptn_o``, ``qdeny_o`` and ``qactive_o`` must be 0 or 1 in each of the 32
       cycles after reset ends. Icarus cannot read ``ev_pkg``, so the bit positions
       of these controls in the struct ports come from a small Verilator program
       (``dv/gate/ev_gate_controls.sv``).

``GATE_BUILD=top`` (the default) takes the netlist of ``make synth``, and
``GATE_BUILD=layout`` the one of ``make synth-layout``. The testbench is then built at the
layout build's configuration (m = 16, 4 lanes, lg N up to 8), which both tests fit. A
missing netlist or tool fails the target.

There is no full-size netlist yet (see Full-size synthesis by modules), so only the
layout build has been checked. On ``ccd5c78``, ``make synth-layout`` gave its netlist in
29 minutes on a machine loaded 15 to 20 on eight cores: 369,581 cells out of Yosys, of
which 52,194 are flops, 144 ``fakeram_512x8`` and one ``fakeram_256x64``, and
75,485 um^2 with the macros. The flat netlist takes Yosys about four minutes and 4.5 GB,
and the Verilator build of the testbench on it 32 minutes. Both tests pass on it:

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - Target (``GATE_BUILD=layout``)
     - Result
     - Cycles
     - Run time
   * - ``gate-test-half_rate``
     - PASS
     - 23,233
     - 20 s
   * - ``gate-test-recover_random``
     - PASS
     - 34,736
     - 25 s
   * - ``gate-reset``
     - not finished
     - 
     - 

``gate-reset`` was stopped after 47 minutes in the Icarus compile (``ivl`` at 2.7 GB and
44 minutes of CPU time), before the simulation started. The same compile of the netlist
with every cell a module of its own took about 25 minutes before, so Icarus may do
worse on the flat netlist, and the reset check may need the hierarchical one. The reset
check has therefore not run on ``ccd5c78``.

The cycle counts were not compared with an RTL run of the same commit. The figures
of an RTL run at the layout configuration from before ``ccd5c78`` were 23,151 and
34,153 cycles.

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

* Parts with macros (``spad``, ``seq``, ``rdma``, ``xform_transpose``, ``loc_store``
  and ``kes`` at present) get a 6 um halo around each macro and 30 % utilization.
  ``syn/config.mk`` gives these settings (``EV_PART_MACRO_HALO``,
  ``EV_PART_MACRO_UTILIZATION``) to every part whose netlist instantiates a macro, so a
  part that gains or loses its RAMs needs no list kept by hand. The macro placer lines the macros up along one edge.
  With the platform's 2 um halos two neighbours are 4 um apart, and since the rows
  start 2 um from a macro the gap holds no row. A clock buffer placed there cannot be
  legalized, and that is where the ``seq`` part stopped in clock tree synthesis
  (DPL-0036). A 6 um halo leaves 8 um of rows in every gap. The platform's own 10 um
  left too little room for the cells at 40 % (MPL-0065).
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
a time, with two threads, beside the full-size synthesis. Their cells are counted after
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
     - 33,387
     - 0
     - -435
     - ``synth-part-csr``, ``b0e5b16``
   * - ``spad``
     - ``u_top.u_spad``
     - 30,997
     - 32
     - 
     - before the decode units
   * - ``seq``
     - ``u_top.u_seq``
     - 32,632
     - 16
     - -799
     - ``synth-part-seq``, ``b0e5b16``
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
     - 40,185
     - 0
     - -204
     - ``synth-part-wdma``, ``b0e5b16``
   * - ``wdma_addr``
     - ``u_top.u_wdma.u_addr``
     - 23,301
     - 0
     - +494
     - ``synth-part-wdma_addr``, ``b0e5b16``
   * - ``wdma_issue``
     - ``u_top.u_wdma.u_issue``
     - 17,746
     - 0
     - -775
     - ``synth-part-wdma_issue``, ``b0e5b16``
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
     - 27,477
     - 16
     - -237
     - ``synth-part-kes``, ``b0e5b16``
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
out is 40,185 cells, at the limit. ev_kes with its lambda update cut out is 27,477
cells and the lambda update 25,606, so the split made on estimates holds.

Every part that fails setup after synthesis does so on a path that enters it and
leaves it again through logic, so it fails under any placement (see Budgets at a cut):

.. list-table::
   :header-rows: 1
   :widths: 16 30 36 18

   * - Part
     - From
     - To
     - WC setup (ps)
   * - ``csr``
     - ``axil_req_i``
     - ``axil_pending_o``
     - -435
   * - ``seq``
     - ``bad_count_i``
     - ``kes_pass_ready_o``, ``loc_pass_ready_o``, ``pass_valid_o``
     - -799
   * - ``seq``
     - ``kes_pass_i``
     - ``pass_o``
     - -414
   * - ``rdma``
     - ``m_axi_rsp_i``, ``job_stop_i``
     - ``desc_req_ready_o``, ``load_done_valid_o``
     - -421
   * - ``rdma_ret``
     - ``ctx_rd_i``
     - ``free_valid_o``, ``desc_returned_o``
     - -525
   * - ``rdma_align``
     - ``slots_i``
     - ``wr_o``, ``wr_valid_o``, ``data_ready_o``
     - -789
   * - ``wdma``
     - ``u_issue.mid_burst_o``, ``u_issue.busy_o``
     - ``write_done_valid_o``, ``idle_o``
     - -204
   * - ``wdma_issue``
     - ``burst_i``, ``ctx_rd_id_i``
     - ``aw_event_valid_o``, ``ctx_rd_o``
     - -775
   * - ``kes``
     - ``stop_i``
     - ``u_lambda.start_i``
     - -237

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
area, and the DRC count is the detailed router's last. The script also checks that the
routed timing report holds paths of both corners and that the router's own violation
report (``5_route_drc.rpt``) lists as many violations as the summary counts. A part
without a summary gets a row of dashes. Any missing report or figure, unparsed line,
negative slack, unrouted net or DRC violation makes the row and the target fail. We
checked this on hand-made summaries: a part with none, one with -158 ps of WC setup,
one with two DRC violations and an extra line, one without its BC hold figure and one
whose timing report had no BC paths each failed, and a clean one passed.

On ``b0e5b16`` the layout ran two parts at a time with ``SYN_THREADS=3`` each, on a
machine loaded 9 to 18 on eight cores, for about 75 minutes. The parts that were
synthesized before keep their netlist, so the flow starts at the floorplan.
``make pnr-part-twid`` passed every check in 68 minutes, and ``make pnr-report`` gives:

.. list-table::
   :header-rows: 1
   :widths: 10 8 8 8 9 8 9 8 6 9 17

   * - Part
     - Cells
     - Macros
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Result
   * - ``twid``
     - 4,932
     - 0
     - 38.5 %
     - 921
     - 60
     - 1,110
     - 50
     - 0
     - 0
     - PASS

Slack is in ps. The die is 43 um square, and the detailed router needed seven
iterations to go from 2,109 violations to none, 45 minutes of the 68. Its worst setup path runs from the request input ``twid_req_i``, which
now arrives at 55 % of the cycle (50 % on ``6c7f056``, where the part had +1,614 ps),
into ``point_q``. Register to register it has +1,786 ps.

``make pnr-part-fix`` was started beside it and stopped in the second iteration of
detailed routing, with 1,317 violations left, so that ``twid`` could finish in the
time there was. After global route, with estimated parasitics at the slow corner, it
had +718 ps of setup and +23 ps of hold slack. The other 21 parts were not started,
and every other row of ``make pnr-report`` fails for want of a summary.

Earlier runs, on older RTL and under the 50 % cut budget: ``make pnr-part-twid`` passed
every check on ``6c7f056`` (4,932 cells, 39 % utilization, +1,614 ps WC setup, +50 ps BC
hold, no DRC violation after seven router iterations). On ``41faa79`` the ``fix`` and
``loc_forney`` parts reached detailed routing after about two hours on a machine loaded
40 to 60, 38 and 37 minutes of it in the timing repair after global route that the flow
now skips, and ``seq`` got past the macro placement with the 6 um halos.

Flop arrays
-----------

The flow's memory check sees only inferred memories, so a packed array of flops passes
it. We look for every register of 4,096 bits or more outside ``ev_ram_1p`` by
elaborating the whole default build (``ev_top``) and the layout build
(``ev_top_layout``) with Yosys (``read_slang`` with ``EV_ASAP7_MACROS`` defined, the
macros and the clock gate as black boxes and the hierarchy kept, then ``proc``) and
adding up the flop bits of each register in each instance. The last scan was made on
the RTL of ``ccd5c78``. It finds the same three registers in the default build as the
scan before it on ``41faa79``, and none in the layout build:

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
of ev_wdma (4 x 577 bits) and the request stages of ev_fix (3 x 758 bits). The transposer's block store is in eight ``ev_ram_1p`` banks (256 Kib at the
default build, 16 ``fakeram_256x64``, and 16 ``fakeram_512x8`` in the layout build).
ev_loc, ev_kes and ev_fix have none of 4,096 bits or more.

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
  coverage instrumentation. ``TB_PERF_THREADS`` spreads its evaluation over threads,
  but stays at one (see below). The build and the run are one recipe, so the run starts
  as soon as the build is done. Every other top-level test runs on the one instrumented
  build in ``build/verif/top``, which also gives the coverage figures.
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
figures. Each of the four mutant rows named with a top-level test (31, 32, 36 and 37)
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
each other for most of the run. On a machine whose cores are all busy, as in ``make
ci``, the threads cost CPU time that the other jobs need, so ``TB_PERF_THREADS`` stays
at one. The RECOVER run then takes about 570 CPU seconds after a build of some four
minutes on eight cores, and the chain it starts is no longer the longest. That is now
the instrumented engine build followed by its longest runs, ``tb-test-verify_random``
(about 2.5 million cycles) and ``tb-test-repair_random`` (587 CPU seconds instrumented).
Whether ``make ci`` meets its half hour then depends on its total CPU time more than on
any one chain.

What has not been run
---------------------

* Of the layout partition only the ``twid`` part has been routed, on ``6c7f056``.
  ``make pnr`` has not been run as a whole (see Routed parts).
* The parts are not assembled into one layout, and the budgets between them are the
  SDC's port budgets, not figures from a placed neighbour.
* The sizes of ``xform_transpose``, ``loc_scale_table`` and ``loc_deriv`` are not
  known, and those of ``kes`` and ``kes_lambda`` are estimates (see Part sizes).
* ``synth-unit-loc`` has no figures (see Synthesis of ev_loc), and ``synth-unit-spad``,
  ``synth-unit-seq`` and ``synth-unit-rdma`` none on ``ccd5c78``.
* ``make synth`` has no figures on ``6c7f056`` or on the current RTL (see Results after
  synthesis).
* ``make gate`` has run on the layout build's netlist only. Each top-level test has run
  once, with one seed, and ``gate-reset`` did not finish on ``ccd5c78`` (see Gate-level
  checks).
* Timing after synthesis has no wire model, and hold at that stage is measured with an
  ideal clock, so neither is a sign-off figure.
