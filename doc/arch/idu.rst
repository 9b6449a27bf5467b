Instruction decode unit
=======================

The IDU turns fetch packets into dispatch groups. It takes one packet of up
to 16 bytes a cycle from the IFU, extracts and decodes up to three
instructions a cycle, cracks stores and atomics into two micro-ops, checks
the front end's predictions against what it decoded, and hands one group of
up to three micro-ops a cycle to the mapper, GCT, ISU and LSU.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - State at the end of the stage
   * - D1
     - Extract three instructions from the head of the instruction buffer or
       from the arriving packet, expand RVC
     - D2 register (three instruction slots)
   * - D2
     - Decode, crack, check predictions, raise a decode redirect
     - overflow queue, redirect register
   * - G1
     - Form a group from the head of the overflow queue, or from D2's
       instructions while the queue is empty, choose issue sides, count the
       resources it needs
     - G2 register
   * - G2
     - Resource check and dispatch
     - (the G2 register is ``idu_dispatch``)

Two bypasses shorten the path when the unit runs dry. D1 extracts from the
packet that arrives while the buffer holds fewer than two packets, and G1
groups D2's instructions in D2's cycle while the overflow queue is empty. A
packet accepted in cycle 3 into an empty unit is then extracted in cycle 3,
decoded and grouped in 4 and dispatched in 5; with neither bypass it would be
extracted in 4, decoded in 5, grouped in 6 and dispatched in 7. A branch
that resolves in EX in cycle 0 is seen as a mispredict in cycle 1, when the
IFU reads its arrays in F0. F2 loads the packet register in cycle 3, so the
packet arrives in cycle 4 and the first correct-path group leaves in cycle
6 when resources allow. ``branch_restart`` measures exactly this
(``make dv-measure``). Every stage from cycle 1 to cycle 6 does work, so
a shorter restart needs a stage fewer in fetch or decode.

.. list-table:: Branch resolve to first dispatch
   :header-rows: 1

   * - Cycle
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - Work
     - branch in EX
     - mispredict seen, IFU F0
     - IFU F1
     - IFU F2
     - packet arrives, D1
     - D2 and G1
     - G2, dispatch

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``gct_csr_i``
     - in
     - privilege, V, FS and vsstatus.FS, TVM, TW, TSR, hstatus HU, VTVM, VTW
       and VTSR for the decode traps, frm, and ``scalar_mode``
   * - ``gct_flush_i``, ``fxu_redirect_i``
     - in
     - either one clears the whole unit in the cycle it is seen. Only
       ``valid`` and ``gct_flush_i.scalar`` are read
   * - ``ifu_idu_fetch_i``, ``_valid_i``, ``idu_ifu_fetch_ready_o``
     - in, in, out
     - fetch packet handshake. Ready is a flop, low in reset, high while the
       buffer has a free entry
   * - ``idu_redirect_o``
     - out
     - decode redirect, registered, valid for one cycle. Its ``valid`` is
       gated off in a cycle that carries a GCT flush or mispredict
   * - ``gct_idu_free_i`` to ``lsu_idu_sq_free_i``
     - in
     - registered resource counts used by the G2 check
   * - ``gct_idu_empty_i``
     - in
     - ends the wait behind a serializer
   * - ``idu_dispatch_o``
     - out
     - the G2 register, with ``valid`` high only in the cycle the group is
       dispatched

Instruction buffer and extraction
---------------------------------

The buffer holds four packets. Each entry records whether it continues the
previous packet (next chunk address, first byte 0, previous packet full and
without a fault). Extraction looks at a 32-byte window made of the head
packet and, when it continues the head, the next packet. It walks three
instructions from the current halfword offset, so an instruction may straddle
the two packets and a group may start in either. Consumed packets are popped,
up to two a cycle.

While the buffer is empty the arriving packet takes the place of the head,
and while it holds one packet the arriving packet takes the place of the
next, so extraction sees in the arrival cycle what it would see a cycle
later from the buffer. The packet is written all the same and popped in the
same cycle when it is consumed. Bypassing only the head would leave the tail
of each packet to be extracted alone while the next one arrives, and the
groups behind it would be smaller. To keep the continuation check off the
path from the port, the buffer keeps the chunk that follows the last packet
rather than the last chunk. ``offset_q`` is zero while the buffer is empty,
so the start of the walk in the arriving packet is its first halfword.

The fields that steer the walk (first and last halfword, fault, prediction,
continuation, and a bit per halfword that opens a 32-bit instruction) are
written into a narrow copy beside each entry. The walk reads them through a
one-hot copy of the head pointer, while the binary pointer selects only the
packet data. This keeps the fan-out of the data select off the path from the
head through the three extraction steps into the pointers and the count.
The packet count is held one-hot, so the empty and single selects come
straight from flops and the pops shift the count rather than pass an adder.
A bound checker asserts that the two head pointers agree and that the count
stays one-hot.

Extraction stops after an instruction that

* matches the packet's prediction. An instruction matches when
  ``pred_offset`` names its first or second halfword, or when it straddles
  and the following packet's prediction sits on halfword 0. The rest of the
  packet is dropped, because fetch went on at the predicted target.
* carries a fetch fault. The whole faulting packet becomes one exception
  carrier. An instruction whose second half lies in a faulting packet
  carries that fault with ``exc_tval_hi`` set.
* runs past the end of a packet that a prediction cut short (``last`` below
  16, or a next packet that does not continue it). It is sent on as a
  refetch marker, and D2 redirects fetch to its own address.

An instruction that runs past the end of a full packet waits for the next
packet. So does one that runs past the end of a packet with ``pmp_cut``
set, whose next packet starts at a granule that PMP refuses. When that
packet arrives, the instruction becomes an exception carrier with its fault
and ``exc_tval_hi`` set, so the trap value is the address of the refused
granule. The faulting packet stays in the buffer, and the carrier it makes
in turn is younger than the trap and is flushed with it.

Decode and micro-ops
--------------------

Each slot has its own decoder. Every RV64GC encoding is decoded, and
everything else is an illegal instruction. The decoder follows the micro-op
format of the shared package. The choices that the package leaves open are
these.

.. list-table::
   :header-rows: 1

   * - Field or case
     - Value
   * - sources
     - valid whenever the format names the register, x0 included
   * - destination
     - never valid for x0
   * - shift immediates
     - the shift amount, zero-extended
   * - ``rm``
     - bits 14:12 for every OP-FP and fused multiply-add instruction,
       including those where the field selects the operation
   * - ``size`` of FP ops
     - the format (2 single, 3 double), or the destination format for
       FCVT.S.D and FCVT.D.S
   * - ``sign``
     - set for LB, LH, LW, LD and LR
   * - CSR ops
     - ``imm[11:0]`` the CSR address and ``imm[16:12]`` the rs1 field, for
       register and immediate forms alike
   * - FENCE
     - ``imm`` the sign-extended I immediate (fm, pred, succ)
   * - stores
     - STA (``FU_STA``, ``MEM_STORE``, src1 base, S immediate) and STD
       (``FU_STD``, ``MEM_STORE``, src2 data, integer or FP)
   * - SC and AMOs
     - STA with the memory op and rd, then STD with rs2. Both are
       ``at_head``
   * - LR
     - one ``FU_LD`` micro-op with ``MEM_LR``, ``at_head``
   * - HLV, HLVX
     - a load (``FU_LD``, ``MEM_LOAD``, size from funct7 bits 2:1, ``sign``
       unless rs2 bit 0 is set, immediate zero) with ``rm[RM_HYP]``, and
       ``rm[RM_HLVX]`` for HLVX
   * - HSV
     - STA with ``rm[RM_HYP]`` and immediate zero, then STD with rs2, as a
       store
   * - HFENCE.VVMA, HFENCE.GVMA
     - ``FU_SYS`` serializers ``SYS_HFENCE_VVMA`` and ``SYS_HFENCE_GVMA``,
       src1 the address and src2 the ASID or VMID register, like SFENCE.VMA
   * - exception carrier
     - ``FU_NONE``, no sources or destination, ``exc`` set. ``imm`` holds
       the instruction bits for an illegal instruction or a
       virtual-instruction exception (the 16-bit parcel for RVC) and zero
       for a fetch fault

The hypervisor instructions use opcode SYSTEM. HLV, HLVX and HSV have
funct3 100, funct7 0110 followed by the size and a store bit, and rs2
00000 (signed), 00001 (unsigned) or 00011 (HLVX) for the loads. HLV.D has
no unsigned form, and only the halfword and word loads have an HLVX form.
HSV needs rd zero. HFENCE.VVMA (funct7 0010001) and HFENCE.GVMA (0110001)
have funct3 000 and rd zero. Every other encoding in this space is
reserved.

These conditions make an instruction illegal beside reserved encodings:

* any F or D instruction, FP load or store, or access to fflags, frm or
  fcsr while ``fs`` is 0, or with V=1 while ``vs_fs`` is 0
* rounding mode 5 or 6 in an instruction that rounds, and mode 7 (dynamic)
  while frm holds 5, 6 or 7

The privileged instructions trap by mode as below, from ``gct_csr``'s
``priv`` and ``virt``. An empty cell means the instruction goes on. A
reserved encoding is an illegal instruction in every mode, and it wins over
a virtual-instruction exception.

.. list-table::
   :header-rows: 1

   * - Instruction
     - M
     - HS
     - U
     - VS
     - VU
   * - MRET
     -
     - illegal
     - illegal
     - illegal
     - illegal
   * - SRET
     -
     - illegal with TSR
     - illegal
     - virtual with VTSR
     - virtual
   * - SFENCE.VMA
     -
     - illegal with TVM
     - illegal
     - virtual with VTVM
     - virtual
   * - WFI
     -
     - illegal with TW
     - illegal
     - illegal with TW, else virtual with VTW
     - illegal with TW, else virtual
   * - HLV, HLVX, HSV
     -
     -
     - illegal unless HU
     - virtual
     - virtual
   * - HFENCE.VVMA
     -
     -
     - illegal
     - virtual
     - virtual
   * - HFENCE.GVMA
     -
     - illegal with TVM
     - illegal
     - virtual
     - virtual

Illegal means cause 2 and virtual means cause 22 (virtual instruction),
both with the instruction bits as ``tval``. TSR and TVM have no effect in
VS or VU, which the hstatus bits VTSR and VTVM replace there.

The frm compared here is ``gct_csr.frm`` at decode. Every write of frm or
fcsr is a serializer that ends with a refetch, so each instruction younger
than the write is decoded again with the new value, and an op that rounds
never reaches the FPU with a reserved mode. The exception carrier takes the
instruction bits as for any illegal instruction.

Other CSR permission checks are answered by the GCT at execution.

Prediction checks and decode redirects
--------------------------------------

D2 checks every instruction against the prediction it carries. The oldest
instruction that needs a redirect wins, younger slots are dropped, and the
buffer and D2 register are cleared. The redirect is registered and leaves
the next cycle. Packets that arrive in the redirect cycle and the cycle after
are dropped.

.. list-table::
   :header-rows: 1

   * - Case
     - Redirect to
     - ``stop``
     - The instruction goes on as
   * - JAL not predicted, or predicted to another target
     - the JAL target
     - 0
     - predicted taken to its target
   * - conditional branch not predicted, with ``meta.sdt_taken`` set
     - the branch target
     - 0
     - predicted taken to its target
   * - return not predicted
     - ``meta.ras_top``, the return-stack top before the block
     - 0
     - predicted taken to that address
   * - other JALR not predicted
     - next address
     - 1
     - not predicted, target the next address, so it resolves as a
       mispredict
   * - non-branch predicted taken
     - next address
     - 0
     - not predicted
   * - instruction cut short by a prediction
     - its own address
     - 0
     - dropped and fetched again
   * - conditional branch not predicted, ``meta.sdt_taken`` clear
     - no redirect
     -
     - predicted not taken

For the last two rows of redirects ``br_kind`` is ``BRK_NONE`` and ``br_pc``
is the address of the prediction, so the BPU can drop that entry. Every
other redirect names the instruction itself in ``br_pc``, ``br_kind`` and
``rvc``, so the BPU can repair its history and return stack and install a
JAL or call. ``meta.sdt_taken`` is the surprise-table bit of the
instruction's first halfword, taken from the packet's ``sdt_taken`` at
extraction.

Overflow queue and grouping
---------------------------

The overflow queue holds eight decoded instructions. D2 writes up to three
when at least three entries are free. G1 reads the three oldest and forms a
group from a prefix of them. While the queue is empty, G1 reads the
instructions that D2 writes in the same cycle instead. D2 still writes all of
them and G1's pop retires those it grouped, so the rest wait at the head.
Every rule below applies to both sources:

* at most three micro-ops, and the micro-ops of one instruction stay together
* the group ends after an instruction predicted taken
* at most one conditional branch or JALR (the branch that owns a
  branch-queue entry, described in ``br``)
* a serializer (CSR access, FENCE, FENCE.I, SFENCE.VMA, HFENCE.VVMA,
  HFENCE.GVMA, ECALL, EBREAK, MRET, SRET, WFI), LR, SC, an AMO or an
  exception carrier is alone
* one instruction per group while ``scalar_mode`` is set or the scalar count
  is not zero

``serial`` is set for the ``FU_SYS`` serializers and for LR, SC and AMOs,
which the LSU performs at the head of the GCT. Nothing younger is
dispatched behind them, so aq and rl need no further handling.

The scalar count is loaded with three by a GCT flush with ``scalar`` set,
cleared by any other GCT flush and by a mispredict, and counts down for each
group formed. Decode redirects leave it alone, so a faulting load grouped
with a JAL the BTB missed is replayed on its own.

Issue sides are chosen at G1. Multiply, divide and ``FU_SYS`` go to side 0,
the branch goes to the side with more free branch-queue entries, and the
rest go to the side with more free issue-queue entries after the group's
earlier micro-ops.

Dispatch
--------

G2 holds its group until it dispatches. A group dispatches when no flush or
mispredict is seen in the cycle, no serializer is waiting, and the counts
cover it: one GCT entry, its integer and FP destinations, its micro-ops per
side, a branch-queue entry on the branch's side, and its loads and STAs.
Every micro-op counts against its side of the issue queue, exception
carriers included. After a group with ``serial`` is dispatched, nothing more
is dispatched until ``gct_idu_empty`` is seen high or a flush arrives.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``enc_idu.sv``
     - top, D2 prediction checks and the redirect register
   * - ``enc_idu_fetch_buffer.sv``
     - instruction buffer, extraction, D2 register
   * - ``enc_idu_expand.sv``
     - RVC expansion
   * - ``enc_idu_decode.sv``
     - decode and cracking of one instruction
   * - ``enc_idu_decode_fp.sv``
     - decode of the F and D arithmetic, conversion and move instructions
   * - ``enc_idu_overflow_queue.sv``
     - overflow queue
   * - ``enc_idu_group.sv``
     - grouping, steering, G2 register, scalar count and serializer wait
   * - ``enc_idu_chk.sv``
     - bound assertions
   * - ``enc_idu_fetch_buffer_chk.sv``
     - bound assertion on the two head pointers

All storage is in flops. Packet, instruction and group payloads are not
reset, but their valid bits and the pointers are.

Synthesis of the unit alone (effort low, ASAP7 RVT SS, the core's
constraints with inputs at 40% of the period) gave about 30,600 cells, 6,000
of them flops, and met the 2.5 ns clock by an estimate of 83 ps (64 ps
without the bypasses, 30,100 cells). With the OpenROAD wire figures at the
default effort it met by 50 ps (36 ps without). The longest paths run from
the D2 register through decode, the JAL target check and group formation
into the G2 register, from the CSR inputs through decode into the redirect
register, and from the fetch port through extraction into the buffer
pointers. In the core the fetch port comes straight from the IFU's output
register, so the last of these has more room than the unit's constraints
give it. The period synthesis reaches with a fast build grew from 2,228 ps to
2,580 ps: the clock is met by sizing, with less to spare than before.

The hypervisor decode and its mode checks added about 400 cells and no
flop. In ``make synth-unit UNIT=idu`` the unit went from 33,866 to 34,273
cells and met the clock with 327 ps to spare, against 341 ps before. The
longest path moved from the CSR inputs through decode into the G2 register
to the fetch port through extraction into the buffer.

In the synthesis of the whole core (``make synth``) the unit missed the
clock by 372 ps on the path from the head pointer through the three
extraction steps into the buffer count. In the first build with the
steering copy and the one-hot head that path had -20 ps. With the one-hot
count as well, one build met the clock on the buffer pointers, the count
and the ready flop with 64 ps or more to spare, and the next build, with
no change to this unit, missed it there by up to 105 ps. The last build of
that work, before release 1.0, puts the unit at -126 ps, from the D2
register through decode into the G2 register. The figures of ``make
synth`` move by up to 300 ps between builds of nearly the same text, so a
single build does not rank two versions of a path. Since synthesis aims at
90% of the period in its layout estimate, no endpoint of the unit fails,
and that build gives it +289 ps.

Verification
------------

The testbench (``dv/unit/idu/tb_idu.sv``) drives the unit alone. It models
fetch with a memory image, a branch target table and fetch faults, and the
back end with random resource counts, a completion-table occupancy and the
flushes and mispredicts it raises. A scoreboard follows the path the front
end must take and checks every dispatched micro-op against a case file.

The case file ``dv/tests/cases/idu/idu_decode_cases.txt`` is written by
``dv/unit/idu/gen_idu_cases.py``. The generator assembles every RV64GC,
RV64C and hypervisor mnemonic form with random operands using the RISC-V
cross assembler (``-march=rv64gc_h``) and writes the expected micro-ops
from the mnemonic and its operands. Reserved encodings are written as words
from the encoding tables. The generator works out the trap that each
machine state gives a privileged instruction from the rules above, apart
from the RTL. Regenerate the file with
``python3 dv/unit/idu/gen_idu_cases.py``.

.. list-table::
   :header-rows: 1

   * - Part
     - What it checks
   * - decode runs
     - 1,786 cases in thirteen machine states, each image run twice so JALs
       are seen both missed and predicted. Every case must be dispatched and
       match. The states are M with FP on and off, HS with and without TVM,
       TW and TSR, U with and without HU, VS plain, VS with TVM and TSR set
       (which do not apply), VS with VTVM, VTW and VTSR, VS with TW and VTW,
       VS with one of the two FS fields off, VU, and VU with TW
   * - random programs
     - 40 programs of 160 instructions drawn from the cases, with correct,
       wrong and stale predictions (also on the second halfword of an
       instruction), fetch bubbles, fetch faults, 4-byte granules that PMP
       refuses (packets cut before them), resource stalls, random
       scalar flushes, ``scalar_mode`` and one reset in mid-traffic. Every
       group is checked against the grouping rules above
   * - bypasses
     - the random programs run both bypasses often: with seed 1, D1 takes
       the arriving packet as the head in about 1,400 cycles and as the next
       packet in about 1,300, and about 930 of 6,400 groups are formed from
       D2's instructions
   * - redirect latency
     - cycles from a mispredict to the first dispatch, which must be at most
       4 (dispatch in cycle 5)
   * - design review finding 3
     - a faulting load grouped with a JAL the BTB does not hold. The GCT
       model raises a scalar flush while the load shares its group and a
       trap once it is alone. More than two scalar flushes fail the test

The bound checker asserts the group shape, the resource check, the wait
behind a serializer, the scalar window and that G1 takes every instruction
the rules allow. It also asserts that a virtual-instruction carrier is
dispatched only with V=1, and that the ``RM_HYP`` and ``RM_HLVX`` marks sit
only on plain loads and STAs, HLVX only on loads and always with
``RM_HYP``. Its failures are counted into the testbench's verdict.

``make test-units`` runs it with the other unit tests (result in
``build/results/tb_idu.res``). The testbench also builds in Verilator with
``--binary --timing --assert`` for coverage.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - decode cases dispatched and matched
     - 1,786 of 1,786
   * - instructions checked, seed 1
     - about 12,500
   * - seeds 1 to 200
     - all pass
   * - line coverage of the unit's RTL, seeds 1 to 4
     - every line except the redirect of a conditional branch on
       ``meta.sdt_taken``, which the testbench never sets, and the default
       of the CSR funct3 case, which funct3 100 no longer reaches (the
       checker misses only its failure branches)
   * - redirect to first dispatch
     - 4 cycles (cycle 5), 5 cycles from branch resolution against the
       specification's limit of 10
   * - finding 3
     - one scalar flush, then the trap

Not yet covered
---------------

* The greedy-grouping and scalar-window assertions restate the rules in the
  checker, written by the same hand as the RTL.
* The choice of the branch's issue side is not checked beyond the resource
  check.
* Refetch markers are not counted, so an extraction that refetches where it
  could wait for the next packet costs time but fails no check.
