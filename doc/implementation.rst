Wilberforce-NPU implementation
==============================

Wilberforce-NPU is implemented in IHP SG13G2 with the OpenROAD flow scripts
(ORFS) and runs from one clock, ``clk``, at 80 MHz. The scratchpad banks are
IHP single-port SRAM macros and the PE clock gates are ``sg13g2_lgcp_1``
cells, both instantiated by the wrappers when ``WF_ASIC`` is defined. Every
other memory, including the DMA FIFOs and the operand buffers, is built from
flops.

The synthesis build reads ``rtl/synth.f`` with ``WF_ASIC`` defined and
``rtl/include`` on the include path. Its top is ``wf_npu_top``.

Running synthesis
-----------------

You need ORFS and the IHP PDK. ``FLOW_HOME`` must point to the ``flow``
folder of ORFS and ``PDK_ROOT`` to the folder that contains ``ihp-sg13g2``.
Run the target from the repository root and give it a build folder outside
the repository:

.. code-block:: sh

   make synth BUILD=/path/to/build

The flow writes its results, logs and reports below ``BUILD/synth``. With
``SYNTH_CORES=2`` on a loaded 8-core machine, Yosys and the database take
about 25 minutes for the whole design and the timing script 7 to 15 minutes
more, in up to 6 GB of memory. You can also synthesize a single unit by
naming it as the top:

.. code-block:: sh

   make synth BUILD=/path/to/build SYNTH_TOP=wf_post

A unit is synthesized with the same configuration and constraints as the
whole design. Its ports are timed against the same 30 % and 5 % budgets, which
is a rough stand-in for the neighbouring units. ``SYNTH_CORES`` sets the
``NUM_CORES`` of the flow (4 by default).

How the run is set up
---------------------

``make synth`` runs two steps in the build folder.

1. ORFS ``synth`` runs Yosys and writes the netlist ``1_2_yosys.v`` and the
   database ``1_synth.odb``.
2. OpenSTA runs ``syn/sta.tcl`` on that netlist at the slow and fast corners
   and prints the summary, the unit table and the worst paths.

====================== =====================================================
File                   Contents
====================== =====================================================
``syn/config.mk``      ORFS design configuration for ``ihp-sg13g2``
``syn/constraint.sdc`` clock, IO delays and timing exceptions
``syn/sta.tcl``        OpenSTA script for the synthesized netlist
``syn/pnr_check.py``   pass or fail check on the layout reports
====================== =====================================================

Yosys reads the sources with its own Verilog frontend
(``SYNTH_HDL_FRONTEND`` is empty). The slang frontend gives every instance a
module of its own, for example one ``wf_addtree`` per PE, so the 64 PEs would
be mapped 64 times and the whole design would reach ABC as one flat netlist
of about 1.7 million cells. That run was stopped in ABC mapping after about
two hours.

``SYNTH_HIERARCHICAL`` is set, and for ``wf_npu_top`` and ``wf_pe_array`` no
size threshold is given, so ORFS keeps every module of the design. Each
distinct module is mapped once by ABC, one module at a time, and the PE
netlist is shared by all 64 instances. The netlist keeps the hierarchy, and
the timing script walks it by instance path. Logic is not optimized across a
module boundary, so a constant on a port of a module is not propagated into
it. For any other top, ``SYNTH_MINIMUM_KEEP_SIZE`` is set out of reach and
the unit is flattened, as in the layout.

The configuration sets ``SYNTH_ARGS`` to ``-noabc``. Without it the generic
ABC pass inside the Yosys ``synth`` command maps the Kogge-Stone adders back
to ripple chains, which are slow because the library has no full-adder cell.

ORFS refuses an inferred memory above ``SYNTH_MEMORY_MAX_BITS``. The limit is
raised to 5,120 bits for the two-entry operand buffers of the operand fetch
(2 x 2,560 bits in ``wf_opf_wgt`` and 2 x 2,048 bits in ``wf_opf_act``).
Yosys infers them as memories and then maps them to flops. The 64-beat FIFO
in the DMA is 4,096 bits. A new array larger than 5,120 bits must go behind
``wf_sram_sp``.

Constraints
-----------

================== ========= ==============================================
Constraint         Value     Applies to
================== ========= ==============================================
clock period       12.5 ns   port ``clk`` (80 MHz)
max IO delay       3.75 ns   every input and output port (30 %)
min IO delay       0.625 ns  every input and output port (5 %)
false path         none      from port ``rst_n``, tops ``wf_npu_top`` and
                             ``wf_rdr_top`` only
================== ========= ==============================================

The false path is the only timing exception. The reset input of
``wf_npu_top`` and of ``wf_rdr_top`` is asynchronous and only enters
``wf_reset_sync``, whose two flops take care of metastability, so no path
from it can be timed against ``clk``. A unit's ``rst_n`` comes from that synchronizer, so in a unit run it
is an ordinary input with both IO delays, and the layout checks its recovery
and removal.

Timing analysis
---------------

The netlist is timed before placement with no wire load. The ``Zero`` wire
load model of the library is selected, so nets carry pin capacitance only.
The clock is ideal. Setup is checked at the slow corner (1.08 V, 125 °C) and
hold at the fast corner (1.32 V, -40 °C for the cells, -55 °C for the
macros). Recovery and removal checks are switched off, because the reset net
is not buffered until placement.

Yosys leaves the outputs of flops unbuffered, so the netlist is timed in two
views.

* **As synthesized.** Every net is timed as it is. A flop that drives 657
  loads shows a slew of 16 ns and a delay of 11.5 ns, so this view shows
  where the flow must insert buffer trees. ABC buffers the nets inside each
  module it maps, but not a net that leaves a module or enters many
  instances of kept modules.
* **Fanout buffered.** Every driver of a net with more than 32 loads is
  given the delay of a buffer tree with eight loads per level, 0.5 ns plus
  0.2 ns per level, and a slew of 0.1 ns at its loads. This view shows the
  logic depth of each pipeline stage and is the one to use for RTL changes.

The script prints the summary of the whole design and a table with one row
per unit, the first level of instances below the top. A unit's row gives
its cells, flops, standard-cell area, SRAM macros and their area, and the
worst setup and hold slack of the paths that end in the unit, in both views.
A path that ends at an output port of the top is counted under ``(top)``.
In a flattened netlist only the flops keep the instance path in their names,
so the rows of a single-unit run split the flops by submodule and count all
other cells under ``(top)``.

For each view the script then prints the ten worst setup paths at the slow
corner and the ten worst hold paths at the fast corner. Each path is listed
with its slack, its logic depth, the number of buffers on it, the units of
its start and end point, and both pins. The logic depth counts the cells on
the path other than ``sg13g2_buf_*``. Buffers are counted apart because the
ABC speed script distributes some high-fanout enables through long chains
of buffers with two loads each, which the flow replaces with trees after
placement.

The script also writes these reports to
``BUILD/synth/reports/ihp-sg13g2/SYNTH_TOP/base``:

================================= ===========================================
Report                            Contents
================================= ===========================================
``synth_stat.txt``                Yosys cell statistics
``sta_setup_slow.rpt``            full setup paths, as synthesized
``sta_hold_fast.rpt``             full hold paths, as synthesized
``sta_setup_slow_buffered.rpt``   full setup paths, fanout buffered
``sta_paths_buffered.txt``        200 worst setup and hold endpoints,
                                  fanout buffered
``sta_unit_paths.txt``            five worst setup and hold paths into
                                  every unit, in both views
================================= ===========================================

Layout
------

The whole design, at 1.58 million cells, is far above what the flow can lay
out in one run, so it is laid out one unit at a time. A unit is synthesized
flat and taken through the stock ORFS flow on its own, with every port timed
against the IO budgets of the constraints.

Run a layout from the repository root and name the unit:

.. code-block:: sh

   make pnr BUILD=/path/to/build PNR_TOP=wf_dma PNR_CORES=2

The target runs the flow up to ``finish`` with ``syn/config.mk`` and
``syn/constraint.sdc`` in ``BUILD/pnr`` and then runs ``make pnr-check``.
``PNR_TOP`` is the PE (``wf_pe``) by default and ``PNR_CORES`` sets
``NUM_CORES`` (4 by default). ORFS repairs setup with a margin of 0.1 ns and
hold with a margin of 0.2 ns at both corners. A unit gets a square core at
35 % utilization and a placement density of 0.55, except where the
configuration sets its own floorplan for the ``PNR_TOP`` given:

============ ====== =========== ============================================ ======================
Unit         Array  Utilization Macros                                       Power grid
============ ====== =========== ============================================ ======================
``wf_pe``    8 x 8  35 %        none                                         platform
``wf_regs``  8 x 8  35 %        none                                         platform
``wf_cmd``   8 x 8  35 %        none                                         platform
``wf_dma``   8 x 8  30 %        4 ``RM_IHPSG13_2P_64x32_c2``                 ``syn/pdn_sram.tcl``
``wf_spad``  8 x 8  45 %        4 ``RM_IHPSG13_1P_1024x64_c2_bm_bist``,      ``syn/pdn_sram.tcl``
                                8 of 512x64 and 8 of 256x64
``wf_opf``   8 x 8  35 %        none                                         platform
``wf_tenc``  2 x 2  35 %        none                                         platform
``wf_post``  2 x 2  35 %        none                                         platform
============ ====== =========== ============================================ ======================

The utilization of the scratchpad counts its macros, which are 3.0 mm2 of
its 3.9 mm2 of cells and macros, so the standard cells fill only about 16 %
of the core.

SRAM macros
~~~~~~~~~~~

The macros are placed by the macro placer of the flow with a halo of 40 um
on every side (``MACRO_PLACE_HALO``). Every signal pin of these macros is on
one long edge, and the halo keeps a channel of standard cells and routing
in front of it.

``syn/pdn_sram.tcl`` builds the platform grid and adds a grid over every
macro. It ties the ``VDD!`` and ``VDDARRAY!`` pins of the macros to ``VDD``
and ``VSS!`` to ``VSS``, and puts pairs of Metal5 stripes (1.6 um wide, on a
10 um pitch) across each macro, with vias down to the macro pins on Metal4
and up to the TopMetal1 stripes of the core grid. The pitch is chosen so
that every pin is crossed by a stripe of its net, including the
``VDDARRAY!`` pins of the two-port macro, which are only 21 um long. The
flow warns that no via fits where a stripe only touches the end of a
``VDD!`` pin (64 places in the DMA, none in the scratchpad); these pins are
joined by the other stripes that cross them.

Reduced array
~~~~~~~~~~~~~

The term encoder and the post-processor grow with the array and
synthesize to 175,781 and 74,015 cells at full size, which is more than
the flow routes in a working day. With ``WF_PNR_SMALL`` defined,
``rtl/include/wf_params.vh`` sets ``NPU_ROWS`` and ``NPU_COLS`` to 2, which
leaves the 16 lanes per PE and every other size as they are. The
configuration defines it for the units listed in ``WF_SMALL_TOPS``, the term
encoder and the post-processor, which then synthesize to 38,272 and 29,810
cells. Without the define every size is that of the product. The reference
model and the top-level testbench are written for the 8 by 8 array and are
never built with the define.

The operand fetch cannot be reduced this way. Its activation rotation
(``wf_opf_act``) and its window walker are written for eight columns, and
at 2 by 2 the rotation selects words outside its bus. It is laid out at full
size.

Pass criteria
~~~~~~~~~~~~~

``syn/pnr_check.py`` reads the reports of the flow and fails on a missing
report or section. The layout passes when:

* both the slow and the fast corner were loaded for the final timing,
* detailed routing completed and every net is routed,
* the router reports no DRC violation (``5_route_drc.rpt``), and
* the final report (``6_finish.rpt``, with parasitics extracted from the
  routing) shows no negative setup or hold slack and no violating endpoint
  over both corners.

The check also prints the standard cells, macros, die area and utilization
of the final layout. You can run it alone on a finished build with
``make pnr-check BUILD=/path/to/build PNR_TOP=wf_dma``.

The PE's IO budgets are those of every unit run. Its output
``pe_drain_next`` is the next value of the accumulators, combinational
from the input ``arr_acc_s4``, so that path carries both budgets, 7.5 ns in
all, and is the worst path of the layout.

Gate-level simulation
---------------------

``make gate`` takes the final netlist (``6_final.v``) of the unit named by
``PNR_TOP`` through two checks. Give it the same ``BUILD`` and ``PNR_TOP``
as the layout. ``GATE_NETLIST`` selects another netlist of the unit, for
example the synthesized ``1_2_yosys.v`` of the same build.

1. ``gate-reset`` simulates the netlist in Icarus Verilog with the IHP cell
   models, compiled with ``-gno-specify``, and the functional view of the
   SRAM macro models (``FUNCTIONAL``). The testbench of the unit,
   ``dv/gate/tb_UNIT_reset.v``, holds the control inputs idle, leaves every
   data input unknown, and asserts reset with the clock stopped, so that
   only the asynchronous reset can clear the state. Every control output
   must then be known in reset and on each of 8 idle cycles, and every
   valid, request and event output must be low (``dma_idle`` and
   ``post_idle`` high). Data outputs are only reported, because they carry
   no meaning while the unit is idle.
2. A unit laid out at full size goes through ``gate-top``. It maps the
   netlist onto the cell functions of the Liberty file with Yosys, leaving
   the macros as instances, flattens it, and builds the top-level testbench
   in Verilator with this netlist in place of the RTL of the unit. The unit
   is verilated once as a hierarchical block, because Verilator otherwise
   elaborates all 64 gate-level copies of the PE and needs more than 10 GB.
   The checkers that bind into the unit or name signals inside it are left
   out, because the netlist has none of their signals. One top-level case
   (``GATE_CASE``, ``conv3x3_s1_pad1_int8`` by default) is then run and
   checked against the reference model.
3. A unit laid out at the reduced array size goes through ``gate-unit``
   instead, because the reference model only knows the 8 by 8 array. It
   builds the unit testbench of ``dv/unit`` with ``WF_PNR_SMALL`` and the
   netlist in place of the RTL. The term encoder testbench takes its sizes
   from the include file and passes at 2 by 2 on the RTL. The
   post-processor testbench reads vectors from ``gen_post.py``, which is
   written for 8 channels and 16 pixels, so at 2 by 2 it stops on its
   vector files. The reduced post-processor is therefore checked by
   ``gate-reset`` only.

The control outputs that the reset testbenches check are:

============ ============================================== ==============================================
Unit         Must be low (high where noted)                 Must be known
============ ============================================== ==============================================
``wf_pe``    ``pe_clk_en``, ``pe_drain_next`` (all zero)    as left
``wf_regs``  ``regs_enable``, ``regs_abort``,               ``pready``, ``pslverr``, ``regs_pwr_en``,
             ``regs_push_valid``, ``irq``                   ``regs_status_pending``
``wf_cmd``   events, ``cmd_busy``, ``cmd_draining``,        slot tokens and row counts, flushes and clears
             ``cmd_qlevel``, the four command valids
``wf_dma``   ``dma_desc_valid``, errors and done,           the three command readies, ``bready``,
             slot events, scratchpad valids, ``awvalid``,   ``rready``
             ``wvalid``, ``arvalid``, ``dma_idle`` (high)
``wf_spad``  the write done outputs, read data valid        the write and read readies
``wf_opf``   slot releases, ``opf_set_valid``,              ``opf_cmp_ready``, bank read enables, set
             ``opf_pass_valid``                             flags and masks, ``opf_stat_wait_dma``
``wf_tenc``  the term valids, ``tenc_cyc_valid``,           ``tenc_set_ready``, cycle flags and masks,
             ``tenc_stat_step``, ``tenc_stat_start``        ``tenc_stat_wait_drain``
``wf_post``  ``post_drain_ack``, ``post_wr_valid``,         ``post_pass_ready``, ``post_act_rows``,
             ``post_act_fill``, ``post_layer_done``,        ``post_stat_wait_slot``
             ``post_idle`` (high)
============ ============================================== ==============================================

The scratchpad readies depend on the bank inputs, so its testbench holds
the bank inputs at zero. The Verilator build of the top-level testbench
takes about 9 minutes and 3 GB with the PE netlist.

Results
-------

Whole design
~~~~~~~~~~~~

The figures below come from ``make synth`` with ``SYNTH_CORES=2`` on the
whole design, with one registered copy of the flush and clear per unit and
one copy of the clear per term encoder lane. Yosys took 23 minutes and the
database 2 minutes on a shared machine, and ``syn/sta.tcl`` then timed the
netlist in 7 minutes. Slacks are in ns, setup at the slow corner and hold
at the fast corner, before placement and with no wire load. Each unit's
slack is that of the worst path ending in it, and ``(top)`` holds the paths
to the output ports.

============== ========= ======= ============ ========= ======== ======= ======== =======
Unit           Cells     Flops   Area (um2)   SRAM      Setup,   Hold,   Setup,   Hold,
                                              (um2)     as syn.  as syn. buffered buffered
============== ========= ======= ============ ========= ======== ======= ======== =======
u_cmd          43,755    6,112   696,740      0         5.413    0.123   5.413    0.123
u_dma          20,786    5,701   499,661      210,484   6.055    -0.166  6.055    -0.166
u_opf          72,519    16,885  1,483,013    0         6.102    0.153   6.102    0.153
u_pe_array     1,170,016 53,323  14,413,096   0         3.938    0.123   7.960    0.123
u_post         74,015    9,388   1,197,487    0         6.874    0.123   6.874    0.123
u_pwr          24        3       318          0         11.131   0.194   11.131   0.194
u_regs         495       104     9,564        0         7.087    0.170   7.087    0.170
u_reset_sync   3         2       105          0         12.069   0.123   12.069   0.123
u_spad         25,788    8,152   714,593      3,002,048 4.885    -0.128  4.885    -0.128
u_tenc         175,781   12,450  2,236,512    0         3.370    0.178   3.370    0.178
(top)          0         0       0            0         3.684    0.722   3.684    0.722
**total**      1,583,182 112,120 21,251,089   3,212,532 3.370    -0.166  3.370    -0.166
============== ========= ======= ============ ========= ======== ======= ======== =======

The 24 SRAM macros are the 20 banks of the scratchpad and the four two-port
macros of the DMA data buffers. The design has no setup violation in either
view. Its tightest stage is the length sum of the term encoder
(``tenc_len_s3`` to ``tenc_len_s4``, 23 logic cells and 31 buffers, 3.370 ns
of slack), followed by the APB read from ``paddr`` to ``prdata`` (3.684 ns).
The two views differ only in the PE array, where the worst path as
synthesized is the drain copy from ``arr_acc_s4`` to ``arr_drain_data``
(3.938 ns).

The lane copies of the clear were added after a run with one clear per unit
only. In that run the term encoder's copy (``u_cmd/cmd_clear_tenc``) drove
657 pins, because each of the 16 lanes passes the clear to 16 serializer
instances. As synthesized, the flop took 11.5 ns and reached the weight
registers of the operand fetch through ``tenc_set_ready`` (-4.188 ns, 13
logic cells and 13 buffers), and the lane registers of the term encoder
failed at -2.677 ns. No other unit failed, and the fanout buffered view gave
+2.988 ns. With a copy per lane, each drives about 40 pins. The PE array's
copy reaches all 64 PEs, but ABC has buffered it inside each PE, so it
drives about 200 pins and is not on a failing path.

The area changes were measured with the same target before the clear
copies. Before them the design had 1,656,356 cells, 124,693 flops and
22,667,474 um2 of standard cells, and after them 1,557,821 cells, 111,809
flops and 20,779,853 um2. Per unit, in cells:

============== ========= =========
Unit           Before    After
============== ========= =========
u_tenc         234,173   175,708
u_opf          87,618    72,519
u_post         80,999    73,943
u_dma          39,935    20,617
u_cmd          42,296    43,699
============== ========= =========

The command processor grew with the landed-row counts and the status queue.
The PE array is unchanged and holds two thirds of the area. Its exponent
histogram alone is 13,560 cells and 159,598 um2 in each of the 64 PEs.

Unit layouts
~~~~~~~~~~~~

Each unit was laid out with ``make pnr`` on its own build folder, two to
four cores each on a shared 8-core machine, and checked with
``make pnr-check``. Slacks are in ns, the worst over the slow and fast
corners. They come from the final report where the run finished, and
otherwise from the report of the last stage it completed, which is named.
Cells are the standard cells without fill.

============ ====== ============ ========= ============== ============== ======== =============================
Unit         Array  Cells        Die (mm2) Setup          Hold           DRC      Result
============ ====== ============ ========= ============== ============== ======== =============================
``wf_pe``    8 x 8  16,558       0.650     +0.56          +0.19          0        pass
``wf_regs``  8 x 8  644          0.039     +2.53          +0.19          0        pass
``wf_cmd``   8 x 8  50,119       3.063     +1.19          +0.18          0        pass
``wf_dma``   8 x 8  24,279       2.090     +2.33          +0.08          0        pass
``wf_spad``  8 x 8  54,456       8.613     +0.14 (CTS)    +0.20 (CTS)    none     fail, global routing congested
``wf_opf``   8 x 8  163,093      5.701     +2.35 (FP)     +0.20 (FP)     none     not laid out, stopped after
                                                                                  the floorplan
``wf_tenc``  2 x 2  37,176       1.544     +3.66 (GRT)    +0.20 (GRT)    8,420    not finished, routing
``wf_post``  2 x 2  29,030       1.368     +2.29 (GRT)    +0.20 (GRT)    0        not finished, antenna repair
============ ====== ============ ========= ============== ============== ======== =============================

Two runs had not finished when these figures were taken. The DRC column
gives the violations after the last complete iteration of the detailed
router. The post-processor reached zero router violations after five
optimization iterations and was still inserting antenna diodes and routing
the changed nets again. The term encoder (19,964 and then 8,420
violations) was still in detailed routing, about 1 hour 20 minutes after it
started, with each optimization iteration taking 15 to 25 minutes on the
shared machine.

The command processor took 1 hour 49 minutes on three cores, of which
detailed routing took 1 hour 24 minutes: 24,159 violations after the first
pass, zero after the seventh optimization iteration, then five rounds of
antenna repair. Its worst setup path runs from ``u_fetch.fetch_job_addr[6]``
through the descriptor address adder to the output ``cmd_rd_cmd[37]``,
because the clock latency of the launching flop is charged against the
output budget of 3.75 ns. The repair after global routing started from
-0.47 ns on that output and ended at +0.12 ns, and the repair of the routed
design brought the worst path to +1.19 ns. The worst hold path is +0.18 ns
at the fast corner, from ``u_fetch.out_ctx[207]`` to ``u_seq.seq_ctx[207]``.
The final report gives 88.43 MHz.

The scratchpad failed global routing. After 30 extra iterations the router
still had 2,286 overflowing edges (572 on Metal2, 415 on Metal3, 1,117 on
Metal4 and 182 on Metal5), although only 20 % of all routing resources
were used. Nearly all of them lie in the upper middle of the die (x 0.9 to
1.8 mm, y 2.1 to 2.7 mm), where the macro placer stacked four activation
bank macros with only the 80 um channels of their halos between them, and
the read and write data of these banks must pass through those channels.
The next attempt needs wider channels there, either by a larger halo or
by a macro placement of its own (``MACRO_PLACEMENT_TCL``) that puts the pin
edges of the banks towards open core area. After clock tree synthesis its
setup slack was +0.14 ns, on a path from a bank macro to an output port,
because the 1024x64 macros give read data 7.3 ns after the clock and the
output budget leaves 8.75 ns.

The operand fetch synthesizes to 147,650 cells flat (163,093 after the
floorplan, on a die of 5.70 mm2), which the flow does not route in one
working day at the rate of the other units. Because it cannot be reduced
by ``WF_PNR_SMALL``, its run was stopped during global placement to leave
the cores to the other units, and its figures above are those of the
floorplan, without wires or clock tree.

A DMA run once stopped in global routing, with the router error
``GRT-0183`` (heap underflow in the 3D maze router) during the repair after
global routing, so ``SKIP_INCREMENTAL_REPAIR`` is set for ``wf_dma`` and
its timing is repaired after clock tree synthesis and after detailed
routing. The run took 2 hours 28 minutes on four cores, of which detailed
routing took 1 hour 56 minutes, with zero violations after the fourth
optimization iteration and five rounds of antenna repair. Its worst setup
path is +2.33 ns, from the input ``cmd_flush`` to the output ``dma_idle``,
and its worst hold path +0.08 ns at the fast corner, from
``u_wr.u_seq.st_data`` to a data pin of a write buffer macro. The final
report gives 98.32 MHz. A second run on the same RTL, made after the
command processor changed, took 1 hour 11 minutes on three cores and gave
the same cells, slacks and frequency.

PE layout
~~~~~~~~~

The PE layout passes ``make pnr``. It was run with four cores on a machine
shared with other builds, and took about 2 hours 50 minutes, of which
detailed routing took 2 hours 13 minutes. Synthesis gives 17,490 cells, 726
of them flops. The floorplan gives a die of 650,128 um2 (about 806 um on a
side) with a core of 591,527 um2. The final report of the flow, with
parasitics extracted from the routing, shows:

================================ ==========================================
Figure                           Value
================================ ==========================================
standard cells after repair      16,558 (1,129 timing repair buffers, 3
                                 antenna diodes), 196,770 um2, 33.3 % of
                                 the core
router DRC violations            0 (``5_route_drc.rpt``)
worst setup slack, slow corner   +0.56 ns (``arr_acc_s4`` to
                                 ``pe_drain_next[59]``), TNS 0
worst hold slack, fast corner    +0.19 ns (``tree_sum_s3[31]`` to
                                 itself), TNS 0
setup and hold violations        none at either corner
clock frequency the flow reports 83.75 MHz
================================ ==========================================

Detailed routing started with 15,918 violations, mostly Metal2 spacing and
shorts, and reached zero in its eighth iteration. One antenna diode was
added after that and the changed nets were routed again. Two earlier
attempts at 45 % utilization and a density of 0.60 did not finish detailed
routing in the time available (about 13,000 violations in the first
optimization iteration), so the floorplan was loosened.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The netlists were simulated without delays, so these runs check the
function of the layout and not its timing, which the final report of the
flow covers. Where a unit has no routed netlist yet, the reset test was run
on its synthesized netlist (``1_2_yosys.v``) with ``GATE_NETLIST``, which
checks the testbench and the reset of the logic but not the buffers and
repairs of the layout.

============ ==================== =============================== ============================================
Unit         Netlist              ``gate-reset``                  ``gate-top`` or ``gate-unit``
============ ==================== =============================== ============================================
``wf_pe``    routed               pass                            pass, ``conv3x3_s1_pad1_int8`` in all 64 PEs
``wf_regs``  routed               pass                            pass, ``conv3x3_s1_pad1_int8``
``wf_cmd``   routed               pass                            pass, ``conv3x3_s1_pad1_int8``,
                                                                  ``peek_err_cascade``,
                                                                  ``casin_check_err``, ``fc_casout_pair``,
                                                                  ``rd_err_weights_stop``, the three
                                                                  ``inflight_`` cases,
                                                                  ``random_inflight_18``,
                                                                  ``abort_random_r2``,
                                                                  ``axi_err_random_r2``
``wf_dma``   routed               pass                            pass with the macro models,
                                                                  ``conv3x3_s1_pad1_int8``, the three
                                                                  ``_stop`` cases, the three ``inflight_``
                                                                  cases, ``random_inflight_18``, ``_23``
                                                                  and ``_39``, ``random_err_6``,
                                                                  ``axi_err_random_r2``
``wf_spad``  synthesized          pass                            not run, no routed netlist
``wf_opf``   synthesized          pass                            not run, no routed netlist
``wf_tenc``  synthesized          pass                            ``gate-unit`` pass on the synthesized netlist
``wf_post``  synthesized          pass                            not possible, the unit testbench is fixed
                                                                  at 8 channels
============ ==================== =============================== ============================================

The reset test of the register block leaves 24 bits of ``prdata`` unknown
while ``psel`` is low and ``paddr`` unknown, where the RTL reads zero. This
is allowed, because ``prdata`` is only defined during a read transfer.
With ``GATE_NETLIST`` set to the synthesized netlist of an earlier PE build,
the top-level testbench also passed ``conv_int16`` and ``dense_worst``.

Known violations
~~~~~~~~~~~~~~~~

Setup passes in both views. The hold violations are all at address pins of
SRAM macros: the DMA buffers (from their pointers, -0.166 ns at worst) and
the weight banks of the scratchpad (from ``u_pwr/pwr_wgt_sleep`` and
``u_opf/u_wgt/opf_wgt_rd_addr``, -0.128 ns at worst). The macros need about
0.39 ns of hold at the fast corner, and the violations are left to the hold
repair of the flow after clock tree synthesis.

These figures are taken before placement, with an ideal clock and no wire
load. The whole block has not been placed or routed, so its timing with
wires, clock skew and the flow's buffer trees has not been measured.

Radar chain
~~~~~~~~~~~

The radar chain is synthesized and timed with the same target, flow and
constraints as the NPU. Name its top to run it:

.. code-block:: sh

   make synth BUILD=/path/to/build SYNTH_TOP=wf_rdr_top SYNTH_CORES=2

When ``SYNTH_TOP`` names a ``wf_rdr_*`` module, ``syn/config.mk`` reads
``rtl/rdr/synth.f`` with ``rtl/rdr/include`` and ``rtl/include`` on the
include path, sets ``SYNTH_MEMORY_MAX_BITS`` back to 4,096 and gives the
flow the radar's SRAM macros. For ``wf_rdr_top`` the nine units are kept as
modules (``SYNTH_KEEP_MODULES``) and everything inside a unit is flattened,
so ABC maps each unit in one piece and the unit table splits the netlist by
unit. The reset synchronizer and the seven clock gates sit at the top and
get rows of their own. A single radar unit named as the top is flattened
like any other unit.

========================================== ===== ==============================
Macro                                      Count Memory
========================================== ===== ==============================
``RM_IHPSG13_1P_1024x32_c2_bm_bist``       8     cube banks (``u_cube``)
``RM_IHPSG13_1P_4096x16_c3_bm_bist``       1     map memory (``u_pow``)
``RM_IHPSG13_2P_256x16_c2_bm_bist``        4     row buffer lanes (``u_pow``)
``RM_IHPSG13_2P_256x32_c2_bm_bist``        4     detection FIFO (``u_cfar``, 2)
                                                 and DMA read buffer
                                                 (``u_dma``, 2)
``RM_IHPSG13_1P_256x16_c2_bm_bist``        1     CFAR flag memory (``u_cfar``)
``RM_IHPSG13_2P_64x32_c2``                 2     DMA write buffer (``u_dma``)
``RM_IHPSG13_1P_64x64_c2_bm_bist``         1     range window table (``u_win``)
========================================== ===== ==============================

The two-port shapes of depth 512 and 1024 that ``wf_sram_dp`` supports are
not used by the radar and are not given to the flow. Every other array is
built from flops. The largest are the six twiddle ROMs of the FFT (256 x 16,
4,096 bits, two in each twiddle multiplier) and the delay line of FFT stage
0 (127 x 32, 4,064 bits), so no memory outside a macro is above 4,096 bits.
The twiddle table is written as two case statements because Yosys infers
each case statement as a ROM, and a single 256 x 32 table (8,192 bits) is
refused by the flow.

The figures below come from ``make synth`` with ``SYNTH_CORES=2``. Yosys
took 9 minutes and ``syn/sta.tcl`` about one minute. Slacks are in ns, setup
at the slow corner and hold at the fast corner, before placement and with no
wire load. The clock gates (``u_dma_gate`` to ``u_ang_gate``) are summed in
one row, with the worst slack of the seven.

============== ========= ======= ============ ========= ======== ======= ======== =======
Unit           Cells     Flops   Area (um2)   SRAM      Setup,   Hold,   Setup,   Hold,
                                              (um2)     as syn.  as syn. buffered buffered
============== ========= ======= ============ ========= ======== ======= ======== =======
u_regs         517       103     9,653        0         6.832    0.177   6.832    0.177
u_seq          8,680     1,879   162,224      0         5.716    0.171   5.716    0.171
u_dma          8,555     1,853   168,075      297,775   6.702    -0.168  6.702    -0.168
u_win          15,306    1,481   229,501      50,489    6.060    -0.101  6.060    -0.101
u_fft          152,119   9,756   1,710,971    0         -53.230  0.176   0.588    0.176
u_cube         4,607     828     89,676       1,121,462 4.910    -0.168  4.910    -0.168
u_pow          18,350    3,094   303,933      487,691   6.181    -0.199  6.181    -0.199
u_cfar         8,545     1,802   158,872      220,660   3.404    -0.209  3.404    -0.209
u_ang          9,817     1,641   179,421      0         6.064    0.123   6.064    0.123
u_reset_sync   2         2       98           0         12.069   0.123   12.069   0.123
clock gates    7         0       189          0         8.476    0.225   8.862    0.225
(top)          10        1       158          0         3.608    0.722   3.608    0.722
**total**      226,515   22,440  3,012,771    2,178,077 -53.230  -0.209  0.588    -0.209
============== ========= ======= ============ ========= ======== ======= ======== =======

Setup passes in the fanout buffered view. The worst path runs from
``seq_fft_log2m[1]`` in the sequencer to the output register of FFT stage 6
(+0.588 ns) and has 28 logic cells and 71 buffers. The buffers are the
two-load chains of the ABC speed script and take 7.6 ns of the path, and
the logic cells 4.1 ns.

As synthesized, only the FFT fails (-53.230 ns, 9,635 endpoints). Every
failing path starts at one of four flops whose nets are not buffered:
``win_fft_valid`` of the window unit, which becomes the FFT's advance enable
on a net of 1,044 loads, and bit 0 of the delay line pointers of stages 0, 1
and 2 (1,100 loads in stage 0 and 542 in stage 1). These paths have at most
six logic cells, so they are a matter of buffering and are left to the
buffer trees of the flow. If the layout does not close, register copies of the
pointers and of ``win_fft_valid``, each driving a share of the loads, would
remove them in the RTL.

The FFT holds 57 % of the standard-cell area, and 80,958 of its cells are
``sg13g2_buf_1`` cells of those chains. Its delay lines are flops with a
read multiplexer and write decoder on a moving pointer. The area after the
flow's buffer removal and repair has not been measured.

Hold fails at 741 endpoints, all of them pins of SRAM macros (data, address
and enable pins). The worst is the data input of the CFAR detection FIFO at
-0.209 ns. As in the NPU, these are left to the hold repair of the flow after
clock tree synthesis.

Yosys warns during synthesis that the read data wires of three ring arrays
in ``wf_rdr_ang`` (``ring_r``, ``ring_power`` and ``ring_margin``) have no
driver. The warning comes from the second coarse pass of the hierarchical
script. The final netlist has no undriven net, and the read multiplexers of
these arrays are present in it.

The radar chain has not been placed or routed.
