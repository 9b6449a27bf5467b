Floating-point unit (enc_fpu)
=============================

The FPU holds the FP physical register file and executes every op of the FP
issue port in single and double precision. It has three datapaths behind one
register read stage and one write port:

* the short pipe for moves, sign injection, classify, compares, min/max and
  all conversions, with a latency of two cycles;
* the fused multiply-add pipe for FMADD, FMSUB, FNMADD, FNMSUB, FADD, FSUB and
  FMUL, with a latency of four cycles and one op a cycle;
* the divider for FDIV and FSQRT, one op at a time, which announces its
  result to the ISU ahead of the write and never holds up the other two.

Every op finishes to the GCT with its exception and fflags. The GCT accrues
the flags at completion in program order and sets mstatus.FS to Dirty.

Pipeline
--------

An op selected in cycle t is in RF in t+1 and in E1 in t+2. The latency is
counted from issue to the issue of a dependent op.

.. list-table::
   :header-rows: 1

   * - Stage
     - Short pipe
     - FMA pipe
     - Divider
   * - RF
     - register read, bypass compares and mux, frm, kill and flush check
     - same
     - same
   * - E1
     - datapath, store data to the SQ
     - unpack, exponent sums, two partial products
     - operands and their leading zeros captured, special cases
   * - E2
     - WB: rounding of FCVT.S.D and of integer-to-FP conversions, write
       and finish
     - product normalize shift, addend align, add
     - normalize, then two digits a cycle
   * - E3
     -
     - leading-zero count and normalize shift
     -
   * - WB
     -
     - rounding, write and finish (t+5)
     - rounding, write and finish

.. list-table::
   :header-rows: 1

   * - Op class
     - Latency
   * - Short pipe (``LAT_FMISC``)
     - 2
   * - FMA pipe (``LAT_FMA``), one op a cycle
     - 4
   * - FDIV.D, FSQRT.D
     - 33
   * - FDIV.S, FSQRT.S
     - 19
   * - FDIV, FSQRT with a NaN, infinite or zero operand, or a divisor of zero
     - 4

The divider latencies hold when its write slot is free at once. Otherwise the
announcement waits a cycle or two, because the ISU keeps a free slot next to
every reserved one while the divider is busy. The ISU selects the next divide
two cycles after the announcement at the earliest. Subnormal inputs and outputs
take no extra cycle anywhere.

Register file and bypass
------------------------

``prf_q`` holds 64 registers of 64 bits in flops. Register 0 is an ordinary
register (f0). There are three write ports (LS0 and LS1 when ``lsu_wb.is_fp``
is set, and the unit's own WB) and three read ports, the third for the addend
of the FMA.

RF compares each source with the three writes of the cycle and picks the
operand there, so E1 starts from registered operands. The unit's own WB
write has the highest priority, so its rounded data, which arrives last,
passes only the final level of the mux. A disabled read gives zero.

Single-precision values live NaN-boxed. An operand of a single-precision op
that is not properly boxed reads as the canonical NaN (0x7FC00000). Results
are written boxed. The LSU boxes FLW data, and FSW and FSD send the register
as stored.

Short pipe
----------

.. list-table::
   :header-rows: 1

   * - Op
     - Result
     - Flags
   * - FSGNJ, FSGNJN, FSGNJX
     - magnitude of source 1 with the sign from the rule
     - none
   * - FMIN, FMAX
     - -0 below +0, the other operand if one is NaN, the canonical NaN if
       both are
     - NV on a signaling NaN
   * - FEQ / FLT, FLE
     - 1 when equal / less (or equal), 0 on any NaN
     - NV on a signaling NaN / on any NaN
   * - FCLASS
     - one-hot class mask of source 1
     - none
   * - FMV.X.W, FMV.X.D, FMV.W.X, FMV.D.X
     - the bits, sign-extended from bit 31 or boxed for W
     - none
   * - FCVT.S.D, FCVT.D.S
     - rounded to single / exact, NaN becomes the canonical NaN
     - NV on a signaling NaN, OF, UF, NX
   * - FCVT.{W,WU,L,LU}.{S,D}
     - rounded integer, W and WU results sign-extended from bit 31
     - NV out of range or NaN, else NX
   * - FCVT.{S,D}.{W,WU,L,LU}
     - rounded FP value
     - NX

An out-of-range or NaN input to an FP-to-integer conversion gives the largest
value of the type when positive or NaN and the smallest when negative. A
negative input that rounds to zero gives zero with NX and no NV for the
unsigned types. The range is checked on the exponent, the significand and
the rounding increment, so the check runs beside the shift and the add. A
53-bit significand never fills the 63 or 64 bits of a long, so only the
word limits test a run of ones below the leading bit. The conversion takes
its exponent from the field without the correction of a subnormal, which
lies below one half either way.

The integer source of FMV and FCVT from an integer comes from the FXU on
``fxu_fpu_operand`` late in E1. For an integer-to-FP conversion E1 only
inverts a negative value and counts the leading zeros of its magnitude. The
increment of a negative value moves the leading one up a place exactly when
the inverted value is a run of ones at the bottom, so E1 tests for that
pattern and corrects the count without the add. The increment, the
normalizing shift and the rounding follow in WB, in ``enc_fpu_int_round``,
before the register file write and the bypass registers.

FCVT.S.D hands its significand and exponent to WB, where the rounding of the
FMA results rounds it. FCVT.D.S is exact and finishes in E1.

Integer results go to the FXU on ``fpu_fxu_wb``, which the FXU treats as a
write port of its own.

Fused multiply-add
------------------

The FMA computes the exact sum of the product and the addend in a 163-bit
window and rounds once. FADD and FSUB run as source 1 times one plus source
2, and FMUL runs with a zero addend that keeps the product's sign on an exact
zero.

* E1 takes the significands without normalizing them, so a subnormal factor
  costs nothing on the multiplier path. ``enc_fpu_multiplier`` forms the two
  partial products of the 53-bit multiplicand with the low 27 and the high 26
  multiplier bits, each as a carry-save tree with a prefix add. Beside it, E1
  counts the leading zeros of both factors and forms the alignment of the
  addend and the window's exponent as multi-operand sums of the biased
  exponent fields. Special operands are resolved here.
* E2 shifts both partial products left by the two leading-zero counts, which
  normalizes the product, and shifts the addend right into the window. The
  window has the addend at its top when its exponent is 56 above the product's, then a
  two-bit gap, the 106-bit product and two low bits. An addend too far above
  the product clamps to the top, where the product can only reach the sticky
  bit, and an addend shifted out of the window is sticky alone. A carry-save
  row and a prefix adder form the sum, and a second adder forms the reverse
  difference beside it, so E3 needs no negation. The addend of a
  subtraction is inverted in E1 and shifted in among ones, so the window
  needs no inversion after the shift. Addend bits lost below the
  window borrow one from the difference and show up as sticky. Whether any
  are lost is known from the alignment and the trailing zeros of the addend,
  which E1 counts, so the borrow does not wait for the shifted-out bits.
* E3 counts the leading zeros of the magnitude and shifts it up.
* WB rounds the 64-bit significand in ``enc_fpu_round`` with the sticky bit,
  and the rounded value goes to the register file write and the bypass
  registers in the same cycle. Specials and exact zeros skip the rounding.

An exact zero takes the sign of two like-signed zero terms, or is -0 in RDN
and +0 otherwise.

Divide and square root
----------------------

``enc_fpu_divsqrt`` is a restoring digit recurrence that retires two
quotient or root bits a cycle. It counts the leading zeros of subnormal
operands at the start, so NORM only shifts them, and its results are
rounded in WB by the rounding of the FMA results. The second digit is formed for both values of
the first at once (2R - d or 2R - 3d for a divide, and the matching terms of
the root), so one carry-propagate add sits in the loop.

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - start (E1)
     - 1
     - capture the operands, resolve special cases
   * - NORM
     - 1
     - normalize subnormal operands, initial remainder and exponent
   * - ITER
     - 27 (D), 13 (S)
     - 54 or 26 result bits, the last one a guard bit
   * - ROUND
     - 1
     - capture the result bits and the remainder as sticky
   * - WAIT
     - 1 or more
     - announce on ``fpu_isu_wakeup`` when the write slot two cycles ahead
       is free
   * - WRITE
     - 1
     - result into the WB register

The divider writes two cycles after the announcement (``WAKE_AHEAD``). The
slot is free when no FMA op is in E2 and no short-pipe op with a reserved
slot is in RF. An op with a bad dynamic rounding mode also passes through the
divider and announces, because the announcement is what frees the divider in
the ISU. A flush, or a mispredict older than the op, drops it in any state.

Write slots and late finishes
-----------------------------

The ISU reserves the write slot of every short op with a destination and of
every FMA op, and both pipes write one cycle ahead of the ISU's numbering, so
they never meet. The divider takes only a free slot.

FP store data and short ops without a destination reserve nothing. When such
a finish meets an FMA or divider result in WB, it waits in a four-entry
buffer and leaves in the next free slot. The port issues one op a cycle and
results are at most two cycles apart in latency, so at most three finishes
wait at once. Entries are dropped by a flush or an older mispredict.

Rounding, flags and NaNs
------------------------

* The rounding mode is the instruction's, or frm when it is dynamic. frm is
  read in RF. The IDU traps a dynamic mode with frm of 5, 6 or 7 at decode,
  with the instruction bits as tval, so the unit has no such case, and its
  checker asserts that every op that rounds reads a defined mode.
* ``enc_fpu_round`` rounds at the precision of the format, denormalizes
  results below the normal range and detects tininess after rounding. UF is
  raised only with NX. An overflow gives infinity or the largest finite value
  according to the mode, with OF and NX.
* Every NaN result is the canonical NaN. NV is raised by signaling NaN
  inputs and by invalid operations (infinity times zero, even with a quiet
  NaN addend, infinity minus infinity, zero over zero, infinity over
  infinity, the root of a negative value).
* DZ is raised by a finite nonzero value over zero.
* Wide adds and increments are written as a Sklansky prefix tree
  (``prefix_add``) so that their carry path stays short at any synthesis
  effort. The rounding increments of ``enc_fpu_round``,
  ``enc_fpu_int_round`` and the FP-to-integer conversion are formed beside
  the rounding decision, which only selects the incremented value.

Flushes
-------

An op is dropped when ``gct_flush`` is high or ``fxu_redirect`` names an
older branch, in every stage of every pipe and in the late-finish buffer. In
RF it is also checked against the flush and redirect of the cycle before, and
``isu_fp_kill`` drops it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_csr_i``
     - in
     - frm, read in RF
   * - ``gct_flush_i``, ``fxu_redirect_i``
     - in
     - drop ops in flight
   * - ``isu_fp_issue_i``, ``isu_fp_kill_i``
     - in
     - op in RF and its cancel
   * - ``fxu_fpu_operand_i``
     - in
     - integer source, valid in E1
   * - ``lsu_wb_i``
     - in
     - FP load results in A3
   * - ``fpu_fxu_wb_o``
     - out
     - integer result in WB
   * - ``fpu_lsu_std_o``
     - out
     - FP store data in E1
   * - ``fpu_isu_wakeup_o``
     - out
     - divider announcement, ``WAKE_AHEAD`` cycles before its write
   * - ``fpu_gct_finish_o``
     - out
     - finish with exception and fflags, one per op

Timing and area
---------------

The unit must meet the 2.5 ns clock at the ASAP7 slow corner in the
synthesis of the whole core. ``make synth`` measured the unit as follows
(worst setup slack of the endpoints inside it, and the number that fail):

.. list-table::
   :header-rows: 1

   * - RTL
     - Worst slack
     - Failing endpoints
     - Worst path
   * - before the changes of this section
     - -220 ps
     - 568
     - format copy in E1 through FCVT.S.D rounding into the WB register
   * - rounding by select, divider rounding in WB, FMA lost-bit count
     - -166 ps
     - 134
     - FMA E2 alignment into the E3 register
   * - with the denormalizing shift found before WB and the E1 copies
     - -151 ps
     - 33
     - FMA E2 alignment into the E3 register
   * - with copies of the FMA shift amounts
     - -289 ps
     - 1,733
     - WB register through the rounding into the operand registers and
       the register file
   * - with the kept copies, sixteen alignment copies and the later
       short-pipe changes
     - -66 ps
     - 20
     - format copy in E1 through FP to integer into the WB register
   * - with the FP-to-integer range checked on the exponent
     - -104 ps
     - 45
     - format copy in E1 through the FMA's multiplicand select into the
       E2 product register
   * - with a format copy for each multiplicand half and the integer
       conversion's exponent taken from the field
     - -75 ps
     - 144
     - FMA product shift in E2 through the sum's sign into the E3 register
   * - with eight copies of each product shift instead of four
     - +9 ps
     - 0
     - FMA E2 alignment into the E3 register

The builds of the third and fourth rows differ only in the FMA, yet the
paths from the WB register moved from +11 ps to -289 ps and the divider's
NORM paths from +72 ps to -99 ps. In the fourth, one bit of the registered
denormalizing shift reaches its 128 muxes through a chain of single
inverters with fan-outs near 60, which takes 800 ps. Synthesis buffers nets into register
data pins, but a wide mux select gets such a chain, and it also joins
registers that load the same value, so copies written in the RTL vanish.
The changes after that build hold every registered shift amount and format
bit with a fan-out in the hundreds in copies marked ``keep``, each copy
serving a run of adjacent bits.

In the last build of the timing work before release 1.0 every endpoint of
the unit meets the clock, but 19 have less than 30 ps to spare: 14 on the
FMA alignment into the E3 register (+9 ps) and 5 on FP to integer into the
WB register (+16 ps). The two builds before it show how far untouched
paths move. The E1 multiplicand select went from met to -104 ps, and the
E2 product shift from met to -75 ps, in builds that changed neither.

``make synth-unit UNIT=fpu`` synthesized the unit alone with 500 ps on
each side of its ports, before the unit constraints took the port budgets
of the layout note:

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Area
     - Layout estimate
     - Worst netlist path
   * - before the changes of this section
     - 51,157
     - 6,762 um2
     - +15 ps
     - -95 ps, WB register into the operand registers
   * - the last build of the table above
     - 50,300
     - 6,645 um2
     - +18 ps
     - -144 ps, E1 operand into the WB register
   * - with the kept copies and the later short-pipe changes
     - 51,822
     - 6,777 um2
     - +1 ps
     - -60 ps, FMA E2 alignment into the E3 register
   * - with sixteen copies of the alignment instead of eight
     - 52,049
     - 6,822 um2
     - +54 ps
     - -7 ps, E1 operand through FP to integer into the WB register

The divider and FCVT.S.D lost their own rounding logic, and the copies and
their ``keep`` gave back a little more area than that saved. With eight
alignment copies the worst path still began with an inverter of the
smallest size driving 24 alignment muxes at a slew of 265 ps, and 150 E2
endpoints failed. With sixteen, one endpoint fails, by 7 ps. Single builds
of unchanged logic moved by 100 to 300 ps on such paths in this work, so a
figure of one build is a sample. The ports were not the cause of
the gap between unit and core: in every core build above, the endpoints of
the unit whose worst path starts in another unit had 180 ps or more to
spare.

The timing rests on these choices:

* no normalizing shift before the multiplier, and the rounding of FMA
  results, divides, FCVT.S.D and integer conversions in WB, by one rounding
  block whose denormalizing shift is found by the producer;
* the bypass mux in RF, so the E1 datapath starts from flops;
* explicit carry-save trees and prefix adders in the multiplier, the FMA
  adder and the divider loop, and rounding increments formed beside the
  decision that selects them;
* kept copies of the format, the FMA's add select and subtract, and every
  registered shift amount, each copy serving a part of the datapath;
* leading-zero counts in the cycle before the shift that uses them, for the
  divider's operands and the addend's trailing zeros in the FMA;
* an FP-to-integer range check on the exponent and the significand, beside
  the shift, and a format bit that only selects between two fixed-format
  unpacks.

Assertions
----------

The bound checker ``enc_fpu_chk`` asserts that every integer write comes with
a finish without exception and never targets x0, that FP source tags are
below 64, that finishes and store data carry known tags, that no two write
ports write one register in a cycle, that at most one of the FMA, the
divider and a reserved short op finishes in a cycle, that the late-finish
buffer never overflows, and that an announcement is followed by the divider's
write unless a flush or a mispredict intervenes, and that no op that rounds
reads a reserved mode in RF.

Tests
-----

``gen_fpu_vectors.py`` writes the vectors with SoftFloat through softfloatpy,
tininess after rounding. Regenerate them with
``python3 dv/unit/fpu/gen_fpu_vectors.py`` after a change to ``fp_op_e``.
Each rounding op is covered in both precisions for the five static modes and
the dynamic mode, with every pair of 18 special values first and then
operands aimed at cancellation, the overflow and underflow boundaries, ties
in products and sums, subnormals, integer range limits and values near one.
One vector in 97 uses a reserved frm and is flagged illegal; ``tb_fpu``
does not issue those, because the IDU traps them at decode. About one
single-precision operand in twelve is left unboxed.

.. list-table::
   :header-rows: 1

   * - Vector file
     - Ops
     - Vectors
   * - ``fsgnj.hex``
     - FSGNJ, FSGNJN, FSGNJX
     - 2,400
   * - ``fminmax.hex``
     - FMIN, FMAX
     - 1,600
   * - ``fcmp.hex``
     - FEQ, FLT, FLE
     - 2,400
   * - ``fclass.hex``
     - FCLASS
     - 800
   * - ``fmv.hex``
     - FMV.X.W/D, FMV.W/D.X
     - 1,600
   * - ``fadd.hex``
     - FADD, FSUB, FMUL
     - 7,200
   * - ``fma.hex``
     - FMADD, FMSUB, FNMSUB, FNMADD
     - 9,600
   * - ``fdiv.hex``
     - FDIV, FSQRT
     - 4,800
   * - ``fcvt.hex``
     - all conversions
     - 21,600

A vector line holds, most significant first: the marker A5, the
``fp_op_e`` code, the size (2 for S, 3 for D), the instruction's rounding
mode, frm, the register values of sources 1, 2 and 3, the integer operand,
the expected result, the expected fflags and 01 for a reserved frm.

``tb_fpu`` loads the operands through the LS write ports, in the op's RF
cycle (bypass) or before, issues the vectors of a file one a cycle (one at a
time for the divider) and matches every finish to its op by tag: result,
destination, fflags and exception. Besides the vectors it checks FP store
data, a chain of 40 dependent short ops issued ``LAT_FMISC`` apart, a chain
of 40 dependent FMAs issued ``LAT_FMA`` apart, 3,000 cycles of mixed FMA,
short, store-data and divide ops under the ISU's slot rules (which delays
about a hundred store finishes), the divider latencies of the table above, a
flushed FMA in E2 and a flushed square root mid-recurrence, a killed and a
flushed short op, and a reset with an op in flight. It passed on seeds 1 to 3
in the simulator and on its default seed when built with Verilator
(``--binary --timing --assert``).

Ten faults planted by hand in a copy of the RTL were all caught: round to
nearest ignoring the tie rule, tininess before rounding, no borrow for lost
addend bits, a wrong 3d term in the divide loop, no late-finish buffer, no
correction of the integer leading-zero count, a divider that ignores its
write slot (caught by an assertion), no RF bypass, DZ on infinity over zero,
and no check of a reserved frm (a check now made at decode).

The top-level FP program and the random programs gen_1 to gen_64 pass
against Spike in grouped and scalar dispatch. The random generator's FP
stream builds dependent chains of arithmetic, FMA, divides, square roots and
conversions in both precisions, through integer registers and back, with
static rounding modes, the dynamic mode and frm writes. Now and then it sets
a reserved frm before a dynamic-rounding op, which must trap.
