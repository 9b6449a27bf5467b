Memory management unit (enc_mmu)
================================

This first part of the MMU translates in Bare mode and checks physical
memory protection (PMP). It answers the load pipes and fetch through the
same interfaces the DTLBs, the ITLB and the walkers will use, so those can
be added behind them without a change at the ports. The unit is
``enc_mmu`` with one combinational checker, ``enc_mmu_pmp_check``,
instantiated for each load pipe and for fetch. Local types are in
``enc_mmu_pkg``.

Load pipes
----------

A request on ``lsu_mmu_req`` in A0 is registered, checked in A1 and
answered on ``mmu_lsu_resp`` in A2 from a register.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - the request was valid in A0
   * - ``paddr``
     - virtual address bits 47:0
   * - ``io``
     - ``paddr`` below 0x8000_0000
   * - ``miss``
     - never set
   * - ``exc``
     - load or store access fault, see below

An access faults when any of virtual address bits 63:48 is set (the Bare
range check), when the PMP refuses it at the effective load-store
privilege (``gct_csr.ls_priv``), or when ``satp`` selects Sv39 or Sv48 and
that privilege is not M. The last case stands until the TLBs and walkers
are built, so that no access runs untranslated by mistake.
``mmu_lsu_fill`` stays low and the walker request is idle.

Fetch
-----

``mmu_ifu_pmp_fault`` is combinational from ``ifu_mmu_pmp``. It is high
when the PMP refuses execution at ``gct_csr.priv`` or the address is below
0x8000_0000, since fetch from I/O space is an access fault. An
``ifu_mmu_itlb_req`` is answered in the next cycle on
``mmu_ifu_itlb_fill`` with a 4 KiB page whose PPN is the virtual address,
R, W, X and G set and U equal to the current mode being U, so the IFU's
permission check passes. The fill carries an instruction access fault for
an address above bit 47 or a translated mode below M.

SFENCE.VMA
----------

Nothing is cached yet, so ``mmu_gct_sfence_done`` is high in the cycle
after ``gct_mmu_sfence.valid``, and ``mmu_ifu_sfence`` passes the request
on in that cycle for the ITLB.

PMP registers
-------------

The registers are written over ``gct_mmu_csr`` at the end of the cycle in
which ``we`` is high. ``mmu_gct_csr_rdata`` is combinational from
``gct_mmu_csr.addr`` and reads zero for any other address. The GCT decides
which addresses are legal, so the odd ``pmpcfg`` numbers never reach the MMU.

.. list-table::
   :header-rows: 1

   * - CSR
     - Address
     - Contents
   * - ``pmpcfg0``
     - 0x3A0
     - entries 0 to 7, one byte each
   * - ``pmpcfg2``
     - 0x3A2
     - entries 8 to 15
   * - ``pmpaddr0`` to ``pmpaddr15``
     - 0x3B0 to 0x3BF
     - address bits 55:2, 54 bits kept

.. list-table:: ``pmpcfg`` byte
   :header-rows: 1

   * - Bits
     - Field
     - Write rule
   * - 0
     - R
     -
   * - 1
     - W
     - kept clear when R is written as 0, as R=0 with W=1 is reserved
   * - 2
     - X
     -
   * - 4:3
     - A: OFF, TOR, NA4, NAPOT
     - every mode is selectable (granularity of 4 bytes)
   * - 6:5
     - reserved
     - read as zero
   * - 7
     - L
     - a locked entry ignores writes to its byte and its ``pmpaddr``

A write to ``pmpaddr`` i is also ignored while entry i+1 is locked and in
TOR mode. Reset clears every register.

PMP check
---------

Each entry matches on the access address bits 47:2 in its own mode: TOR
matches ``pmpaddr[i-1] <= a < pmpaddr[i]`` (0 below entry 0), NA4 the one
word, and NAPOT the naturally aligned range given by the trailing ones of
``pmpaddr``. The lowest-numbered matching entry decides. M mode passes an
unlocked entry whatever its bits, and a locked entry binds M mode too. An
access that no entry matches passes in M mode and fails in S and U modes,
as sixteen entries are implemented.

Only the first byte of an access is checked. The load pipes send aligned
accesses of at most 8 bytes, so an access can straddle entries only when an
entry's range ends inside a doubleword, which only TOR and NA4 entries with
a 4-byte boundary can do.

Verification
------------

``tb_mmu`` drives the CSR bus, both load pipes and the fetch check, and
compares every answer with its own PMP model written from the privileged
specification. Directed cases cover reset (M passes, S fails), TOR, NA4
and NAPOT entries in priority order, locking that binds M mode and ignores
writes, the TOR lock of the entry below, the reserved R=0 W=1 encoding,
the Bare range check, a translated mode in S and in M, the I/O fetch fault,
SFENCE.VMA and the Bare ITLB fill. Then 60 rounds each write random
addresses and configurations to all sixteen entries after a reset and
check 20 random accesses in random modes on both pipes and fetch. The test
passes on seeds 1 to 3 with 2,438 checks, and ``enc_mmu_chk`` checks that
every request is answered in A2 and that the walker channel stays idle.

Synthesis of ``enc_mmu`` alone at the slow corner, with ports at 0.5 ns,
gives about 13,000 cells and 1,350 flops and meets 2.5 ns by the estimate
with 11 ps to spare. The longest path is the combinational fetch check
from the PMP registers to ``mmu_ifu_pmp_fault``, which the IFU must take
early in its cycle.

Not built yet: the DTLBs, the superpage DTLB, the L2 TLB, the walkers, the
PTE cache and SFENCE.VMA by address or ASID.
