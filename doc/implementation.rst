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
       summary. Fails on a negative setup or hold slack.
   * - ``make synth-unit-UNIT``
     - The same for one unit alone (``xform``, ``spad``, ``seq``, ``rdma``,
       ``wdma``, ``csr``, ``twid``, ``pwr``, ``loc``, ``kes``, ``fix``). The unit's
       lint top gives it the struct types of the default build.
   * - ``make synth-part-PART``
     - Cuts one part of the layout build out (see Layout partition), synthesizes and
       times it at both corners, and prints its size.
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
halo, and ``GDS_ALLOW_EMPTY`` covers the fakeram macros, which have no layout. The
power grid (``syn/pdn.tcl``) is the platform's with the M5 straps at a 2.16 um pitch
instead of 5.4 um. A ``fakeram_512x8`` is 4.18 um wide, and at the platform pitch one
can sit between two M5 straps, where its M4 power rails get no via and the grid step
stops (see Layout build).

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
     - 1,389 ps (50 %), minimum as for the block's ports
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
two budgets. The ports between layout parts (see Layout partition) get half the cycle
on each side, so a path from a flop in one part to a flop in another fits in one cycle
whatever each side does with its half.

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

Slack is in ps, area in um^2 and includes the macros. Every figure comes from one run
of the target in the first column on the RTL in the second. ``6c7f056`` is the
committed RTL with ev_loc, ev_kes, ev_fix and ev_pwr. "Before decode" is the RTL before
those four units were added, and "working tree, later" is the uncommitted tree that
followed ``6c7f056``, in which ev_fix no longer looks up the bad-row bitmap and ev_kes
has its stop input and a split kappa table. Later RTL changes will move every figure.

.. list-table::
   :header-rows: 1
   :widths: 18 14 9 7 9 8 9 8 8 8

   * - Target
     - RTL
     - Cells
     - Macros
     - Area
     - WC setup
     - WC setup, reg to reg
     - WC hold
     - BC setup
     - BC hold
   * - ``make synth`` (``ev_top``)
     - before decode
     - 356,392
     - 1,296
     - 282,237
     - 521
     - 521
     - 67
     - 1,570
     - 26
   * - ``synth-unit-xform``
     - before decode
     - 177,678
     - 0
     - 21,349
     - 1,359
     - 1,833
     - 81
     - 1,675
     - 38
   * - ``synth-unit-spad``
     - before decode
     - 114,795
     - 1,280
     - 238,160
     - 724
     - 1,620
     - 72
     - 923
     - 23
   * - ``synth-unit-seq``
     - before decode
     - 32,306
     - 256
     - 48,786
     - 1,331
     - 2,064
     - 72
     - 1,663
     - 26
   * - ``synth-unit-seq``
     - ``6c7f056``
     - 124,780
     - 256
     - 59,107
     - 570
     - 1,552
     - 67
     - 853
     - 26
   * - ``synth-unit-rdma``
     - before decode
     - 77,335
     - 16
     - 22,027
     - 803
     - 1,288
     - 78
     - 999
     - 36
   * - ``synth-unit-wdma``
     - before decode
     - 53,543
     - 0
     - 7,012
     - 279
     - 883
     - 78
     - 713
     - 37
   * - ``synth-unit-csr``
     - before decode
     - 32,302
     - 0
     - 4,652
     - 954
     - 1,644
     - 67
     - 1,041
     - 31
   * - ``synth-unit-twid``
     - before decode
     - 4,816
     - 0
     - 693
     - 1,441
     - 2,240
     - 96
     - 1,701
     - 47
   * - ``synth-unit-pwr``
     - with ev_pwr, before ``6c7f056``
     - 339
     - 0
     - 50
     - 837
     - 2,466
     - 78
     - 985
     - 37
   * - ``synth-unit-fix``
     - ``6c7f056``
     - 106,010
     - 0
     - 11,351
     - 968
     - 1,809
     - 89
     - 1,044
     - 41
   * - ``synth-unit-fix``
     - working tree, later
     - 36,735
     - 0
     - 4,663
     - 931
     - 1,848
     - 96
     - 1,022
     - 47
   * - ``synth-unit-kes``
     - ``6c7f056``
     - 62,308
     - 64
     - 19,152
     - 1,235
     - 1,845
     - 67
     - 1,611
     - 8
   * - ``synth-unit-kes``
     - working tree, later
     - 75,875
     - 64
     - 20,912
     - 915
     - 1,723
     - 68
     - 1,015
     - 8

Before the decode units, every unit and the full-size design met 360 MHz at both corners
after synthesis. The worst path of that ``ev_top`` was the 64-bit descriptor-fetch address
add in ``ev_csr``, about 45 cells deep, with 521 ps of margin before wires are added.
There are no full-size figures with the decode units yet. On ``6c7f056`` a first
``make synth`` stopped at the memory check, with the platform's limit of 4,096 bits. A
second, with the limit of 8,192, passed the check after about five minutes of coarse
synthesis, finished the fine passes and handed 635,387 generic gates to ABC 42 minutes
after its start. It was stopped 63 minutes later, still in ABC, which had had only 19
minutes of CPU time on the loaded machine.

No path of ev_fix, ev_kes or ev_seq fails at 360 MHz after synthesis. The worst setup
paths of ev_fix and ev_kes start at an input port. In ev_fix it is the combinational
``xf_req_valid_i`` to ``forney_req_valid_o`` (968 ps of margin), and in ev_kes the store
request from ``buf_req_bits_i`` to the bank write data register (1,235 ps). Their worst
register-to-register paths are the pair compare of ev_fix (``candidate_q`` to
``pair_q``, 1,809 ps) and the access hit of the ev_kes tracker (``pair_hit_q`` to
``access_hit_q``, 1,845 ps). The BC hold of 8 ps in ev_kes is the store's write data
into a macro, with an ideal clock. In the later working tree the worst path of ev_kes is
combinational, from the new ``stop_i`` to ``cmd_ready_o`` (915 ps of margin against the
1,111 ps left between the port budgets), so it has to be checked again with ev_seq on
both sides once the units are timed together.

ev_fix is large at the default build because it holds the whole scratchpad request for
three stages and has a GF multiplier for every symbol of an access. Run again on
``6c7f056`` it gave exactly the figures of its earlier run. In the later working tree,
without its eight 4,096-to-1 bitmap lookups, it drops to 36,735 cells. The
``synth-unit-kes`` run on ``6c7f056`` used a copy of the ev_kes file list with
``ev_gf_mul`` and ``ev_bank_array`` added, since that list does not elaborate alone.
Its 64 macros are the 4,096-symbol store.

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
that is not shared to give figures.

Layout build
------------

The layout build synthesizes to 214,072 cells (228,688 after the flow's buffering),
36,382 flops and 49 macros (48 ``fakeram_512x8`` and one ``fakeram_256x64``), with
38,663 um^2 of cells and macros. That is more than five times the 40,000 cells past
which a block is laid out in parts, and most of it does not shrink with the lane count.
The 512-bit AXI beat sets the size of the DMA FIFOs and realigners and of the two block
buffers in the transposer of ``ev_xform`` (8,192 of its 11,111 flops).

Two runs of ``make pnr`` on the whole layout build have been made. The first, with
``SYNTH_MEMORY_MAX_BITS=8192``, stopped in detailed placement, because the macro placer
had packed the macros against the die edge, where the AXI ports place about 1,750
pins, and 79 port cells were trapped behind them. The configuration now keeps macros
off the edge (``RTLMP_BOUNDARY_WT = 0``). The second run, with ``SYN_THREADS=2``,
synthesized 215,826 cells and
completed the floorplan (39,569 um^2 of cells at 41 % utilization, worst setup slack
still -2,612 ps after the floorplan's timing repair, with 14,594 endpoints failing,
which is the unbuffered reset net at that stage), macro placement and tap cells. The
power grid step then stopped with PDN-0233, because the macro grid of one parity-buffer
``fakeram_512x8`` held no shapes or vias. That is the strap pitch problem that
``syn/pdn.tcl`` now fixes (see Flow settings). The run took about 45 minutes to that
point. No run of the whole build has reached placement of the standard cells since, and
none will be started, since it is over the size that lays out.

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
flow like any design. The SDC gives every port of every part the same budgets as the
ports of the block (30 % of the cycle outside, as maximum input and output delay, 5 %
minimum input delay). Note that this does not make a path across a cut safe. Each side
may use 70 % of the cycle, so the two halves of a path between parts can add up to more
than a cycle. Such a path is safe when one side is little more than a flop, and it has
to be checked when the parts are assembled, which is not done yet. Half the cycle on
each side of the ports between parts would guarantee it, and is not applied.

The cells below are after synthesis and the pre-placement buffering of
``make synth-part-PART``, on the RTL as committed before the decode units. ``loc``,
``kes`` and ``fix`` are therefore not in the table yet.

.. list-table::
   :header-rows: 1
   :widths: 20 34 12 8 12 14

   * - Part
     - Instance
     - Cells
     - Macros
     - WC setup (ps)
     - WC setup, reg to reg (ps)
   * - ``top``
     - ``ev_top_layout`` less the parts
     - 8,047
     - 0
     - 513
     - 2,582
   * - ``csr``
     - ``u_top.u_csr``
     - 32,377
     - 0
     - 954
     - 1,642
   * - ``spad``
     - ``u_top.u_spad``
     - 30,997
     - 32
     - 628
     - 1,746
   * - ``seq``
     - ``u_top.u_seq``
     - 13,246
     - 16
     - 1,274
     - 2,039
   * - ``twid``
     - ``u_top.u_twid``
     - 5,948
     - 0
     - 1,556
     - 2,087
   * - ``xform``
     - ``u_top.u_xform`` less the transposer
     - 22,836
     - 0
     - 522
     - 1,915
   * - ``xform_transpose``
     - ``u_top.u_xform.u_transpose``
     - 50,523
     - 0
     - 1,374
     - 2,105
   * - ``rdma``
     - ``u_top.u_rdma`` less ret and align
     - 32,667
     - 1
     - 522
     - 1,260
   * - ``rdma_ret``
     - ``u_top.u_rdma.u_ret``
     - 14,526
     - 0
     - 800
     - 1,904
   * - ``rdma_align``
     - ``u_top.u_rdma.u_align``
     - 10,209
     - 0
     - 600
     - 1,985
   * - ``wdma``
     - ``u_top.u_wdma`` less addr
     - 37,349
     - 0
     - 522
     - 1,604
   * - ``wdma_addr``
     - ``u_top.u_wdma.u_addr``
     - 15,312
     - 0
     - 738
     - 1,942

The decode units were synthesized the same way from the working tree, with ev_loc,
ev_kes, ev_fix and ev_pwr in ev_top. The ``fix`` part has 14,998 cells and the ``kes``
part 40,383 cells with 16 macros, right at the limit, because ev_kes is sized by
``kes_max_t``, which the layout build keeps at 256. ev_loc whole is 105,886 cells with 64
macros, far over the limit, so it is split further. Attributing the cells of its
synthesized netlist to its submodules gives the Forney table 23,300 cells, the store
19,700 and the 64 macros, the coset table 11,900, the derivative 9,800, the Forney
unit 5,800 and the rest about 25,000. Each of those five submodules is a part of its
own (``loc_forney_table`` and so on). The ``loc`` part that remains synthesizes to
19,633 cells, ``loc_forney_table`` 27,586 and ``loc_store`` 28,916 with the 64
macros. ``loc_scale_table``, ``loc_deriv`` and ``loc_forney`` have not been
synthesized as parts. The two tables are banked into eight ``ev_ram_1p`` each, and in
the layout build every bank is below the wrapper's 1,024-bit macro threshold (the
Forney table has 256 rows of 16 bits, 512 bits a bank), so they are flops with their
read multiplexers (4,249 and 2,201 flops).

The parts of the table add up to more than the whole build they came from (274,037
cells against 228,688),
because nothing is optimized across a cut. A constant tied at the top level, for
example, no longer reaches the logic it fed.

The worst setup figures of 513 to 522 ps, in the parts with a part cut out of them
(``top``, ``xform``, ``rdma``, ``wdma``), are not data paths. A cut passes the clock on
through an output port named after the inner part's clock input, and these runs timed
that port as data. The SDC now leaves every output port named ``*clk_i`` without an
output delay. Timed again with it, before the pre-placement buffering, the ``xform``
part's worst setup slack is 870 ps, to an output port of the transposer's interface.

ev_seq has grown with the decode programs. On ``6c7f056`` the ``seq`` part synthesizes to
25,990 cells with 16 macros (``make pnr-part-seq``, before any buffering), against the
13,246 in the table, and is still within the limit.

The ``xform_transpose`` part (the transposer of ``ev_xform``) was the one that did not
fit, at 50,523 cells in the table, because its 8,192-bit block store was a flop array.
The store is now in eight ``ev_ram_1p`` banks, which the layout build maps to 16
``fakeram_512x8``. The part has not been synthesized again since.

Routed parts
~~~~~~~~~~~~

Two parts have been taken through the flow on ``6c7f056``, with ``SYN_THREADS=2``.
``make pnr-part-twid`` routed its part and passed every check in 81 minutes:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure (``pnr-part-twid``)
     - Value
   * - Cells (without fill and tap cells)
     - 4,932, no macros
   * - Cell area, core area, utilization
     - 597 um^2, 1,524 um^2, 39 %
   * - Die
     - 43.3 um square (1,873 um^2)
   * - Routed wire length
     - 26,970 um (17,878 um estimated after clock tree synthesis)
   * - Router DRC violations, unrouted nets, antenna violations
     - 0, 0, 0
   * - WC setup, reg to reg
     - 1,614 ps, 1,789 ps
   * - WC hold, BC setup, BC hold
     - 63 ps, 1,804 ps, 50 ps

These are routed figures with the propagated clock and parasitics extracted by OpenRCX.
The detailed router needed seven iterations, from 2,112 violations down to none.

``make pnr-part-seq`` stopped in clock tree synthesis after 26 minutes, with DPL-0036.
The two leaf buffers that the tool inserted for the clock of the 16 ``fakeram_512x8``
macros landed in the 4 um gaps between neighbouring macros. The macro placer had put
the macros in one row along the top of the core, 4.18 um wide and 4 um apart, which is
exactly their two 2 um halos. The platform starts the standard-cell rows 2 um from a
macro edge (``MACRO_ROWS_HALO_X``), so a gap holds no row at all, and the nearest row
is further than the legalizer searches (500 sites and 100 rows). The part had 25,990
instances at 40 % utilization after the floorplan. A second run with a wider halo
(``make pnr-part-seq MACRO_PLACE_HALO="10 10"``, a command-line setting that overrides
``syn/config.mk``; 10 um is the platform's own halo) stopped at macro placement after
three minutes with MPL-0065: with 10 um around each of the 16 macros, the standard
cells no longer fit in the area left at 40 % utilization. A larger core or a halo
between the two is the next thing to try, and ``syn/config.mk`` is unchanged.

Flop arrays
-----------

The flow's memory check sees only inferred memories, so a packed array of flops passes
it. We looked for every register of 4,096 bits or more outside ``ev_ram_1p`` by
elaborating each unit with Yosys (``EV_ASAP7_MACROS`` defined) and adding up the flop
bits of each register. Two are found in the default build:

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
are small. The transposer's block store, 8,192 bits of flops when this scan was made,
has since moved into eight ``ev_ram_1p`` banks (256 Kib at the default build, 16
``fakeram_256x64``, and 16 ``fakeram_512x8`` in the layout build), and the scan was not
repeated on the new RTL. ev_loc, ev_kes and ev_fix had none of 4,096 bits or more.

Continuous integration time
---------------------------

The CI script installs what the tests use and runs ``make ci``, which is ``make lint``,
``make test``, ``make elab`` and ``make mutants`` in one make with one job per core. The
aim is ten minutes on an eight-core machine.

Almost all of the time is the C++ compile of the Verilator models, 20 to 250 CPU seconds
each, and one long run. ``tb-test-recover_perf`` simulates RECOVER (4096, 2048) with 4 KiB
shards, 6.1 million cycles, in about 570 CPU seconds. A profile of that run shows the
reference model at work for the first 100 seconds or so (GF multiplies, FFT layers and
the map of expected bytes), and after that the evaluation of the engine itself, not the
testbench. The engine build followed by this run is the longest chain.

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
* Verilator's push-down of selects (``-fno-dfg-push-down-sels``) is left out of the engine
  builds and of the Verilator lint of the whole engine. ``lint-top`` falls from 84 to 48
  CPU seconds with the same result, and the conversion of ``tb_top`` from 89 to 70 (the
  latter measured on the threaded build).
* ``tb-test-recover_perf`` can run on a build of its own that spreads the evaluation over
  threads (``TB_PERF_THREADS``). Its speed has not been measured, so the default is one
  thread, which runs the test on the shared build.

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

These CPU figures were taken on the shared machine with a load of 15 to 35. The final
``.ci/run`` on a clean clone with an empty home folder, with a layout run of two
threads beside it, took 36 minutes (12,838 CPU seconds, 6.2 cores busy on average).
The engine build finished about ten minutes in, and ``tb-test-recover_perf`` then ran
for about 17 minutes beside the other tests. The aim of ten minutes is missed.

What remains is the RECOVER target run. At about 570 CPU seconds after a build of four to
five minutes it alone takes about 14 minutes, and it must stay in the tests because it
measures a target. A threaded build or a faster evaluation of the engine is the way to
shorten it. Make also starts it late, because a target whose prerequisite is still
building waits until make has started every other job it can, so the RECOVER run needs a
start of its own as soon as the engine is built. The three sweep points build the whole
engine three more times (over 700 CPU seconds), and the four mutant rows named with a
top-level test rebuild it too.

What has not been run
---------------------

* Of the layout partition only the ``twid`` part has been routed. ``pnr-part-seq``
  stopped in clock tree synthesis (see Routed parts), and no other part has been run
  through the flow.
* The parts are not assembled into one layout, and the budgets between them are the
  SDC's port budgets, not figures from a placed neighbour.
* The ``xform_transpose`` part has not been synthesized since its store moved into
  RAM, so its size against the limit is not known.
* Three of the five parts split off ev_loc (``loc_scale_table``, ``loc_deriv``,
  ``loc_forney``) and the ``kes`` part have not been synthesized as parts on
  ``6c7f056``.
* ``synth-unit-loc`` has no figures (see Synthesis of ev_loc).
* ``make synth`` has no figures on ``6c7f056`` (see Results after synthesis).
* The gate-level checks are not set up. They are the synthesized netlist passing one
  top-level test, and the netlist leaving reset with every control output known when
  started from X in Icarus (platform ``*RVT*.v`` and ``empty.v`` cell models).
* Timing after synthesis has no wire model, and hold at that stage is measured with an
  ideal clock, so neither is a sign-off figure.
