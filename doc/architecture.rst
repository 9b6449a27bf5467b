Microarchitecture
=================

Enceladus-CPU is an out-of-order RV64GC core built around dispatch groups.
Up to three micro-ops travel from dispatch to completion as one group, and
the global completion table (GCT) tracks 24 groups rather than 72 micro-ops.
We size every structure for area first, because core area decides how many
cores fit on the die. The core runs on one 400 MHz clock and ends at its
private L2, reached through one 128-bit AXI4 port with ACE snoop channels.

The structures we take from the reference designs are those that save area:
tracking by group in a completion table, two issue-queue sides with their
own branch queues, a unified and an architected mapper, scalar re-dispatch
after a group flush, age-matrix issue, byte-wise store forwarding at no
penalty, D-cache set prediction with reject and recycle, and a branch
predictor that runs ahead of the I-cache (*IBM zEnterprise 196
microprocessor and cache subsystem*, sections "Processor cache hierarchy"
and "Instruction fetching and branch prediction").

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Main storage
   * - enc_bpu
     - Searches ahead of fetch into the fetch target queue (FTQ, 16),
       trains at completion, sends prefetch targets
     - BTB 4,096 x 4-way, tagged PHT 1,024, CTB 256, surprise table 8,192
       x 1, return stack 16
   * - enc_ifu
     - Fetches 16 bytes a cycle from the FTQ, ITLB, two miss buffers,
       prefetch, FENCE.I
     - I-cache 32 KiB 4-way, ITLB 32
   * - enc_idu
     - Aligns and expands RVC, decodes three instructions a cycle, cracks,
       forms groups, redirects on surprise branches, scalar mode
     - instruction buffer, overflow queue
   * - enc_map
     - Unified and architected mappers, free-list FIFOs, snapshots
     - 64 logical entries, 96 integer and 64 FP physical registers,
       12 snapshots
   * - enc_isu
     - Two issue sides of 20, age matrices, wakeup and select, speculative
       load wakeup and cancel, two branch queues
     - 2 x 20 entries, 2 x 6 branch-queue entries
   * - enc_gct
     - Completion table, precise traps, interrupts, CSR file, WFI
     - 24 groups
   * - enc_fxu
     - Integer register file, two ALUs that resolve branches, multiplier
       and divider on FX0, PC table
     - 96 x 64 register file
   * - enc_fpu
     - FP register file, FMA, divide and square root, conversions,
       compares, moves
     - 64 x 64 register file
   * - enc_lsu
     - Two load-store pipes, LQ, SQ, forwarding, ordering checks,
       dependence predictor, LR/SC, AMOs, fences, I/O accesses
     - LQ 16, SQ 16, predictor 256
   * - enc_dcu
     - D-cache, set predictor, six MSHRs, eviction buffer, MESI, ACE master
       and snoops
     - 32 KiB 8-way data, tags per load pipe
   * - enc_mmu
     - DTLBs, L2 TLB, two walkers, PTE cache, PMP
     - DTLB 64 x 2-way per pipe, superpage DTLB 16, L2 TLB 512 x 4-way

enc_core instantiates the eleven units and the reset synchronizer and
nothing else. Shared types live in ``enc_pkg``, and the nets between units
are specified in the unit interface notes. RAMs sit behind a one-port and a
1R1W wrapper. An array over 4,096 bits that needs no more ports than that is
mapped to ASAP7 macros; register files, CAMs and multi-port arrays are flops.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stages
     - Work
   * - B0, B1, B2
     - BPU index, array read, tag compare and prediction; the next search
       address goes back to B0
   * - F0, F1, F2
     - I-cache access, tag compare and way select, packet to the IDU
   * - D1, D2
     - Extract three instructions, expand RVC, decode, crack, surprise check
   * - G1, G2
     - Group formation and side steering; dispatch with rename and the
       GCT, LQ, SQ and branch-queue entries
   * - D3
     - Renamed group written into the issue queues
   * - IS, RF, EX, WB
     - Select, register read, execute, write back
   * - A0, A1, A2, A3
     - Load pipe: address add and set prediction; TLB, tag and data read;
       tag compare, PMP and forward select; merge, align and result

A dependent ALU op issues in the cycle after its producer. A load issued in
cycle t has its consumer issue in t+4 and execute in t+6 with the load data
on the bypass, which is the 4-cycle load-to-use counted from A0. The
multiplier takes 3 cycles and the FMA 4, both pipelined.

Groups
------

A group holds up to three micro-ops from consecutive instructions, and the
micro-ops of one instruction always share a group. Stores crack into a
store-address op (STA) and a store-data op (STD); SC and AMOs crack into an
address op and an STD. The IDU ends a group:

* after a predicted-taken branch or jump;
* before a second conditional branch or JALR, so a group has at most one
  branch that needs a branch-queue entry;
* around a serializer (CSR access, FENCE, FENCE.I, SFENCE.VMA, ECALL,
  EBREAK, MRET, SRET, WFI, LR, SC, AMO), which sits alone;
* around an instruction that carries a fetch or decode exception;
* after every instruction in scalar mode.

A predicted-not-taken branch may sit before the last slot. When it resolves
taken, its group is trimmed at the branch. The killed slots were never on
the correct path, so the group still completes whole.

Scalar mode dispatches one instruction a group. It is on while ``mdispctl``
selects it, and for the next three instructions after a scalar flush. A
scalar flush is raised when a group of more than one instruction cannot
complete whole: an exception in any slot, or an ordering violation whose
store and load share the group. The whole group is flushed and fetch
restarts at its first instruction, so the faulting instruction sits alone and
takes its trap there. Only flushes that remove dispatched groups clear the
scalar count. Decode redirects leave it alone, because a surprise branch in
the window would otherwise regroup the faulting instruction forever (design
review finding 3).

An access that cannot be repeated (I/O, AMO, SC) goes out only when its
instruction is alone in its group at the head of the GCT. An I/O access
found in a larger group raises a scalar flush before anything is sent.

Completion and flushes
----------------------

The GCT is a circular queue of 24 groups. An entry holds the instruction
lengths, per-slot finish and kill bits, the destinations, and whether the
group has loads, stores or a branch. The start PCs live only in the FXU's PC
table, which the GCT reads at its head. One record holds the oldest
exception in flight (group, slot, cause, 64-bit tval). The head group
completes when every live slot has finished, one group a cycle. Completion
writes the architected mapper, frees the replaced registers, commits the
group's stores, releases its LQ and branch-queue entries, counts instret and
accrues fflags.

.. list-table::
   :header-rows: 1

   * - Flush
     - Raised by
     - Removes
     - Mapper from
     - Fetch restarts at
   * - Branch mispredict
     - FXU in EX
     - younger groups and younger slots of the branch's group
     - the branch's snapshot
     - the correct target
   * - Ordering violation
     - LSU when a store resolves
     - the load's group and younger, once older groups completed
     - architected mapper
     - the load's group start (scalar if the store shares the group)
   * - Scalar flush
     - GCT at the head
     - everything
     - architected mapper
     - the group start, scalar for three instructions
   * - Trap or interrupt
     - GCT at the head
     - everything
     - architected mapper
     - the trap vector
   * - Serializer refetch
     - GCT after the serializer completes
     - everything younger
     - architected mapper
     - the next PC
   * - Decode redirect
     - IDU in D2
     - nothing dispatched
     - unchanged
     - the corrected fetch target

An ordering-violation flush waits until the load's group is the oldest and
then flushes everything, so every flush but a mispredict restores from the
architected mapper. Serializers execute at the head, and dispatch of younger
groups stops until they complete. Those that can change fetch, translation
or privilege end with a refetch of the next PC.

Renaming
--------

The unified mapper maps 64 logical registers (x1 to x31, f0 to f31) to
physical registers; x0 is never renamed. The architected mapper holds the
committed mapping. Each register type has a free list kept as a circular
FIFO of register numbers. Dispatch takes up to three from the head in slot
order and completion pushes the replaced registers at the tail. An
architected head pointer advances at completion by the destinations
completed. A physical register is therefore exactly one of: free (between
head and tail), mapped (named by the architected mapper), or held by one
group in flight (between the architected head and the head).

A branch-queue entry has a snapshot of the unified mapper and both head
pointers as they stand after the branch's slot, six per side. A mispredict
restores them in one cycle, which returns every register that younger
micro-ops allocated. Every other flush copies the architected mapper and
architected heads back.

Issue
-----

Each micro-op is steered at dispatch to side 0 or side 1. Side 0 owns FX0
(ALU, branch, multiplier, divider, system ops) and LS0, side 1 owns FX1 (ALU,
branch) and LS1. The FP port is shared: each side offers its oldest ready FP
op and the older one issues. A side accepts up to three micro-ops a cycle
and has a branch queue of six.

Each side has a 20 x 20 age matrix and picks the oldest ready op for each of
its ports every cycle, so up to five micro-ops issue a cycle. ALU results
wake consumers in one cycle. Fixed latencies wake consumers ahead of the
result, and the divider and FP divide announce their results a fixed number
of cycles ahead. A reservation shift register per result bus keeps two
fixed-latency results off one write port.

Loads wake consumers speculatively for the 4-cycle latency. A reject is known
at the end of A2 and reaches the ISU in A3, while the consumer is in RF. A
ready bit set by a load wakeup carries that load's shadow bit, and an ALU
wakeup passes its producer's bits on. A reject clears every ready bit and
cancels every issued op that carries its bit, including wakeups and
selections in the reject cycle (design review finding 2). A recycled load
broadcasts its destination again when the LQ reinserts it. An entry is
released once its op can no longer be cancelled; a load's once it is past
the reject point or handed to the LQ.

Execution units
---------------

The integer register file (96 x 64) sits in enc_fxu with read ports for FX0,
FX1, LS0, LS1 and FP and write ports for the same five. Branches resolve in
EX on either ALU against the prediction held in the branch queue. A
mispredict registers once and reaches every unit in the next cycle. STD ops
issue on an FX port for integer data, or on the FP port for FP data, and
write the SQ. The multiplier and the radix-4 divider share FX0's write port.
Ops that need their PC read it from a 24-entry table indexed by GCT entry.

enc_fpu holds the FP register file (64 x 64) with NaN boxing of single
values. The FMA takes four cycles for FMADD, FADD, FSUB and FMUL in both
precisions; divide and square root are iterative; conversions, compares,
min and max, sign injection, classify and moves share a two-cycle pipe.
Flags go to the GCT with each op and accrue at completion. An FP instruction
while mstatus.FS is Off is illegal, detected in decode.

Loads and stores
----------------

Loads take an LQ entry and stores an SQ entry at dispatch. A0 adds the
address, checks alignment and reads the set predictor. A1 reads both DTLBs,
the tags (all ways) and the predicted way's data, compares the page offset
against the SQ, and records the load's address. A2 compares the tag, checks
the set prediction and PMP, and selects forwarded bytes: each load byte
takes the youngest older store's byte, and the rest come from the cache. A3
merges, aligns, sign-extends and drives the result, so forwarded data costs
no extra cycle (*IBM zEnterprise 196 microprocessor and cache subsystem*,
section "Processor cache hierarchy"). A load whose every byte comes from
older stores with data takes no cache reject (design review finding 10).

.. list-table::
   :header-rows: 1

   * - Reject
     - Recycled when
   * - set mispredict
     - at once, in the way the tags found; the predictor learns it
   * - miss (D-cache or TLB)
     - its MSHR's fill completes, or the walk fills the TLB
   * - bank conflict
     - at once
   * - store data not ready
     - the blocking STD writes the SQ

A rejected load waits in the LQ and is reinserted into A1 in a pipe slot the
ISU leaves free. An STA writes its address into the SQ at the end of A1 and
searches in A2 every younger load with a recorded address, in the pipe or
returned (design review finding 1). A hit flushes from the oldest such load
and sets its entry in the 256-entry dependence predictor, which is cleared
every 16,384 cycles; a flagged load waits until every older store has its
address. A snoop invalidation or eviction marks every load to the line with
a recorded address, and an older load to the same bytes that executes later
flushes from the marked load, which keeps same-address loads in order.

An STA also reads the tags, and its SQ entry keeps the way and whether the
line is held in M or E. The DCU broadcasts the set and way of every refill,
invalidation and downgrade, and SQ entries drop a matching way (design
review finding 4). An STA that finds its line absent or in S requests
ownership at once (finding 13). Stores drain after completion in order, one a
cycle, straight into their bank. A store whose line is no longer held in M
or E waits at the head for ownership. A load takes the bank before a drain,
except when the SQ is full or the head has been refused a fixed number of
times, so every completed store drains in bounded time.

LR, SC and AMOs run at the head with the SQ drained. LR takes its line
unique and sets a reservation; SC succeeds only while it holds. The DCU holds
snoops to a reserved line for up to 128 cycles, and holds snoops and
evictions from an AMO's read, or an SC's check, until the write is in the
bank. FENCE drains the SQ. Accesses below 0x8000_0000 are I/O: uncached, one
at a time at the head, in program order, single beats.

Data cache and bus
------------------

The D-cache has 64 sets of 8 ways with 64-byte lines, so the index lies in
the page offset. Data is split into eight banks by doubleword, each row one
way's doubleword of one set, and each bank is built from byte-wide macros so
that a store writes its bytes without a read. The tag array is duplicated
per load pipe. Fills, evictions, snoops and I-cache probes use one line pipe
that has priority over the load pipes. The set predictor is a table of way
numbers indexed by a hash of base-register and displacement bits that needs
no carry, read in A0. Replacement is tree pseudo-LRU.

Six MSHRs each hold one line miss with a fixed read ID, and a second miss to
the line joins its MSHR. A fill arrives as four beats, is written into the
banks and then sets the tag. Dirty victims move to the eight-entry eviction
buffer and are written back; clean victims are dropped. A miss or I-cache
probe that matches the eviction buffer holds its read until that entry's
write response (design review finding 5). The request types, IDs, snoop
responses and error outcomes are in the interface specification, and the
line states and races in the coherence notes.

An I-cache miss looks in the D-cache first; a miss there goes out as
ReadOnce and is not allocated. FENCE.I stops prefetch, kills a prefetch
fill in flight, drains the SQ, waits for the demand fills and then
invalidates the I-cache (finding 8).

MMU
---

Each load pipe looks up its own copy of the 4 KiB DTLB (64 x 2-way) and the
shared superpage DTLB (16, flops) in A1, so a hit adds no cycle. The ITLB
(32, flops) holds 4 KiB, 2 MiB and 1 GiB pages and is looked up in F0,
ahead of the I-cache read, because the I-cache's set bit 12 comes from the
physical address. An Sv48 512 GiB page is entered as the 1 GiB piece that
was touched, marked so that a fence by address covers the whole page. A
miss looks up the shared L2 TLB (512 x 4-way, 3 cycles from the miss to the
fill on a hit) and then walks, two walks at a time. A miss to a page being
walked joins that walk. The walkers read PTEs through load pipe LS1 as
cached loads, after the PTE cache (16 non-leaf entries) has skipped the
levels it can. A rejected load or STA recycles when its walk ends. An STA
that finds its pipe's retry entry taken has its group refetched at the
head instead. A PTE with A clear, or D clear
on a store, raises a page fault. PMP (16 entries) checks every granule of
every physical access. Valid and global bits of the array TLBs are flops,
so reset needs no walk of the L2 TLB and a full fence clears them in one
cycle. SFENCE.VMA drains the SQ and invalidates by ASID and address. With
one ASID and no address it clears the flop TLBs in one cycle and sweeps the
L2 TLB and DTLB sets one a cycle, with lookups and walks blocked and walks
in flight discarded until it ends (review case R4).

Front end
---------

The BPU searches 32-byte blocks. One search reads a BTB set, the tagged PHT,
the CTB and a row of the surprise table, and reports the first two branches
at or after the search address, so one access predicts a not-taken branch
and the branch after it. The PHT overrides the BTB's counter and the CTB its
target for indirect jumps, both indexed with the global history of the
block; returns take the return-stack top. Sequential searches go out one a
cycle. B1 sends B0 to the target of a first branch that is a jump or
strongly taken at once, and B2 restarts B0 in the next cycle when its full
prediction differs, so a run of taken branches is predicted one every
second or third cycle. Each FTQ entry carries the block range, the
prediction, the branch length, global history and the return-stack
checkpoint, and this metadata travels with the branch into its branch-queue
entry. Tables train at completion, and every redirect restores the history
and the return stack from the redirecting branch's metadata. A taken target in another line is
sent to the IFU, which prefetches it into the I-cache, as it does the line
after each demand miss, once the ITLB and PMP allow fetch from it and a miss
buffer is free that no demand miss waits for.

The IDU checks each branch against its prediction in D2. A JAL the BTB
missed redirects at once, a conditional branch it missed follows the
surprise table, a return uses the return-stack top carried with its packet,
and any other JALR stops fetch until it resolves. A non-branch predicted
taken redirects to the next sequential address. After a redirect, fetch
runs sequentially from the new address in the next cycle and follows the
FTQ once the BPU's first search for it completes. A mispredict resolved in
EX in cycle 0 reaches F0 in cycle 1, leaves F2 in cycle 3 and is decoded in
cycle 5. While the instruction buffer and the overflow queue are empty, the
arriving packet is decoded and grouped straight through them, so the first
correct-path group dispatches in cycle 6. The restart monitor of the
top-level testbench measures exactly that in ``branch_restart``
(``make dv-measure``), inside the specification's limit of 10.

Traps and interrupts
--------------------

Traps are precise at group boundaries. The GCT takes an exception only when
the faulting instruction is alone in its group. Interrupts are checked
before each completion; a pending, enabled interrupt flushes everything and
is taken with epc at the next architectural PC. Once the head group has sent
an AMO, SC, I/O access or CSR write, the interrupt waits for that group to
complete or take its exception, and one more group may complete too. medeleg and mideleg route traps to S mode. WFI waits at the head
until an interrupt is pending and enabled in mie, and an interrupt that finds
a woken WFI at the head lets it complete first (finding 7).

Reset
-----

``rst_ni`` is asserted asynchronously and released through the synchronizer
wrapper. It also resets the AXI and ACE interface. Control state is reset;
RAM contents are not, so the units walk the I-cache and D-cache tags and
the BTB and predictor tables clear. Fetch starts when every walk
is done, and no AXI request leaves before the D-cache tags are clear.

Clock and area
--------------

``make synth`` synthesizes the whole core at the slow corner against the
2.5 ns clock with 100 ps of uncertainty, and reports the worst setup slack
of the endpoints inside each unit from a timing report of its netlist.
Synthesis keeps its buffer trees in the netlist under the library's
320 ps slew limit, and aims at 90% of the period in its own layout
estimate, because at the full period it stopped on paths that its estimate
met while the netlist report missed them by up to 200 ps. The figures of
release 1.1 (``make synth``) are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Standard cells (um2)
     - Registers
   * - enc_bpu
     - 453
     - 4,168
     - 6,464
   * - enc_ifu
     - 186
     - 5,094
     - 6,573
   * - enc_idu
     - 266
     - 5,162
     - 6,237
   * - enc_map
     - 480
     - 2,258
     - 2,130
   * - enc_isu
     - 199
     - 8,164
     - 5,673
   * - enc_gct
     - 81
     - 3,276
     - 4,890
   * - enc_fxu
     - 65
     - 14,137
     - 11,430
   * - enc_fpu
     - 149
     - 7,140
     - 6,083
   * - enc_lsu
     - 244
     - 7,640
     - 8,372
   * - enc_dcu
     - 308
     - 9,872
     - 12,761
   * - enc_mmu
     - 244
     - 9,685
     - 10,340

No endpoint fails, and map, isu and gct take 17.9% of the 76,650 um2 of
standard cells, of which 54 um2 lie in ``enc_core`` outside the units.
The FXU's worst path starts in the divider's first cycle, and the GCT's
ends in the guest time register. Release 1.0 gave, with the same target:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Standard cells (um2)
     - Registers
   * - enc_bpu
     - 362
     - 4,152
     -
   * - enc_ifu
     - 172
     - 4,226
     -
   * - enc_idu
     - 250
     - 5,053
     -
   * - enc_map
     - 521
     - 2,261
     - 2,127
   * - enc_isu
     - 133
     - 8,372
     - 5,673
   * - enc_gct
     - 248
     - 2,507
     - 3,783
   * - enc_fxu
     - 37
     - 14,186
     -
   * - enc_fpu
     - 197
     - 7,127
     -
   * - enc_lsu
     - 306
     - 7,488
     -
   * - enc_dcu
     - 284
     - 9,914
     -
   * - enc_mmu
     - 312
     - 6,618
     -

No endpoint failed there, and map, isu and gct took 18.3% of the
71,965 um2 of standard cells.

The area plan sets register budgets for the ISU and the GCT, and raises
the GCT's with the hypervisor CSRs:

.. list-table::
   :header-rows: 1

   * - Register budget
     - Release 1.0
     - Release 1.1
   * - enc_isu
     - 7,000
     - 7,000
   * - enc_gct
     - 4,400
     - 5,200

The unit notes also keep figures of the builds in which each unit's paths
were worked on, most of them taken at the full period before the 90% aim.
Layout is run unit by unit (Layout).

Unit notes
----------

The notes below describe each unit as it is built today, including what is
left for later.

.. toctree::
   :glob:
   :maxdepth: 1

   arch/*
