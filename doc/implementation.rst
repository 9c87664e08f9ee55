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

The flow writes its results, logs and reports below ``BUILD/synth``.
Synthesis of the whole design takes more than an hour, so you can
synthesize a single unit instead by naming it as the top:

.. code-block:: sh

   make synth BUILD=/path/to/build SYNTH_TOP=wf_post

A unit is synthesized with the same configuration and constraints as the
whole design. Its ports are timed against the same 30 % and 5 % budgets, which
is a rough stand-in for the neighbouring units.

What the target does
--------------------

``make synth`` runs two steps in the build folder.

1. ORFS ``synth`` runs Yosys with the slang frontend and writes the netlist
   ``1_2_yosys.v`` and the database ``1_synth.odb``.
2. OpenSTA runs ``syn/sta.tcl`` on that netlist at the slow and fast corners
   and prints the summary and the worst paths.

====================== =====================================================
File                   Contents
====================== =====================================================
``syn/config.mk``      ORFS design configuration for ``ihp-sg13g2``
``syn/constraint.sdc`` clock, IO delays and timing exceptions
``syn/sta.tcl``        OpenSTA script for the synthesized netlist
====================== =====================================================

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
false path         none      from port ``rst_n``
================== ========= ==============================================

The reset input ``rst_n`` is asynchronous and enters through
``wf_reset_sync``. Its paths are false because reset nets are not buffered
before placement, and only data pins are timed until then.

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

* **As synthesized.** Every net is timed as it is. A flop that drives 1,540
  loads shows a slew of 60 ns, so this view shows where the flow must insert
  buffer trees.
* **Fanout buffered.** Every driver of a net with more than 32 loads is
  given the delay of a buffer tree with eight loads per level, 0.5 ns plus
  0.2 ns per level, and a slew of 0.1 ns at its loads. This view shows the
  logic depth of each pipeline stage and is the one to use for RTL changes.

The script prints the summary and, for each view, the ten worst setup paths
at the slow corner and the ten worst hold paths at the fast corner. Each
path is listed with its slack, its logic depth, the number of buffers on it,
the units of its start and end point, and both pins. The logic depth counts
the cells on the path other than ``sg13g2_buf_*``. Buffers are counted apart
because the ABC speed script distributes some high-fanout enables through
long chains of buffers with two loads each, which the flow replaces with
trees after placement.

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
================================= ===========================================

Results
-------

Whole design
~~~~~~~~~~~~

The flat synthesis of ``wf_npu_top`` was stopped in ABC mapping after about
1 hour 50 minutes on a shared 8-core machine, so its figures are not
available. The units were synthesized one by one instead. ``wf_pe_array``,
the largest unit, was stopped in ABC mapping after about 1 hour 45 minutes
and is missing from the table below. The table was measured on the RTL of
08:09 UTC, before the post-processor's selects were duplicated.

Units
~~~~~

Every figure in this table was measured with
``make synth SYNTH_TOP=<unit>``. Slacks are in ns, setup at the slow corner
and hold at the fast corner, and the area excludes the SRAM macros.

============= ======== ============ ====== ============ ========== =========
Unit          Cells    Area (um2)   SRAMs  Setup, as    Setup,     Hold
                                           synthesized  buffered
============= ======== ============ ====== ============ ========== =========
wf_regs       549      10,160       0      3.774        3.774      0.176
wf_cmd        48,627   692,392      0      3.171        3.171      0.123
wf_dma        87,237   1,467,925    0      4.862        4.862      0.213
wf_spad       37,378   772,146      20     3.809        3.809      -0.089
wf_opf        162,290  2,116,674    0      4.281        4.281      0.200
wf_tenc       305,926  3,298,630    0      -1.323       -1.490     0.217
wf_post       158,167  1,818,619    0      -39.918      0.602      0.219
wf_pwr        24       318          0      8.302        8.302      0.661
============= ======== ============ ====== ============ ========== =========

The 20 SRAM macros of ``wf_spad`` occupy 3,002,048 um2.

Known violations
~~~~~~~~~~~~~~~~

The setup failures of ``wf_post`` as synthesized came from flop outputs
with up to 1,540 loads (``u_seq.seq_row``, ``u_seq.seq_col`` and the pass
FIFO read pointer). These selects now have one copy per byte of every lane
and the pass queue is split into 32-bit slices, which brings those nets
below about 80 loads in a generic synthesis. The pipeline stall is still one
net of about 5,300 loads. With every large net buffered the unit passes, and
its tightest stage is the partial product of the requantizer from stage 5
to stage 6 in ``wf_post_rq`` (``rq_part_high_s6``, 32 logic cells, 0.6 ns of
slack before wiring).

Every failing path of ``wf_tenc`` starts at the input ``cmd_clear``, which
gates ``tenc_start`` and ``tenc_set_ready`` combinationally. These paths
contain 5 logic cells and up to 74 buffers, so the violation is the buffer
chain on the serializer load enable and not the logic.

The hold violations of ``wf_spad`` are at the ``A_DIN`` pins of the SRAM
macros, which need 0.39 ns of hold at the fast corner. They are left to the
hold repair of the flow after clock tree synthesis.
