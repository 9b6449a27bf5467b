Global completion table (enc_gct)
=================================

The GCT tracks every dispatched group from G2 until it completes or is
flushed. It is a circular queue of 24 entries, one per group, with a head
and a tail tag that carry a wrap bit above the index. The head group
completes when every live slot has finished, one group a cycle and always
whole. The GCT also keeps the oldest exception in flight, decides every
flush that is not a branch mispredict, runs serializers at the head and
holds the CSR file. The table and the head control are in ``enc_gct``, the
exception record in ``enc_gct_exc`` and the CSR file in ``enc_gct_csr``.

Entry
-----

An entry is written in two steps: the G2 group on ``idu_dispatch`` fills it
at the tail, and ``map_rename`` adds the physical destinations and the
branch-queue entry in D3. Only the live, done and renamed bits and the
accrued flags are reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Written
   * - start PC
     - 64
     - G2
   * - group length in bytes, serializer
     - 4 + 1
     - G2
   * - has a branch-queue entry, ``bq_id``
     - 1 + 4
     - G2, D3
   * - renamed
     - 1
     - D3
   * - accrued FP flags
     - 5
     - each finish
   * - per slot: live, done
     - 2
     - G2, finish, mispredict
   * - per slot: first micro-op, PC offset, RVC
     - 1 + 4 + 1
     - G2
   * - per slot: destination valid, logical and physical destination
     - 1 + 6 + 7
     - G2, D3
   * - per slot: load, store (STA of a store, SC or AMO)
     - 1 + 1
     - G2

A slot is done at dispatch when it is empty or an ``FU_NONE`` op without an
exception, because the ISU never issues those. Every other slot is done by
a finish without an exception on any of the five finish buses, or by the
system-op request of a CSR access, fence, xRET or WFI. A finish is taken
only for a tag between head and tail. Units must drop their flushed ops,
because a tag is reused once the tail has been moved back.

A mispredict on ``fxu_redirect`` clears the live bits of the slots after the
branch, so the group still completes whole, and moves the tail to the group
after the branch's.

Completion
----------

The head group completes when it is renamed, all its live slots are done,
no exception is recorded for it, and any serializer in it has finished its
work at the head. ``gct_complete`` is registered and carries the group's
start PC, ``n_loads`` and ``n_stores`` of its live slots, the branch-queue
entry, and per slot the fields the mapper and the commit monitor use. The
accrued flags go into fflags at completion, and mstatus.FS becomes dirty
when a live slot wrote an FP register or a flag was raised. minstret adds
the live first micro-ops one cycle later, which keeps the completion
decision off the counter's add. No CSR read can tell, because a system op
reaches EX at least three cycles after the group before it completed.

A group that receives a mispredict on its own branch in the same cycle
waits one cycle before it can complete, so that its trimmed live bits are in
place.

``gct_idu_free`` and ``gct_idu_empty`` are registered and already include
the dispatch, completion and flush of the cycle before. Empty stays low in
the cycle between a serializer's completion and its refetch flush, so the
IDU cannot dispatch into that gap.

Oldest exception
----------------

One record holds the oldest exception in flight: group, slot, cause, 64-bit
tval, whether tval is the PC (fetch faults and EBREAK), whether the fault
was on the second half of a straddling instruction, and the scalar flag of
an ordering violation. Reports come from the finish buses, from the
system-op request (illegal, ECALL, EBREAK), from ``lsu_gct_order`` (cause
``EXC_FLUSH_ORDER`` on slot 0 of the load's group) and from fetch or decode
exceptions carried by the dispatched group. Reports are registered for one
cycle and then compared with the record in a tree, oldest by tag and then by
slot, the record keeping a tie. Because a reporting slot is never marked
done, its group cannot complete while the report is in that register. A
mispredict removes a record or report younger than the branch's slot, and
every GCT flush removes all of them.

Flushes
-------

When the record names the head group, the GCT acts without waiting for the
group's other slots:

.. list-table::
   :header-rows: 1

   * - Case at the head
     - ``gct_flush.kind``
     - ``pc``
     - ``scalar``
   * - ordering violation
     - ``FLUSH_ORDER``
     - group start
     - record's scalar flag
   * - exception, more than one live instruction in the group
     - ``FLUSH_SCALAR``
     - group start
     - 1
   * - exception, one instruction
     - ``FLUSH_TRAP``
     - trap vector
     - 0
   * - interrupt
     - ``FLUSH_TRAP``
     - trap vector
     - 0
   * - CSR write, FENCE.I or SFENCE.VMA completed
     - ``FLUSH_REFETCH``
     - group start plus length
     - 0
   * - MRET or SRET completed
     - ``FLUSH_XRET``
     - mepc or sepc
     - 0

``gct_flush`` is registered and removes every group in flight. The
refetch and return flushes come one cycle after the serializer's
``gct_complete``, never in the same cycle, so no unit has to handle both at
once.

A trap writes mepc with the faulting instruction's PC (group start plus the
slot's offset), mcause with the cause and mtval with the recorded tval.
When the hart is below M and the cause is delegated in medeleg (or mideleg
for an interrupt), sepc, scause, stval and the S fields of mstatus are
written instead and the target is stvec. The target is the vector base, plus
four times the cause for an interrupt in vectored mode.

Serializers
-----------

Serializers are alone in their groups, and the IDU dispatches nothing after
one until a flush or until ``gct_idu_empty``. The FXU sends each ``FU_SYS``
op on ``fxu_gct_sys`` in its EX, and the GCT answers in the same cycle with
the old CSR value or an illegal verdict. The CSR address is kept from the
op's dispatch, which is possible because only one serializer can be in
flight, so the read starts from a register and not from the request. The
checker asserts that the request names the same address.

The write is held in a register and applied at the end of the next cycle,
and a PMP write goes to the MMU on ``gct_mmu_csr`` in that cycle. This keeps
the CSR read and the operand off the paths into the registers. Software
cannot see the delay, because nothing younger is in flight and the op
completes no earlier than that cycle. The GCT keeps the op, whether a CSR
was written and the SFENCE.VMA operands for the head group, and finishes the
work when that group is otherwise done:

.. list-table::
   :header-rows: 1

   * - Op
     - Work at the head
     - Ends with
   * - CSR read only
     - none
     - completion
   * - CSR write
     - none
     - completion, refetch
   * - FENCE
     - waits for ``lsu_gct_sq_empty``
     - completion
   * - FENCE.I
     - waits for ``lsu_gct_sq_empty``, then holds ``gct_ifu_fence_i`` until
       ``ifu_gct_fence_i_done``
     - completion, refetch
   * - SFENCE.VMA
     - waits for ``lsu_gct_sq_empty``, sends ``gct_mmu_sfence`` for one
       cycle, waits for ``mmu_gct_sfence_done``
     - completion, refetch
   * - MRET, SRET
     - privilege and mstatus update at completion
     - completion, return flush
   * - ECALL, EBREAK
     - trap through the exception record
     - trap
   * - WFI
     - none (treated as a no-op for now)
     - completion

Interrupts
----------

An interrupt is taken before the head group completes when it is pending
and enabled, the head state is idle, the head group has not sent an access
that cannot be repeated (``lsu_gct_side_effect``) and the head group does
not hold a serializer. A serializer may already have written a CSR or sent
an atomic access, so the interrupt waits until it completes. mepc is the
head group's start PC. Priority is
MEI, MSI, MTI, SEI, SSI, STI. An interrupt waits while no group is in
flight, because the GCT has no PC then.

The interrupt inputs are registered, and the selected interrupt with its
target is registered again, so a trap starts no earlier than two cycles
after an input rises. The second register lags a change of mstatus, mie or
the privilege by one cycle. This cannot be seen, because those change only
at a serializer, which holds off interrupts until it completes, or at a trap
or return, which empties the table.

CSR file
--------

.. list-table::
   :header-rows: 1

   * - CSR
     - Address
     - As built
   * - fflags, frm, fcsr
     - 0x001 to 0x003
     - illegal while mstatus.FS is off; a write makes FS dirty
   * - cycle, time, instret
     - 0xC00 to 0xC02
     - read mcycle, ``time_i`` and minstret; below M gated by mcounteren,
       in U also by scounteren
   * - sstatus
     - 0x100
     - view of SIE, SPIE, SPP, FS, SUM, MXR (writable), UXL, SD
   * - sie, sip
     - 0x104, 0x144
     - views of mie and mip masked by mideleg; sip.SSIP writable when
       delegated
   * - stvec, mtvec
     - 0x105, 0x305
     - base and mode; bit 1 reads zero, so modes 2 and 3 become 0 and 1
   * - scounteren, mcounteren
     - 0x106, 0x306
     - CY, TM and IR bits
   * - senvcfg, menvcfg
     - 0x10A, 0x30A
     - FIOM only
   * - sscratch, mscratch
     - 0x140, 0x340
     - 64 bits
   * - sepc, mepc
     - 0x141, 0x341
     - bit 0 reads zero
   * - scause, mcause, stval, mtval
     - 0x142, 0x143, 0x342, 0x343
     - 64 bits
   * - satp
     - 0x180
     - modes Bare, Sv39 and Sv48; a write of any other mode is ignored
       whole; 16-bit ASID, 44-bit PPN; illegal in S with TVM
   * - mvendorid, marchid, mimpid, mconfigptr
     - 0xF11 to 0xF13, 0xF15
     - zero
   * - mhartid
     - 0xF14
     - ``hart_id_i``
   * - mstatus
     - 0x300
     - SIE, MIE, SPIE, MPIE, SPP, MPP, FS, MPRV, SUM, MXR, TVM, TW, TSR;
       UXL and SXL read 2; an MPP write of 2 is ignored
   * - misa
     - 0x301
     - reads RV64IMAFDCSU (0x8000_0000_0014_112D); writes are ignored
   * - medeleg
     - 0x302
     - writable mask 0xB3FF
   * - mideleg
     - 0x303
     - SSI, STI and SEI
   * - mie
     - 0x304
     - the six standard enables
   * - mip
     - 0x344
     - MEIP, MTIP and MSIP from the inputs; SEIP is the written bit or
       ``irq_s_ext_i``; SSIP, STIP and SEIP writable
   * - mcountinhibit
     - 0x320
     - CY and IR
   * - pmpcfg0, pmpcfg2, pmpaddr0 to pmpaddr15
     - 0x3A0, 0x3A2, 0x3B0 to 0x3BF
     - held in the MMU, reached over ``gct_mmu_csr``
   * - mcycle, minstret
     - 0xB00, 0xB02
     - 64 bits; a write replaces the increment, and the writing
       instruction is not counted in minstret
   * - mdispctl
     - 0x7C0
     - bit 0 SCALAR, sent as ``gct_csr.scalar_mode``

An access is illegal when the CSR does not exist, the privilege is below the
address's level, a read-only CSR is written, or one of the rules above
applies. MRET is illegal below M, SRET in U and in S with TSR, WFI in U and
below M with TW, and SFENCE.VMA in U and in S with TVM. After reset the hart
is in M mode with every listed field zero, satp Bare and the counters at
zero. Fetch starts at the boot address without help from the GCT.

``gct_csr`` is built straight from these registers, with the load and
store privilege taken from MPP when MPRV is set.

Checker
-------

``enc_gct_chk`` checks that the pointers and the free count agree and stay in
range, that no group is dispatched into a full table, that a group completes
only with every live slot done, that every completion names the tag after
the previous one (flushes never move the head), that the FENCE.I request is
held until done, and that a system op only comes with a group in flight and
names the CSR address kept at dispatch.

Tests
-----

``tb_gct`` is a directed test of the GCT alone. Its expected values are
worked out by hand from the rules on this page and the privileged
architecture.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - three groups finished youngest first
     - none completes early, then three completions in order with live bits
       and physical destinations; minstret counts seven instructions
   * - mispredict on slot 0 of a three-slot group
     - the group completes with slot 0 live only, younger groups removed,
       branch-queue entry at completion
   * - all 24 entries in use, the head finishing last
     - free count zero, then 24 completions in order and an empty table
   * - exception in slot 2 of a three-instruction group
     - ``FLUSH_SCALAR`` at the group start
   * - ordering violation behind an unfinished older group
     - no flush until the older group completes, then ``FLUSH_ORDER``
   * - load access fault at offset 6, ECALL, MRET to U, CSR access from U
     - trap targets, mepc, mcause, mtval, privilege, mstatus
   * - ECALL from U delegated to S, SRET, SRET from U
     - stvec target, scause, sepc, sstatus, privilege, illegal SRET to M
   * - decode exception and fetch page fault on a second half
     - mtval holds the instruction bits and the PC plus two
   * - FENCE.I and SFENCE.VMA
     - SQ wait, request and done handshakes, refetch PC
   * - CSR rules
     - misa, mhartid, satp mode, medeleg mask, minstret write and the
       writer's own count, mdispctl, read-only and FS checks, FS dirty
   * - timer interrupt with vectored mtvec
     - target base plus 28, mcause, mepc; held while a CSR op is at the
       head and taken on the next group
   * - reset with groups in flight
     - empty table and M mode, a group dispatched right after completes

Both tests pass in the simulator and in a Verilator build with assertions.

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner under the project
constraints (inputs at 40% of the 2.5 ns period):

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Registers
     - 5,714 (the plan's budget is 4,400)
   * - Area
     - 3,505 um2
   * - Clock, estimate with wires and clock tree
     - met with 82 ps to spare
   * - Clock, timing report without that estimate
     - met with 56 ps to spare

The start PCs (1,536 flops) duplicate the FXU's PC table, and the seven
registered exception reports add about 560 flops. The latest path is the
system-op answer, from ``fxu_gct_sys`` through the illegal check back to
``gct_fxu_sys``, which the interface makes combinational within EX.

Limits
------

* WFI completes as a no-op, so it never waits for an interrupt.
* An illegal CSR access reports mtval zero, because the GCT does not see the
  instruction bits.
* Interrupts are not taken while the table is empty.
* Only the FIOM bit of menvcfg and senvcfg is held.
* The hpm counters do not exist, and their addresses are illegal.
