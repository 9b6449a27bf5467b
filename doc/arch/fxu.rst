Fixed-point unit (enc_fxu)
==========================

The FXU holds the integer physical register file and the two fixed-point
pipes. FX0 has an ALU with branch resolution, the multiplier and the
divider, and it runs the system ops. FX1 has an ALU with branch resolution.
Both pipes take store-data ops with integer data. The unit also reads the
integer operands of the two load-store pipes and of the FP pipe, so every
integer register read in the core happens here.

The register file is in ``enc_fxu_rf``, the PC table and the PCs of the ops
in EX in ``enc_fxu_pc``, the EX results, branch resolution and system
requests of both pipes in ``enc_fxu_ex``, and the WB registers with the
finish queue in ``enc_fxu_wb``. ``enc_fxu`` keeps the operand bypass, the
redirect register, the multiplier and the divider, and connects them.

Pipeline
--------

Each FX pipe has three stages after issue. The ISU's issue register is valid
in RF, where the registers are read. EX computes, and WB writes the register
file and reports the finish. An op issued in cycle t is in RF in t+1, in EX
in t+2 and in WB in t+3.

.. list-table::
   :header-rows: 1

   * - Stage
     - FX0
     - FX1
   * - RF
     - register read with bypass, PC table read, kill and flush check
     - same
   * - EX
     - ALU, branch check, STD data, system-op request, multiplier stage 1,
       divider start
     - ALU, branch check, STD data
   * - WB
     - register write and finish, also for the product (three cycles after
       EX) and the quotient or remainder
     - register write and finish

The multiplier takes three stages: thirty-two 16 x 8 partial products, a
carry-save tree over the partial products and the sign corrections, and a
128-bit final add (two 64-bit prefix sums, the upper one taking the carry
of the lower). The partial products are kept short so that they fit
behind the operand bypass in the first stage. Each one is built from eight
rows, a carry-save tree and a prefix add, because synthesis builds a plain
16 x 8 product as a ripple array. Its result is in WB in t+5 for an op
issued in t, which matches ``LAT_MUL``. The ISU reserves FX0's write slot
for it.

Register file and bypass
------------------------

``prf_q`` holds 96 registers of 64 bits in flops. Register 0 is x0, reads
as zero and is never written. There are five write ports and seven read
ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Source or user
     - Cycle
   * - write FX0, FX1
     - WB register of each pipe
     - WB
   * - write LS0, LS1
     - ``lsu_wb`` without ``is_fp``
     - A3
   * - write FP
     - ``fpu_fxu_wb``
     - FP WB
   * - read FX0, FX1 (two each)
     - sources 1 and 2 of the op in RF
     - RF
   * - read LS0, LS1
     - source 1 (base) of the op in RF, out on ``fxu_lsu_base`` in A0
     - RF
   * - read FP
     - source 1 when it is an integer register, out on ``fxu_fpu_operand``
     - RF

At most one port writes a register in a cycle, so the write data of each
register and the write-port bypass of each read are AND-OR selects rather
than priority chains.

A read in RF takes the register file value, or the data of any write port
that writes the same register in that cycle. The value is registered, and in
the next cycle (EX, A0 or the first FP execute cycle) it is replaced by the
FX0 or FX1 WB result if one of them writes the register. The select for that
second level is found in RF, from the destinations that will be in WB next
cycle (the op in EX, a product in stage 2, or a quotient being written), and
registered, so only a two-way mux sits in front of the ALU. The multiplier
has its own select, cleared unless a multiply enters EX, and its own mux
for FX0's two sources, because each of its operand bits drives 64
partial-product gates.
These two levels cover every producer:

* an ALU op issued one cycle before its consumer is in WB during the
  consumer's EX,
* an ALU op two cycles ahead, a load in A3 (consumer issued four cycles
  after the load) and an FP result are written during the consumer's RF,
* a product is in WB during the EX of a consumer issued three cycles after
  the multiply, and a quotient during the EX of a consumer issued in the
  cycle of the divider's wakeup.

A source that is not valid or that is an FP register reads as zero, except
source 2 of an FX op, which reads as the sign-extended immediate when it is
not valid. The ALU then takes source 2 as it is, with no immediate mux
behind the bypass. Store data and the system-op request still see zero for
a source 2 that is not valid, and multiply and divide ops always have one.
Reads of a tag beyond register 95 also return zero, so the netlist stays
defined.

The WB registers write the file even when their op was flushed in that
cycle. The register is free until a later dispatch allocates it, and its new
producer writes later still, so the stale value is never read. Keeping the
flush out of the write enable keeps it off the bypass path. Finishes of
flushed ops are suppressed. Only the valid bits of the WB registers and of
the finish queue are reset.

ALU and branches
----------------

The ALU implements every RV64I operation of ``alu_op_e``, including the word
forms. The second operand is source 2 when it is valid and the immediate
otherwise. The add and the subtract are prefix sums, and SLT and SLTU take
their result from the subtract (the sign of the difference when the operand
signs agree, the sign of one operand otherwise). LUI takes ``imm`` as it
is (the decoder already shifted it), and AUIPC adds it to the op's PC.

The PC of an op is read in RF from a 24-entry table indexed by the GCT
entry, which ``map_rename`` writes with the group's start PC, plus the op's
``pc_offset``. JAL and JALR write their link (PC plus 2 or 4). The op's PC,
its link and its fault PC add less than 32 to the group base, so EX adds
each offset to the low five bits only and takes the upper bits from the
base or from one shared increment of it.

Every branch is checked in EX:

* Conditional branches compare the two sources, and the target is PC plus
  the immediate.
* JALR's target is source 1 plus the immediate with bit 0 cleared.
* A mispredict is a direction different from ``pred_taken``, or a taken
  branch whose target differs from ``pred_target``.
* JAL never mispredicts and has no branch-queue entry, but it reports
  ``taken`` and ``next_pc`` in its finish like every taken branch.

The JALR target check does not wait for the add. Bit i of source 1 plus
the immediate equals bit i of the predicted target exactly when the lower
bits match and the carry into bit i is the one that the match implies.
That carry depends only on bit i-1 of source 1, the immediate and the
target, so EX checks every bit from 1 to 63 with an XOR and a two-way mux
and ANDs the results. Bit 0 of the sum is cleared in the target and only
passes on its true carry, and a predicted target with bit 0 set always
mispredicts. The target itself is still added for the redirect and the
resolve bus.

``fxu_isu_resolve`` carries the outcome of every branch except JAL in EX.
The mispredict is registered, so ``fxu_redirect`` is valid for one cycle,
in the cycle after EX. When both pipes mispredict in one cycle the older
branch (by GCT tag, then slot) wins. The return-stack kind follows the
link-register convention: a link destination makes a call, a JALR from a
link register without a link destination makes a return.

Flushes
-------

An op is dropped in any stage when ``gct_flush`` is high, or when the
current ``fxu_redirect`` names an older branch (a younger group, or a younger
slot of the branch's group). Ops in RF are also checked against the flush
and the redirect of the cycle before, because the ISU may still issue in the
cycle it sees them. ``isu_fx_kill`` drops the op in RF. The multiplier
stages, the divider and the finish queue apply the same rule.

Store data and system ops
-------------------------

An ``FU_STD`` op takes its data from source 2, as the decoder cracks it, and
drives ``fxu_lsu_std`` in EX. It finishes in WB like every other op.

An ``FU_SYS`` op drives ``fxu_gct_sys`` in EX and uses ``gct_fxu_sys`` in the
same cycle. The request carries the CSR address from ``imm[11:0]``, source 1
or the zero-extended ``imm[16:12]`` for the immediate forms, source 2, and
the zero flags (for the immediate forms, ``rs1_zero`` means the immediate is
zero). The op writes the old CSR value to its destination, or finishes with
``EXC_ILLEGAL`` and a tval of zero when the GCT refuses it.

Ops that arrive with ``uop.exc`` set finish with that cause and write
nothing. The tval is the PC (plus 2 for a fault on the second half) for
fetch faults and ``imm`` otherwise.

Divider
-------

The divider is radix 4 and takes one division at a time. The ISU holds the
next DIV until the divider's wakeup. It works on magnitudes, with the word
forms sign- or zero-extended to 64 bits first, and it iterates only over
the significant digits of the dividend's magnitude:

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - ABS
     - 1
     - magnitudes, result signs, divide by zero, leading zero digits of the
       dividend's magnitude
   * - NORM
     - 1
     - dividend shifted up by its leading zero digits, divisor times 2 and
       3, compare of the two magnitudes
   * - ITER
     - n (0 to 32)
     - two quotient bits a cycle from three parallel subtracts
   * - SIGN
     - 1
     - quotient or remainder, sign correction, divide by zero, word result,
       claim of FX0's write slot two cycles ahead
   * - WAIT
     - 0 or more
     - claim of the write slot when SIGN could not take it
   * - WRITE
     - 1
     - result into FX0's WB register

A digit is two bits, and the digits of a magnitude are its significant bits
divided by two and rounded up. NORM shifts the dividend up by its leading
zero digits, so ITER starts at its highest significant digit and takes one
cycle for each of its digits. A zero divisor and a divisor whose magnitude
is above the dividend's skip ITER. The first takes its result from SIGN
alone, and the second leaves quotient 0 and the dividend as the remainder.
The signed overflow case (the most negative value divided by -1) needs no
special path, because its magnitudes give quotient 2^63 and remainder 0,
which are the ISA's results once signed.

Latency
~~~~~~~

A divide issued in cycle t is in WB, where it writes its destination and
finishes, in cycle t + 7 + n when FX0's write slot is free in its SIGN
cycle. Every cycle in which the slot is taken adds one WAIT cycle. The
number of iterations n is:

* 0 when the divisor is zero,
* 0 when the divisor's magnitude is larger than the dividend's,
* otherwise the number of digits of the dividend's magnitude.

The operands are those that the op divides. The word forms take bits 31:0
of each source, sign-extended for DIVW and REMW and zero-extended for DIVUW
and REMUW, so their n is at most 16. The unsigned forms take the sources as
they are. The signed forms take the magnitude of the two's complement
value, so the most negative value has 32 digits. A divide therefore takes 7
to 39 cycles from issue to WB, or 7 to 23 for the word forms.

.. list-table::
   :header-rows: 1

   * - Op
     - rs1
     - rs2
     - n
     - Cycles
   * - DIVU
     - 100
     - 7
     - 4
     - 11
   * - DIV
     - -100
     - 7
     - 4
     - 11
   * - REM
     - 7
     - -100
     - 0 (divisor larger)
     - 7
   * - DIVU
     - 0
     - 5
     - 0 (divisor larger)
     - 7
   * - DIV
     - 5
     - 0
     - 0 (divide by zero)
     - 7
   * - DIVU
     - 1
     - 1
     - 1
     - 8
   * - REMU
     - 9
     - 9
     - 2
     - 9
   * - DIVU
     - 2^64 - 1
     - 3
     - 32
     - 39
   * - DIV
     - -2^63
     - -1
     - 32 (overflow)
     - 39
   * - DIVW
     - 0xFFFF_FFFF_8000_0000
     - -1
     - 16 (overflow)
     - 23
   * - DIVUW
     - 0x1234_5678_0000_0010
     - 3
     - 3
     - 10
   * - REMW
     - 0x0000_0000_FFFF_FFFB
     - 2
     - 2
     - 9
   * - REMUW
     - 0x55
     - 0x1_0000_0000
     - 0 (divide by zero)
     - 7

Implementation
~~~~~~~~~~~~~~

The count of leading zero digits is a tree over the 32 digits of the
magnitude. Each of its five levels merges pairs of halves into a zero flag
and a count, so its depth does not grow with the position of the first
digit. It follows the negation in ABS rather than sitting in EX, because
the operands reach the divider at the end of EX's bypass mux. The compare
of the magnitudes in NORM is a prefix subtract, like the subtracts of ITER.

Each subtract of an iteration is a Sklansky prefix sum, because the signs of
the three subtracts pick the digit and a carry-select split still left a
34-bit ripple in the loop. The remainder is not muxed at the end of ITER.
The four candidates (the shifted remainder and the three differences) are
registered with a one-hot pick and merged at the start of the next cycle,
so the late digit decision drives six flops rather than a 64-bit mux. The
negations of ABS, the divisor times three of NORM and the sign correction
of SIGN are prefix sums as well. Divide by zero returns all ones or the
dividend, as the ISA defines.

In SIGN and WAIT the divider claims the write slot two cycles ahead only
when the op now in RF on FX0 is not a one-cycle op with a destination and
no product is in its second stage, because only those can land in that
slot. An op without a destination that lands there finishes through the
finish queue. With the claim it raises ``fxu_isu_wakeup`` (``WAKE_AHEAD`` =
2 cycles before the write) with the destination. The ISU keeps neighbouring
write slots apart while a divide is in flight, so a free slot comes within
two cycles.

Finish queue
------------

The ISU reserves FX0's write slot only for ops that have a destination. A
store-data op, a branch without a link or a system op without a destination
can therefore reach WB in the cycle a product or quotient does. The product
takes the WB register, and the other op goes to a 4-entry finish queue.
Queued finishes leave on whichever finish port has no WB result that cycle.
Finish order does not matter to the GCT. An entry is added only in a cycle
in which a product or quotient takes WB, and the checker asserts that the
four entries never overflow.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_flush_i``
     - in
     - drop every op in flight
   * - ``map_rename_i``
     - in
     - start PC into the PC table
   * - ``isu_fx_issue_i``, ``isu_fx_kill_i``
     - in
     - FX ops in RF and their cancel
   * - ``isu_ls_issue_i``, ``isu_fp_issue_i``
     - in
     - source registers of the LS and FP ops in RF (their kills are not
       needed here)
   * - ``lsu_wb_i``, ``fpu_fxu_wb_i``
     - in
     - register writes from the LS pipes and the FP pipe
   * - ``fxu_lsu_base_o``, ``fxu_fpu_operand_o``
     - out
     - operands in A0 and in the first FP execute cycle
   * - ``fxu_lsu_std_o``
     - out
     - store data in EX
   * - ``fxu_isu_wakeup_o``
     - out
     - divider result two cycles ahead
   * - ``fxu_isu_resolve_o``
     - out
     - branch outcome in EX
   * - ``fxu_redirect_o``
     - out
     - registered mispredict
   * - ``fxu_gct_finish_o``
     - out
     - one finish per op
   * - ``fxu_gct_sys_o``, ``gct_fxu_sys_i``
     - out, in
     - system-op request and answer within EX

Timing and area
---------------

``make synth`` synthesizes the whole core at the ASAP7 slow corner with the
2.5 ns clock and prints the worst setup slack of the endpoints in each unit
and the unit's standard-cell area. The table gives the unit's figures before
the changes listed below and in the last build that was run. Between the
two, synthesis of the same text in the other units moved their figures by
more than 200 ps, so the table compares builds, not designs.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Before
     - Last build
   * - Worst setup slack of an endpoint in the unit
     - -13.9 ps
     - -14.5 ps
   * - Failing endpoints in the unit
     - 4
     - 2
   * - Registers
     - 11,662
     - 11,606
   * - Standard-cell area
     - 13,492 um2
     - 14,114 um2

The paths that failed or came within 30 ps of the clock in one of these
builds, and what was done about them:

* The JALR compare values (predicted target minus the immediate) were
  computed in RF behind the ISU's payload read. EX now checks the target
  bit by bit without them, which also removed 256 registers and two 64-bit
  prefix sums per pipe.
* The multiplier's partial products behind the bypass mux. Each digit
  product is now rows, a carry-save tree and a prefix add, and the
  multiplier has its own select and mux for its operands.
* The ALU's add, the divider's negations and its divisor times three, and
  the PC sums of EX were carry chains. They are prefix sums now, and the
  PC sums share one increment of the group base.
* The divider's iteration, where the digit decision drove an unbuffered
  64-bit mux. The remainder is now kept as four candidates and a pick.
* The immediate mux of the ALU's second operand, whose select drove over
  300 loads. The immediate now enters through the register read in RF.
* In the last build the worst path ran from FX1's WB data, which drives the
  register file write of every entry and every bypass mux (108 loads on one
  inverter), through the multiplier's operand mux into a partial product.

Synthesis merges registers whose inputs are equal, and with them the logic
behind them, so a plain copy of a register does not survive. After the last
build the register file was given its own copy of the WB data, zeroed when
the op does not write, and the multiplier's select is cleared unless a
multiply enters EX. Both copies differ from the originals only where they
are not read. With them, ``make synth-unit UNIT=fxu`` gives the unit's
worst internal path (into the partial products) 62 ps to spare and an area
of 13,753 um2. The whole core has not been synthesized with them.

With the divider that starts at the dividend's highest digit, ``make
synth-unit UNIT=fxu`` gives the unit's worst internal path 63.5 ps to spare,
still from the multiplier's select into a partial product, and an area of
13,839 um2. The timing report without the layout estimate puts the
divider's sign correction in SIGN first, with 209.6 ps to spare. Synthesis
built its 64-bit negation as a chain of OR gates, which fits because only
the merge of the remainder candidates comes ahead of it. No path of the
leading-zero count in ABS or of the compare in NORM is among the reported
paths. The whole core has not been synthesized with this divider.

Synthesis rebuilds some of the written prefix sums as carry chains, and
which ones changes from build to build. The figures of ``make synth`` move
by 100 to 300 ps between builds of nearly the same text, so a path with
less than about 50 ps to spare can fail in the next build.

The area grew by 622 um2. In the cell report the full adders and the AO21,
OR2 and NAND2 cells, which the prefix sums and carry-save rows are built
from, grew by 833 um2, the large AND-OR cells (OA332, AO221, AO32, AO332)
of the register file ports and the operand muxes shrank by 372 um2, and
the registers by 68 um2.

The register file holds 6,080 of the unit's registers and has five write
ports and seven read ports that read in the cycle the tag arrives. It does
not fit the register-file macros of the library, which have one write port
and a registered read. Building seven read and five write ports from them
would take 35 macros of 128 x 64 bits, 9,631 um2 by the library's macro
area (two thirds of the unit's area above), and the ISU would have to send
the tags a cycle earlier.

Assertions
----------

The bound checker ``enc_fxu_chk`` asserts that a product and a quotient
never meet in WB, that only ops without a destination are queued and the
finish queue never overflows, that the divider never starts while busy and
writes right after its wakeup, that a divide writes exactly once unless it
is flushed, and that it writes within 36 cycles of its start in EX, not
counting the cycles in which its result waits for the write slot (39
cycles from issue to WB, the largest latency above), that no two write ports write one register
and register 0 is never written, that FX1 never gets a multiply, divide or
system op, and that redirect targets are even.

Tests
-----

``tb_fxu`` drives the issue ports directly and keeps a reference model of
the ISA in the testbench: a register array updated in program order, the
ALU and branch rules, multiply with 128-bit arithmetic, divide with the
ISA's special cases, and a small GCT responder with 16 CSRs that refuses
addresses with bit 11 set. Every finish is checked once against the
scoreboard (exception, taken, next PC), and the destination register is
compared with the model in the cycle after.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - random ALU
     - 400 cycles of two random ALU ops a cycle, register and immediate
       forms, corner operands
   * - dependent chain
     - 300 ops, each reading the op issued in the cycle before, on either
       pipe, with the second source one, two or three ops back
   * - late bypass
     - a load result and an FP result written in the consumer's RF cycle
   * - operand ports
     - LS base and FP operand read an ALU result issued one cycle earlier
   * - store data
     - ``fxu_lsu_std`` data and SQ entry on both pipes
   * - branches
     - every branch op, mispredicted and not, in each slot and on each pipe,
       with the redirect fields checked and a younger op on the other pipe
       dropped
   * - JALR targets
     - 200 JALR ops with any 12-bit immediate and any source, predicted
       right or with a target that differs in one bit
   * - double mispredict
     - both pipes mispredict in one cycle, the older wins
   * - multiply
     - 400 multiplies back to back with random and corner operands,
       consumers at the multiply latency, sources from ALU ops of the cycle
       before on both pipes, and ops without a destination landing in the
       product's WB cycle
   * - divide
     - 300 divisions with random, zero, overflow and small divisors while
       FX0 keeps issuing ALU and store-data ops. The wakeup must come
       exactly two cycles before the finish, and consumers issued at the
       wakeup and one cycle later read the quotient
   * - divide latency
     - the examples of the latency table, 18 corner pairs with every divide
       op (zero divisor, overflow, zero dividend, equal and neighbouring
       magnitudes, word operands with upper halves set), and 1,500 divisions
       of random ops and operand widths (0 to 64 significant bits, either
       sign, word operands with random upper halves). FX0 is otherwise
       idle, and every finish must come in the cycle that the latency
       formula gives
   * - system
     - 60 CSR accesses of every form against the responder
   * - carried faults
     - decode and fetch faults finish with their cause and tval
   * - flush and kill
     - a killed op and a flushed multiply never finish
   * - reset in traffic
     - reset with a divide, a multiply and a mispredicting branch in flight.
       None of them finishes or redirects, and an op issued in the first
       cycle after reset completes

The test ends with ``TEST PASSED`` or ``TEST FAILED`` and has a watchdog.
``make test`` runs it with the project's simulator, and it also builds in
Verilator with ``--binary --timing --assert`` for coverage. With the
current divider it passed on seeds 1 to 4 in the simulator and on seed 1
in Verilator. Faults planted by hand in a copy of the RTL were all
caught: no EX bypass, no RF bypass, the younger of two mispredicts chosen,
a wrong quotient sign, a missing signed correction in the multiplier, an
unsigned BGE, a WB op not dropped by a redirect, a kill ignored, the
divider writing without a free slot, a wrong fetch-fault tval, a lost
queued finish, a product or quotient left out of the bypass select, a wrong
carry or borrow in the divider's split subtracts and sign correction, wrong
partial-product alignment or carries in the multiplier's tree, and either
half of the JALR target compare dropped. After the timing changes these
were planted in a copy and caught on seed 1 or 2 of the simulator: bit 0's
carry or the source-bit dependence dropped from the JALR check, two
candidates of the divider's pick swapped, a wrong carry-in of the
divider's negation or of its divisor times three, the last carry row of a
digit product dropped, the middle carry of the final product add dropped,
the wrong sign taken for SLT or SLTU, a wrong carry-in of the ALU subtract,
one write port left out of the file's write or bypass AND-OR, the link
taken without the base increment, and the multiplier's bypass select
cleared or taken from the wrong source. Without the JALR targets test the
dropped bit 0 carry survived, and without the multiplies fed through the
WB bypass the cleared select did.

After the divider was changed to start at the dividend's highest digit,
these faults were planted in a copy and caught on seed 1 of the simulator,
by the latency check, the result check or the checker's bounds: one
iteration too many, no skip for a larger divisor, no skip for a zero
divisor, the leading-zero tree taking the wrong half, the dividend left out
of the remainder when ITER is skipped, a second write of one divide and a
divide that never writes. A bound one cycle tighter in the checker and a
formula one cycle longer in the testbench both failed the unchanged
divider.
