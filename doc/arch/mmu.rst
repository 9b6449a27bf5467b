Memory management unit (enc_mmu)
================================

The MMU translates the virtual addresses of loads, stores and fetch in Sv39
and Sv48, and those of V=1 accesses in two stages, a VS stage of Bare, Sv39
or Sv48 under a G stage of Bare, Sv39x4 or Sv48x4. It checks physical
memory protection (PMP) on every access the core makes. It holds these
structures:

.. list-table::
   :header-rows: 1

   * - Structure
     - Organisation
     - Pages
     - Storage
     - Replacement
   * - DTLB, one copy per load pipe
     - 64 entries, 32 sets of 2 ways, index VA bits 16:12
     - 4 KiB host and guest pages
     - 1R1W array per copy, valid, global, guest and piece bits in flops
       (shared)
     - invalid way first, else a round-robin bit per set
   * - Superpage DTLB
     - 16 entries, fully associative
     - 2 MiB and 1 GiB host and guest pages, pieces of 512 GiB
     - flops, two lookup ports
     - invalid entry first, else a 4-bit round-robin pointer
   * - L2 TLB
     - 512 entries, 128 sets of 4 ways, index VA bits 18:12
     - 4 KiB host and guest pages, 4 KiB G-stage pages
     - 1R1W array, valid, global, piece and kind bits in flops
     - invalid way first, else a 2-bit round-robin counter per set
   * - PTE cache
     - 16 non-leaf entries, fully associative
     - S-, VS- and G-stage table pointers of every level
     - flops
     - invalid entry first, else a 4-bit round-robin pointer
   * - Walkers
     - 2, each with one PTE read in flight
     -
     - flops
     -
   * - PMP
     - 16 entries
     -
     - flops
     -

The ITLB (32 entries, fully associative, 4 KiB, 2 MiB, 1 GiB pages and
pieces of 512 GiB) sits in the IFU as ``enc_ifu_itlb`` and is filled from
the MMU. Every lower-numbered invalid entry is taken before any valid one is
replaced, and where two entries match the lowest-numbered way or entry is
used. ASIDs are 16 bits and VMIDs 14 bits wide. Every entry carries its
ASID and global bit, and a guest entry its VMID (see Guest lookups).

A host access (V=0) is translated when ``satp.MODE`` is Sv39 or Sv48 and
the effective privilege is S or U. A V=1 access always takes both stages
of ``vsatp`` and ``hgatp``, either of which may be Bare. The effective V
and privilege of a load or store are ``gct_csr.ls_virt`` and
``gct_csr.ls_priv``, which the GCT derives from ``mstatus.MPRV``, ``MPV``
and ``MPP``, and an HLV, HLVX or HSV is a V=1 access at ``hstatus.SPVP``.
Fetch uses ``gct_csr.priv`` and V. With translation off the physical
address is the virtual address.

Load pipes
----------

Each pipe sends ``lsu_mmu_req`` in A0. The DTLB copy of that pipe is read at
the end of A0, and in A1 the MMU compares both ways, the superpage DTLB and
the two fault records, and checks the leaf. The result is registered and
sent on ``mmu_lsu_resp`` in A2. PMP is checked in A2 on the registered
physical address, and its fault is merged into ``exc`` in the same cycle,
so ``exc`` is later in A2 than the other fields. A DTLB hit therefore adds
no cycle and the load-to-use latency stays 4 cycles.

.. list-table:: ``mmu_lsu_resp`` in A2
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - the request was valid in A0
   * - ``miss``
     - translation on (for V=1, either stage not Bare) and no earlier
       fault, and one of these: no DTLB, superpage DTLB or fault-record
       hit, a guest entry hit whose G-stage bits refuse the access, or a
       fence running (from its request until done)
   * - ``paddr``
     - physical address (the virtual address bits 47:0 with translation
       off)
   * - ``exc``
     - page, guest-page or access fault, see the fault priorities below.
       The cause follows the access (load or store), and a PMP fault is
       merged in A2
   * - ``htrap``
     - with a guest-page fault, ``pte_read`` (met on a VS-stage PTE read)
       and ``gpa_shift`` (guest physical address shifted right by two).
       ``gva`` is left clear, and the LSU sets it
   * - ``io``
     - ``paddr`` is below 0x8000_0000

A load with ``miss`` set is rejected by the LSU for a TLB miss, and the
MMU takes its virtual page into the miss slot of that pipe at the end of A2.
The slot is free when it is empty or when its own request ends in that
cycle. A miss that finds its slot taken is not queued, and its access waits
for the end of the request in the slot.

An STA with ``miss`` set is held in the LSU's retry entry of its pipe and
sent again through LS1 at the next ``mmu_lsu_fill``, taking the slot as a
PTE read does when no PTE read wants it. When that entry is taken, the STA
finishes instead with the internal cause of an ordering flush, so its group
is refetched at the head of the GCT, by which time the walk has normally
filled the DTLB.

``mmu_lsu_fill`` is high for one cycle whenever a request from a load-pipe
slot ends, whether it filled a DTLB or ended in a fault, and once after
every fence. Every load rejected for a TLB miss recycles on it. The
DTLB arrays are written at the end of that cycle, so the recycled load,
which reaches A1 at least four cycles later, finds the entry. A fault
result is written into one of two fault records, and the recycled load then
takes the fault. The records are cleared by ``gct_flush`` and by every
fence.

Misses and the L2 TLB
---------------------

There are three miss slots: fetch, LS0 and LS1. A pending slot asks for an
L2 TLB lookup, and one lookup starts a cycle, with fetch first, then LS0,
then LS1.

.. list-table:: Miss timing from the A2 of a missing load (cycle 0)
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - miss answered, slot written at the end of the cycle
   * - 1 (M0)
     - lookup chosen, L2 TLB set read
   * - 2 (M1)
     - tag compare of 4 ways, PTE cache and walk-join compare
   * - 3 (M2)
     - L2 TLB hit: DTLB fill and ``mmu_lsu_fill``
   * - 3
     - L2 TLB miss: the walk starts, or the slot joins a walk in flight

The fill stage takes one result a cycle: a finished walk first, then a
fetch answer that needed no walk, then an L2 TLB hit. A hit that loses goes
back to wait for another lookup, so the walkers always drain. The L2 TLB
hit latency is therefore three cycles from the A2 of the miss to the fill,
when the slot wins its lookup at once and no walk ends in that cycle.

On an L2 TLB miss a host load or store slot joins a walk in flight for the
same page and ASID. A guest slot and the fetch slot join only a walk of the
same access (the same ``walk_check_t``), because the fault of such a walk
depends on the access. A load or store that joined a walk which faults for
another access finds no fault record of its own and misses again.
Otherwise the slot takes a free walker, and with both walkers busy it waits
until one ends and looks up the L2 TLB again.

Page walks
----------

A walker starts at the level the PTE cache allows. Every non-leaf PTE it
reads is written into the PTE cache. It issues one PTE read at a time on
``mmu_lsu_walk_req``. The PTE address is PMP-checked as an S-mode read on
both of its granules before the read is sent. The LSU reads the doubleword
through LS1 as a cached load (a D-cache miss goes out as
ReadNotSharedDirty) and answers on ``lsu_mmu_walk_resp`` with the walker's
``id``. The response is checked in the cycle after it arrives, and the next
read goes out in the cycle after that. A PMP refusal, a PTE address above
48 bits or ``err`` in the response ends the walk with an access fault. A
walk discarded by a fence waits for the answer of a read already taken,
even one taken in the cycle of the fence, so no late answer reaches the
next walk of that walker.

In the LSU a PTE read claims LS1 one cycle before IS, in place of a
recycled load, and is announced on ``lsu_isu_recycle`` with no destination.
It enters A0 two cycles after IS with its physical address and asks the
MMU nothing. A D-cache hit answers in A3, and the response reaches the MMU
one cycle later. A miss goes to the DCU as a load miss and the read is
sent again when its MSHR's fill completes. A set mispredict or a bank
conflict sends it again at once, and a fill that ends with an error
answers with ``err``. A read sent again after a set mispredict names the
way its tags hit (``way_valid`` and ``way`` of ``dc_req_a0_t``), so the
D-cache reads that way and leaves its predictor alone. Without this, the
two walkers' reads and a recycled load with the same predictor hash but
another way kept retraining the predictor for each other, and the walks
never ended. PTE reads are not killed by flushes and never search the SQ or
the LQ.

.. list-table:: Walk latency
   :header-rows: 1

   * - Part
     - Cycles
   * - from the L2 TLB miss (M1) to the first PTE request
     - 1
   * - each level read: request accepted to response
     - the LS1 read latency, R
   * - response to the next request, or to the fill stage
     - 2
   * - fill stage to ``mmu_lsu_fill`` and the DTLB write
     - 1

R is 8 cycles for a D-cache hit with no bank conflict or set mispredict.
The read is accepted in cycle 0, claims LS1 in cycle 1 and is in IS in
cycle 2, A0 in cycle 4 and A3 in cycle 7, and ``enc_lsu_walk`` registers
the answer, so the response reaches the MMU in cycle 8. A read waits one
more cycle for the claim when the other walker's read claims LS1 in the
same cycle. This figure is derived from the pipeline stages. ``make
test-units`` does not report it. A monitor of the walker port bound into
``tb_mmu_lsu`` for one run on seed 1, which is not part of the test, saw
97 of 187 PTE reads answered in 8 cycles, 30 in 15 after one more pass
through LS1, and the rest after D-cache misses.

With a free walker and no wait for the lookup, a walk of n levels ends with
the fill n x (R + 2) + 4 cycles after the A2 of the miss. An Sv39 walk with
a PTE cache miss has three levels, an Sv48 walk four, and a PTE cache hit
removes the levels above the entry it found. With R = 8 a cold Sv39 walk
fills after 34 cycles and a cold Sv48 walk after 44.

The walk ends with a page fault, which is not cached, when a PTE has V
clear, has R clear and W set, has any of bits 63:54 set, is a non-leaf PTE
at level 0, or is a non-leaf PTE with D, A or U set. A leaf ends it with a
page fault when A is clear or the superpage is misaligned (PPN bits below
its level not zero). A leaf whose PPN has any of bits 43:36 set ends it with
an access fault. Otherwise the walk fills:

* the L2 TLB, for a 4 KiB page;
* the DTLB of both pipes or the superpage DTLB, when a load-pipe slot is
  among its requesters;
* the ITLB, when the fetch slot is among its requesters.

The global bit of the entry is set when any PTE on the path has G set. A
512 GiB Sv48 page is entered as the 1 GiB piece that holds the address,
marked as a piece. A leaf with D clear is entered, and a store through it
takes a page fault. The hardware never writes A or D.

Nested walks
------------

A miss whose context has kind guest is walked in both stages by one
walker. The walker reads the VS-stage tables of ``vsatp`` at guest physical
addresses and translates each of those addresses in the G stage of
``hgatp`` before it reads the PTE. After the VS-stage leaf it translates
the final guest physical address the same way. Every read of either stage
goes out on ``mmu_lsu_walk_req`` one at a time, is PMP-checked as an S-mode
read and is read through LS1 as for a host walk. The slot records
``vsatp``, ``hgatp``, ``vsstatus.SUM`` and both MXR bits when it takes the
miss, so a walk started later uses the registers its context was built
from.

For each G-stage translation the walker asks for a lookup of the guest
physical page with kind G-stage and its VMID. The lookup uses the M0 and M1
stages of the miss slots, with the walkers ahead of every slot and taking
turns between themselves, so a walker waits at most one cycle for the
other and never for a slot. In M1 the L2 TLB gives a G-stage entry, which
translates the page at once. Otherwise the PTE cache gives the deepest
G-stage table it holds for the page, or the walk starts at the root of
``hgatp``. The root of Sv39x4 and Sv48x4 is 16 KiB with an 11-bit index
(guest physical bits 40:30 and 49:39), and the two low bits of the root's
page number are ignored. A walk never waits for a slot, while a slot may
wait for the walkers' lookups. A walk can wait on the other walk in two
places, the lookup for at most one cycle and ``mmu_lsu_walk_req`` while
the other walker's read is held there until the LSU takes it.

The walker caches what it reads:

* every non-leaf PTE of the S, VS or G stage goes into the PTE cache,
  tagged with its kind and VMID (a VS-stage entry holds the guest physical
  page of the next table),
* every G-stage leaf goes into the L2 TLB as a G-stage entry for the 4 KiB
  guest physical page touched,
* the combined leaf goes into the L2 TLB when it is 4 KiB, and into the
  DTLBs or the ITLB through the fill stage.

What a testbench sees where a fence meets a nested walk, where an HLV and
an ordinary load meet on one page, and where both walkers are on nested
walks with every slot waiting is given in the interface specification
(section Two-stage translation).

Combined leaves
~~~~~~~~~~~~~~~

The fill leaf of a guest walk has kind guest, the VMID and the ASID of the
miss, and the physical page of the 4 KiB page touched.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``size``
     - the smaller of the VS-stage and G-stage leaves, and 4 KiB after a
       G-stage L2 TLB hit. Under ``hgatp`` Bare the VS-stage leaf, under
       ``vsatp`` Bare the G-stage leaf
   * - ``piece``
     - set when ``size`` is smaller than the VS-stage leaf
   * - ``perm``
     - R, W, X, U and D of the VS-stage leaf. Under ``vsatp`` Bare R, W, X
       and D are set and U is set for a U-mode access only, so the lookup
       must not check these bits while ``vsatp`` is Bare
   * - ``gperm``
     - R, W, X and D of the G-stage leaf, all set under ``hgatp`` Bare
   * - ``g``
     - any G bit on the VS-stage path

A G-stage superpage under a 4 KiB guest page is entered as the 4 KiB piece
touched, and a 2 MiB guest page over 4 KiB G-stage pages as the 4 KiB
piece touched with ``piece`` set.

Checks and faults
~~~~~~~~~~~~~~~~~

A guest walk checks both leaves for the access that started it, so that a
miss refused by a hit entry's G-stage bits ends in the guest-page fault
instead of a fill that is refused again. For the same reason a guest miss
joins only a walk of the same page, context and access, and a miss with
``gstage_refused`` set takes no L2 TLB hit, neither for its combined entry
nor for the G-stage entry of its final address. The fetch slot sets it
itself when its L2 TLB hit is a guest entry without G-stage X.

The VS-stage leaf is checked by the privilege rules of the host (see Fault
priority of a host access) with ``vsstatus.SUM`` and the MXR bit of either
status register, and HLVX and fetch need X. A G-stage leaf, and a G-stage
entry of the L2 TLB, is checked as a U-mode access and needs U and A, and:

.. list-table::
   :header-rows: 1

   * - Access
     - G-stage leaf needs
   * - VS-stage PTE read
     - R (MXR does not apply)
   * - load
     - R, or X with ``mstatus.MXR``
   * - store or AMO
     - R, W and D
   * - fetch, HLVX
     - X

A V=1 access raises the first fault of the list below, with the cause of
its kind (instruction, load or store). Items 1 to 3 and 7 are found in A1
and A2, or by the fetch slot and the IFU. Items 4 to 6 are found by the
walk in the order it meets them, and the walk ends at the first.

#. ``vsatp`` is Sv39 or Sv48 and the address is not canonical for it:
   page fault.
#. ``vsatp`` is Bare under Sv39x4 or Sv48x4, and any of bits 63:41 or
   63:50 is set: guest-page fault, with ``pte_read`` clear.
#. Both stages are Bare and any of bits 63:48 is set: access fault.
#. For each VS-stage level, from the root or from the table the PTE cache
   gives:

   a. the G-stage translation of the PTE's guest physical address, by the
      steps of item 6 with the leaf needing R. Its faults are guest-page
      faults with ``pte_read`` set, or access faults;
   b. a PMP refusal of the PTE read, a PTE address above 48 bits, or
      ``err`` in the response: access fault;
   c. the PTE not valid, W set without R, any of bits 63:54 set, or a
      non-leaf PTE at level 0 or with D, A or U set: page fault.

#. The VS-stage leaf is misaligned, has A clear or refuses the access:
   page fault. Under ``hgatp`` Bare a leaf page above 48 bits is then an
   access fault.
#. The final guest physical address is translated in the G stage:

   a. any bit above bit 40 (Sv39x4) or bit 49 (Sv48x4) set: guest-page
      fault;
   b. a G-stage L2 TLB entry that refuses the access: guest-page fault.
      Without an entry, each G-stage read is taken as in items 4b and 4c,
      with an access fault for the read and a guest-page fault for the PTE;
   c. the G-stage leaf is misaligned, has A or U clear, or refuses the
      access: guest-page fault;
   d. the G-stage leaf's page lies above 48 bits: access fault.

#. PMP refuses a granule of the final physical address at the access's
   privilege, or an entry matches it only in part: access fault.

On a TLB hit the entry's VS-stage bits give item 5 at once, and a refusal
by its G-stage bits makes the access walk for item 6 (see Checks on a hit).
A fault record answers items 4 to 6 with the fault of the walk it keeps.

With a guest-page fault ``fill_gfault_o.gpa_shift`` holds the guest physical
address shifted right by two, and ``pte_read`` is set when the address was
that of a VS-stage PTE (Design review, section Hypervisor extension, finding
H3). For a VS-stage PTE the address is exact. For the final address bits 9:0
are zero, because the walk has only the page. The offset of the final
address is that of the virtual address, under a VS-stage leaf and under
``vsatp`` Bare alike, so the fault record puts VA bits 11:2 there in A1 and
the ITLB puts bits 11:2 of the fetch address there when its record answers.
A guest fetch under ``vsatp`` Bare with any of bits 63:50 set is answered by
the fetch slot with a guest-page fault without a walk. The load pipes must
answer that case themselves, because a virtual page number holds bits 49:12
only.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - G-stage lookup, request to the next request or the walk's end
     - 2, and 1 more when the other walker's lookup goes first
   * - PTE read of either stage, request to the next request or the
       walk's end
     - R + 2
   * - from the L2 TLB miss (M1) to the first request
     - 1

A walk of N reads and k lookups ends with the fill N x (R + 2) + 2k + 4
cycles after the A2 of the miss, when it never waits for the port. Each
VS-stage level with empty caches costs one lookup and the G-stage reads
of its PTE address, then its own read. With empty caches a guest walk makes
these reads, and the cycles follow from the model with R = 8, the D-cache
hit latency derived under Page walks:

.. list-table::
   :header-rows: 1

   * - Guest mode under G-stage mode
     - Reads
     - Lookups
     - Cycles with R = 8
   * - Sv39 under Sv39x4
     - 15
     - 4
     - 162
   * - Sv48 under Sv48x4
     - 24
     - 5
     - 254
   * - Bare under Sv39x4 or Sv48x4
     - 3 or 4
     - 1
     - 36 or 46
   * - Sv39 or Sv48 under Bare
     - 3 or 4
     - 0
     - 34 or 44

The caches cut most of this. When the VS-stage tables of a guest sit in
one 2 MiB guest physical region, the PTE cache holds the G-stage table of
that region after the first walk, and each later table page costs one
G-stage read until its own G-stage entry is in the L2 TLB.

L2 TLB and PTE cache tags
~~~~~~~~~~~~~~~~~~~~~~~~~

The fields of both are given in the entry formats under Guest lookups. An
L2 TLB lookup compares the kind first, then the VMID for guest and G-stage
entries and the ASID for host and guest entries unless the entry is
global. Host compares leave out VA bits 49:48, which repeat bit 47 in a
canonical address, so a host page has one entry whether its miss or fence
carried those bits or zeros. A G-stage entry has no ASID and no global
bit, so a guest virtual lookup never hits one and a guest physical lookup
never hits anything else. The PTE cache compares kind, VMID and ASID the
same way, with the deepest match first.

Nested walk checks
~~~~~~~~~~~~~~~~~~

``enc_mmu_walker_chk`` asserts that within three cycles of an accepted
start or of any answer, a read's or a lookup's, whichever stage the walk is
in, the walk is done, killed back to idle, or asks for its next read or
lookup. It also asserts at most 24 reads and 5 lookups a walk, that a
lookup is held until granted and that a walk starts only in an idle walker.
The proof ``mmu_walker`` proves the bound, the limits and one read in
flight on the full walker with the PMP check cut free, every PTE value,
start and lookup answer free, and a lookup answered in the cycle after its
grant unless a kill comes then. The checker asserts these assumptions too:
a read answer comes only while a read is in flight, a granted lookup is
answered in the next cycle unless killed, and a grant comes only with a
lookup. The proof is unbounded (``abc pdr``) and takes 8 s of processor
time. Its cover task, of depth 84, reaches a start whose first step waits a
cycle at step 2, the last cycle of the step bound at step 5, the fifth
lookup at step 22 and the 24th read at step 81, so each limit is exact.

``enc_mmu_l2tlb_chk`` keeps the kind and VMID of every L2 TLB fill and
asserts that a hit has the kind of its lookup, and its VMID unless the
lookup is a host one. The proof ``mmu_l2tlb`` proves the same on the full
L2 TLB for one set chosen freely at reset, whose array words are kept by a
stand-in RAM while every other set reads free data. Fills, lookups, fences
and sweeps are free. Invariants in the harness tie the set's flops, array
words and M1 samples to the harness's record, and k-induction (``smtbmc``
with yices, depth 4) proves it in 24 s. With the kind or the VMID
compare taken out of the lookup it finds a hit of the wrong kind or VMID
at step 3. Its cover task, of depth 5, reaches a hit of every kind in the
tracked set at step 3.

``enc_mmu_ptec_chk`` keeps the tag of every PTE cache write and asserts
that a match has the kind of its lookup, its VMID unless the lookup is a
host one, and its ASID unless the lookup is a G-stage one or the entry is
global. The proof ``mmu_ptec`` proves the same on the full PTE cache for
one entry chosen freely at reset, with lookups, writes and fences free.
k-induction (``smtbmc`` with yices, depth 2) proves it in 4 s, and its cover
task, of depth 6, reaches a match of every kind in that entry by step 3.
With any of the three compares taken out of a copy of the cache, a bounded
run of the harness fails at step 2. In simulation the checker fires on the
copies without the kind or VMID compare in ``tb_mmu_hyp`` and
``tb_mmu_hyp_rand``, and on the one without the ASID compare in ``tb_mmu``.

Fault priority of a host access
-------------------------------

A host access (V=0) raises the first fault of this list. The MMU reports
the cause for the access's kind (instruction, load or store).
Misalignment is found by the LSU before the MMU. The list for a V=1
access is under Nested walks (Checks and faults).

#. Translation on and the address not canonical: page fault. Sv39 requires
   bits 63:39 equal to bit 38 and Sv48 bits 63:48 equal to bit 47.
#. Translation off and any of bits 63:48 set: access fault.
#. A fault record of the page, which keeps the fault of a walk after a
   miss: the recorded page or access fault.
#. The leaf refuses the access: page fault. A load needs R, or X with
   ``mstatus.MXR``. A store needs W and D. Fetch needs X. U mode needs U
   set. S mode may not fetch from a page with U set, and may load or store
   there only with ``mstatus.SUM``.
#. The leaf allows the access but its page lies above 48 bits: access
   fault.
#. PMP refuses any 4-byte granule of the access at the effective
   privilege, or an entry matches the access only in part: access fault.

A host leaf is normally checked from its TLB entry. A leaf whose page lies
above 48 bits enters no TLB, so the walker checks it against the access
that started the walk (``walk_check_t``) and ends with the page fault of
item 4 or the access fault of item 5.

Faults are precise. The LSU reports the virtual address as ``tval``, and
the GCT writes it into ``mtval`` or ``stval``.

A write to ``satp`` or to the ``mstatus`` fields that change translation
(SUM, MXR, MPRV, MPP) ends with a refetch, so every younger access is
translated under the new state. The MMU reads ``gct_csr`` for each lookup.
Entries are tagged with their ASID and not with the mode, so software must
fence after it reuses an ASID with another mode or table, as the privileged
architecture requires.

Fetch
-----

The ITLB (``enc_ifu_itlb``) is looked up in F0, ahead of the I-cache array
read, because set bit 12 of the I-cache lies above the page offset and is
taken from the physical address. A hit gives the PPN and the X and U checks
at once, so a hit adds no cycle. A non-canonical address or a refused leaf
gives an instruction page fault, which travels with the chunk and comes
before the access faults of I/O space and PMP.

On a miss F0 does not issue, and the IFU sends ``ifu_mmu_itlb_req``. It
holds the request, and may change its address, until a fill for the page
it wants arrives. The MMU takes the request into the fetch slot when the
slot is empty and no fence is running. A non-canonical address is answered
at once with an instruction page fault. With translation off the fill is a
4 KiB page equal to the address with R, W, X and G set and U equal to the
mode being U, so the IFU's checks pass.

.. list-table:: ``mmu_ifu_itlb_fill``, one cycle
   :header-rows: 1

   * - Field
     - Value
   * - ``vaddr``
     - the address the slot took
   * - ``ppn``, ``size``
     - the page; ``PAGE_512G`` means a marked 1 GiB piece
   * - ``r``, ``w``, ``x``, ``u``, ``g``
     - the leaf's bits (of the VS stage for a guest entry), ``g``
       including the path
   * - ``asid``
     - ASID the walk used
   * - ``virt``
     - guest entry
   * - ``vmid``
     - VMID the walk used, zero for a host entry
   * - ``piece``
     - the entry is smaller than its VS-stage or host leaf, including a
       1 GiB piece of a 512 GiB page
   * - ``exc``
     - instruction page fault, instruction guest-page fault or
       instruction access fault from the walk; nothing is installed then
   * - ``htrap``
     - with an instruction guest-page fault, ``pte_read`` and
       ``gpa_shift`` as for the load pipes, and ``gva`` set with any fault
       of a guest fetch

The ITLB keeps the fault of a failed fill in one record, which answers the
next lookup of that page at the same privilege with the fault. A guest walk
checks the VS-stage U bit at the privilege of the fetch that started it, so
the record also keeps the privilege. A restart of fetch or a fence clears
the record. A fault that arrives in or after the cycle of a restart, from a
walk requested before it, is not recorded, because the restart can have
changed the privilege. The fetch then misses again and walks anew.
``mmu_ifu_sfence`` removes ITLB entries by the rules of Fences in the cycle
it arrives.

``mmu_ifu_pmp_fault`` is combinational from ``ifu_mmu_pmp``, which names a
16-byte fetch chunk, and has one bit for each 4-byte granule of the chunk.
A bit is high when the PMP refuses execution of its granule at
``gct_csr.priv``, or the chunk is below 0x8000_0000. The IFU faults a packet
whose first granule is refused. When a later granule is refused, it ends
the packet before that granule, marks it with ``pmp_cut`` and fetches the
chunk again from there, so the fault is taken by the instruction that
reaches the granule and by no instruction before it. A 4-byte instruction
whose second half lies in the refused granule takes the fault too, with
the granule's address as the trap value, as the privileged specification
gives it for an instruction that straddles into a faulting access.

Guest lookups
-------------

With the hypervisor extension an access of V=1 is translated by the VS
stage (``vsatp``) and then by the G stage (``hgatp``). The TLBs hold
combined entries, which map a guest virtual page straight to a physical
page, so a guest access that hits takes the same cycles as a host access.
The load-to-use latency stays at 4 cycles in VS and VU mode. No entry holds
a guest physical address.

Each load-pipe request carries its context in ``lsu_mmu_req.ctx``: ``virt``,
the privilege the access is checked at and ``hlvx``. An ordinary access has
the load-store V and privilege, and an HLV, HLVX or HSV has V=1 and the
privilege in ``hstatus.SPVP``. The lookup turns the context into a tag:

.. list-table:: Lookup context (``tctx_t``)
   :header-rows: 1

   * - Access
     - Kind
     - VMID
     - ASID
   * - ``virt`` clear
     - host
     - 0
     - ``satp.ASID``
   * - ``virt`` set
     - guest
     - ``hgatp.VMID``
     - ``vsatp.ASID``

An entry hits when it is valid, its kind equals the lookup's, its VMID and
page number match, and it is global or its ASID matches. Host entries are
written with VMID 0, so the tag, VMID and ASID of a DTLB way form one
compare of about 62 bits in a balanced tree. A host access takes its
privilege from ``gct_csr.ls_priv``, which equals the context's for every
ordinary access.

Entries
~~~~~~~

.. list-table:: Entry formats
   :header-rows: 1

   * - Structure
     - In the array
     - In flops
   * - DTLB
     - tag (VPN above the 5 set bits), VMID, ASID, PPN, R W X U D, G-stage
       R W X D
     - valid, global, guest, piece
   * - Superpage DTLB
     -
     - valid, global, guest, piece, 1 GiB or 2 MiB, VPN, VMID, ASID, PPN,
       R W X U D, G-stage R W X D
   * - ITLB
     -
     - valid, global, guest, piece, size, VPN, VMID, ASID, PPN, X, U
   * - L2 TLB, host and guest
     - tag (VPN above the 7 set bits), VMID, ASID, PPN, R W X U D, G-stage
       R W X D
     - valid, global, piece, kind
   * - L2 TLB, G-stage
     - tag (guest physical page above the 7 set bits), VMID, PPN, R W X U
       D of the G-stage leaf
     - valid, kind
   * - PTE cache
     -
     - valid, kind, VMID, ASID, global, level, VPN or guest physical page,
       PPN of the next table

A VPN holds ``VPN_W`` = 38 bits, VA bits 49:12, because a guest address
under ``vsatp`` Bare and Sv48x4 has 50 bits. The G-stage bits of a host
entry are zero and are not read.

The page size of a combined entry is the smaller of its two leaves. A leaf
of 4 KiB fills the DTLB of both pipes, a larger one the superpage DTLB, and
a 512 GiB leaf is held as the 1 GiB piece touched. The piece bit comes from
the walk's leaf and marks an entry that is smaller than its VS-stage or host
leaf.

The ITLB keeps no G-stage bits. A fetch walk checks the G-stage X and U bits
itself and answers a refusal with an instruction guest-page fault, so every
guest entry in the ITLB allows execution in the G stage. An L2 TLB entry may
have been made by a load or store, so an L2 TLB hit of the fetch slot on a
guest entry with G-stage X clear is not used. The slot walks as a refused
miss (``gstage_refused`` set), and the walk returns the guest-page fault.

Modes
~~~~~

A host access is translated as in the sections above. A V=1 access always
takes both stages, either of which may be Bare:

.. list-table:: Guest access by mode
   :header-rows: 1

   * - ``vsatp``
     - ``hgatp``
     - Lookup
   * - Bare
     - Bare
     - none, the physical address is the address, and an address with any
       of bits 63:48 set takes an access fault
   * - Bare
     - Sv39x4, Sv48x4
     - the address is a guest physical address and must have bits 63:41
       (Sv39x4) or 63:50 (Sv48x4) clear. Otherwise it takes a guest-page
       fault at once, with the address shifted right by two as
       ``gpa_shift``
   * - Sv39, Sv48
     - any
     - the address must be canonical for the ``vsatp`` mode, as on the host

Checks on a hit
~~~~~~~~~~~~~~~

A hit is checked in this order:

#. The VS-stage bits (host bits for a host entry) by the host rules, at the
   context's privilege. For V=1 SUM is ``vsstatus.SUM``, and a load may use
   X when ``vsstatus.MXR`` or ``mstatus.MXR`` is set. HLVX needs X in place
   of R. A refusal is a page fault at once. Under ``vsatp`` Bare there is no VS
   stage and these bits are not checked, so one entry serves VS and VU.
#. The G-stage bits of a guest entry. A load needs R, or X with
   ``mstatus.MXR``. HLVX needs X, and a store needs W and D.

A refusal by the G-stage bits is answered with ``miss``. The miss request
has ``gstage_refused`` set, so the walk side skips L2 TLB hits and walks,
and its walk returns the guest-page fault with the guest physical address.
The refused entry is invalidated a cycle after the lookup. A walk that finds
the G-stage PTE changed fills a new entry, and the old one would otherwise
stay beside it and refuse again.

.. list-table:: Miss request per load pipe (``miss_req_t``), from A2
   :header-rows: 1

   * - Field
     - Value
   * - ``vpn``
     - VA bits from 12 up
   * - ``ctx``
     - the lookup context
   * - ``priv``, ``store``, ``hlvx``
     - the access
   * - ``gstage_refused``
     - a guest entry hit and its G-stage bits refused the access

Fault records
~~~~~~~~~~~~~

Each of the two fault records keeps the walk's result (page, access or
guest-page fault), kind, VMID, ASID, VPN and the ``gfault_t`` of a
guest-page fault. A record matches an access by the same rule as an entry,
without the global bit. A guest walk checks both leaves for the access that
started it, and a host walk checks a leaf whose page lies above 48 bits.
A record therefore also keeps the walk's ``walk_check_t`` (privilege,
store, HLVX, SUM and both MXR bits) and answers only an access whose check
is the same. SUM is ``vsstatus.SUM`` in a guest check and ``mstatus.SUM``
in a host check. Any other access of the page misses and walks for its own
verdict, because a store's or an HLVX's fault says nothing about a load of
the same page. A guest-page
fault is answered with cause 21 for a load and 23 for a store, and
``mmu_lsu_resp.htrap`` carries ``pte_read`` and ``gpa_shift``. The LSU fills
``gva``. The guest-page fault found at once under ``vsatp`` Bare has
``pte_read`` clear.

Guest fetch
~~~~~~~~~~~

The ITLB is looked up with the fetch context. Fetch is translated when V=0
with ``satp`` on below M, and when V=1 unless both stages are Bare. The
guest physical address check under ``vsatp`` Bare is made in F0 as for
loads, with cause 20. The ITLB's fault record keeps the trap values
with the cause, and the IFU passes them to the GCT with the fault (see
Instruction fetch unit).

Fences
------

``gct_mmu_sfence`` is valid for one cycle with the fence's kind and
operands. The GCT sends it once the SQ is empty, and waits for
``mmu_gct_sfence_done``, which is high for one cycle.

.. list-table:: Fence kinds
   :header-rows: 1

   * - Kind
     - Sent for
     - Entries removed
   * - ``SFENCE_HOST``
     - SFENCE.VMA in HS or M
     - host entries, by the forms below
   * - ``SFENCE_GUEST``
     - SFENCE.VMA in VS, HFENCE.VVMA
     - guest entries of ``vmid``, by the forms below
   * - ``SFENCE_GSTAGE``
     - HFENCE.GVMA, and a write that changes ``vsatp.MODE`` or
       ``hgatp.MODE`` to or from Bare
     - every guest and G-stage entry of ``vmid`` with ``has_vmid``, else
       of every VMID. The address is not looked up.

.. list-table:: Forms of a host or guest fence
   :header-rows: 1

   * - Form
     - Entries of the kind removed
   * - no address, no ASID
     - all
   * - no address, ASID
     - entries of that ASID without the global bit
   * - address, no ASID
     - entries whose page holds the address
   * - address and ASID
     - entries whose page holds the address, of that ASID, without the
       global bit

A fence with an address also removes every piece entry that its kind,
ASID and VMID name, whatever the piece's address, because a piece can sit
in another set than the address fenced. The DTLB holds ASIDs and VMIDs in
its arrays, so it removes every piece entry of the fence's kind from its
flops in the first cycle and needs no set read. The write of ``vsatp`` or
``hgatp`` to or from Bare takes effect without a fence in the
architecture, so the GCT sends a G-stage fence of every VMID for it
(Design review, section Hypervisor extension, finding H1). Every fence
clears both fault records and the ITLB's record.

The L2 TLB keeps the VMID in the array, so the clears it makes in the
fence's first cycle go by kind and cover every VMID. The PTE cache keeps
the VMID in flops and clears only the VMID named.

.. list-table:: Fences on the walk side
   :header-rows: 1

   * - Fence
     - L2 TLB
     - PTE cache
   * - host, no address or ASID
     - every host entry, first cycle
     - S-stage entries
   * - host, ASID only
     - the sweep by ASID
     - S-stage entries
   * - host with an address
     - its set by address (and ASID), and every host piece entry in the
       first cycle
     - S-stage entries
   * - guest, no address or ASID
     - guest entries of every VMID in the first cycle, then the sweep
     - VS-stage entries of its VMID
   * - guest, ASID only
     - the sweep by VMID and ASID
     - VS-stage entries of its VMID
   * - guest with an address
     - its set by VMID, address (and ASID), and guest piece entries of
       every VMID in the first cycle
     - VS-stage entries of its VMID
   * - G-stage, with or without a VMID
     - guest and G-stage entries of every VMID in the first cycle, then
       the sweep
     - VS- and G-stage entries of its VMID, or of every VMID

In the L2 TLB the sweep of a guest fence naming nothing and of a G-stage
fence finds nothing left to clear after the first cycle, but it still
reads all 128 sets, so these fences take 129 cycles. The DTLB's part of
the same sweep clears the guest entries of the VMID named. The G-stage
fence of every VMID after a Bare switch removes every guest entry of the
TLBs, every G-stage entry of the L2 TLB and every VS- and G-stage entry of
the PTE cache in its first cycle.

The fence runs in this order:

#. In the cycle of the request every walk in flight is marked discarded,
   also in its G-stage part, so nothing it reads fills a TLB or the PTE
   cache. Every miss slot is emptied, no L2 TLB lookup, walk start or fill
   goes ahead, and load pipe requests are answered with ``miss``.
#. In the next cycle the superpage DTLB and ITLB entries are cleared by
   the rules above, ``mmu_ifu_sfence`` passes the request to the ITLB
   (with ``has_addr`` clear for a G-stage fence), and the L2 TLB and PTE
   cache make their first-cycle clears. The DTLB clears from its flops
   every host entry for a host fence naming neither address nor ASID,
   every guest entry for a G-stage fence of every VMID, and the piece
   entries of the kind for a fence with an address.
#. From that cycle a host or guest fence with an address reads its one
   DTLB set and its one L2 TLB set and clears the matching ways a cycle
   later. Every other fence but a host fence naming nothing sweeps the 128
   L2 TLB sets and the 32 DTLB sets, one set of each a cycle, because
   ASIDs and VMIDs are held in the arrays.
#. The fence waits until no walk has a PTE read outstanding, then raises
   ``mmu_gct_sfence_done``, and ``mmu_lsu_fill`` a cycle later.

.. list-table:: Fence done, counted from the request (cycle 0)
   :header-rows: 1

   * - Fence
     - ``mmu_gct_sfence_done``
   * - host naming nothing, host or guest with an address
     - cycle 2
   * - host with an ASID only, guest without an address, G-stage
     - cycle 129
   * - any, with a walker's PTE read outstanding at the request
     - the cycle above, or the cycle after the read's response when that
       is later

From the request until done, no L2 TLB lookup and no walk starts. This
closes the window of the case in which a fetch could reload a stale
translation from a set that the sweep has not reached yet (Design review,
section Second reading, case R4).

PMP
---

The registers are written over ``gct_mmu_csr`` at the end of the cycle in
which ``we`` is high. ``mmu_gct_csr_rdata`` is combinational from
``gct_mmu_csr.addr`` and reads zero for any other address. The GCT decides
which addresses are legal, so the odd ``pmpcfg`` numbers never reach the
MMU.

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

Next to each ``pmpaddr`` the MMU keeps the count of its trailing ones,
taken from the write data in the same write. The checks decode the NAPOT
range from this count, so no carry chain on the address registers lies in
front of the A2 answer, the walkers or fetch. The count is written with the
address and needs no extra cycle.

Each entry matches a 4-byte granule on address bits 47:2 in its own mode.
TOR matches ``pmpaddr[i-1] <= a < pmpaddr[i]`` (0 below entry 0), NA4 the
one word, and NAPOT the naturally aligned range given by the trailing ones
of ``pmpaddr``. The lowest-numbered matching entry decides. M mode passes an
unlocked entry whatever its bits, and a locked entry binds M mode too. A
granule that no entry matches passes in M mode and fails in S and U modes.

A load or store is refused unless the lowest-numbered entry that matches any
of its bytes matches all of them. Every granule that an access touches is
checked, and the access is refused when any one is refused. One check covers the granules of a doubleword or a
fetch chunk. It compares the address bits above the granule number with
each entry once and only the granule bits for each granule. A doubleword
load, store or AMO and every PTE read cover two granules, and smaller
aligned accesses one. The load pipes send
``lsu_mmu_req.size`` for this. A doubleword whose two granules have
different lowest matching entries, or one granule matched and the other
not, matches an entry only in part and is refused as the privileged
architecture requires, even when each granule alone would pass. The check
finds this as an entry that one granule matches and the other does not,
with no lower entry matching either. Fetch judges each granule alone.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Timing and meaning
   * - ``gct_csr_i``
     - in
     - privilege and V, effective load-store privilege, ``satp``, ``vsatp``,
       ``hgatp``, SUM, MXR and their VS copies; read in A1 and at slot
       capture
   * - ``gct_flush_i``
     - in
     - clears the fault records; walks and lookups go on
   * - ``gct_mmu_csr_i``, ``mmu_gct_csr_rdata_o``
     - in, out
     - PMP register write at the end of the cycle, read combinational
   * - ``gct_mmu_sfence_i``
     - in
     - one-cycle fence request with ``kind``, ``has_addr``, ``has_asid``,
       ``has_vmid``, ``vaddr``, ``asid``, ``vmid``
   * - ``mmu_gct_sfence_done_o``
     - out
     - one cycle, when the fence has ended
   * - ``mmu_ifu_sfence_o``
     - out
     - the request, one cycle after it arrived, for the ITLB
   * - ``lsu_mmu_req_i[p]``
     - in
     - A0: ``valid``, ``vaddr``, ``store`` (store, SC or AMO), ``size``,
       ``ctx``
   * - ``mmu_lsu_resp_o[p]``
     - out
     - A2, as in the table above, and ``htrap`` (``pte_read``,
       ``gpa_shift``) with a guest-page fault
   * - ``mmu_lsu_fill_o``
     - out
     - one cycle, a load-pipe request ended or a fence ended
   * - ``mmu_lsu_walk_req_o``, ``lsu_mmu_walk_ready_i``
     - out, in
     - PTE read, valid/ready, ``paddr`` doubleword aligned, ``id`` the
       walker; the request is held until ready unless a fence discards
       the walk
   * - ``lsu_mmu_walk_resp_i``
     - in
     - one cycle, ``data``, ``err`` and the ``id`` of the request; at most
       one read per walker is outstanding, answered in any order
   * - ``ifu_mmu_itlb_req_i``
     - in
     - ITLB miss, held until a fill for its page
   * - ``mmu_ifu_itlb_fill_o``
     - out
     - one cycle, as in the table above
   * - ``ifu_mmu_pmp_i``, ``mmu_ifu_pmp_fault_o``
     - in, out
     - fetch chunk check, combinational, one fault bit per granule

Verification
------------

``tb_mmu`` drives the CSR bus, both load pipes, fetch, the SFENCE.VMA
handshake and the walker read port. The read port is answered from a
memory model with page tables, with a latency of its own for each read, so
the two walkers' answers pass each other. Every PMP answer is compared with
a model written from the privileged specification, and every translated
access and ITLB fill with a reference walk of the same tables.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``tb_mmu``
     - the PMP cases and random PMP rounds, every
       doubleword granule case, leaf checks (R, W, X, U with SUM and MXR, A,
       D, reserved bits, misaligned superpage, canonical form in Sv39 and
       Sv48), the fault records, PMP on the translated address, PMP refusal
       and a bus error on a PTE read, the four fence forms, global entries
       and another ASID, the pieces of a 512 GiB page (Design review,
       section Second reading, case R6), both walkers busy with a third
       miss waiting, a join, a fence during a walk and one in the cycle a
       PTE read is taken, a fetch miss during an ASID sweep (case R4 of the
       same section), leaves above 48 bits at every level refused or
       allowed for fetch, load and store, a load and a store of such a page
       that miss together, and random tables in Sv39 and Sv48, some of
       whose leaves lie above 48 bits. It also checks
       the L2 TLB hit latency of 3 cycles and the walk latency model with
       its own read latencies.
   * - ``tb_mmu_lsu``
     - the MMU with the real LSU and D-cache: PTE reads through LS1 with
       D-cache misses, fetch misses and loads on both pipes at once, and
       fences, against a walk of the AXI memory's tables
   * - ``tb_mmu_lsu_err``
     - the same with the LSU's behavioural D-cache, which refuses misses,
       rejects for bank conflicts and ends some fills in a bus error, so
       walks end in access faults
   * - ``tb_mmu_piece``
     - a 512 GiB Sv48 host page held as two 1 GiB pieces, neither at the
       page's base, and an SFENCE.VMA at the base, after which both pieces
       miss
   * - ``tb_mmu_nested``
     - ``enc_mmu_miss`` alone, each fill compared with a two-stage walk
       written from the privileged specification and with addresses worked
       out by hand: Sv39 under Sv39x4 and Sv48 under Sv48x4 with empty
       caches (15 and 24 reads), an L2 TLB hit, a host lookup of the same
       page and ASID that misses the guest entry, a refused miss that walks
       again, a store refused by the G-stage leaf, both kinds of piece, a
       final address past 41 bits, a guest fetch, two nested walks at once,
       a G-stage fence of every VMID, ``hgatp`` Bare with a table past 48
       bits, a guest fetch past 50 bits under ``vsatp`` Bare, and the
       guest-page fault on the G-stage translation of a level-1 VS-stage
       PTE address under Sv48x4
   * - ``tb_mmu_guest``
     - guest lookups with the walk side's fills driven by the testbench:
       kinds, VMIDs and ASIDs, the VS-stage bits before the G-stage bits,
       SUM and MXR of both levels, HLVX, G-stage D on a store, the refused
       entry dropped, guest-page fault records, their trap values and the
       access each one answers, the
       guest physical address width under ``vsatp`` Bare, both stages Bare,
       guest pieces, the three fence kinds and a guest ITLB fill. A random
       phase of 3,000 fills, fences and lookups in both kinds, two VMIDs
       and two ASIDs of each kind then checks every hit, fault and refusal
       against a model of the entries that may still be cached, which
       removes by the fence rules, pieces included
   * - ``tb_mmu_progress``
     - loads, stores, HLVX loads and fetches of both privileges to one
       guest page that faults in the VS or the G stage, each answered with
       the model's cause within a bound taken from the walk latency, also
       with both walkers busy on other nested walks
   * - ``tb_ifu_itlb``
     - ITLB lookups in every mode, X and U checks, superpages, the fault
       record, every fence form, pieces of a 512 GiB page and replacement
   * - ``tb_ifu_itlb_guest``
     - guest ITLB lookups: kinds, VMIDs and ASIDs, the guest physical
       address width, the guest-page fault record with its trap values, the
       three fence kinds with host and guest pieces, a VU fault that lands
       after a restart into VS, and a VS record looked up from VU
   * - ``tb_ifu_fetch_htrap``
     - the IFU with a guest code page: fetch runs into a page whose walk
       ends in a guest-page fault, then to a guest physical address too
       wide for Sv39x4, then to a host non-canonical address. Each fault
       packet must come with its trap values on ``ifu_gct_fetch_htrap``,
       and nothing may follow it
   * - ``tb_ifu``
     - a page whose chunks have refused granules from byte 8: the packet is
       cut before the granule and the fetch from it faults

Each test runs as a unit test of ``make test-units`` and so of ``make
test``, with the seed of the run. ``tb_mmu_rand``, ``tb_mmu_hyp``,
``tb_mmu_hyp_rand`` and ``tb_mmu_lsu_ctx`` are described in Verification
(section MMU unit test).

``enc_mmu_chk`` checks that every request is answered in A2, that an M-mode
access never misses, that a miss carries no fault, that a PTE read stays on
the port until taken and is doubleword aligned, that done is one cycle long
and that no ITLB fill follows a fence request. It keeps the kind and VMID
of every DTLB and superpage DTLB entry from the fills and checks that a hit
never crosses kinds or VMIDs, and that only a guest access is refused by
the G stage. It also asserts that every guest ITLB fill without a fault
has G-stage X. It covers a G-stage refusal on a hit, each fence kind and a
piece entry cleared by a fence. The LSU's checkers of the
PTE reads and STA retries check that a claimed LS1 slot is announced in the
next cycle, that a PTE read has the slot before an STA retry, and that an
STA is held only where its A2 found room.

The top-level programs run in S and U mode under Bare, Sv39 and Sv48, and
in VS and VU mode under every pair of ``vsatp`` and ``hgatp`` modes, as
Verification gives (section Privilege and translation modes).

Timing and area
---------------

The PMP check lies on the slowest paths of the LSU and the MMU. Its NAPOT
match would take the trailing ones of ``pmpaddr`` through a carry chain,
and every access needs two or four granule checks side by side. We count
the trailing ones when ``pmpaddr`` is written, in 96 flops (six bits for
each entry), and compare the bits above the granule number once for all
granules of an access (see PMP).

``make synth-unit`` synthesizes one unit alone at the slow corner against
the 2.5 ns clock. With 500 ps on each side of its ports, before the unit
constraints took the port budgets of the layout note, it gave:

.. list-table:: ``make synth-unit``, slow corner
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Spare at 2.5 ns by the layout estimate
     - Longest path
   * - ``UNIT=mmu``
     - 66,609
     - 10,331
     - 13,712
     - 313 ps
     - fetch chunk PMP check, ``ifu_mmu_pmp`` to ``mmu_ifu_pmp_fault``,
       then a walker's PTE address through its PMP check to
       ``mmu_lsu_walk_req``

The IFU note gives the IFU's figures. The kind and piece bits of the L2 TLB take 1,536 of the MMU's flops. The
figures of the whole core under ``make synth`` are given in
Microarchitecture (section Clock and area).

Limits
------

* An STA that misses the DTLB while its pipe's retry entry is taken costs
  a refetch of its group.
* An I-cache line is filled even when some of its granules are refused to
  fetch, because PMP is judged when the bytes are delivered.
