9 Common Modules
================

The common modules are shared by every unit, so that each arithmetic function
has one implementation and one set of limits. They live in ``rtl/common`` and
use the widths and latencies of ``tg_pkg``. The datapath modules have no
reset, so their outputs are unknown until their pipeline has filled. Every
latency below counts from the cycle in which an input is applied to the cycle
in which the matching output can be read.

9.1 tg_mul
----------

tg_mul is a pipelined signed multiplier. Its operands are registered at the
input and the product at the output, with any further stages placed after the
product. The parameters are listed in the following table.

=========== ======= ===================================================
Parameter   Default Meaning
=========== ======= ===================================================
AW          18      width of a_i
BW          18      width of b_i
Stages      2       latency in cycles, at least 2
=========== ======= ===================================================

The ports are listed in the following table.

=========== ===== ============================ ===========================
Port        Dir   Type                         Description
=========== ===== ============================ ===========================
clk_i       in    logic                        clock
a_i         in    logic signed [AW-1:0]        operand
b_i         in    logic signed [BW-1:0]        operand
p_o         out   logic signed [AW+BW-1:0]     exact product a_i · b_i
=========== ===== ============================ ===========================

The product is exact, with a latency of exactly ``Stages`` cycles. Operands
wider than 18 bits are allowed but exceed the timing budget of one 18 x 18
multiplier per stage. A constant operand is reduced by synthesis.

9.2 tg_sincos
-------------

tg_sincos gives the sine and cosine of an unsigned phase in cycles, with an
amplitude of 32767 and a latency of ``SinCosLat`` = 4 cycles. It reads a
quarter-wave table at the centre of the phase step and adds a first-order
correction from the residual phase bits. Each stage holds at most one table
read, one 18 x 18 multiplication or one adder. The ports are listed in the
following table.

=========== ===== ============================ ==============================
Port        Dir   Type                         Description
=========== ===== ============================ ==============================
clk_i       in    logic                        clock
phase_i     in    logic [17:0]                 phase, cycles Q0.18 unsigned
sin_o       out   logic signed [15:0]          ≈ 32767 · sin(2π · phase/2^18)
cos_o       out   logic signed [15:0]          ≈ 32767 · cos(2π · phase/2^18)
=========== ===== ============================ ==============================

The outputs are computed exactly as follows, so that a model can match them bit
for bit. The phase is split into the quadrant q (bits 17:16), the table index
i (bits 15:8) and the residual r (bits 7:0).

1. The table holds T[j] = round(32767 · sin((j + 0.5) · π/512)) for j = 0 to
   255. S = T[i] and C = T[255 - i].
2. The residual angle is d = r - 128 half-steps from the step centre, and its
   scaled value is m = floor(d · 51472 / 64), where 51472 is round(π · 2^14).
   The angle is m / 2^25 radians.
3. With the base value B and the product P from the following table,
   the output is floor((B · 2^25 + 2^24 + P) / 2^25).

=========== ================ ================ ================ ================
Quadrant    sin_o B          sin_o P          cos_o B          cos_o P
=========== ================ ================ ================ ================
0           S                C · m            C                -S · m
1           C                -S · m           -S               -C · m
2           -S               -C · m           -C               S · m
3           -C               S · m            S                C · m
=========== ================ ================ ================ ================

The outputs never reach -32768. The following table gives the accuracy over all
2^18 phases, computed from the definition above.

================================ ============================================
Figure                           Value
================================ ============================================
Largest error against 32767·sin  1.12 LSB (either output)
rms error of cos + j·sin         0.60 LSB
SFDR                             at least 94.7 dBc for any odd phase step,
                                 against the required 90 dBc
================================ ============================================

The SFDR bound holds because every phase is visited once in a period of an odd
phase step, so no spur can exceed the rms error of the complex output. The same
table without the first-order term gives about 60 dBc.

9.3 tg_cordic
-------------

tg_cordic is a pipelined vectoring CORDIC. It accepts one vector per cycle and
returns its angle and magnitude ``CordicLat`` = 18 cycles later. The valid pipe
is control state and is cleared by reset. The data pipe is not reset. The
parameter and ports are listed in the following table.

=========== ===== ============================ ========================================
Port        Dir   Type                         Description
=========== ===== ============================ ========================================
InW         param int, default 32              input width, 16 to 32
clk_i       in    logic                        clock
rst_ni      in    logic                        asynchronous reset, active low
valid_i     in    logic                        x_i and y_i hold a vector
x_i, y_i    in    logic signed [InW-1:0]       vector
valid_o     out   logic                        result valid, valid_i delayed by 18
mag_o       out   logic [InW:0]                magnitude sqrt(x² + y²), gain removed
angle_o     out   logic signed [31:0]          atan2(y, x) in cycles Q0.32, [-0.5, 0.5)
=========== ===== ============================ ========================================

The first stage folds the vector into the first octant. It takes one's
complement absolute values, so a negative coordinate is taken 1 LSB closer to
zero, and swaps x and y when abs(y) > abs(x). Sixteen micro-rotations by atan(2^-i),
i = 1 to 16, follow, on x and y with three fraction bits. The output stage adds
a final turn of ±atan(2^-17) toward the sign of the remaining y, unfolds the
octant and writes the results. The angle constants are atan(2^-i)/2π rounded to
Q0.32.

The magnitude is taken from x after the fourteenth micro-rotation, when the
later rotations can no longer change it by more than 2^-28 of its value. It is
multiplied by 112563 / 2^17, the inverse of the gain of micro-rotations 1 to 14
(1.16443534), in two 17 x 18 partial products, and truncated. The accuracy is
given in the following table for vectors of magnitude above half of full scale.

==================== ===================================================
Figure               Limit
==================== ===================================================
Angle error, rms     2^-20 cycles
Angle error, peak    2^-19 cycles
Magnitude error      2^-18 of the magnitude plus 4 LSB
==================== ===================================================

The angle error grows in inverse proportion to the magnitude for small vectors,
because the fold and the micro-rotations work on integers. The vector (0, 0)
gives a magnitude of 0 and an angle with no meaning. The one's complement fold
also maps (-1, 0) to (0, 0).
