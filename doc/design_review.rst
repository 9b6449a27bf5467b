Design review
=============

The plan was reviewed before any RTL was written by reviewers who saw only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements added the cases R1 to R6, and the design of the translation
path added R7 to R9. The prefetch, divider, trap-value and read-channel
changes were read by the engineers who wrote their tests and proofs from
the notes alone, which added R10 to R13. The hypervisor extension had a
review of its own (H1 to H5), and faults found in release 1.1 are A1 to
A8. Each row gives the failing case, its
severity, what we changed, and the test or run that covers it. A row whose
test comes with a later feature says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An STA and a younger load to the same bytes issue together. The
       load's SQ compare finds no address yet and the STA's LQ search only
       looks at returned loads, so the stale value commits. Snoop marking
       misses loads in A1 to A3 the same way.
     - high
     - Loads and STAs record their addresses at the end of A1; the STA
       searches every younger load with a recorded address in A2, in the
       pipe or returned. Snoop and eviction marking covers the same loads.
     - LSU tests ``tb_lsu_review1`` and ``tb_lsu_sta_race``
   * - 2
     - A reject misses woken ops that have not issued yet: a load's consumer
       issues at t+4, its own consumer loses select at t+5 when the reject
       arrives and keeps a stale ready bit. A recycled load never wakes its
       consumers again.
     - high
     - Shadow bits on ready bits and issued ops, passed through ALU
       wakeups; a reject clears them and cancels ops in its own cycle. The
       LQ broadcasts the destination again when it reinserts a load.
     - ISU testbench ``tb_isu``, directed case ``review2``
   * - 3
     - A page-faulting load followed by a JAL missing from the BTB: after
       the scalar flush the decode redirect cleared the scalar count, the
       two regroup and the load faults again forever.
     - high
     - Only flushes of dispatched groups clear the scalar count.
     - IDU testbench ``tb_idu`` (finding 3 case); top-level program
       ``scalar_surprise_jal`` with a misaligned load (Bare mode)
   * - 4
     - A snoop invalidates a line between an STA's tag read and its SQ
       write; the way is refilled with another line and the drain writes
       the store into it.
     - high
     - The DCU broadcasts the set and way of every refill, invalidation and
       downgrade; SQ entries and STAs in flight drop a matching way.
     - Pipeline model (``make model``); LSU tests ``tb_lsu_review4`` and
       ``tb_lsu_dcu``
   * - 5
     - A miss to a line whose WriteBack is still queued reads the old copy,
       because AXI does not order AR after AW. The same holds for an
       I-cache miss after FENCE.I.
     - high
     - A D-cache miss or I-cache probe that matches the eviction buffer
       holds its read until that entry's write response.
     - Message model (``make model``); DCU testbench ``tb_dcu`` and
       ``tb_lsu_dcu``
   * - 6
     - An I/O load in slot 0 goes out at the head, a younger slot faults,
       and the scalar flush repeats the load.
     - high
     - An access that cannot be repeated goes out only when its instruction
       is alone in its group at the head; in a larger group it raises the
       scalar flush first.
     - Top-level ``io`` (three scalar flushes in grouped dispatch);
       ``tb_lsu_exceptions`` and ``tb_lsu_io``
   * - 7
     - WFI wakes, the interrupt check flushes it and mepc names the WFI, so
       MRET returns to sleep.
     - high
     - An interrupt that finds a woken WFI at the head lets it complete
       first.
     - GCT testbench ``tb_gct`` (WFI with MIE on: the woken WFI completes
       and mepc names the next instruction); WFI wake on both sides of the
       top-level program ``irq_wfi``
   * - 8
     - A fill started before FENCE.I lands after the invalidation and
       brings back stale code.
     - high
     - FENCE.I stops prefetch, drains the SQ and waits for both miss
       buffers to be idle before it invalidates.
     - Top-level program ``fence_i_smc``; IFU testbench ``tb_ifu``
   * - 9
     - Reset in mid-traffic was undefined on AXI and ACE: a half-sent
       WriteBack and an unanswered snoop are dropped and the L2 hangs.
     - high
     - ``rst_ni`` is also the interface reset; the L2 is reset with the
       core and drops every transaction.
     - Top-level reset runs (``sort@reset``, ``hash@reset_twice``,
       ``memcpy@first_access``, ``list@random_init``)
   * - 10
     - A load whose bytes all come from the SQ still took set-mispredict or
       miss rejects and missed the 4-cycle target.
     - medium
     - Such a load takes no cache reject; only a DTLB miss can reject it.
     - LSU test ``tb_lsu_review10``
   * - 11
     - One DTLB macro cannot serve two load pipes, its valid bits would not
       reset and an ASID-only SFENCE.VMA would search a RAM.
     - medium
     - One DTLB copy per load pipe, valid and global bits in flops, ASID
       sweeps one set a cycle.
     - MMU testbench ``tb_mmu`` (second pipe's copy, ASID fence); MMU
       random test ``tb_mmu_rand`` (ASID fences during traffic)
   * - 12
     - map, isu and gct estimated at 21 to 30% of standard-cell area.
     - medium
     - Free lists as FIFOs with checkpointed heads, snapshots allowed in a
       1R1W array, per-unit flop budgets, synthesized early.
     - ``make synth`` area report: 18.3% in release 1.0 and 17.9% in
       release 1.1, inside the limit of 20%
   * - 13
     - Stores to cold lines asked for ownership only at the SQ head, one
       line every 25 cycles.
     - medium
     - An STA that finds its line absent or in S requests ownership at
       once.
     - LSU test ``tb_lsu_review13``; memcpy kernel IPC
   * - 14
     - The set predictor was read in A1, too late for the data read.
     - low
     - Read in A0 from base and displacement bits that need no carry.
     - Top-level program ``ltu_cache`` (``make dv-measure``)
   * - 15
     - The IPC target has thin margin on the linked-list and sort kernels.
     - medium
     - Per-kernel ceilings stated; IPC measured from the first top-level
       run.
     - Kernel IPC (``make dv-measure``): 1.131 in releases 1.0 and 1.1,
       against the target of 1.1

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An AMO reads its line, a ReadUnique snoop takes the line before the
       write, the other hart writes, and the AMO writes its stale sum. SC
       has the same window between its reservation check and its write.
     - high
     - The DCU holds snoops and evictions to the line from the AMO's read,
       or the SC's check, until the write is in the bank. Both windows are
       in the message model.
     - Message model; AMO and SC tests come with atomics
   * - R2
     - ReadShared may be answered SharedDirty, which a MESI cache cannot
       hold; a silent drop of that line loses the data.
     - high
     - Loads and walks use ReadNotSharedDirty; an assertion checks that no
       fill returns IsShared with PassDirty.
     - DCU bound checker (no fill with IsShared and PassDirty); ``tb_dcu``
   * - R3
     - A polling loop keeps every load pipe on the bank of a completed
       store, the SQ never fills, and the store never drains.
     - high
     - The SQ head counts refusals and after a fixed number drains with
       priority (``urgent``).
     - Top-level program ``drain_poll`` and the drain-time check on every
       program
   * - R4
     - During an ASID SFENCE.VMA sweep a fetch hits an unswept L2 TLB set
       and reloads a stale translation into the ITLB.
     - high
     - L2 TLB lookups and new walks are blocked until the sweep ends;
       lookups and walks in flight are discarded with their fills.
     - ``tb_mmu``: a fetch miss to a remapped page during an ASID sweep
       gets the new translation, and a page whose walk a fence discarded
       misses afterwards; ``tb_mmu_rand`` (fences while walker reads are
       open, ITLB misses held across them); top-level programs
       ``vm_fetch_fence`` and ``vm_sfence_walk`` in ``s_sv39`` and
       ``s_sv48``
   * - R5
     - Bus errors had no defined outcome; a completed store whose ownership
       request keeps failing never drains and the next FENCE hangs.
     - high
     - Errored fills are never installed; loads, fetches and walks take
       precise access faults; a completed store that gets an error is
       discarded and recorded. See the interface specification.
     - ``tb_dcu`` error cases, including the bus error records of a
       discarded store and a failed WriteBack; ``tb_gct`` (the record and
       its interrupt); top-level program ``bus_error``; the store cases
       after release 1.1 under A1
   * - R6
     - SFENCE.VMA with an address inside an Sv48 512 GiB page leaves the
       other 1 GiB pieces of that page in the superpage DTLB and ITLB.
     - high
     - Entries that are pieces of a 512 GiB page are marked, and every
       fence with an address clears the marked entries of its kind. Version
       1.0 compared only VA bits 47:39 on them, which H2 replaced.
     - ``tb_mmu`` (superpage DTLB) and ``tb_ifu_itlb`` (ITLB): the other
       piece misses after a fence by address; ``tb_mmu_rand`` (address
       fences anywhere in a 512 GiB page); top-level program
       ``vm_superpage_fence`` in ``s_sv48`` and the 512 GiB window of
       ``gen_vm_N``
   * - R7
     - The I-cache's set index reaches bit 12, above the page offset. With
       translation, a fill writes the set of the physical address while
       fetch reads the set of the virtual one, and a page whose two bit 12
       differ misses forever.
     - high
     - The ITLB is looked up in F0 and its bit 12 indexes the array read.
     - Top-level ``sort`` in S mode with Sv39, ``loadstore`` in U mode with
       Sv48
   * - R8
     - A walk that ends in a page fault fills no TLB. The load that missed
       recycles, misses again and walks again, forever.
     - high
     - The fault of a walk is kept in a fault record (two for the load
       pipes, one in the ITLB) that answers the recycled access; a flush,
       a restart of fetch or a fence clears it.
     - ``tb_mmu`` (A clear, invalid PTE, PMP and bus error on PTE reads);
       ``tb_ifu_itlb``
   * - R9
     - A fill writes a way between a lookup's array read and its compare.
       The new valid bit meets the old entry, which a fence had removed,
       and the stale translation hits.
     - high
     - The valid and global bits are sampled with the array read in the
       DTLB and the L2 TLB.
     - No test forces the race; it was found by reading the RTL
   * - R10
     - A prefetch takes its miss buffer while fetch runs in M mode, and an
       MRET to U mode follows before its read is accepted. The read of a
       line that U mode could not execute is then still waiting on AR.
     - low
     - None in the RTL: the prefetch is judged at the privilege in force
       when it takes its buffer, and the interface says so. The line is
       only installed, and fetch checks it again at the new privilege.
     - Not forced by a test; listed as a weakness
   * - R11
     - An SFENCE.VMA and a redirect reach the IFU in the same cycle. The
       redirect is translated by the entry the fence removes at the end of
       that cycle and fetches from the old frame.
     - low
     - None: the core refetches two or more cycles after the fence, and
       the IFU note states the order. The prefetch testbench keeps that
       gap in its random part.
     - ``tb_ifu_prefetch``
   * - R12
     - The completion table takes a mispredict whose tag has an index of
       24 or more while the live range wraps, and moves its tail out of
       the table.
     - low
     - None in the table: the FXU names only tags of groups in flight, and
       the proof of the completion table assumes it. The table's checker
       asserts in every simulation that a mispredict tag names an entry
       inside the table.
     - Proof ``gct`` (found there); assertion ``a_redirect_in_table``
   * - R13
     - Two I/O stores, or an I/O store and an SC or AMO, are in the SQ
       together. Both fault on the bus, and the second needs its virtual
       page for its fault value while the first holds the one page
       register.
     - medium
     - The second op is refetched when it reaches the head until the
       register is free, which costs one refetch.
     - ``tb_lsu``, whose completion-table model refetches on this cause,
       top-level ``io``, ``gen_atom_N``, ``vm_io_fault`` and
       ``vm_atomic_fault``

Hypervisor extension
--------------------

The plan's section on the hypervisor extension was read by one reviewer
who had no part in it, with the requirements and the whole plan. Every
finding gives an architectural result different from the reference
simulator, so all five are high.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - In VS mode with ``vsatp`` Bare under Sv39x4 a load fills a guest
       entry with ASID 0. The guest writes ``vsatp`` Sv39 with ASID 0 and
       no fence, which takes effect at once, and the next load hits the old
       entry. Fetch does the same through the ITLB.
     - high
     - A write that changes ``vsatp.MODE`` or ``hgatp.MODE`` to or from
       Bare is sent to the MMU as a G-stage fence of every VMID, which
       clears every guest entry of the TLBs and the PTE cache and marks
       the walks in flight.
     - ``tb_gct_hyp`` (the fence sent), ``tb_mmu_hyp`` (Bare switches),
       top-level ``h_vm_bare_switch``
   * - H2
     - A 2 MiB guest leaf over 4 KiB G-stage pages fills 4 KiB entries in
       other DTLB sets than the leaf's base. An address fence at the base
       looks up one set, and a later load uses the old translation. The
       finding named the 1 GiB pieces of a 512 GiB Sv48 host page as well.
     - high
     - A piece bit in flops beside each entry's valid bit, and every fence
       with an address also clears the piece entries of its kind. The host
       case did not fail on version 1.0, whose superpage DTLB and ITLB
       compared pieces on VA bits 47:39. Its test ``tb_mmu_piece`` passes
       on the release 1.0 RTL, with the fence kind, which 1.0 lacks, left
       out of its stimulus, and on the release 1.1 RTL. The host part of
       top-level ``h_vm_fence_piece`` needs the extension and runs on 1.1
       only.
     - ``tb_mmu_piece``, ``tb_mmu_guest``, ``tb_mmu_hyp``, top-level
       ``h_vm_fence_piece``
   * - H3
     - A guest load misses and the G-stage translation of its level-1 PTE
       address finds no valid leaf. The trap to HS needs the pseudoinstruction
       of a 64-bit read in ``htinst``, not zero.
     - high
     - The walk's fault record keeps whether the fault was met on a
       VS-stage PTE address, and the GCT writes 0x3000 to ``htinst`` or
       ``mtinst``.
     - ``tb_mmu_nested``, ``tb_gct_hyp``, top-level ``h_vm_pte_fault``
   * - H4
     - ``csrr a0, sstatus`` in VU reaches the VS CSRs, and the U-mode rule
       raises an illegal instruction, which ``hedeleg`` can send to the
       guest kernel. SRET, SFENCE.VMA, WFI with TW clear and a counter
       blocked by ``scounteren`` or ``hcounteren`` fail the same way.
     - high
     - These cases in VU raise the virtual-instruction exception. Only
       M-level CSRs, and WFI with TW set, stay illegal.
     - ``tb_idu`` (SRET, SFENCE.VMA, WFI), ``tb_gct_hyp`` (CSRs and
       counters), top-level ``h_virtual``
   * - H5
     - (a) A trap into HS from VS leaves ``hstatus.SPVP`` at 0 from an
       earlier trap from VU, so the handler's HLVX.HU of the instruction at
       ``sepc`` runs as VU and faults on a supervisor page. (b) M code with
       MPRV, MPV and MPP M translates through ``vsatp`` and ``hgatp``, and
       MRET enters V=1 in M mode.
     - high
     - A trap into HS from V=1 sets SPVP to the previous privilege and one
       from V=0 leaves it. MRET and MPRV use MPV only when MPP is not M.
     - ``tb_gct_hyp``, top-level ``h_trap_return`` and ``h_hlv``

After release 1.1
-----------------

These faults were found in the released core, A1 to A7 by directed
inputs worked through it, each with its failing case, and A8 in its
constraints. Each fix of A1 to A7 came with a test that fails on the
release RTL and passes on the fixed one. A8 is covered by the unit
layouts.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A store whose ReadUnique is answered with an error is asked for
       again at the SQ head after every error answer, so a following FENCE
       waits forever and the bus error interrupt is never taken. A store
       whose address step's ownership request fails before its group
       completes is not marked and takes no fault.
     - high
     - The SQ head drops a completed store when the fill that ends its
       ownership request has an error, and the D-cache writes the record.
       Each SQ entry records the MSHR of its address step's ownership
       request. An error fill of that MSHR marks the store, which sends a
       store access fault for its slot on an idle finish bus while its
       group has not completed, and the completion table holds the head
       group while such a report waits. A report that meets its group's
       completion is dropped, and the store then asks again at the SQ
       head.
     - ``tb_lsu_bus_error`` (the head discard, precise faults in U, HS,
       V=1 and through a scalar replay, and 60 stores racing their
       completion), top-level ``store_error_head`` and
       ``store_error_fault`` in M mode and ``s_sv39``
   * - A2
     - A taken 2-byte BTB entry at a chunk's last halfword over a 4-byte
       instruction (after FENCE.I, under another ASID, or at an address
       whose BTB tag aliases): F2 resteers F0 to the tail chunk, F0 skips
       that chunk as past the entry, and fetch loops.
     - high
     - On a resteer F2 tells F0 that a branch tail is pending, and F0
       fetches that chunk as the entry's last one before going to the
       target. The bound checker asserts that the first chunk after a
       resteer is the one F2 expects.
     - ``tb_ifu_btb_length`` (13 pairs each way, cold and warm), top-level
       ``fetch_chunk_end`` and ``vm_fetch_chunk_alias`` in ``s_sv39`` and
       ``s_sv48``
   * - A3
     - A CSRRS or CSRRC of ``mip`` or ``sip`` while an S-level interrupt
       input is high writes the input's bit back as if software had set
       it, so S mode can never clear SEIP or STIP.
     - high
     - A set or clear of ``mip`` or ``sip`` starts from the bits software
       wrote, not from the value read with the inputs.
     - ``tb_gct`` (every form on ``mip`` and ``sip`` with each input
       high), ``tb_gct_hyp`` (``mip``, ``sip``, ``hip``, ``hvip``,
       ``vsip``), top-level ``irq_mip_latch``
   * - A4
     - An FP op after a branch in the same group finishes with a flag
       before the branch resolves as mispredicted. The trim removes the op
       but its flag stays in the group's field and reaches ``fflags``.
     - high
     - Each entry keeps the flags of slot 0 and those of slots 1 and 2
       apart. A mispredict clears the second field, which holds exactly
       the flags of the slots it trims, because a group holds at most one
       branch and a branch raises no flag (asserted by the checker).
     - ``tb_gct`` (finishes before, with and after the trim, the branch in
       each slot), top-level ``fflags_trim``
   * - A5
     - A host leaf whose page lies above 48 bits gives an access fault even
       when its permissions refuse the access, where the privileged
       architecture raises the page fault first.
     - medium
     - The walker checks such a leaf against the access and gives the page
       fault of a refusal. A fetch joins only a walk of the same access,
       and fault records answer only an access with the same check.
     - ``tb_mmu``, ``tb_mmu_rand``, ``tb_mmu_hyp`` (wide leaves at every
       level and refusal), top-level ``vm_fault_wide_leaf`` in ``s_sv39``
       and ``s_sv48``
   * - A6
     - A line prefetch ties up the second miss buffer, and a predicted-taken
       target that reaches P2 then is dropped. While the IDU holds fetch,
       P0 never gets a cycle to probe a waiting target.
     - low
     - A candidate waits in P2 until a buffer is idle, the other holds
       no prefetch and no demand miss waits, and the latest next line and
       the latest hint wait side by side. During an IDU hold P0 probes
       beside the held F1 chunk, whose row is read again.
     - ``tb_ifu_prefetch`` (a hint behind the next line of a held demand
       fill, a hint during an IDU hold), top-level ``prefetch_target`` and
       ``prefetch_target_hold``, whose bus order the L2 model checks
   * - A7
     - The boundary checker expects ARLEN + 1 beats for CleanUnique, which
       ACE answers with one transfer, and the BPU checker rejects a fetch
       block that ends at the top of the address space.
     - low
     - The checker expects one transfer for a dataless read and measures a
       block's length modulo 2^64. The L2 model answers CleanUnique with
       one transfer.
     - ``make dv-selftest``, ``tb_bpu_wrap``, top-level
       ``coh_clean_unique@clean_unique``, ``fetch_top_page`` and
       ``vm_fetch_top_page``
   * - A8
     - The unit layouts put 500 ps on every port, so a path between two
       units could take 3.8 ns of the 2.5 ns period while both layouts
       passed, and neither side guaranteed hold.
     - medium
     - Every net between units has one budget, split between its driver's
       output delay and its receivers' input delay so that the two add up
       to 2,500 ps, the period less the 100 ps setup margin plus 100 ps for
       the wire. A net on a path through a unit has its own split. Minimum
       delays are 0 ps on both sides, and ports have a driving cell and a
       load (layout note, Constraints).
     - ``make pnr UNIT=name`` of every unit to these budgets: nine units
       pass, and the DCU and the LSU miss setup at WC (layout note,
       Results)
