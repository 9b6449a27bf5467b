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

The divider is a radix-4 SRT divider that retires two quotient digits a
cycle, and it takes one division at a time. The ISU holds the next DIV
until the divider's wakeup. The divider works on magnitudes, with the word
forms sign- or zero-extended to 64 bits first. Both magnitudes are shifted
up by their leading-zero counts, so the loop runs only for as many digits
as the quotient can have.

.. list-table::
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - IDLE
     - \-
     - no division. The divide's EX cycle starts the divider and captures
       its operands, with the word forms extended, and whether each operand
       of a signed form is negative.
   * - NORM
     - 1
     - magnitudes, result signs, zero divisor, compare of the magnitudes,
       leading-zero counts, both magnitudes normalized, iteration count,
       first partial remainder
   * - ITER
     - ceil(n/2), 1 to 16
     - two radix-4 digits a cycle on the carry-save partial remainder,
       quotient converted on the fly
   * - SIGN
     - 1
     - carry-propagate add of the remainder, correction of a negative
       remainder, remainder shifted back down, claim of FX0's write slot
       two cycles ahead
   * - WAIT
     - 0 or more
     - claim of the write slot when SIGN could not take it
   * - WRITE
     - 1
     - sign correction, divide-by-zero and word results, result into FX0's
       WB register

A zero divisor and a divisor whose magnitude is above the dividend's go
from NORM straight to SIGN. A zero divisor gives the quotient all ones and
the dividend as the remainder, as the ISA defines. A larger divisor gives
quotient 0 and the dividend as the remainder. In both cases the dividend is
returned as it was given, so it needs no sign correction. The signed
overflow case (the most negative value divided by -1) needs no special
path either. Its magnitudes give quotient 2^63 and remainder 0, which are
the ISA's results once signed, and it runs the full loop.

A flush, or a redirect that names an older branch, returns the divider to
IDLE from any state up to WRITE. The divide then writes nothing, and it
sends no wakeup from the cycle of the flush on, also when that cycle would
have claimed the write slot. In its EX cycle the divide is dropped by the
pipe's own flush check and the divider does not start. A flush in the WB
cycle finds the result in FX0's WB register, which writes as it does for
every op (see the register file). The ISU selects the next divide
``WAKE_AHEAD`` cycles after the wakeup at the earliest (ISU note), and the
divider accepts a start from the wakeup cycle on.

Latency
~~~~~~~

The operands are those that the op divides. The word forms take bits 31:0
of each source, sign-extended for DIVW and REMW and zero-extended for DIVUW
and REMUW. The unsigned forms take the sources as they are. The signed
forms take the magnitude of the two's complement value, so the most
negative value has the magnitude 2^63. With a the magnitude of the dividend
and b that of the divisor, and lzc the number of leading zeros of a 64-bit
value:

* a divide is a shortcut when b = 0 or b > a,
* otherwise d = lzc(b) - lzc(a), the quotient has n = floor(d/2) + 1
  radix-4 digits, and ITER takes c = ceil(n/2) cycles,
* for a shortcut c = 0.

A divide issued in cycle t is in WB, where it writes its destination and
finishes, in cycle t + 6 + c when FX0's write slot is free in its SIGN
cycle. Every cycle in which the slot is taken adds one WAIT cycle. The
states fall on these cycles, with w the number of WAIT cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage or state
   * - t + 2
     - EX, divider start
   * - t + 3
     - NORM
   * - t + 4 to t + 3 + c
     - ITER (none for a shortcut)
   * - t + 4 + c
     - SIGN
   * - t + 5 + c to t + 4 + c + w
     - WAIT
   * - t + 5 + c + w
     - WRITE
   * - t + 6 + c + w
     - WB

The wakeup goes out in the cycle that claims the slot, which is SIGN or
the last WAIT cycle, two cycles before WB. A divide therefore takes 6 to
22 cycles from issue to WB. For the word forms d is at most 31, so they
take 6 to 14 cycles.

.. list-table::
   :header-rows: 1

   * - Op
     - rs1
     - rs2
     - d
     - n
     - Cycles
   * - DIVU
     - 100
     - 7
     - 4
     - 3
     - 8
   * - DIV
     - -100
     - 7
     - 4
     - 3
     - 8
   * - REM
     - 7
     - -100
     - shortcut (divisor larger)
     - 0
     - 6
   * - DIVU
     - 0
     - 5
     - shortcut (divisor larger)
     - 0
     - 6
   * - DIVU
     - 9
     - 12
     - shortcut (divisor larger, same length)
     - 0
     - 6
   * - DIV
     - 5
     - 0
     - shortcut (divide by zero)
     - 0
     - 6
   * - DIVU
     - 1
     - 1
     - 0
     - 1
     - 7
   * - REMU
     - 9
     - 9
     - 0
     - 1
     - 7
   * - DIVU
     - 15
     - 4
     - 1
     - 1
     - 7
   * - DIVU
     - 2^63
     - 2^61
     - 2
     - 2
     - 7
   * - DIVU
     - 1,000
     - 3
     - 8
     - 5
     - 9
   * - DIVU
     - 2^32
     - 1
     - 32
     - 17
     - 15
   * - REMU
     - 2^53 - 1
     - 300
     - 44
     - 23
     - 18
   * - REMU
     - 2^53 - 1
     - 512
     - 43
     - 22
     - 17
   * - DIVU
     - 2^64 - 1
     - 3
     - 62
     - 32
     - 22
   * - DIVU
     - 2^64 - 1
     - 1
     - 63
     - 32
     - 22
   * - DIV
     - -2^63
     - -1
     - 63 (overflow)
     - 32
     - 22
   * - DIVW
     - 0xFFFF_FFFF_8000_0000
     - -1
     - 31 (overflow)
     - 16
     - 14
   * - DIVUW
     - 0xFFFF_FFFF
     - 1
     - 31
     - 16
     - 14
   * - DIVUW
     - 0x1234_5678_0000_0010
     - 3
     - 3
     - 2
     - 7
   * - REMW
     - 0x0000_0000_FFFF_FFFB
     - 2
     - 1
     - 1
     - 7
   * - REMUW
     - 0x55
     - 0x1_0000_0000
     - shortcut (divide by zero)
     - 0
     - 6

The two REMU rows of 2^53 - 1 are the divides of the list kernel's
shuffle, a 53-bit value by a divisor of at most 512.

Implementation
~~~~~~~~~~~~~~

The divisor is normalized to D = b shifted up by lzc(b), read as a
fraction in [1/2, 1). The partial remainder is kept as a sum and a carry
vector of 72 bits, with three integer bits (sign included) and 69 fraction
bits. Each digit q is taken from {-2, -1, 0, 1, 2}, and each step computes
4w - qD with one row of full adders. The multiple -qD is the divisor or
twice the divisor, inverted for a positive digit with the +1 in the free
low bit of the carry vector. The remainder stays within two thirds of D in
magnitude.

The digit is chosen from an estimate of 4w, the sum of the top seven bits
(three integer and four fraction bits) of the two shifted vectors. The
estimate is compared with four thresholds picked by the three bits of D
below its leading one. The estimate selects digit k when it is at least
the threshold of k and below that of k + 1.

.. list-table::
   :header-rows: 1

   * - D (in sixteenths)
     - Digit 2 from
     - Digit 1 from
     - Digit 0 from
     - Digit -1 from
   * - 8
     - 12/16
     - 4/16
     - -4/16
     - -13/16
   * - 9
     - 14/16
     - 4/16
     - -6/16
     - -15/16
   * - 10
     - 15/16
     - 4/16
     - -6/16
     - -16/16
   * - 11
     - 16/16
     - 4/16
     - -6/16
     - -18/16
   * - 12
     - 18/16
     - 6/16
     - -8/16
     - -20/16
   * - 13
     - 20/16
     - 6/16
     - -8/16
     - -20/16
   * - 14
     - 20/16
     - 8/16
     - -8/16
     - -22/16
   * - 15
     - 24/16
     - 8/16
     - -8/16
     - -24/16

Estimates below the digit -1 threshold select -2.

ITER always runs an even number of digits, 2c. The dividend, shifted up by
lzc(a), enters the remainder shifted right by 4 - (d mod 4) bits, which
places the quotient's lowest bit at the last digit. Half of D is
subtracted from the first remainder and added back as 2 in the first
digit. Without that, the first remainder could come close to D when d is
odd, beyond the two thirds the digit set allows, and n would need one more
digit.

The quotient is built on the fly in two registers, Q and Q - 1, which
take each digit by a shift and an append, so no add sits in the loop.
SIGN adds the two vectors, and in parallel adds them with D. When the
remainder is negative it takes the second sum and Q - 1. The remainder
is then shifted down by lzc(b). WRITE negates the quotient or remainder
when its sign is negative, and picks the divide-by-zero, larger-divisor
and word results.

The negations of NORM and WRITE are prefix sums, and each leading-zero
count is a tree over the 64 bits whose depth does not depend on where the
first one is. The compare of the magnitudes in NORM is a prefix subtract
that runs beside the counts and the shifts.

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
and the unit's standard-cell area. ``make pnr UNIT=fxu`` lays the unit out
alone (Layout, Results). On the RTL of each release:

.. list-table::
   :header-rows: 1

   * - Figure
     - Release 1.0
     - Release 1.1
     - Make target
   * - Worst setup slack of an endpoint in the unit
     - +37 ps
     - +65 ps
     - ``synth``
   * - Standard-cell area
     - 14,186 um2
     - 14,137 um2
     - ``synth``
   * - Setup slack at WC / BC after layout, 500 ps port budgets
     - 211.9 / 766.3 ps
     - 420.8 / 845.9 ps
     - ``pnr UNIT=fxu``
   * - Hold slack at WC / BC after layout, 500 ps port budgets
     - 38.8 / 19.7 ps
     - 44.7 / 19.2 ps
     - ``pnr UNIT=fxu``
   * - Standard cells after layout, 500 ps port budgets
     - 119,358 (15,410 um2)
     - 118,655 (15,457 um2)
     - ``pnr UNIT=fxu``
   * - Setup / hold slack at WC and BC after layout, present port budgets
     - not laid out
     - setup 36.1 / 131.0 ps, hold 56.0 / 14.9 ps
     - ``pnr UNIT=fxu``
   * - Standard cells after layout, present port budgets
     - not laid out
     - 114,765 (15,466 um2)
     - ``pnr UNIT=fxu``

In both releases the worst endpoint of the unit in ``make synth`` lies in
the divider's first cycle (NORM). The first ``make synth`` of the
hypervisor RTL failed there by 15 ps, on the path from ``divisor_q``
through the negate, the leading-zero count and the normalizing shift into
``remainder_q``, although the divider had not changed since release 1.0.
The negate selects were formed in NORM from the op held in the divider and
the top bit of each operand. The divider now registers them as
``dividend_negative_q`` and ``divisor_negative_q`` when it starts, from the
op and the operands of the EX cycle, and NORM takes the result signs from
the same two registers. Every divide keeps its cycle count. The release 1.1
figures above include the change.

Synthesis rebuilds some of the written prefix sums as carry chains, and
which ones changes from build to build. The figures of ``make synth`` move
by 100 to 300 ps between builds of nearly the same text, so a path with
less than about 50 ps to spare can fail in the next build.

Timing work before release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from the builds in which the unit's paths were
worked on, before release 1.0. They compare builds, not designs, because
synthesis of the same text in the other units moved their figures by more
than 200 ps between them.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Before the changes below
     - Later build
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
* In the later build the worst path ran from FX1's WB data, which drives
  the register file write of every entry and every bypass mux (108 loads on
  one inverter), through the multiplier's operand mux into a partial
  product.

The area grew by 622 um2 between the two builds. In the cell report the
full adders and the AO21, OR2 and NAND2 cells, which the prefix sums and
carry-save rows are built from, grew by 833 um2, the large AND-OR cells
(OA332, AO221, AO32, AO332) of the register file ports and the operand
muxes shrank by 372 um2, and the registers by 68 um2.

Synthesis merges registers whose inputs are equal, and with them the logic
behind them, so a plain copy of a register does not survive. After the
later build the register file was given its own copy of the WB data,
zeroed when the op does not write, and the multiplier's select is cleared
unless a multiply enters EX. Both copies differ from the originals only
where they are not read. With them, ``make synth-unit UNIT=fxu`` gave the
unit's worst internal path (into the partial products) 62 ps to spare and
an area of 13,753 um2.

With a divider that started at the dividend's highest digit, ``make
synth-unit UNIT=fxu`` gave the unit's worst internal path 63.5 ps to spare,
still from the multiplier's select into a partial product, and an area of
13,839 um2. The timing report without the layout estimate put the
divider's sign correction in SIGN first, with 209.6 ps to spare.

The first builds with the SRT divider gave these figures:

* ``make synth-unit UNIT=fxu``: the unit's worst internal path 85.8 ps to
  spare in the layout estimate (336 ps to the clock, as synthesis aims at
  90% of the period), from the multiplier's select into a partial product,
  and 13,900.7 um2 with 11,929 registers. Without the layout estimate the
  divider's NORM cycle came first, with 175.5 ps to spare, from the
  dividend through its negation, the leading-zero count and the
  normalizing shift into the first partial remainder.
* ``make pnr UNIT=fxu``: 271.6 ps of setup slack at WC and 844.6 ps at BC,
  hold slack of 42.0 and 18.9 ps, and 118,585 standard cells
  (15,361 um2). The worst WC path ended at ``fxu_isu_resolve_o``, and the
  worst path between registers was the divider's SIGN cycle, with
  352.4 ps to spare.
* ``make synth``: no failing endpoint, an FXU area of 14,153.8 um2, and
  65.1 ps to spare at the FXU's worst endpoint, in NORM, from the divisor
  through its negation and leading-zero count into the first remainder.
  Two selects on that path drove 117 and 60 loads without buffers.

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
is flushed, and that it writes within 19 cycles of its start in EX, not
counting the cycles in which its result waits for the write slot (the
divider writes at age 19 at most, 22 cycles from issue to WB), that no
two write ports write one register and register 0 is never written, that
FX1 never gets a multiply, divide or system op, and that redirect targets
are even.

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
       exactly two cycles before the finish, consumers issued at the
       wakeup and one cycle later read the quotient, and the finish must
       come in the cycle that the latency formula and the claim rule of the
       write slot give
   * - divide latency
     - the examples of the latency table, checked against the formula and
       the unit, 43 corner pairs with every divide op, 16 divides without a
       destination, and every pair of operand widths (0 to 64 significant
       bits, 0 to 32 for the word forms, with stale or extended upper
       halves) with all four sign pairs and every op. FX0 is otherwise
       idle, every finish must come in the cycle that the formula gives,
       and each quotient or remainder is read back on the LS base port.
       Every digit count from 0 to 32 must occur
   * - divide flush
     - a shortcut, a zero divisor, a one-digit and a 32-digit divide, each
       also held two cycles in WAIT by ALU ops, flushed and removed by an
       older mispredict in every cycle from issue to WB (196 cases).
       The divide must not finish or wake up after the drop, nor write
       before WB, and the next divide, issued in the first cycle the ISU may
       select it, must finish in time with the right result
   * - back-to-back divides
     - 100 pairs, the second issued from the first's wakeup cycle to four
       cycles after it, each divide checked for its latency and result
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

With the SRT divider, ``tb_fxu`` passed on seeds 1 to 8 in the simulator
and on seed 1 in Verilator.
These faults were planted in a copy of the RTL and caught on seed 1 of the
simulator by the result check: a digit threshold moved out of its range,
the +1 of the half divisor or of a positive digit dropped, the half
divisor subtracted at twice its weight, a wrong first digit, the second
step selecting on the first step's input, the estimate or the divisor
interval taken one bit too low, the -2 multiple taken as -1, no correction
of a negative remainder (in the quotient or in the remainder), the
remainder shifted back one bit short, one ITER cycle too many, the
leading-zero tree taking the wrong half, no shortcut for a larger divisor,
the two result signs swapped and the word result zero-extended. In a copy
with the checker's bound set to age 19 the test passed, and with 18 it
failed on that bound. A latency formula one cycle shorter or longer in the
testbench, with its check against the example table left out, failed the
unchanged divider at its first divide.
