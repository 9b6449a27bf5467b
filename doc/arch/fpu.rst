Floating-point unit (enc_fpu)
=============================

The FPU holds the FP physical register file and executes the ops of the FP
issue port. This first part has the register file, the data paths of FP
loads and stores, and the short pipe for moves, sign injection, classify,
compares and min/max in single and double precision. The FMA, divide and
square root, and the conversions come later. Until then those ops finish
with an illegal-instruction exception, so a program that uses them traps
instead of computing a wrong value.

Pipeline
--------

An op issued in cycle t is in RF in t+1, in E1 in t+2 and in WB in t+3.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - RF
     - read sources 1 and 2 with bypass, kill, flush and redirect check
   * - E1
     - short-pipe datapath, store data to the SQ, integer operand from the
       FXU
   * - WB
     - FP register write or integer write on ``fpu_fxu_wb``, finish with
       fflags

A consumer issued ``LAT_FMISC`` (2) cycles after the op is in RF during the
op's WB and takes the result from the RF bypass, on either register file.
The result is written one cycle earlier than the ISU's write-slot
reservation assumes. This is safe while every op of the port has the same
latency, but the FMA must follow the ISU's slot numbering when it is added.

Register file
-------------

``prf_q`` holds 64 registers of 64 bits in flops. Unlike the integer file,
register 0 is an ordinary register (f0). It has three write ports (LS0 and
LS1 when ``lsu_wb.is_fp`` is set, and the unit's own WB) and two read ports.
A read in RF takes the data of a write to the same register in that cycle,
so an FP load in A3 feeds a consumer issued four cycles after the load.

Single-precision values live NaN-boxed, with the upper 32 bits all ones.
An operand of a single-precision op that is not properly boxed reads as the
canonical NaN (0x7FC00000). Single-precision results are written boxed. The
FPU cannot tell an FLW from an FLD on ``lsu_wb``, so the LSU must box FLW
data. FSW and FSD send the register as stored, and the LSU writes the bytes
of the access size.

Short pipe
----------

.. list-table::
   :header-rows: 1

   * - Op
     - Result
     - Flags
   * - FSGNJ, FSGNJN, FSGNJX
     - magnitude of source 1 with the sign from the rule, boxed for S
     - none
   * - FMIN, FMAX
     - the smaller or larger value with -0 below +0, the other operand if
       one is NaN, the canonical NaN if both are
     - NV on a signaling NaN
   * - FEQ
     - 1 when equal (+0 equals -0), 0 on any NaN
     - NV on a signaling NaN
   * - FLT, FLE
     - 1 when less (or equal), 0 on any NaN
     - NV on any NaN
   * - FCLASS
     - one-hot class mask of source 1 (10 bits)
     - none
   * - FMV.X.W, FMV.X.D
     - source 1 bits, sign-extended from bit 31 for W, no box check
     - none
   * - FMV.W.X, FMV.D.X
     - integer operand, boxed for W
     - none

FEQ, FLT, FLE, FCLASS and FMV.X.* write the integer register file through
``fpu_fxu_wb``, which the FXU treats as a write port of its own. The integer
source of FMV.W.X and FMV.D.X comes from the FXU on ``fxu_fpu_operand`` in
E1. The flags go to the GCT in the finish of every op and accrue there at
completion.

Store data
----------

An ``FU_STD`` op with FP data takes source 2 and drives ``fpu_lsu_std`` in
E1, with the op's ``sq_id``. It finishes in WB.

Not yet built
-------------

``FU_FMA``, ``FU_FDIV`` and the ``FU_FMISC`` conversions (FCVT between
formats and between integer and FP) finish in WB with ``EXC_ILLEGAL``, a
tval of zero and no register write. ``fpu_isu_wakeup`` stays idle until the
divider exists. ``gct_csr_i`` (the rounding mode) is unused for now because
none of the built ops rounds. Source 3 is not read yet.

Flushes
-------

An op is dropped when ``gct_flush`` is high or ``fxu_redirect`` names an
older branch, in every stage. In RF it is also checked against the flush
and redirect of the cycle before, and ``isu_fp_kill`` drops it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_csr_i``
     - in
     - CSR state (unused until the rounding ops)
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
     - idle
   * - ``fpu_gct_finish_o``
     - out
     - finish with fflags, one per op

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner under the project
constraints, at the project's default effort: 24,505 cells, 4,428 of them
registers, and 3,426 um2. The layout estimate meets the 2.5 ns clock with no
margin. The worst netlist path (-76 ps) runs from the issue register, which
the constraints place at 40% of the cycle, through the RF bypass compare into
the operand register.

Assertions
----------

The bound checker ``enc_fpu_chk`` asserts that every integer write comes
with a finish without exception and never targets x0, that FP source tags
are below 64, that finishes and store data carry known tags, and that no two
write ports write one register in a cycle.

Tests
-----

A script in the unit's testbench folder (``gen_fpu_vectors.py``) writes the
vectors with SoftFloat through softfloatpy. The compares and their flags
come from SoftFloat itself, and min/max, classify, sign injection, the moves
and NaN boxing from the RISC-V rules, decided with SoftFloat's predicates.
Each op is covered in both precisions with every pair of 18 special values
(zeros, infinities, quiet and signaling NaNs, subnormals, the smallest and
largest normals, one), then random values, equal pairs, and about one
single-precision operand in twelve left unboxed. Regenerate with
``python3 dv/unit/fpu/gen_fpu_vectors.py`` after a change to ``fp_op_e``.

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
   * - ``unsupported.hex``
     - FADD, FMUL, FMADD, FDIV, FSQRT and conversions, expected illegal
     - 640

Each line of a vector file is one vector of 90 hex digits, most significant
field first:

.. list-table::
   :header-rows: 1

   * - Field
     - Hex digits
     - Meaning
   * - marker
     - 2
     - A5, so the testbench finds the end of the file
   * - op
     - 2
     - ``fp_op_e`` code, read from the shared package
   * - size
     - 2
     - 2 for S, 3 for D
   * - a, b
     - 16 each
     - FP register contents of sources 1 and 2
   * - integer operand
     - 16
     - source of FMV.W.X and FMV.D.X
   * - result
     - 16
     - FP register contents or integer result
   * - fflags
     - 2
     - expected flags
   * - illegal
     - 2
     - 01 when the op must finish as illegal

``tb_fpu`` loads both operands through the LS write ports, in the op's RF
cycle (bypass) or the cycle before, issues one op a cycle and checks every
finish in order: result, destination, fflags and exception. It also checks
FP store data, a chain of 40 dependent ops issued ``LAT_FMISC`` cycles
apart, a killed and a flushed op that must not finish, and a reset with an
op in flight followed by an op in the first cycle after it. It ends with
``TEST PASSED`` or ``TEST FAILED`` under a watchdog, runs under ``make
test``, and builds in Verilator with ``--binary --timing --assert``. It
passed on seeds 1 to 4 in both. Faults planted by hand were all caught:
FLT flagging only signaling NaNs, NaN boxing ignored, min and max swapped
for opposite signs, no RF bypass, and a wrong subnormal class.
