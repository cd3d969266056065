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
``make place UNIT=tg_front``    floorplan, global placement with the repair
                                of high-fanout nets, detailed placement, setup
                                and hold slack at both corners with ideal
                                clocks (``place_timing.rpt``,
                                ``place_summary.txt``)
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

Units with SRAM macros (tg_chan, tg_acq, tg_out and the levels above them) add the
macros' LEF, GDS and slow, typical and fast Liberty files, and use
``syn/pdn_macro.tcl``, which joins the macro pins VDD!, VDDARRAY! and VSS! on
Metal4 by Metal5 stripes. tg_ram_sp maps a 4096 x 32 array to two
RM_IHPSG13_1P_4096x16_c3_bm_bist, a 2048 x 64 array to one
RM_IHPSG13_1P_2048x64_c2_bm_bist and a 64 x 64 array to one
RM_IHPSG13_1P_64x64_c2_bm_bist. The flow refuses any other array above 4,096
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
unit port clock clk_io       10.714 ns, source latency 0.6 ns
pin clock clk_board          10.714 ns, no latency
unit port delay, max         30 % of the period (3.214 ns)
unit port delay, min         0.1 ns
pin delays                   the budget of the interface section 1.1
output load                  0.02 pF
input driver                 sg13g2_buf_2
============================ ============================================

Ports between units refer to clk_io, a copy of clk delayed by the insertion
delay of a neighbouring unit's clock tree. Without it, the input hold paths
are fixed against a launch at the clock pin, and the hold buffers that result
also slow the register paths that share their endpoints. The 0.6 ns is close
to the insertion delay of tg_front's own tree. A unit with a much shorter tree
sees pessimistic hold at its outputs.

Ports that face a device on the board refer to clk_board, the clock at the
clk_i pin, because those devices launch and capture against that edge. The
constraint file builds their delays from the device timing, trace delay and
skew given in the interface section 1.1. The following table lists the
designs that have such ports. clk_board is created only in these designs, and
a listed design that lacks one of its port groups stops in the constraint
file. In every other unit all ports refer to clk_io, and the timing scripts
write no pin figures. A design with clk_board whose pin ports give no timed
path stops in the timing script. Both stops were shown on tg_front's netlist
with altered copies of the constraint file (an ADC port pattern that matches
nothing, and false paths from and to clk_board), and a copy that lists
tg_chan_branch with ADC ports stopped the same way.

========= =====================================================================
Design    Pin-facing ports
========= =====================================================================
tg_top    every port but clk_i and rst_ni
tg_front  adc_data_i, adc_or_i, agc_dac_o
tg_csr    the APB ports and irq_o
tg_out    axis_tdata_o, axis_tvalid_o, axis_tlast_o, axis_tready_i
tg_meas   dds_word_o, dds_valid_o
tg_core   dds_word_o, dds_valid_o
========= =====================================================================

pps_i is asynchronous and enters a synchronizer, so at tg_top its delays only
bound the wire to the first stage.

Inside a unit, rst_ni carries the output of the reset synchronizer in tg_top,
so its release is timed (recovery and removal) like any input. At tg_top the
reset port only reaches the synchronizer and is a false path. Synthesis timing
covers data pins and outputs only, because the reset net is not buffered before
placement.

2 Results
=========

2.1 tg_front
------------

The following table gives the figures measured for tg_front on the RTL and
constraints of commit ab1aa53, with the ADC and DAC ports timed against the
pin budget of the interface section 1.1. The synthesis figures come from
``make synth UNIT=tg_front`` and the layout figures from ``make pnr
UNIT=tg_front FLOW_CORES=4`` (``summary.txt``), with slacks from parasitics
extracted after detailed routing. The pin figures are the worst slacks of the
paths from adc_data_i and adc_or_i and to agc_dac_o. Slacks are worst values
over all paths, in ns.

============================ ============ =====================
Figure                       Value        Make target
============================ ============ =====================
cells after synthesis        14,456       make synth
cell area after synthesis    193,717 um²  make synth
setup slack, slow            2.097        make synth
setup slack, fast            4.487        make synth
hold slack, slow             -0.327       make synth
hold slack, fast             -0.512       make synth
die                          779 x 779 um make pnr
cells after layout           15,565       make pnr
cell area after layout       212,305 um²  make pnr
core utilization             38.5 %       make pnr
signal nets, unrouted        15,463, 0    make pnr
router DRC violations        0            make pnr
routed wirelength            352,450 um   make pnr
setup slack, slow            1.969        make pnr
setup slack, fast            4.712        make pnr
hold slack, slow             0.388        make pnr
hold slack, fast             0.046        make pnr
pin setup slack, slow        4.836        make pnr
pin setup slack, fast        4.712        make pnr
pin hold slack, slow         0.868        make pnr
pin hold slack, fast         0.107        make pnr
============================ ============ =====================

Hold slack after synthesis is taken with ideal clocks, before hold repair, so a
negative value there is expected, and its worst path runs to agc_dac_o. The
layout meets setup and hold at both corners, at the pins as well as inside.
The fast-corner hold slack of 0.046 ns is positive but below the 0.2 ns margin
that hold repair aims at. The detailed router cleared its violations in six
passes (7,476, 3,443, 3,020, 241, 1 and none), and the two antenna repairs
that followed were routed clean in three and two more passes. The whole run
took 22 minutes on four cores, of which 18 minutes were routing. The
sign-off timing (``syn/layout_check.tcl``) was taken again on the routed
layout with the timing scripts of commit cb9eb48 and gave the same figures.

The leaf buffers of the clock tree drive up to 21 sinks each against the
platform's fanout limit of 8, which the sign-off report lists. Clock tree
synthesis sizes these buffers by slew and capacitance, and no net has a slew or
capacitance violation.

2.2 Synthesis of Every Unit
---------------------------

The following table gives the synthesis figures of every unit on the RTL of
commit 8cb76d8, each from the unit run of ``make -j3 synth-hier`` (2.6),
which runs ``make synth UNIT=<unit>`` and writes its ``summary.txt`` and
``synth_timing.rpt``. Area is the cell area with the SRAM macros left out,
as the area budgets of the architecture count it, and buffers are the
sg13g2_buf cells that the mapping places for fan-out. Slack is the worst
setup slack at the slow corner in ns, with ideal clocks and data pins only.
The macro areas come from the rounded figures of the flow's statistics.

========= ========= ============ ============ ============ ======== =================================== =====================================
Unit      Cells     Area (um²)   Budget (um²) Buffers      Slack    Worst path start                    Worst path end
========= ========= ============ ============ ============ ======== =================================== =====================================
tg_front  14,456    193,717      250,000      16,047       +2.097   cfg_i[41]                           u_agc.err_q[15]
tg_chan   202,202   2,379,115    1,500,000    766,610      +0.158   g_lane[0].u_lane...u_mul_lo.a_q[2]  g_lane[0].u_lane...u_mul_lo.prod_q
tg_acq    208,886   2,261,194    1,500,000    803,145      -5.593   u_pm.pos_q[1]                       u_pm.pos_q[0]
tg_cloop  315,844   3,583,405    1,000,000    1,237,000    -2.628   u_sym.chan_q[30]                    u_sym.lag_diff_im16_q[27]
tg_sup    218,575   2,400,611    800,000      844,631      -3.559   acq_i[130]                          g_chan[3].u_chan.centre_q[38]
tg_demod  286,877   3,165,385    1,200,000    1,070,481    -0.272   u_mul_re_sin.b_q[2]                 u_mul_re_sin.prod_q
tg_rng    161,692   1,855,150    800,000      636,909      -0.467   u_polar.u_cordic.x_q[16]            u_polar.u_cordic.y_q[35]
tg_meas   46,775    691,906      500,000      135,873      +1.630   u_dds.u_scale_mul.b_q[17]           u_dds.u_scale_mul.prod_q
tg_csr    92,867    1,552,958    1,000,000    620,800      +1.555   paddr_i[5]                          prdata_o[1]
tg_out    90,495    1,397,873    800,000      414,070      -28.654  u_sym.rd_ptr_q[0]                   u_event.queue_q[1][431]
========= ========= ============ ============ ============ ======== =================================== =====================================

Only tg_front meets its area budget, and tg_front, tg_chan, tg_meas and
tg_csr meet the clock after synthesis. tg_out misses it by 28.7 ns on a path
from the read pointer of its soft-symbol staging to its event queue, which
has not been analysed. tg_acq and tg_sup hold constant tables (2,048 x 17,
and 4,096 x 16 for the Bessel table of orders 0 to 8) and tg_acq a 256 x 58
register array that the flow's memory check counts as memories, so both are
synthesized with ``SYNTH_MEMORY_MAX_BITS`` raised to 65,536 bits. tg_acq
holds six RM_IHPSG13_1P_4096x16_c3_bm_bist (1.55 mm²), tg_out one
RM_IHPSG13_1P_2048x64_c2_bm_bist (0.49 mm²) and tg_chan two
RM_IHPSG13_1P_64x64_c2_bm_bist (0.10 mm²).

Global placement removes the mapping's buffers and inserts its own, so the
cell count and area after placement are well below those after synthesis
(tg_chan 117,412 cells and 1.76 mm² after placement of an earlier release,
against 201,892 and 2.38 mm² after its synthesis). The budgets are set on
the synthesis figure, and every unit but tg_front misses its budget under
that measure even with the buffers left out. tg_chan comes closest, at
1.61 mm² without them.

The worst path of tg_acq runs through the position counter of its pattern
fit (fanout 243 before buffering), and that of tg_sup from the acquisition
report into the centre register of a channel. tg_cloop's runs from the
channel register of its symbol path into the lag-filter difference, whose
gears are registered a stage before it. tg_demod's and tg_meas's worst
paths are tg_mul products, and tg_chan's is a half product of its filter
lanes. tg_csr's worst path is the APB read path, timed against the pin
budget. Sections 2.2.1, 2.3 and 2.9 describe the earlier rebuilds of
tg_cloop, tg_chan, tg_demod and tg_rng.

The following table gives the pin figures of the units that face the pins,
from the same runs. Slacks are worst values in ns over the paths from and to
the pin-facing ports, with ideal clocks, so hold is taken before hold repair.

========= ============= ============= ============= =============
Unit      Setup, slow   Hold, slow    Setup, fast   Hold, fast
========= ============= ============= ============= =============
tg_front  +4.364        -0.327        +4.487        -0.512
tg_meas   +6.233        +0.157        +6.423        -0.020
tg_csr    +1.555        -0.343        +3.871        -0.520
tg_out    +3.853        -0.335        +4.856        -0.516
tg_top    +1.555        -0.343        +3.871        -0.520
========= ============= ============= ============= =============

The tg_top row comes from the joined netlist of 2.6. The units without
pin-facing ports write no pin figures, and their timing reports say so.

2.2.1 tg_cloop Restructure
~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop-branch state of tg_cloop (loop state, discriminator state and
history ring) is held in rotating banks, as the tg_cloop specification
describes under structure. The channel in service is always at the head of
each bank, so the channel register no longer selects any state. The
remaining per-channel reads (commands, settings and the symbol error terms)
take a one-hot code of the head channel from nine copies, and the oldest
history entry is read through a one-hot position in two copies. Each copy
is kept apart by the keep attribute, and each bank shift is driven by one
registered strobe for every 64 flip-flops. The previous run of this unit
gave 313,017 cells, 3,615,512 um² and -106.53 ns, with 11,825 failing
endpoints, of which 11,302 started at chan_q[0] (2,283 loads).

The following table gives the figures of ``make synth UNIT=tg_cloop`` on the
new RTL. Slacks are worst values in ns, with ideal clocks and data pins only.

================================ ============== =====================
Figure                           Value          Make target
================================ ============== =====================
cells after synthesis            315,199        make synth
cell area after synthesis        3,577,530 um²  make synth
cell area budget                 1,000,000 um²
sg13g2_buf_1 after synthesis     150,546        make synth
flip-flops after synthesis       19,476         make synth
setup slack, slow                -4.872         make synth
hold slack, slow                 -0.193         make synth
setup slack, fast                +3.028         make synth
hold slack, fast                 -0.370         make synth
failing endpoints, slow          1,105          make synth
================================ ============== =====================

Placement was not run, because synthesis leaves negative setup slack. The
unit misses its area budget by a factor of 3.6. The buffers of the mapping
take 1.09 mm² and the flip-flops 0.95 mm², and the 30 multipliers of the
engine are still in place, so the area is set by the state and by the
datapath width and not by the selects.

The following table gives the worst failing paths, grouped by start point.

================================== =========== =========== ================================
Start point                        Slack (ns)  Endpoints   Path
================================== =========== =========== ================================
u_sym.chan_q                       -4.872      415         per-channel selects of the
                                                           symbol filters, then gear,
                                                           shift and sum
u_restore_mul.b_q                  -2.695      7           32 x 14 coast restore product
cfg_i (input ports)                -1.962      5           lock threshold to the symbol
                                                           phase-lock flags
u_sym 18 x 18 products             -1.907      111         squares, fourth power, lag,
                                                           normalizer
u_filt gain products               -1.784      24          K1, K2, K3 products
u_sym.u_ind.arm_a1_q               -1.409      23          arm normalizer
u_disc complex multiplier bank     -1.314      27          lag products and block powers
u_filt sums and loop bank head     -0.874      446         48-bit saturating sums
others                             -0.719      47          discriminator filter sums,
                                                           symbol gain product
================================== =========== =========== ================================

The symbol path of tg_cloop_sym and tg_cloop_symind still reads its
per-channel state through its pipelined channel register, and its worst
stage selects a fill count, forms the gear and then shifts and adds in one
cycle. The coast restore product is wider than 18 x 18 bits. Neither was
changed in this restructure. The 18 x 18 products and the 48-bit sums fail by
up to 1.9 ns, about half of which is the chain of sg13g2_buf_1 cells that the
mapping inserts, so their figures after placement are not known.

2.3 tg_chan
-----------

The line of the third half-band is held in two RM_IHPSG13_1P_64x64_c2_bm_bist
macros, one per bank of even and odd slots, as section 3.2.9.1 of the
specification describes. tg_ram_sp maps a 64 x 64 array to one such macro,
the syn/flow.mk lists name it for tg_chan, tg_chan_branch, tg_core and
tg_top, and syn/models holds its model for the gate-level check. Every macro
port is driven from a register and the read data is registered in the
wrapper, so the macro's clock-to-output time ends at a register. No
register-file fallback was needed. In the filter engines, each half product
now reads an operand copy of its own, declared as a separate register under
the keep attribute. Copies held as elements of one array were merged in the
first run of this change, so the two tg_mul again shared one operand register.

The following table gives the figures of ``make synth UNIT=tg_chan`` before
and after the change. Slacks are worst values in ns with ideal clocks. The
area after the change includes the two macros (100,978 um² together), and
the cell area budget of the architecture excludes them.

================================ ============== ============== =====================
Figure                           Before         After          Make target
================================ ============== ============== =====================
cells after synthesis            228,408        201,892        make synth
cell area after synthesis        2,865,834 um²  2,476,195 um²  make synth
standard-cell area               2,865,834 um²  2,375,217 um²  make synth
cell area budget                 1,500,000 um²  1,500,000 um²
flip-flops                       not counted    15,258         make synth
sg13g2_buf_1                     not counted    105,389        make synth
registers of the third half-band 7,047          1,286          make synth
setup slack, slow                -0.952         -0.091         make synth
setup slack, fast                not recorded   +5.627         make synth
hold slack, slow                 not recorded   -0.768         make synth
hold slack, fast                 not recorded   -0.370         make synth
================================ ============== ============== =====================

One endpoint fails after synthesis. It is the low half product of the x^4
multiplier in the power law (-0.091 ns, from u_branch.u_power.u_mul_qu.u_mul_lo.b_q[7]
to prod_q[0][26]), an 18 by 10 bit array whose RTL did not change. The
first run of the change, with the operand copies merged, met timing with
+0.139 ns, and its worst path lay in the correction product of tg_sincos. The
worst paths of the half-band products are now +0.935 ns (first), +0.030 ns
(second) and +0.392 ns (third), and of the FIR +0.246 ns. The worst hold
paths end at the data pins of the macros, which hold repair after clock tree
synthesis must fix with delay cells (section 3).

``make place UNIT=tg_chan FLOW_CORES=1`` was run on the same netlist. The
macro placer put both macros in the floorplan, the power grid step inserted
its macro grid over both without a warning, and global placement removed
105,395 buffers of synthesis. The whole run took about 18 minutes on one
core. The following table gives its figures (``place_summary.txt`` and the flow's detailed-placement metrics).
Slacks are worst values in ns with ideal clocks.

================================ ================== =====================
Figure                           Value              Make target
================================ ================== =====================
die                              2,694 x 2,694 um   make place
cells after placement            117,412            make place
standard-cell area               1,763,340 um²      make place
macro area                       100,978 um²        make place
standard-cell utilization        25.3 %             make place
setup slack, slow                +0.463             make place
setup slack, fast                +3.623             make place
hold slack, slow                 -0.362             make place
hold slack, fast                 -0.319             make place
================================ ================== =====================

Setup is met at both corners after placement. The worst setup path lies in
the correction product of tg_sincos in the first mixer lane (sin_data_o to
cos_prod_q), and the x^4 path that failed after synthesis passes. Hold is
taken before hold repair. Its worst paths end at the data pins of the macros
(-0.362 ns slow, -0.146 ns fast) and at the epoch_phase_valid_o port
(-0.319 ns fast), whose hold check carries the 0.6 ns latency of clk_io
(1.3). The core was sized from the synthesis area, buffers included, so the
die is larger than the placed cells need. Clock tree synthesis, hold repair
and routing have not been run.

The registers of the third half-band fell from 7,047 to 1,286. The largest
register groups are now the FIR (2,886), the two mixer lanes (2,592), the
second half-band (2,345), the combs (1,845), the first half-band (1,552) and
the loop branch (1,474). After synthesis the unit misses its area budget by
0.88 mm². The sg13g2_buf_1 cells of the mapping take 0.77 mm² and the
flip-flops 0.75 mm². After placement, with those buffers removed, the
standard cells take 1.76 mm², still 0.26 mm² above the budget, so some
register lines must shrink as well. The lines of the FIR and of the
first two half-bands hold 1,632, 896 and 1,664 bits, less than half of the
smallest macro, and stay in registers.

2.4 tg_csr Layout
-----------------

``make pnr UNIT=tg_csr`` was run on the RTL of this release and had reached
detailed routing when the release was cut, so the router DRC count, the
unrouted nets and the slacks from extracted parasitics are not yet known. The
following table gives the figures of the finished stages, from the flow's
logs and reports.

=============================== ============== =====================
Figure                          Value          Stage
=============================== ============== =====================
core area                       4.22 mm²       floorplan (35 %)
cells after clock tree          68,457         clock tree synthesis
hold buffers inserted           9,817          clock tree synthesis
cell area                       1,338,762 um²  clock tree synthesis
worst setup slack               +0.01 ns       global routing
setup TNS                       0.00 ns        global routing
=============================== ============== =====================

The flow found 10,573 endpoints below the 0.2 ns hold margin after clock tree
synthesis. Where they lie has not been analysed. A second run on the RTL of
the release before gave the same figures up to global routing, and detailed
routing had completed 20 % of its first pass with no violations when that
release was cut. A third run, on the RTL of this release, in which tg_csr is
unchanged, gave 68,457 cells and 1,335,700 um² after clock tree synthesis,
with 9,817 hold buffers, and after global routing a worst setup slack of
+0.006 ns and a worst hold slack of +0.199 ns. Its detailed router reported
26,345 violations at 30 % of the first pass, 52,479 at 60 % and 77,382 at
90 %, 59 minutes into the pass, and the run was stopped there to free the
machine for the release checks. The violation count grows with the area
routed, which points to a congestion or pin-access problem rather than to a
few hot spots, and it has not been analysed. tg_csr therefore stands as a
layout miss after three runs, with no routed figures.

2.5 tg_meas Layout
------------------

``make pnr UNIT=tg_meas CORE_UTILIZATION=20`` was run on the RTL from before
this release's tg_cloop, tg_sup and tg_acq changes, which leave tg_meas
untouched. At the default 35 % the pin placer stopped, because the unit's
7,356 ports need a die perimeter of 7,062 um and the core gave 5,685 um, so
the utilization was lowered to 20 %. The run had reached global routing when
the release was cut, so the routed figures are not known. A second run on the
RTL of this release reached global routing after 1 h 40 min on two cores, with
the same 5,664 hold buffers and +0.01 ns setup slack at clock tree synthesis,
and was stopped there to
free the machine for the release checks. A third run, on the RTL of this
release, in which tg_meas is unchanged, gave the same figures to global routing (2.49 m
of wire) and reached detailed routing after 1 h 05 min on two cores. Its
first pass ended with 43,342 violations and its first optimization pass with
26,789, and it was still routing when the release was cut, 2 h 55 min after
the start, so the routed figures of tg_meas are still unknown after three
runs. The following
table gives the figures of the finished stages, from the flow's logs and
reports.

=============================== ============== =====================
Figure                          Value          Stage
=============================== ============== =====================
core area                       3.35 mm²       floorplan (20 %)
hold buffers inserted           5,664          clock tree synthesis
cell area                       711,580 um²    clock tree synthesis
worst setup slack               +0.01 ns       clock tree synthesis
setup TNS                       0.00 ns        clock tree synthesis
=============================== ============== =====================

2.6 Full-Size Synthesis
-----------------------

The flat ``make synth UNIT=tg_top SYNTH_MEMORY_MAX_BITS=65536`` was still in
the ABC mapping step after more than three hours, with 3.7 GB of memory, and
was stopped. ``make synth-hier`` therefore synthesizes every unit alone with
``make synth``, then tg_top with the ten units as black boxes (the glue: reset
synchronizer, tg_core's wiring and the tie cells), joins the eleven netlists
and times the whole with OpenSTA at both corners, using the same constraints
and the same timing script as the unit runs. The units' ports keep the same
flattened names in the glue and in their own netlists, because both come from
the same front end. The glue netlist carries the default parameter lists of
the unit instances, which the join removes, because the units were
synthesized with those defaults. The target fails if a netlist, a module or a
timing figure is missing.

The target was run on the RTL of commit 9709b03 in about 75 minutes and on
that of commit f991254 in about 65 minutes, each with two jobs on a loaded
machine, and on the RTL of commit 8cb76d8 with three jobs in 24 minutes
(68 CPU minutes), while a layout of tg_front ran on four other cores. The
mapping of the longest units (tg_cloop and tg_demod) took about 6 minutes
in the last run, and the joined timing about one minute. The following table gives the full-size figures of the
three runs. The unit figures of the last run are those of 2.2.

============================== ============== ============== ============== =================
Figure                         9709b03        f991254        8cb76d8        Make target
============================== ============== ============== ============== =================
cells                          1,633,384      1,604,522      1,638,710      make synth-hier
cell area with macros (um²)    21,739,490     21,247,600     21,624,699     make synth-hier
SRAM macros (um²)              2,042,000      2,143,000      2,143,000      make synth-hier
buffers of the mapping (um²)   6,564,338      6,421,005      6,545,566      make synth-hier
setup slack, slow (ns)         -107.868       -28.654        -28.654        make synth-hier
setup slack, fast (ns)         -39.229        -6.144         -6.144         make synth-hier
hold slack, slow (ns)          -0.563         -0.768         -0.768         make synth-hier
hold slack, fast (ns)          -0.370         -0.370         -0.520         make synth-hier
pin setup slack, slow (ns)     not timed      not timed      +1.555         make synth-hier
pin hold slack, fast (ns)      not timed      not timed      -0.520         make synth-hier
============================== ============== ============== ============== =================

The worst setup path of the first run lies in tg_cloop and that of the
later runs in tg_out, each the unit's own worst path, and the worst hold
slack is taken before hold repair. The paths between units have not been
listed apart from the others. Without its macros the full-size design takes
19.5 mm² of cells, about twice the 9.4 mm² of the architecture's budget, and
6.55 mm² of that are the mapping's buffers. The pin figures of tg_top equal
those of tg_csr in 2.2, whose APB ports wire straight to the pins.

2.7 Gate-Level Check
--------------------

``make gls UNIT=tg_front`` runs the netlist with the AGC loop on and the
shortest block of 256 samples for 3,000 cycles after reset. The valid flag, the
DAC word and the status must be known from the first cycle after reset and the
baseband samples from cycle 64. The check passes on the current RTL. It
failed before acc_q and or_count_q in tg_front_agc took the asynchronous
reset, because the mapped logic passed their unknown power-up value through to
power_db for the first eight AGC blocks.

2.8 tg_front Placement
----------------------

``make place UNIT=tg_front FLOW_CORES=2`` takes the unit through the stock
flow to detailed placement (stage 3_5) and times the placed netlist at both
corners with ideal clocks and wire parasitics estimated from the placement.
The following table gives its figures (``place_summary.txt`` and the flow's
detailed-placement metrics). Slacks are worst values over all paths, in ns.

============================ ============ =====================
Figure                       Value        Make target
============================ ============ =====================
die                          779 x 779 um make place
cells after placement        14,551       make place
cell area after placement    192,617 um²  make place
core utilization             35.0 %       make place
setup slack, slow            1.424        make place
setup slack, fast            4.492        make place
hold slack, slow             -0.081       make place
hold slack, fast             -0.322       make place
============================ ============ =====================

The worst setup path at both corners runs from cfg_i to step_q of the AGC loop,
and the worst hold path at both corners from out_valid_q of the half-band
filter to bb_o. Hold is not repaired before clock tree synthesis, so negative
hold slack is expected at this stage, as after synthesis. Global placement
removed the 1,957 buffers of synthesis, buffered the ports (87 inputs and 120
outputs) and repaired the high-fanout nets in its timing-driven passes, the
reset net among them, so the repair of stage 3_4 changed no cell. No net is
left with a slew, capacitance or fanout violation. The run took 8.8 minutes on
a loaded machine, 3.7 of them in global placement.

2.9 tg_demod and tg_rng
-----------------------

The channel selects of both units are held in copies, one per group of at
most about 64 loads, loaded in the same cycle as the register they follow
and kept apart by the keep attribute. Every read of per-channel state through
a one-hot select is one AND-OR level, written once as ``pick_hot`` in the
math package. Every product that shares an operand with another reads it
from a register of its own, because synthesis merges the input registers of
tg_mul instances that see the same operand. A copy must be a register of its
own, because synthesis folds equal bits of one register into one (the first
run of the direction copies below lost two of every three that way).
Sections 3.6.6 and 3.7.10 of the specification list the copies. No latency
changed.

The following changes were made after the figures of the previous run
(tg_demod -1.367 ns, tg_rng -0.582 ns). In tg_cordic the direction of each
micro-rotation is held in three kept registers, one for each of the x, y and
z adders, where one register drove 85 loads. The Q arm reads the sum it
updates through a one-hot register over the 32 sums of all channels and
positions, in the same cycle as the channel's eight sums, so the step
subtracts registered operands instead of selecting among eight sums ahead of
the subtraction. The arm-filter shift of the subcarrier loop is held one-hot,
and the SNR unit gates the addend of its mean square a cycle ahead. In
tg_demod_sync_loop the operand of the m d product is a kept register, apart
from the two m m copies. In tg_rng the sign fill of the CORDIC shifter comes
from a mask register of the top 16 bits, the uplink reference detects a new
epoch time as it enters, and it picks the reference time of the next load
from the port a cycle ahead, in place of the four registered reference times.

The following table gives the figures of the two units against the area
budgets of the architecture. Slacks are worst values at the slow corner, in
ns, with ideal clocks. The tg_demod figures were taken on RTL whose one-hot
arm-filter shift filled the vacated bits with zeros instead of the sign (a
fault that demod_subc caught), and the correction has not been synthesized.
The tg_rng figures are those of the final RTL.

============================== ============== ============== =====================================
Figure                         tg_demod       tg_rng         Make target
============================== ============== ============== =====================================
cells after synthesis          285,449        161,692        make synth UNIT=<unit>
cell area after synthesis      3,150,887 um²  1,855,150 um²  make synth UNIT=<unit>
cell area budget               1,200,000 um²  800,000 um²
sg13g2_buf_1 after synthesis   147,159        87,591         make synth UNIT=<unit>
flip-flops after synthesis     17,041         11,117         make synth UNIT=<unit>
setup slack, previous run      -1.367         -0.582         make synth UNIT=<unit>
setup slack after synthesis    -0.505         -0.467         make synth UNIT=<unit>
failing endpoints, synthesis   5              12             make synth UNIT=<unit>
============================== ============== ============== =====================================

In tg_demod no path of the unit's own logic fails any more. The five failing
endpoints are products of tg_mul: the m m product of the Gardner detector
(-0.505 ns, from its operand register u_sync.u_loop.u_mul_mm_im.a_q[2], 39
loads), the im sin product of the rotation (-0.249 ns), whose sine operand
register is shared with the re sin product because both multipliers take the
same output of tg_sincos, and the sine product of the subcarrier mixer
(-0.063 ns). About half of the delay on those paths is sg13g2_buf_1 cells
from the mapping. Before the direction copies were split into registers of
their own, the run gave -1.203 ns and 86 failing endpoints, 60 of them in
tg_cordic.

In tg_rng seven of the 12 failing endpoints lie in the CORDIC rotation, from
an operand bit through the one-hot shifter and the 45-bit adder to y
(-0.467 ns) and to the direction registers (-0.424 ns). The sign bit is no
longer on these paths, which start at a middle bit of x, so the rotation is
bound by the shifter and the adder of the mapping in one cycle. The other
five are the mixer products of the second correlator lane (-0.269 ns). The
uplink reference and the Doppler aiding sum no longer fail. A run before the
reference-time pick gave -0.885 ns with 23 failing endpoints, the worst in
the same CORDIC paths and the elapsed time of the uplink reference at
-0.501 ns, which shows how far the rotation paths move from one run to the
next.

Neither unit meets the clock after synthesis, so ``make place`` was not run
on this RTL. The placement of tg_rng on the RTL of the previous run gave
-0.453 ns setup and -0.089 ns hold at the slow corner with 92,711 cells, the
worst path from epoch_time_q to elapsed_q of the uplink reference.

Both units miss their area budgets by a factor of about 2.5. Nearly half of
every netlist is sg13g2_buf_1 cells inserted by the mapping, and the
flip-flops take about 0.8 mm² in tg_demod and 0.55 mm² in tg_rng. The state
itself, and not its selects, therefore sets the area. The following table
gives the flip-flops of the larger blocks in these runs, counted by instance
name in the netlist of ``make synth UNIT=<unit>``.

===================================================== ==========
Block                                                 Flip-flops
===================================================== ==========
tg_demod symbol synchronizer                          5,282
tg_demod subcarrier loop                              3,035
tg_demod Q arm                                        2,668
tg_demod symbol SNR                                   2,487
tg_demod residual-phase loop, 1,352 in its CORDIC     1,795
tg_rng correlator lanes                               4,050
tg_rng polar unit, 451 in its CORDIC                  2,558
tg_rng held phases, amplitudes and results            2,089
tg_rng Doppler aiding                                 1,032
tg_rng uplink reference                               429
===================================================== ==========

No per-channel state has yet been moved into a rotating bank or a register
file, and no state bit has been removed other than the previous epoch time
and the four registered reference times of the uplink reference. The
largest candidates are the per-channel loop state of the symbol
synchronizer, the subcarrier loop and the Q arm, which each update reads
once. The pipelined CORDIC of the residual-phase loop holds 1,352 flip-flops
for one detection per block of 64 samples of a channel. Neither budget can
be met without those changes.

3 Not Run
=========

The following were not run: layout of every unit other than tg_front,
tg_csr and tg_meas, synthesis of tg_core and tg_top to the end, KLayout DRC and LVS sign-off of the
GDS, and gate-level simulation of the routed netlists. A layout of tg_out was
started on the RTL from before its event-queue change and stopped in
floorplan, where repair_timing could not close -12.1 ns. Synthesis timing with
the high-fanout nets buffered, as floorplan does before repair, has not been
measured for any unit. ``syn/pdn_macro.tcl`` has only been through floorplan, on a test block
holding one 2048 x 64 macro behind registers, where every VDD and VSS shape was
connected and the macro's VDD!, VDDARRAY! and VSS! pins were joined. That block
stopped at clock tree synthesis, because the macro's hold time (0.34 ns at the
fast corner) needs a delay cell on each data and address pin, more buffers than
the flow allows in so small a design.
