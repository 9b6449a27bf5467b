Branch prediction unit (enc_bpu)
================================

The BPU runs ahead of fetch. It searches one 32-byte block a cycle in the
BTB and writes one fetch target queue (FTQ) entry per search, covering
``[start_pc, end_pc)`` and naming the predicted-taken branch that ends the
block, if any. The IFU takes entries from the FTQ head over a valid/ready
handshake. A search reports the first two branches at or after the search
address. If the first is predicted not taken, the second is predicted in
the same search, so one access can carry a not-taken branch and the next
branch. A taken prediction restarts the search at its target in the cycle
after B2, which gives one taken branch every third cycle in a run of taken
branches. Searches that are not redirected go out back to back.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - B0
     - Search address (redirect address, taken target or next block) to the
       four BTB ways. A search only goes out when the FTQ entries already
       held plus those in B1 and B2 leave room for it.
   * - B1
     - Tag and slot compare in all ways, rank the hits by slot, pick the
       first two, direction from the 2-bit counter, choose the predicted
       branch and its target.
   * - B2
     - Build the FTQ entry and its metadata, update the speculative
       global history, write the FTQ. A taken entry sends B0 to its target
       in the next cycle and kills the searches behind it.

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
     - Notes
   * - BTB
     - 1,024 sets x 4 ways of 64 bits
     - one one-port RAM wrapper per way (1,024 x 64), not reset
   * - FTQ
     - 16 entries of ``ftq_entry_t``
     - flops, head and tail pointers, flushed by every redirect
   * - Update queue
     - 4 entries
     - trains and decode installs waiting for the BTB
   * - Write buffer
     - 2 entries
     - modified BTB rows waiting for a write slot
   * - Global history
     - 16 bits speculative, 16 bits committed
     - flops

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
     - 23
     - pc[37:15]
   * - slot
     - 4
     - halfword of the branch in its block, pc[4:1]
   * - kind
     - 3
     - ``br_kind_e``
   * - ctr
     - 2
     - direction counter, used for conditional branches
   * - target
     - 31
     - target[31:1]. The upper bits are taken from the search address.

The set index is pc[14:5]. Conditional branches are taken when ``ctr[1]``
is set, and every other kind is always taken.

FTQ entries
-----------

A block without a taken branch ends at the next 32-byte boundary and its
``target`` is that boundary. A taken block ends four bytes past the branch.
The BTB keeps no instruction length, because neither the training port nor
the decode redirect carries one, so the IFU finds the real end of the branch
from the fetched bytes. ``br_pc``, ``br_kind`` and the metadata describe
the predicted branch. When nothing is taken they describe the last branch
the search reported, and ``br_kind`` is ``BRK_NONE`` when it found none.

The metadata carries the global history as it stood before the predicted
branch, including a not-taken first branch of the same block, and the BTB
hit, way and counter of that branch. The PHT, CTB, surprise-table and
return-stack fields are zero.

Redirects
---------

A GCT flush, an FXU mispredict and an IDU decode redirect each flush the
FTQ and the B1 and B2 stages and start a search at the new address in the
same cycle. The GCT flush wins over the mispredict, which wins over the
decode redirect. A decode redirect with ``stop`` set starts no search, and
the BPU stays idle until the next redirect. The speculative history is
restored from the redirecting branch's metadata, with its outcome shifted
in when it is conditional. A GCT flush takes the committed history, which
follows conditional branches at training.

Training
--------

Completed branches arrive on ``isu_bpu_train``. A branch the BTB missed is
only installed when it was taken. A JAL or call found by the IDU's surprise
check is installed from the decode redirect (``br_pc``, ``br_kind`` and the
restart address as target), because JALs own no branch-queue entry and are
never trained. Both go into the update queue, and a full queue drops them.

Each update reads its BTB set (U0), finds the branch by tag and slot, or an
empty way, or the round-robin victim (U1), and puts the modified row in the
write buffer. Rows still in the buffer are merged into the U1 view, so back
to back updates of one set see each other. A row is only written when its
counter, kind or target changed. Counters saturate, installs start weakly
taken (2) for conditional branches and at 3 for jumps.

The BTB ways are one-port macros, so every cycle has one access. The order
is the reset walk, a search at a redirect, a buffered write, an update read,
and then the running search. Updates therefore take up to two search slots
each.

Reset
-----

The BPU walks the 1,024 sets and writes every way clear. No search is made
and the FTQ offers nothing until the walk is done. The first search is at
``boot_addr_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_flush_i``, ``fxu_redirect_i``, ``idu_redirect_i``
     - in
     - restart address, stop, history repair, decode installs
   * - ``isu_bpu_train_i``
     - in
     - training at completion
   * - ``bpu_ifu_ftq_o``, ``bpu_ifu_ftq_valid_o``, ``ifu_bpu_ftq_ready_i``
     - out, out, in
     - FTQ head, valid/ready
   * - ``bpu_ifu_prefetch_o``
     - out
     - held at zero

Left for later
--------------

* The tagged PHT, the CTB, the return stack and the surprise-direction
  table. Their metadata fields are driven to zero and the B1 direction and
  target choice is where they join.
* Prefetch hints for predicted-taken targets in another line. The port is
  held idle.
* Storing the branch length in the BTB, once the training and decode
  redirect structs carry it.

Known limits
------------

* Targets more than 4 GiB away from the branch's block are predicted wrong,
  and tags alias above bit 37.
* A train or install that finds the update queue full is lost.
* Updates win the BTB over running searches, so heavy training costs
  prediction bandwidth.
* The BTB macros for a 1,024-deep wrapper are chosen by the RAM wrapper's
  tiling.

Verification
------------

The testbench (``dv/unit/bpu``) holds a table of 400 branches in a 64 KiB
region, at most four to a BTB set, with their own targets and taken rates,
and a model of the BTB built from these rules. It alternates training
phases (a train every four cycles, a second train of the same branch one
cycle later in a third of them, and surprise-JAL installs) with check
phases, in which every FTQ entry is compared with the model's prediction
for its start address, including the global history the model keeps along
the predicted path. In every phase it checks that each entry starts
where the previous one said, that ``ftq_idx`` counts up from zero after a
redirect, and that entries have the right shape. It also checks that a
redirect is answered with an entry two cycles later, that nothing comes
during the reset walk or after a stop, and holds the IFU side not ready for
long stretches so the FTQ fills. A reset in mid-traffic restarts the model.
The bound checker asserts the FTQ handshake, its bound, the one-access rule
of the BTB slot, and that a redirect searches at once. A failed assertion
fails the run through the simulator's exit status. ``make test-units``
runs the test with the unit's RTL and checker.

.. list-table::
   :header-rows: 1

   * - Run (seed 1, 40,000 cycles)
     - Result
   * - FTQ entries taken
     - 17,721
   * - Entries compared with the model
     - 10,384, of them 1,077 taken
   * - Trains and decode installs
     - 6,360 and 87
   * - Stops released by a later redirect
     - 34
   * - Redirect latency checks
     - 476, all two cycles
   * - Errors
     - none
