Global completion table (enc_gct)
=================================

The GCT tracks every dispatched group from G2 until it completes or is
flushed. It is a circular queue of 24 entries, one per group, with a head
and a tail tag that carry a wrap bit above the index. The head group
completes when every live slot has finished, one group a cycle and always
whole. The GCT also keeps the oldest exception in flight, decides every
flush that is not a branch mispredict, runs serializers at the head and
holds the CSR file. The entries and the head and tail pointers are in
``enc_gct_table``, the head control with the serializers and the resume pc
in ``enc_gct_head``, the exception record in ``enc_gct_exc`` and the CSR
file in ``enc_gct_csr``. ``enc_gct`` forms the input events and connects
them. The CSR file keeps the privilege, the mstatus fields and the FP CSRs
in ``enc_gct_csr_status``, the pending bits, the bus error record, the
interrupt select and the trap targets in ``enc_gct_csr_irq``, the cycle
and instret counters in ``enc_gct_csr_counter``, and the hypervisor and VS
CSRs in ``enc_gct_hcsr``.

Entry
-----

An entry is written in two steps: the G2 group on ``idu_dispatch`` fills it
at the tail, and ``map_rename`` adds the physical destinations and the
branch-queue entry in D3. Only the live, done and renamed bits and the
accrued flags are reset.

The entry holds no start PC. The FXU keeps the start PC of every renamed
group in its PC table, indexed by GCT entry, and reads the head's entry for
the GCT on ``fxu_gct_head_pc``. The GCT uses that PC only once the head is
renamed, which every completion, trap and flush at the head waits for.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Written
   * - group length in bytes, serializer
     - 4 + 1
     - G2
   * - has a branch-queue entry, ``bq_id``
     - 1 + 4
     - G2, D3
   * - renamed
     - 1
     - D3
   * - accrued FP flags of slot 0, of slots 1 and 2
     - 5 + 5
     - each finish of a live slot, mispredict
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
entry, and per slot the fields the mapper and the commit monitor use.

FP flags come with each finish and are ORed into the entry only for a slot
that is still live after the same cycle's mispredict trim. Slot 0 has a
flags field of its own and slots 1 and 2 share a second one, which a
mispredict of a branch in slot 0 or 1 clears. A group holds one branch at
most and the branch raises no flag, so that field holds exactly the flags
of the slots a mispredict trims, whether they finished before, with or
after it. An op removed by a mispredict or a flush leaves no flag. The two
fields are ORed into fflags at completion, in program order, and mstatus.FS
becomes dirty when a live slot wrote an FP register or a flag was raised.
minstret adds the live first micro-ops one cycle later, which keeps the
completion decision off the counter's add. No CSR read can tell, because a
system op reaches EX at least three cycles after the group before it
completed.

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
an ordering violation. Each exception is reported once:

* The two load-store finish buses and the FP finish bus report with their
  tval. Each report is registered for one cycle and then compared with the
  record in a tree, oldest by tag and then by slot, the record keeping a
  tie. Because a reporting slot is never marked done, its group cannot
  complete while the report is in that register.
* ``lsu_gct_order`` is registered as a tag and a scalar flag and enters the
  tree as cause ``EXC_FLUSH_ORDER`` on slot 0 of the load's group.
* The system-op request reports illegal, ECALL and EBREAK straight into the
  record. The op runs alone at the head with nothing else in flight, so
  there is nothing to compare. An illegal CSR access gets its instruction
  bits as tval, rebuilt from the address, rs1 and rd fields kept at
  dispatch and the op. The decoder finds every other illegal system
  instruction and carries its bits.
* A fetch or decode exception carried by the dispatched group goes straight
  into the record when the tree holds nothing, because that group is the
  youngest.

The FX finish buses carry only system-op verdicts and carried faults, which
the last two reports already give, so the GCT does not take their
exceptions. A mispredict removes a record or report younger than the
branch's slot, and every GCT flush removes all of them.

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
written instead and the target is stvec. With V=1 a cause also delegated
in hedeleg (or hideleg) goes to VS, which writes vsepc, vscause, vstval and
vsstatus and vectors through vstvec. The target is the vector base, plus
four times the reported cause for an interrupt in vectored mode.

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
     - waits until an interrupt is pending and enabled in mie
     - completion

Interrupts
----------

We take an interrupt at a group boundary, whatever the table holds. With a
group at the head, the interrupt goes before that group completes and mepc
is its start PC. With the table empty, mepc is the resume PC, the start PC
of the next group the IDU will dispatch. A group dispatched in that cycle
is dropped by the trap's flush.

The resume PC is set by every flush to the flush's PC and by every
completion to the PC after the completed group. That is the start plus the
length, unless the group is the youngest and its successor is known to be
elsewhere. One register keeps that successor for the youngest group: the
target of one of its branches that finished taken, or the target of a
mispredict that left it the youngest. A dispatch clears it. A serializer's
completion sets the resume PC to its refetch PC (mepc or sepc for MRET and
SRET), which the refetch flush then uses.

An interrupt is held off in these cases:

* The head group is not yet renamed, because its start PC is not in the
  FXU's table yet.
* The head group holds a serializer. It may already have written a CSR or
  sent an atomic access, so the interrupt waits for its completion.
* The head group has sent an access that cannot be repeated
  (``lsu_gct_side_effect``).
* The head state is not idle, which covers the cycle between a
  serializer's completion and its refetch.
* A flush left in the cycle before.

When such a hold ends because its group completes, the next group may
complete as well before the interrupt is taken, so mepc can be the start of
the group after it. A serializer that takes an exception (EBREAK, for
example) traps before the interrupt.

The interrupt inputs are registered, and the selected interrupt with its
target is registered again, so a trap starts no earlier than two cycles
after an input rises. The second register lags a change of mstatus, mie,
mideleg or the privilege by one cycle. That is never seen, because those
change only at a serializer, which holds interrupts off until its refetch,
or at a trap or return, whose flush blocks the next cycle.

Interrupts that trap to M go before those to HS, and those before VS.
mideleg's VS bits read one, so a VS interrupt never traps to M. Each group
is in the order of the privileged architecture, and the bus error interrupt
comes after the standard machine interrupts:

.. list-table::
   :header-rows: 1

   * - Order
     - Interrupt
     - Code
     - Target
   * - 1 to 7
     - MEI, MSI, MTI, bus error, SEI, SSI, STI
     - 11, 3, 7, 16, 9, 1, 5
     - M, when not delegated in mideleg, below M or with MIE set
   * - 8 to 13
     - SEI, SSI, STI, VSEI, VSSI, VSTI
     - 9, 1, 5, 10, 2, 6
     - HS, when delegated in mideleg and not in hideleg, with V=1, in U or
       in HS with SIE set
   * - 14 to 16
     - VSEI, VSSI, VSTI
     - 9, 1, 5
     - VS, when delegated in hideleg, in VU or in VS with vsstatus.SIE set

An interrupt is ready when its mip and mie bits are both set and its target
is enabled. WFI at the head completes once any mip bit is set together with
its mie bit, whatever the global enables, so a woken WFI completes first and
the interrupt that follows names the instruction after it (design review
finding 7). The same wake condition is registered with the selected
interrupt.

Bus error record
----------------

``dcu_gct_bus_err`` reports a completed store that was discarded or a
WriteBack that failed. The first report is kept in mbuserr until software
writes the register, and later ones are dropped while it is valid. A write
clears the record only when the record that the writing instruction read
was valid, so a report that arrives between the read and the write is
kept. mip bit 16 is set while the record is valid, and the interrupt is
never delegated.

CSR file
--------

.. list-table::
   :header-rows: 1

   * - CSR
     - Address
     - As built
   * - fflags, frm, fcsr
     - 0x001 to 0x003
     - illegal while mstatus.FS is off; a write makes FS dirty and ends
       with a refetch, on which the IDU's decode check of a reserved frm
       relies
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
       delegated, bit 16 never shown
   * - stvec, mtvec
     - 0x105, 0x305
     - base and mode; bit 1 reads zero, so modes 2 and 3 become 0 and 1
   * - scounteren, mcounteren
     - 0x106, 0x306
     - CY, TM and IR bits
   * - senvcfg, menvcfg
     - 0x10A, 0x30A
     - read zero, as in the reference simulator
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
     - SIE, MIE, SPIE, MPIE, SPP, MPP, FS, MPRV, SUM, MXR, TVM, TW, TSR,
       GVA, MPV; UXL and SXL read 2; an MPP write of 2 sets U
   * - misa
     - 0x301
     - reads RV64IMAFDCHSU (0x8000_0000_0014_11AD); writes are ignored
   * - medeleg
     - 0x302
     - writable mask 0xFC_B7FE
   * - mideleg
     - 0x303
     - SSI, STI and SEI writable, VS bits and SGEI read one
   * - mie
     - 0x304
     - the six standard enables, the VS enables, SGEIE and bit 16, the bus
       error enable
   * - mip
     - 0x344
     - MEIP, MTIP and MSIP from the inputs; SEIP, STIP and SSIP read as the
       written bit ORed with ``irq_s_ext_i``, ``irq_s_timer_i`` and
       ``irq_s_soft_i``; bit 16 set while mbuserr is valid; SSIP, STIP and
       SEIP writable, and a CSRRS or CSRRC of mip or sip sets or clears
       the written bits, never the inputs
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
   * - mbuserr
     - 0x7C1
     - bit 63 valid, bit 62 WriteBack, bits 47:0 physical address; a write
       of any value clears it

The hypervisor and VS CSRs and the access rules, with the
virtual-instruction cases, are listed in the interface specification. After
reset the hart is in M mode with V=0, every listed field zero, satp, vsatp
and hgatp Bare and the counters at zero. Fetch starts at the boot address
without help from the GCT.

``gct_csr`` is built straight from these registers, with the load and
store privilege taken from MPP when MPRV is set, and the load and store V
from MPV when MPRV is set and MPP is not M (design review finding H5).

Hypervisor extension
--------------------

The hart runs in M, HS, U, VS or VU. ``enc_gct_csr_status`` keeps the
privilege with V, mstatus.MPV and GVA, and vsstatus. ``enc_gct_hcsr`` keeps
hstatus, hedeleg, hideleg, hcounteren, htimedelta, htval, htinst, hgatp,
the VS CSRs, mtval2 and mtinst, and writes its share of every trap. hie,
hip, hvip, vsie and vsip are views of mie and mip, whose VS bits and hvip
sit in ``enc_gct_csr_irq``. hgeie, hgeip and henvcfg read zero. The masks
and access rules are those of the interface specification, which follow
the reference simulator.

We keep the new logic off the completion and flush paths:

* Whether a supervisor CSR address reaches its VS CSR is decided at
  dispatch and kept beside the CSR address, because V changes only at a
  flush. The CSR read in EX selects bits 9:8 with it.
* The exception target (M, HS or VS) is formed from registers, as before,
  and the interrupt target is registered with the selected interrupt, so a
  trap still only selects between two prepared vectors.
* ``time`` in V=1 reads ``time_i`` plus htimedelta from a register, one
  cycle behind the input, to keep the 64-bit add off the CSR read.
* The guest trap values of a load or store fault (GVA, the PTE-read flag and
  the guest physical address) travel in the exception record with the
  cause. A fetch guest-page fault takes them from ``ifu_gct_fetch_htrap``
  at the trap, and a fetch fault or breakpoint in V=1 sets GVA.

A CSR access gets its illegal or virtual-instruction verdict at the head,
in the checks' order given in the interface specification. MRET, SRET, WFI,
SFENCE.VMA and the HFENCE ops are checked by mode as well, although the
decoder traps them first. If the check here finds one, its trap value is
the fixed encoding with zero register fields.

SFENCE.VMA in V=1 and HFENCE.VVMA send ``SFENCE_GUEST`` with hgatp.VMID,
HFENCE.GVMA sends ``SFENCE_GSTAGE`` with the VMID of rs2 when rs2 is not
x0, and SFENCE.VMA in HS or M stays ``SFENCE_HOST``. Each runs at the head
as SFENCE.VMA does: it waits for ``lsu_gct_sq_empty``, sends one request,
waits for ``mmu_gct_sfence_done`` and completes with a refetch. A CSR write
that takes vsatp.MODE or hgatp.MODE to or from Bare is found in its EX and
kept with the serializer. At the head it sends ``SFENCE_GSTAGE`` without a
VMID and waits for done before it completes (design review finding H1).

Checker
-------

``enc_gct_chk`` checks that the pointers and the free count agree and stay in
range, that no group is dispatched into a full table, that a group completes
only with every live slot done, that every completion names the tag after
the previous one (flushes never move the head), that the FENCE.I request is
held until done, and that a system op only comes with a group in flight and
names the CSR address kept at dispatch. For interrupts it checks that none
is taken in the cycle after a flush or over a serializer at the head, and
that WFI completes only with an interrupt pending and enabled.

For the hypervisor it checks that V changes only at a trap, whose flush
follows at once, or at a return, whose refetch follows in the next cycle,
and that V=1 never holds in M. A trap into HS from V=0 must keep SPVP, no
trap from V=0 may go to VS, no trap from M may go below M, and MRET with
MPP = M must leave V at 0. A virtual-instruction verdict must come with an
illegal one and V=1, and a guest fence must carry a VMID. Cover points
count every trap target from each mode that can reach it (eleven pairs),
each virtual-instruction case decided here, and each VS interrupt taken in
VS and in VU.

Every mispredict tag must have its index inside the table, and a mispredict
that the table takes must name a group in flight. The age compare alone
would take an index past entry 23 once the live range wraps, and the
completion proof assumes both, so the checker asserts them. A mispredict
in the cycle of a flush is exempt from the second, because its branch was
in EX when the flush was decided and the table ignores it.

Tests
-----

``tb_gct`` is a directed test of the GCT alone. Its expected values are
worked out by hand from the rules on this page and the privileged
architecture. It models the FXU's PC table from ``map_rename``.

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
     - trap targets, mepc, mcause, mtval (the fault address, then the
       illegal access's instruction bits), privilege, mstatus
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
       head and taken after it with the table empty
   * - TVM, TSR and TW in S; WFI, SFENCE.VMA and sstatus in U
     - each traps as illegal to M, or to S when medeleg delegates cause 2
   * - load, store and fetch page faults from U, S and M with medeleg
     - scause 13, 15 and 12 with the faulting address in stval, sepc, SPP;
       the same cause in M goes to M with mtval
   * - MPRV with MPP, satp in Sv48 and an unsupported mode
     - load-store privilege, MPRV cleared by MRET to S, satp fields, the
       ignored write, and a group behind a satp write removed by the
       refetch without completing
   * - interrupt with the table empty after a CSR op, a taken branch and a
       mispredict
     - epc is the pc after the CSR op, the branch target and the redirect
       target
   * - every interrupt pending in M, S and U with and without mideleg
     - none in M with MIE off, none delegated in S with SIE off; order SEI,
       SSI, STI in S; MEI, MSI, MTI, bus error, SEI to M before STI to S;
       mip and sip values
   * - WFI with MIE off, with MIE on, and with an interrupt not enabled in
       mie
     - waits, completes without a trap, completes before the trap whose
       epc is the next instruction, ignores the disabled line
   * - interrupt during the scalar replay of a group
     - epc is the start of the interrupted one-instruction group
   * - interrupt while the head group has sent an access that cannot be
       repeated
     - no trap until the group completes, then epc is the next group
   * - FP flags of a trimmed slot, of two slots, and of a trapped group
     - only live completed slots accrue, FS dirty at completion, FCSR
       illegal with FS off
   * - FP flags of slots that finish before, with and after the mispredict
       of a branch in each slot, with no mispredict, and with a flush of
       the whole group
     - no flag of a trimmed or flushed slot reaches fflags, the flags of
       the kept slots do
   * - CSRRS, CSRRC, CSRRSI, CSRRCI and CSRRW of mip and sip with each S
       input high, then lowered
     - the read shows the input, and mip keeps only the written bits
   * - bus error reports
     - first record kept, a second dropped, mip bit 16 read-only, clear by
       a write, a report in the cycle of the read survives, mideleg bit 16
       stays zero, mbuserr illegal in S

   * - hypervisor CSR masks and views
     - hstatus, hedeleg, hideleg, hie, hvip, hip, vsip, mip, hgatp and vsatp
       with modes not built, vsstatus, vstvec, vsepc, henvcfg, mtinst,
       mstatus with MPV and GVA, MPP of 2
   * - VS and VU accesses
     - sstatus and sscratch reach the VS CSRs; virtual instruction for
       hstatus, vsstatus, cycle without hcounteren or scounteren, SRET in
       VU and with VTSR, WFI in VU, HFENCE in VS; illegal for mstatus, an
       hgeip write, fcsr with vsstatus.FS off, MRET, WFI with TW, HFENCE in
       U; ECALL from VS is cause 10
   * - hypervisor trap routing
     - ECALL from VS to HS with SPV and SPVP, SRET back to VS clearing SPV,
       illegal instruction to VS through hedeleg, a guest-page fault from
       VU to HS with htval, htinst 0x3000, GVA and SPVP of U, and to M with
       mtval2, mtinst and GVA; MRET with MPP = M and MPV set stays out of
       V; MPRV takes MPV only below M
   * - VS interrupts
     - VSSI delegated in hideleg taken in VS at vstvec plus 4 with code 1;
       not delegated, taken in HS from VU with code 2
   * - guest and G-stage fences
     - a vsatp write from Bare to Sv39 sends an ``SFENCE_GSTAGE`` of every
       VMID and completes only after done; SFENCE.VMA in VS sends
       ``SFENCE_GUEST`` with hgatp.VMID; HFENCE.GVMA with rs2 sends
       ``SFENCE_GSTAGE`` with that VMID

``tb_gct`` and ``tb_gct_hyp`` are unit tests of ``make test``. At the top
level every program runs in M mode in both dispatch modes against the
reference simulator with the hypervisor extension. Programs run in VS and
VU mode as well:

* ``trap``, ``exception_slots`` and ``gen_irqd_5`` in all 18 guest modes,
  in both dispatch modes;
* the four kernels and ``gen_int_1`` in four guest modes;
* ``gen_hyp_N`` in VS and VU mode, and ``gen_hvm_N`` and ``gen_vm_N`` in VS
  mode with two-stage translation;
* the ``h_`` programs, which enter VS and VU from M mode themselves.

The top-level programs ``priv_delegation``, ``mstatus_traps`` and
``irq_wfi`` run the same rules against Spike in both dispatch modes. They
reach interrupts only through software writes of mip, which Spike models,
so no external input is driven there.

Synthesis
---------

From the whole-core run of ``make synth`` at the ASAP7 slow corner, on the
RTL of each release:

.. list-table::
   :header-rows: 1

   * - Measure
     - Release 1.0
     - Release 1.1
   * - Registers
     - 3,783
     - 4,890
   * - Budget of the area plan
     - 4,400
     - 5,200
   * - Standard-cell area
     - 2,507 um2
     - 3,276 um2
   * - map, isu and gct share of standard-cell area (limit 20%)
     - 18.3%
     - 17.9%
   * - Worst setup slack of an endpoint in the unit
     - +248 ps
     - +81 ps

The budgets are those of the area plan (Microarchitecture, Clock and area).
In release 1.1 the unit's worst endpoint is the guest time register, fed
from ``time_i``.

The unit alone, synthesized with 500 ps on each side of its ports
(``make synth-unit UNIT=gct``, before the unit constraints took the port
budgets of the layout note), gave the figures below when the hypervisor
CSR module was added, before the later hypervisor changes of the unit. The
whole-core run prunes inputs that other units hold constant, so it counts
fewer registers.

.. list-table::
   :header-rows: 1

   * - Measure
     - Before the hypervisor extension
     - With the hypervisor CSR module
   * - Registers
     - 4,100
     - 5,107
   * - Slack at 2.5 ns, by the estimate of the layout
     - +295 ps
     - +298 ps

The new registers are the hypervisor and VS CSRs with mtval2 and mtinst
(about 800 bits), the guest time register (64), and the guest trap values
in the exception record and the two load-store report registers (3 x 66).
To stay inside the budget the fence request is sent from the fields kept at
the op's EX with only its valid registered again, which took out about 100
flops, and the FP finish report stages no guest trap values. The slowest
path of the unit still runs from the head pointer through the trap decision
into the trap CSRs.

Reading the start PC from the FXU's table took 1,536 flops out, and taking
each exception report once took out the registered FX reports and the
registered system-op and dispatch reports.

The live bit that qualifies a load-store or FP finish report is selected
from the 24 by 3 live bits with an OR of exclusive terms. Written as a loop
of conditional assignments, it was kept by synthesis as a priority chain of
72 steps, which made the path from the LSU's A3 register into the report
register the slowest of the unit. In the ``make synth`` builds before
release 1.0 that changed the unit from -20 ps with one failing endpoint to
+37 ps with none, and its slowest path then ran from the registered
ordering report through the comparison tree into the record.

Limits
------

* The hpm counters do not exist, and their addresses are illegal.
* No top-level program makes a WriteBack fail on the bus, so its bus
  error record is tested in the units only, the reports in ``tb_dcu`` and
  the record with its interrupt in ``tb_gct``. The record of a discarded
  store is shown at the top level by ``store_error_head``.
