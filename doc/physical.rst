================
Physical Design
================

1 Flow
======

The block is synthesized and laid out with the OpenROAD flow scripts on the IHP
SG13G2 platform, unit by unit. The whole block is well above 40,000 cells, more
than one layout run routes in reasonable time on two cores, so every unit is
taken through the flow alone from the same configuration (``syn/config.mk``)
and the same constraints (``syn/constraint.sdc``). A unit's sources are the
common list ``rtl/common/common.f`` followed by its own list
``rtl/<unit>/<unit>.f``. Nested ``-f`` lists and ``+incdir+`` lines are
expanded by ``syn/flist.py``. tg_top, tg_core and tg_chan_branch use
``rtl/tg_top.f``, ``rtl/tg_backend.f`` and ``rtl/chan/branch.f`` instead.

1.1 Targets
-----------

The following table lists the make targets. Each takes ``UNIT=<module>`` and
runs in ``build/flow/<module>/``, or in the folder given by ``FLOW_DIR``. The
flow runs on two cores (``FLOW_CORES``).

=============================== ==============================================
Target                          Result
=============================== ==============================================
``make synth UNIT=tg_front``    netlist, cell count and area, setup and hold
                                slack at the slow and fast corners
                                (``synth_timing.rpt``, ``summary.txt``)
``make pnr UNIT=tg_front``      routed and filled layout, router DRC count,
                                unrouted nets, setup and hold slack at both
                                corners from extracted parasitics
                                (``layout_timing.rpt``, ``summary.txt``)
``make gls UNIT=tg_front``      synthesized netlist in Icarus Verilog from an
                                unknown state, outputs checked for X or Z
                                after reset (``gls.log``)
=============================== ==============================================

``make pnr`` fails when a signal net is left unrouted, when the detailed
router reports a violation, or when any of the four worst slacks is negative.

1.2 Settings
------------

The following table gives the settings that differ from the platform
defaults.

========================== ============ ========================================
Setting                    Value        Reason
========================== ============ ========================================
SYNTH_HDL_FRONTEND         slang        SystemVerilog packages and structs
SYNTH_ARGS                 -noabc       fast adders from the flow's own mapping
SYNTH_HIERARCHICAL         0            constants and narrow operands reach
                                        the tg_mul instances only when flat
                                        (tg_front has 29,284 cells kept
                                        hierarchical and 14,456 flat)
VERILOG_DEFINES            SYNTHESIS,   assertions out, SRAM macros in
                           TG_IHP_SRAM
CORNERS                    slow fast    1.08 V 125 °C and 1.32 V -40 °C
HOLD_SLACK_MARGIN          0.2 ns       hold repaired with margin at both
                                        corners
CORE_UTILIZATION           35 %         room for hold and repair buffers
PLACE_DENSITY              0.60
FILL_CELLS                 fill_1,      the decap cells break rule M1.b of the
                           fill_2       sign-off deck
========================== ============ ========================================

Units with SRAM macros (tg_acq, tg_out and the levels above them) add the
macros' LEF, GDS and slow, typical and fast Liberty files, and use
``syn/pdn_macro.tcl``, which joins the macro pins VDD!, VDDARRAY! and VSS! on
Metal4 by Metal5 stripes. tg_ram_sp maps a 4096 x 32 array to two
RM_IHPSG13_1P_4096x16_c3_bm_bist and a 2048 x 64 array to one
RM_IHPSG13_1P_2048x64_c2_bm_bist. The flow refuses any other array above 4,096
bits.

1.3 Constraints
---------------

The following table lists the timing constraints.

============================ ============================================
Constraint                   Value
============================ ============================================
clock clk on clk_i           10.714 ns
setup uncertainty            0.25 ns
hold uncertainty             0.05 ns
port clock clk_io            10.714 ns, source latency 0.6 ns
input and output delay, max  30 % of the period (3.214 ns)
input and output delay, min  0.1 ns
output load                  0.02 pF
input driver                 sg13g2_buf_2
============================ ============================================

Port delays refer to clk_io, a copy of clk delayed by the insertion delay of a
neighbouring unit's clock tree. Without it, the input hold paths are fixed
against a launch at the clock pin, and the hold buffers that result also slow
the register paths that share their endpoints. In tg_front, this and the
separate hold uncertainty took the hold buffers from 1,922 to 833 and the setup
slack after clock tree synthesis from 0.40 ns to 2.11 ns. The 0.6 ns is close
to the insertion delay of tg_front's own tree. A unit with a much shorter tree
sees pessimistic hold at its outputs.

Inside a unit, rst_ni carries the output of the reset synchronizer in tg_top,
so its release is timed (recovery and removal) like any input. At tg_top the
reset port only reaches the synchronizer and is a false path. Synthesis timing
covers data pins and outputs only, because the reset net is not buffered before
placement.

2 Results
=========

2.1 tg_front
------------

The following table gives the figures measured for tg_front. The synthesis
figures come from ``make synth UNIT=tg_front`` and the layout figures from
``make pnr UNIT=tg_front`` (``summary.txt``), with slacks from parasitics
extracted after detailed routing. Slacks are worst values over all paths, in
ns.

============================ ============ =====================
Figure                       Value        Make target
============================ ============ =====================
cells after synthesis        14,456       make synth
cell area after synthesis    193,717 um²  make synth
setup slack, slow            2.097        make synth
setup slack, fast            4.753        make synth
hold slack, slow             -0.185       make synth
hold slack, fast             -0.366       make synth
die                          779 x 779 um make pnr
cells after layout           15,579       make pnr
cell area after layout       212,533 um²  make pnr
core utilization             38.6 %       make pnr
signal nets, unrouted        15,477, 0    make pnr
router DRC violations        0            make pnr
routed wirelength            352,412 um   make pnr
setup slack, slow            1.969        make pnr
setup slack, fast            4.836        make pnr
hold slack, slow             0.384        make pnr
hold slack, fast             0.042        make pnr
============================ ============ =====================

Hold slack after synthesis is taken with ideal clocks, before hold repair, so a
negative value there is expected. The layout meets setup and hold at both
corners. The fast-corner hold slack of 0.042 ns is positive but below the
0.2 ns margin that hold repair aims at. The detailed router cleared its
violations in five passes (7,307, 3,463, 3,289, 205 and none), and the
antenna repair that followed was routed clean in two more rounds, in about
2.5 hours on three cores of a loaded machine. Global routing used 14 %
of Metal2 and Metal3 and almost none of Metal4 and Metal5, so the violations
of the early passes came from pin access on Metal2 rather than congestion.

2.2 tg_chan
-----------

``make synth UNIT=tg_chan`` gave 273,130 cells and 3,186,195 um² of cell area.
The worst setup slack is -10.686 ns at the slow corner and +1.853 ns at the
fast corner, and the worst hold slack before repair is -0.193 ns and
-0.370 ns. The critical path starts at an operand register of the FIR
multipliers (u_fir.g_mul[1].u_mul_re.b_q) with a fanout of 541, which takes
8 ns to switch unbuffered. An earlier run, before the start-up changes to
``rtl/chan``, gave -53.3 ns through the channel-indexed selects that shift
the third half-band's delay lines. The unit is not ready for layout.

2.3 Gate-Level Check
--------------------

``make gls UNIT=tg_front`` runs the netlist with the AGC loop on and the
shortest block of 256 samples for 3,000 cycles after reset. The valid flag, the
DAC word and the status must be known from the first cycle after reset and the
baseband samples from cycle 64. The check passes on the current RTL. It
failed before acc_q and or_count_q in tg_front_agc took the asynchronous
reset, because the mapped logic passed their unknown power-up value through to
power_db for the first eight AGC blocks.

3 Not Run
=========

The following were not run: layout of every unit other than tg_front, layout
of tg_chan (not ready, see 2.2), synthesis of the units of the symbol path,
KLayout DRC and LVS sign-off of the tg_front GDS, and gate-level simulation of
the routed netlist. ``syn/pdn_macro.tcl`` has only been through floorplan, on a test block
holding one 2048 x 64 macro behind registers, where every VDD and VSS shape was
connected and the macro's VDD!, VDDARRAY! and VSS! pins were joined. That block
stopped at clock tree synthesis, because the macro's hold time (0.34 ns at the
fast corner) needs a delay cell on each data and address pin, more buffers than
the flow allows in so small a design.
