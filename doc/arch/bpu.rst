Branch prediction unit (enc_bpu)
================================

The BPU runs ahead of fetch. It searches one 32-byte block a cycle and
writes one fetch target queue (FTQ) entry per search, covering
``[start_pc, end_pc)`` and naming the predicted-taken branch that ends the
block, if any. A search reads a BTB set, one entry of the tagged pattern
history table (PHT), one entry of the changing-target buffer (CTB) and the
block's row of the surprise-direction table (SDT), and the return stack
gives the target of a return. The IFU takes entries from the FTQ head over a
valid/ready handshake.

A search reports the first two branches at or after the search address. If
the first is a conditional branch predicted not taken, the second is
predicted in the same search, so one access can carry a not-taken branch and
the next branch. When the first branch is a jump or a strongly taken
conditional branch, B1 sends the next search to its BTB target at once,
which gives one taken branch every second cycle. B2 makes the full
prediction with the PHT, CTB and return stack, and when it disagrees with
what B1 did it kills the search behind and restarts at the right address in
the next cycle, which gives one taken branch every third cycle for calls,
returns, second branches and weakly taken branches. Searches that are not
redirected go out back to back.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - B0
     - Search address (redirect address, B2 restart address, B1 steer
       target or next block) to the four BTB ways. A search only goes out
       when the FTQ entries already held plus those in B1 and B2 leave room
       for it.
   * - B1
     - Tag and slot compare in all ways, rank the hits by slot and keep the
       first two, and mark every halfword of the block that the BTB holds.
       Steer B0 to the first branch's target. Block history, PHT, CTB and
       SDT read. The target of each of the two branches is chosen here (BTB
       target, or the return-stack top for a return).
   * - B2
     - PHT compare and direction of both branches, choice of the predicted
       branch, CTB compare and target, FTQ entry and metadata, history and
       return-stack update, FTQ write. A prediction that differs from what
       B1 did sends B0 to the right address in the next cycle and kills the
       search in B1.

An empty FTQ passes the B2 entry straight to the IFU. After a redirect in
cycle 1, the search goes out in cycle 1 and the first entry is offered to
the IFU in cycle 3, while the IFU is already fetching sequentially from the
redirect address.

Structures
----------

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Built as
   * - BTB
     - 1,024 sets x 4 ways of 64 bits
     - one one-port RAM wrapper per way (1,024 x 64), macros
   * - PHT
     - 1,024 entries of 15 bits
     - 1R1W RAM wrapper (1,024 x 15), macros
   * - CTB
     - 256 entries of 44 bits
     - 1R1W RAM wrapper (256 x 44), macros
   * - SDT
     - 512 rows of 16 bits (8,192 x 1)
     - 1R1W RAM wrapper (512 x 16), macros
   * - Return stack
     - 16 entries of a 64-bit address and a 4-bit link
     - flops
   * - FTQ
     - 16 entries of 256 bits
     - flops, head and tail pointers, flushed by every redirect. An entry
       keeps no ``end_pc`` (it is rebuilt from the branch length) and no bit
       0 of its addresses, which keeps the queue at 4,096 bits
   * - Update queue
     - 4 entries
     - flops, trains and decode installs waiting for the BTB
   * - Write buffer
     - 2 entries
     - flops, modified BTB rows waiting for a write slot
   * - Global history
     - 16 bits speculative, 16 bits committed
     - flops

BTB
---

A BTB way holds one branch:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - the way holds a branch
   * - tag
     - 22
     - pc[36:15]
   * - slot
     - 4
     - halfword of the branch in its block, pc[4:1]
   * - kind
     - 3
     - ``br_kind_e``
   * - rvc
     - 1
     - the branch is a 2-byte instruction
   * - ctr
     - 2
     - direction counter, used for conditional branches
   * - target
     - 31
     - target[31:1]. The upper bits are taken from the search address.

The set index is pc[14:5]. Every kind but a conditional branch is always
taken. A return takes its target from the return stack, and the other kinds
from the BTB.

Global history
--------------

The history is a 16-bit shift register of conditional-branch directions,
newest in bit 0. Only branches that a search reports are shifted in. When a
search's entry is written in B2, the history takes:

* a 0 for the first branch if it is conditional, predicted not taken and the
  search goes on to a second branch;
* then the direction of the predicted branch (the second one in that case)
  if it is conditional.

The *block history* of a search is the history after every older search,
before any branch of its own block. B1 forms it from the speculative history
and what B1 did for the search now in B2, because that search writes the
history only at the end of B2: a 1 for a steered conditional branch, or a 0
for each conditional branch reported without a steer. A search in B1
survives only when B2 agrees with that, so this history is the real one.
The block history indexes the PHT and the CTB and goes into the FTQ entry's
metadata.

Pattern history table
---------------------

The PHT is direct mapped. With ``pc`` the search address (or the branch's
pc at training) and ``h`` the block history:

.. list-table::
   :header-rows: 1

   * - Function
     - Value
   * - index
     - pc[14:5] ^ h[9:0]
   * - tag
     - pc[22:15] ^ h[15:8]

An entry holds valid (1), tag (8), slot (4) and a 2-bit counter. It hits a
conditional branch of the search when it is valid, its tag equals the tag of
the search and its slot equals the branch's pc[4:1]. A hit gives the branch
its direction from ``ctr[1]`` instead of the BTB counter. At most one of the
two branches of a search can hit, because an entry names one slot.

The PHT is trained by every conditional branch that completes, in the cycle
after its train arrives. The metadata gives the block history and what the
read found (``pht_hit``, ``pht_slot``, ``pht_ctr``); the branch hit if
``pht_hit`` is set and ``pht_slot`` equals its pc[4:1].

* A branch that hit moves its counter one step towards its outcome,
  saturating at 0 and 3, starting from ``pht_ctr``. The entry is written
  only when the counter changes.
* A mispredicted branch that did not hit replaces the entry at its index
  with its own tag and slot and a weak counter (2 if taken, 1 if not).
* A correctly predicted branch that did not hit writes nothing.

A read and a write of one entry in the same cycle return the old entry.

Changing-target buffer
----------------------

The CTB holds targets of indirect jumps (``BRK_JALR``) and indirect calls
whose target changes. It is direct mapped and read in B1 next to the PHT,
with the same ``pc`` and block history ``h``:

.. list-table::
   :header-rows: 1

   * - Function
     - Value
   * - index
     - pc[12:5] ^ h[7:0]
   * - tag
     - pc[20:13] ^ h[15:8]

An entry holds valid (1), tag (8), slot (4) and target[31:1] (31); the upper
target bits come from the search address, as for the BTB. It hits when the
search found a branch, the predicted branch is a ``BRK_JALR`` or
``BRK_CALL``, and the entry is valid with the search's tag and that branch's
slot. A hit replaces the BTB target of the predicted branch (a return keeps
the stack's target, because returns never hit).

A train writes the entry at its index when the branch is a ``BRK_JALR`` or
``BRK_CALL``, it was taken and mispredicted, and ``btb_hit`` is set: the BTB
knew the branch, so its target changed. The entry gets the train's tag, slot
and target. Nothing else writes the CTB, and it has no replacement policy
beyond the overwrite. A direct call never mispredicts its target at
completion, so it never takes an entry.

Surprise-direction table
------------------------

The SDT holds one direction bit for every halfword address, untagged. Row
pc[13:5] holds the 16 halfwords of a block, bit pc[4:1]. A search reads its
block's row in B1, clears the bits of every halfword where a BTB way of the
set holds a branch with the search's tag (reported or not), and puts the
result in the FTQ entry as ``sdt_taken``. The IFU passes the chunk's eight
bits with each packet, and the IDU gives each instruction the bit of its
first halfword (``meta.sdt_taken``).

At D2, a conditional branch that is not predicted taken and has
``meta.sdt_taken`` set is a surprise branch predicted taken: the IDU sends a
decode redirect to its target (``br_kind`` is ``BRK_COND``, ``taken`` is
set) and the branch goes to dispatch predicted taken.

The SDT follows the BTB's direction counters. Each BTB update of a
conditional branch writes the bit of its pc with the new ``ctr[1]`` when
that bit changed, and an install writes it too. A conditional branch that
the BTB missed, that was not taken and that the SDT sent the wrong way is
installed in the BTB with a counter of 1, which clears its bit; without
that, the bit would stay set for a branch that is never taken.

SDT writes are read-modify-write. An update waits in a two-entry queue (a
full queue drops it), reads its row in a cycle without a B1 search, and
writes the row in the next cycle. No update read goes out while a write is
pending, so a search sees an update from the second cycle after its write.

Early steer
-----------

B1 steers B0 to the BTB target of the first reported branch in the same
cycle when that branch is a jump (not a call or return) or a conditional
branch with a counter of 3. The steer is worked out per way from the first
hit, because it ends at the BTB address. A steer that loses the BTB slot to
an update leaves the target as the next search address. Without a steer the
search behind is the next block. B2 restarts when its prediction differs
from what B1 did: taken where B1 did not steer, not taken or taken at the
second branch where it did, or a CTB target other than the BTB's. The FTQ
entries are the same as without the steer, only earlier.

Return stack
------------

The return stack is a linked stack in 16 entries. Each entry holds a return
address and the index of the entry below it. Two 4-bit pointers describe it:
``top`` (the entry a return pops) and ``alloc`` (the next entry a call
writes).

* A push writes the address and ``prev = top`` into entry ``alloc``, sets
  ``top = alloc`` and increments ``alloc``.
* A pop sets ``top`` to the popped entry's ``prev``.

A pop does not free its entry, so entries that a wrong path popped are
still intact when a redirect goes back to them. Only a run of 16 pushes
after a checkpoint reuses an entry that the checkpoint can still reach.

When B2 writes an entry whose predicted-taken branch is a call, the return
address ``br_pc + 2`` or ``br_pc + 4`` (from the BTB's rvc bit) is pushed.
A predicted return pops, and B1 took its target from entry ``top``. The
stack only changes in B2 for a taken call or return, which B1 never steers
for, so B2 restarts and kills the search in B1. The B1 read therefore
always sees the state the B2 update will start from.

Every FTQ entry carries a checkpoint of the stack as it stood before its
block: ``ras_ptr`` (top), ``ras_alloc`` and ``ras_top`` (the address in
entry ``top``).

Prefetch
--------

When B2 writes a taken entry whose target lies in another 64-byte line than
its branch, the BPU sends the target on ``bpu_ifu_prefetch_o`` one cycle
later, registered. The target is a virtual address. The IFU translates and
checks it as fetch would and drops it when fetch could not use it, as the
IFU specification describes under Prefetch.

FTQ entries
-----------

A block without a taken branch ends at the next 32-byte boundary and its
``target`` is that boundary. A taken block ends right after the branch, at
``br_pc + 2`` for a 2-byte branch and ``br_pc + 4`` otherwise.
``br_pc``, ``br_kind`` and the branch metadata describe the predicted
branch. When nothing is taken they describe the last branch the search
reported, and ``br_kind`` is ``BRK_NONE`` when it found none.

.. list-table::
   :header-rows: 1

   * - Metadata field
     - Value
   * - ``ghist``
     - block history
   * - ``cond_first``, ``cond_first_slot``
     - the first reported branch is conditional and was predicted not
       taken, so the search went on to a second branch; its pc[4:1]
   * - ``btb_hit``, ``btb_way``, ``btb_ctr``
     - the described branch's BTB way and counter
   * - ``pht_hit``, ``pht_slot``, ``pht_ctr``
     - the PHT entry read for the block: valid and tag match, its slot and
       counter
   * - ``ras_ptr``, ``ras_alloc``, ``ras_top``
     - return-stack checkpoint before the block
   * - ``ctb_hit``
     - the CTB gave the target of the predicted branch
   * - ``sdt_taken``
     - zero in the FTQ entry, set per instruction by the IDU

Redirects
---------

A GCT flush, an FXU mispredict and an IDU decode redirect each flush the
FTQ and the B1 and B2 stages and start a search at the new address in the
same cycle. The GCT flush wins over the mispredict, which wins over the
decode redirect. A decode redirect with ``stop`` set starts no search, and
the BPU stays idle until the next redirect.

A mispredict or decode redirect names its branch (``br_pc``, ``br_kind``,
``taken``, ``rvc``) and carries the metadata of the branch's block. The
history is repaired from it:

* start from ``meta.ghist``;
* shift in a 0 when ``cond_first`` is set and ``br_pc[4:1]`` is greater
  than ``cond_first_slot``;
* shift in ``taken`` when ``br_kind`` is ``BRK_COND``.

The return stack is repaired in the same cycle: ``top`` and ``alloc`` are
set from ``ras_ptr`` and ``ras_alloc``, entry ``top`` gets ``ras_top`` back,
and then the branch's own operation is applied: a ``BRK_CALL`` pushes
``br_pc + 2`` or ``br_pc + 4`` (from ``rvc``), and a ``BRK_RET`` pops.
Other kinds, including ``BRK_NONE``, only restore.

A GCT flush takes the committed history, which the same repair rule updates
at each conditional branch's train. It leaves the return stack as it is,
because JALs own no branch-queue entry, so calls do not train and no
committed copy of the stack can be kept.

Training
--------

Completed branches arrive on ``isu_bpu_train`` with their length
(``rvc``). A branch the BTB missed is only installed when it was taken, or
when the SDT sent it the wrong way as described above. A
JAL or call found by the IDU's surprise check is installed from the decode
redirect (``br_pc``, ``br_kind``, ``rvc`` and the restart address as
target), because JALs own no branch-queue entry and are never trained. Both
go into the update queue, and a full queue drops them. The PHT and CTB are
trained from the same port, without the queue. A train is written into
them one cycle after it arrives.

Each BTB update reads its set (U0), finds the branch by tag and slot, or an
empty way, or the round-robin victim (U1), and puts the modified row in the
write buffer. Rows still in the buffer are merged into the U1 view, so back
to back updates of one set see each other. A row is only written when its
counter, kind, length or target changed. Counters saturate, installs start
weakly taken (2) for taken conditional branches, at 1 for the not-taken
surprise case and at 3 for jumps.

Which trains reach the BTB is decided from the train's own metadata:

* A conditional branch the BTB held (``btb_hit``) is updated when it
  mispredicted or when its counter would move. One the BTB missed is
  installed when it was taken, or when the SDT sent it the wrong way, which
  needs a mispredict.
* A jump is updated when the BTB missed it or it mispredicted. The target
  of a branch already in the BTB is rewritten only on a mispredict.
* A conditional train rewrites the entry's kind and length, and a jump does
  so only when it mispredicted, which also sets the counter to 3.
* A decode install is written even when a GCT flush or a mispredict takes
  its cycle.
* The round-robin victim pointer is one for all sets.
* A train and a GCT flush in the same cycle: the flush restores the
  committed history from before that train.

The BTB ways are one-port macros, so every cycle has one access. The order
is the reset walk, a search at a redirect, a buffered write, an update read,
and then the running search. Updates therefore take up to two search slots
each. The PHT and CTB have their own write ports and cost no search slot.

Reset
-----

The BPU walks the 1,024 BTB sets, the 1,024 PHT entries, the 256 CTB
entries and the 512 SDT rows together (the CTB and SDT with the low bits of
the walk counter) and writes every way, entry and row clear. The return stack is flops and is reset. No
search is made and the FTQ offers nothing until the walk is done. The first
search is at ``boot_addr_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_flush_i``, ``fxu_redirect_i``, ``idu_redirect_i``
     - in
     - restart address, stop, history and return-stack repair, decode
       installs
   * - ``isu_bpu_train_i``
     - in
     - training at completion
   * - ``bpu_ifu_ftq_o``, ``bpu_ifu_ftq_valid_o``, ``ifu_bpu_ftq_ready_i``
     - out, out, in
     - FTQ head, valid/ready
   * - ``bpu_ifu_prefetch_o``
     - out
     - prefetch hint, target of a taken entry in another line

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``enc_bpu``
     - redirects, reset walk, BTB ways and their slot order, B0 search
       address, wiring
   * - ``enc_bpu_b1``
     - B1 tag compare and branch order, block history, targets, the BTB-only
       guess, B2 registers
   * - ``enc_bpu_b2``
     - B2 direction, FTQ entry, speculative and architectural history,
       return stack updates, prefetch hint
   * - ``enc_bpu_pht``, ``enc_bpu_ctb``, ``enc_bpu_sdt``
     - PHT, CTB and SDT, read in B1 and written at training
   * - ``enc_bpu_ftq``, ``enc_bpu_ras``
     - fetch target queue, return stack
   * - ``enc_bpu_train``
     - training: BTB read and write, SDT updates

Known limits
------------

* Targets more than 4 GiB away from the branch's block are predicted wrong,
  and BTB tags alias above bit 36.
* A train or install that finds the update queue full is lost. The PHT
  trains from a counter that may be older than the entry, because the train
  carries the counter read at prediction.
* Updates win the BTB over running searches, so heavy training costs
  prediction bandwidth.
* The CTB is indexed by conditional-branch history only, so an indirect
  branch whose target follows a count in a loop without differing
  conditional outcomes is not learned. In ``call_return`` the call that
  cycles through four targets mispredicts 58 of its 96 times.
* An SDT update that found its queue full would be lost, which the proof
  ``bpu_sdt`` shows cannot happen under the BTB slot order. Updates only
  read their row in cycles without a search, so a long run of
  back-to-back searches holds them back.
* The 15-bit PHT rows fill a quarter of each 64-bit macro word. Four entries
  a row need a write mask that the 1R1W wrapper does not have yet.
* The BTB macros for a 1,024-deep wrapper are chosen by the RAM wrapper's
  tiling.

Verification
------------

The testbench (``dv/unit/bpu``) holds a table of 400 branches in a 64 KiB
region, at most four to a BTB set: conditional branches, jumps, calls,
returns and indirect jumps that alternate between two targets, with their
own lengths and taken rates. It keeps a model of the BTB, PHT, CTB and SDT
built from these rules, and trains carry a block history that is zero or random
with the PHT entry the model holds for it. It
alternates training phases (a train every four cycles, a second train of the
same branch one cycle later in a third of them, and surprise-JAL installs)
with check phases, in which every FTQ entry is compared with the model's
prediction for its start address, including the global history the model
keeps along the predicted path. A mirror of the return stack follows the
entries taken and checks every return whose stack entry it can know: a
redirect restores the zero checkpoint it carries, and pushes of entries that
a redirect flushed are never seen. In every phase it checks that each entry
starts where the previous one said, that ``ftq_idx`` counts up from zero
after a redirect, and that entries have the right shape. It also checks that
a redirect is answered with an entry two cycles later, that nothing comes
during the reset walk or after a stop, and holds the IFU side not ready for
long stretches so the FTQ fills. A reset in mid-traffic restarts the model.
The bound checker asserts the FTQ handshake, its bound, the one-access rule
of the BTB slot, that a redirect searches at once, that a B2 restart and a
B1 steer never meet, the length of a taken entry, that a second branch
follows a conditional one, one return-stack operation a cycle and none on
a GCT flush, and that a prefetch hint follows a taken entry. A second
checker holds the SDT update queue to its bound and each update's read to
a free cycle followed by its write, and asserts that the queue never
fills. ``tb_bpu_sdt`` sends SDT updates back to back while the BPU searches
and reads the rows back through aliasing blocks. A failed assertion
fails the run through the simulator's exit status. ``make test-units``
runs the test with the unit's RTL and checker.

.. list-table::
   :header-rows: 1

   * - Run (seed 1, 40,000 cycles)
     - Result
   * - FTQ entries taken
     - 19,885
   * - Entries compared with the model
     - 10,657, of them 1,065 taken, 311 with a PHT hit, 35 with a CTB hit
       and 1,565 with surprise bits
   * - Returns checked against the stack mirror
     - 157
   * - Trains and decode installs
     - 6,269 and 110
   * - Stops released by a later redirect
     - 38
   * - Redirect latency checks
     - 479, all two cycles
   * - Errors
     - none

At the top level, ``make dv-measure`` runs the kernels in grouped dispatch
with a restart monitor bound into the core. In release 1.1 it measured:

.. list-table::
   :header-rows: 1

   * - Kernel
     - IPC
   * - sort
     - 1.114
   * - hash
     - 0.914
   * - list
     - 0.968
   * - memcpy
     - 1.530

The average is 1.131 against the target of 1.1, as in release 1.0, whose
memcpy gave 1.529. In ``branch_restart`` the first correct-path group
dispatches 6 cycles after the branch resolves (mean 6.00, worst 6, over
142 mispredicts) in both releases, inside the limit of 10. In the kernels
of release 1.0 the mean is 6.06 to 8.76 cycles and the worst 41, where the
target's line misses in the I-cache.

Next-line prefetch in the kernels of release 1.0 asked for 8, 8, 7 and 7
lines in M mode (sort, hash, list, memcpy), most of them later hit by
demand fetch. No BPU hint started a prefetch, because its line was already
in the I-cache or the hint was replaced.

In a build before release 1.0, whose kernels averaged 1.071, sort had
1,275 mispredicts, of which 1,210 came from one data-dependent compare of
the insertion loop, and hash had 739, of which 733 came from the two probe
loops over a randomly filled table, which history cannot predict. list was
held by the back end for 26,906 cycles there (the divider in the shuffle
and the load chain of the walk).
