Load-store unit (enc_lsu)
=========================

The LSU runs two identical load-store pipes, A0 to A3, beside a 16-entry
load queue (LQ) and a 16-entry store queue (SQ). Both queues are fully
associative flops, allocated in dispatch order and searched by age. A load
takes each byte from the youngest older store that writes it and the rest
from the D-cache, merged in A3, so a load served from the SQ has the same
4-cycle load-to-use as a cache hit. Stores leave the SQ after their group
completes, in order, one doubleword a cycle, into the way their STA
captured.

The unit is split into ``enc_lsu_pipe`` (one per pipe), ``enc_lsu_lq``,
``enc_lsu_sq``, ``enc_lsu_dep`` (dependence predictor) and ``enc_lsu_head``
(accesses at the head of the GCT). Each pipe holds one module a stage group:
``enc_lsu_pipe_addr`` (RF to A1), ``enc_lsu_pipe_access`` (A2) and
``enc_lsu_pipe_result`` (A3), and computes the kill of its ops once for all
three. Local types, the kill among them, are in ``enc_lsu_pkg``.

Pipeline
--------

A load issued in cycle t is in RF in t+1 and A0 in t+2, writes back in A3
(t+5), and its consumer issued in t+4 executes in t+6 with the data on the
bypass.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - RF
     - take ``isu_ls_issue`` unless ``isu_ls_kill`` is high
   * - A0
     - base plus displacement, alignment check, byte mask, set predictor
       hash (base and displacement bits 13:6, no carry), then
       ``lsu_mmu_req`` and ``lsu_dcu_req``. A recycled load enters here from
       the LQ with its recorded address and hash.
   * - A1
     - page-offset compare against the SQ (older stores with an address),
       address record in the LQ or SQ at the end of the cycle. A flagged
       load that finds an older store without an address is recorded as not
       exposed.
   * - A2
     - translated tag to ``lsu_dcu_tag``, PMP result from ``mmu_lsu_resp``,
       physical page check and youngest-store select per byte, the outcome
       of the access, page and way record at the end of the cycle. An STA
       searches the younger loads, a load searches the marked younger
       loads.
   * - A3
     - merge, align, sign extend or NaN-box, then ``lsu_wb``,
       ``lsu_gct_finish``, ``lsu_isu_reject`` and ``lsu_gct_order``. A miss
       or ownership request goes on ``lsu_dcu_miss`` with its answer in the
       same cycle, and the load's outcome goes into the LQ.

Every stage drops its op on ``gct_flush`` and on an ``fxu_redirect`` that
is older. Age is decided by the op's own LQ id (loads) or SQ id (STAs)
against the redirect's ids, counted from the queue head. The shared
``lsq_older`` compare cannot tell a full queue from an empty one, so the
unit uses its own head-relative compare.

Queues
------

Tails advance in G2 by the number of ``FU_LD`` and ``FU_STA`` micro-ops
in ``idu_dispatch``, and entries are filled from ``map_rename`` in D3.
``lsu_idu_lq_free``, ``lsu_idu_sq_free``, ``lsu_map_lq_tail`` and
``lsu_map_sq_tail`` are registers. ``fxu_redirect`` sets the tails to its
``lq_id`` and ``sq_id``. ``gct_flush`` sets the LQ tail to the LQ head and
the SQ tail to the commit pointer, so committed stores stay and drain.
``gct_complete`` frees ``n_loads`` LQ entries and commits ``n_stores``
SQ entries.

.. list-table:: LQ entry
   :header-rows: 1

   * - Field
     - Written
     - Use
   * - group, slot, op, size, sign, destination, LQ and SQ ids, PC index
     - D3
     - recycle, finish, age
   * - flagged
     - D3, from the dependence predictor
     - wait for older store addresses
   * - virtual address, byte mask, hash
     - end of A1
     - searches, recycle
   * - physical page
     - end of A2
     - searches, invalidation marks
   * - exposed
     - set at the end of A1, cleared by a reject
     - STA and load-load searches
   * - marked
     - line invalidated or refilled after the address was recorded
     - load-load ordering
   * - state, reason, MSHR, blocking store
     - end of A3
     - recycle

.. list-table:: SQ entry
   :header-rows: 1

   * - Field
     - Written
     - Use
   * - page offset, byte mask
     - end of A1 (mask 0 for a misaligned or faulting store)
     - forwarding, drain
   * - physical page
     - end of A2
     - forwarding, drain, line events
   * - way, owned (M or E)
     - end of A2, then line events
     - drain
   * - data
     - ``fxu_lsu_std`` or ``fpu_lsu_std``, any cycle
     - forwarding, drain

The SQ has four pointers: release, head (drain), commit and tail. A
drained entry stays visible to forwarding for two more cycles before it is
released, so a load whose A1 array read came before the drain's write
still gets the bytes from the SQ. The D-cache must make a drained
doubleword visible to any load whose A1 is three or more cycles after the
cycle in which the drain is accepted. An STD whose SQ id does not name a
live entry is dropped.

Forwarding
----------

In A1 each pipe compares the load's doubleword address (page offset bits
11:3) and byte mask with every visible SQ entry older than the load's
``sq_id`` that has an address. In A2 the candidates are checked against the
translated page, and for each byte the youngest candidate is selected. If
any selected store has no data, the load is rejected with *store data not
ready* and waits for that store's STD. If a candidate has no physical page
yet the load is rejected as waiting for a store address. A load whose
every byte is forwarded from stores with data takes no set-mispredict,
miss or bank-conflict reject.

Rejects and recycle
-------------------

A load that cannot produce its data in A3 raises ``lsu_isu_reject`` and
is held in its LQ entry with one reason.

.. list-table::
   :header-rows: 1

   * - Reason
     - Ready to recycle
   * - set mispredict
     - at once, one such load in flight at a time
   * - miss
     - the ``dcu_lsu_event`` fill that names its MSHR, or at once when the
       miss was not acknowledged
   * - bank conflict
     - at once
   * - store data not ready
     - the blocking SQ entry has its data
   * - store address (flagged load)
     - every older store has its physical address
   * - TLB miss
     - ``mmu_lsu_fill``

The D-cache answers an access it refused for the line pipe or a drain
with ``bank_conflict`` and without a hit, so the pipe tests
``bank_conflict`` before the hit and records such a load as a bank
conflict, not a miss.

The LQ picks the oldest ready loads, up to one per pipe a cycle, and
announces each on ``lsu_isu_recycle`` in IS, so the ISU leaves that port
free in RF and wakes the destination again. The two picks are made side by
side. Each entry counts, up to two, the ready loads between the head and
itself, and the first set-mispredicted load is one of them when it lies in
that stretch. The load enters A0 two cycles
later and A1 three cycles later. A fill that ends with ``err`` makes the
recycled load finish with a load access fault.

Two loads whose hashes meet in the D-cache's set predictor can retrain it
against each other on every recycle, because a recycled load carries no
way. To avoid that livelock, only one set-mispredicted load is recycled at
a time. ``dc_req_a0_t`` has a way field that overrides the predictor, but
only PTE reads use it so far. A recycled load could carry the way its tags
found in the same field, at the cost of a way number per LQ entry.

Ordering
--------

Loads and STAs record their addresses at the end of A1. An STA in A2
searches every younger exposed load with an overlapping recorded address,
in the pipes or returned. A load whose page is not yet recorded counts as
a match. The oldest hit is sent on ``lsu_gct_order`` in the STA's A3, the
cycle the STA finishes, with ``scalar`` set when the STA shares the load's
group, and its PC index sets a bit of the dependence predictor. The
search does not exclude bytes the load took from a younger store, which
costs a flush that was not needed.

A load that is rejected returns no data, so no store needs to flush it.
Its exposed bit falls only at the end of its A3, so the search skips a load
that is rejected in the same cycle. The LQ also keeps the hit vector of
each STA search for one cycle, and the STA sends no flush in A3 when every
load it found is rejected in that cycle, which covers a load that was in
A2 beside the STA. Without this, an STA that missed the DTLB and came back
from its retry entry flushed the chase's first load while that load waited
for its line, and the dependence predictor then held the refetched load
for older store addresses.

Together with the load's A1 compare against the SQ, the search covers every
timing of an STA and a younger load: a load in A1 a cycle or more after the
STA's A1 finds the STA's address and forwards or is rejected, and a load in
A1 in the same cycle as the STA or earlier, issued or recycled, is found by
the search. Since the IDU spreads a group's memory ops over both pipes, an
STA and a younger load of its own group often meet in the same or
neighbouring cycles. The GCT marks a slot finished one cycle after its
finish but takes ``lsu_gct_order`` into its exception record only two
cycles after it, so a finish sent beside an ordering flush of the op's own
group would let that group complete with the stale load first. An op whose
search names its own group therefore does not finish: the flush refetches
it with its group. A hit on a younger group needs no such hold, since that
group cannot complete before the STA's own.

The dependence predictor has 256 one-bit entries indexed by PC bits 8:1,
read in D3 for each load, and is cleared every 16,384 cycles. A flagged
load that reaches A1 while an older store has no address is rejected in A2
and waits.

Line events mark the loads with a recorded address. An invalidation marks
the loads of its line, and a refill marks the loads of every other line
of its set, because a refill also stands for the eviction of the line in
its way. A load in A2
that finds an overlapping marked younger load sends ``lsu_gct_order`` for
the younger load's group; when that is its own group it writes back but
does not finish, as above.

Stores
------

An STA looks up the tags in A2 and keeps the way and whether the line is
in M or E. An STA that finds its line absent or in S asks for ownership
at once on ``lsu_dcu_miss`` with ``own`` set. A line event in A0, A1 or A2
of the STA on its set drops the way before it is written. In the SQ a
refill of the store's line captures the way and state, and an
invalidation, a downgrade or a refill of another line into the captured
way drops it.

The committed head drains when it has its data, page, way and ownership
and no line event touches it in that cycle. ``lsu_dcu_drain`` carries the
doubleword address, way, byte mask and data in their lanes, and is
accepted when ``dcu_lsu_drain_ready`` is high. ``urgent`` is set while the
SQ is full or after the head was refused for 8 cycles in a row. A head
without ownership raises ``lsu_dcu_own``, holds it with the same address
until ``dcu_lsu_own_ready`` takes it, and then waits for a line event on
its line. The head does not drain while its request is up, and it raises
no other request until a fill of its line ends the one taken.
``lsu_gct_sq_empty`` is high while no store waits to drain, which FENCE
uses.

Bus errors
~~~~~~~~~~

We follow the two store rows of the interface specification's error
responses.

* An STA's ownership request from A3 leaves its MSHR number in the store's
  entry. A fill of that MSHR with ``err`` marks the store.
* A marked store whose group has not completed reports a store access
  fault for its slot on a load-store finish bus that its pipe leaves
  idle. ``tval`` is the store's virtual address and GVA comes from its
  context. Each entry keeps address bits 50 to 12 for this, because every
  address that passed translation extends its bit 50 upward.
* The oldest marked store is picked into a report register, and the report
  goes out in the next cycle if the store is still marked, live and not
  committed. It takes the first bus whose A3 holds no op that can finish.
  Both choices are made from registers, so only the kill of the report
  reaches the finish buses in its own cycle.
* The slot has finished already, so the GCT drops the report when the
  group completes in the cycle the report is on the bus. Otherwise the
  group waits at the head until the fault is in the record, and traps as
  for any store access fault.
* A store whose report lost that race is a completed store. It asks for
  ownership again at the SQ head, drains when the answer is OKAY, and is
  discarded as below when it fails too.
* A store that shares its group reaches its trap through the GCT's scalar
  replay, where its group of one would complete before a second ownership
  answer. The SQ keeps the SQ id of the oldest store it reported. After a
  scalar flush that removed that store, the replay dispatches the same
  stores from the commit point, so the store comes back with the same id
  and its STA takes the store access fault in A2 without asking again.
  Any other flush, a redirect before the store, its completion or its
  replay's STA forgets the id.
* When the fill that ends the committed head's taken request has ``err``,
  the store leaves the SQ without a drain. The D-cache wrote the bus error
  record for it and reported it on ``dcu_gct_bus_err``, since that request
  started or joined the MSHR. An error fill of the line that ends no
  request of the head, such as one for a load, leaves the head to ask
  again.

Accesses at the head
--------------------

LR, SC, AMOs and I/O accesses are performed by ``enc_lsu_head``, one at a
time, once their instruction is the head of the GCT and every older store
has drained. The pipes only find the address and any fault. The access
itself goes to the D-cache on the atomic or the I/O channel, and the
result returns through load pipe 0 like a recycled load.

The IDU marks LR, SC and AMOs as serializers, so each sits alone in its
group and nothing younger is dispatched until it completes. That gives
every aq and rl combination its full effect, and no younger load can have
run ahead of an atomic access.

.. list-table::
   :header-rows: 1

   * - Op
     - Pipe pass (A2)
     - Taken by ``enc_lsu_head`` from
   * - LR
     - load reject with ``REJ_HEAD``
     - the LQ head, once the SQ holds no committed store
   * - SC, AMO
     - STA without finish, SQ entry marked as a head op
     - the SQ head, once it has its data
   * - I/O load, alone in its group
     - load reject with ``REJ_HEAD``
     - the LQ head, once the SQ holds no committed store
   * - I/O store, alone in its group
     - STA without finish, SQ entry marked as a head op
     - the SQ head, once it has its data
   * - I/O access in a larger group
     - finish with ``EXC_FLUSH_SCALAR``, nothing sent
     - never

Either head entry is taken only when its group is ``gct_head`` and no
flush is seen in that cycle. An entry marked as a head op has its byte
mask cleared, so it never forwards, and it takes part in no ordering
search. A ``REJ_HEAD`` load is never recycled by the LQ.

A head op's fault needs its virtual address, and an SQ entry keeps only the
page offset and the physical page. The SQ therefore has one page register,
which holds the virtual page of the one head op it allows and that entry's
index. At the end of A2 a head-op STA takes the register when no other live
entry holds it and every older SQ entry has its physical page. Otherwise the
entry is not marked as a head op, and the STA finishes in A3 with
``EXC_FLUSH_ORDER``, so its group is refetched once it reaches the head.
The register is free again when its entry drains or is flushed. The second
condition keeps a younger head op from taking the register before an older
one, so a refetched head op, whose older stores have all completed, takes
it. An STA that misses the DTLB also records a page, so a younger head op
may pass it, which costs the older one a refetch. LR and I/O loads take
their virtual address from the LQ entry.

The steps on the D-cache channels are these.

.. list-table::
   :header-rows: 1

   * - Op
     - Requests
     - Result in rd
   * - LR.W, LR.D
     - ``ATOM_LR``
     - the doubleword or sign-extended word
   * - SC.W, SC.D to the address of the last LR
     - ``ATOM_SC`` with the STD's data
     - 0 on success, 1 on ``sc_fail``
   * - any other SC
     - ``ATOM_CLEAR``
     - 1
   * - AMO
     - ``ATOM_LOCK``, then ``ATOM_WRITE`` with the new value
     - the old value, words sign-extended
   * - I/O load
     - ``lsu_dcu_io`` read
     - the data, extended as the load asks
   * - I/O store
     - ``lsu_dcu_io`` write
     - none

The new value of an AMO is computed in the cycle after the lock's answer,
from the old value and the STD's data. A request stays up, unchanged, until
its ready, unless a flush withdraws it. An ``err`` answer ends the op with a load access fault (LR, I/O
load) or a store access fault (SC, AMO, I/O store), with ``tval`` the
virtual address. Since the head op is alone in its group, the fault is precise.

To return the result, the unit first holds the LQ from picking for one
cycle, since the LQ announces a pick in the cycle after it makes it. In
the next cycle the unit announces itself on ``lsu_isu_recycle`` of pipe 0
and enters pipe 0 in A0 two cycles later with a result flag. The flagged op makes no array,
MMU or queue request, and in A3 writes rd and finishes its slot with the
unit's exception, if any. The ISU wakes rd from the announcement, so rd is
written with load timing.

``lsu_gct_side_effect`` is set when the unit takes a head op and cleared
by the next ``gct_complete`` or ``gct_flush``. Until then the unit takes
no new head op, so no access is repeated for the same instruction. The GCT
takes no interrupt while the bit is high. The bit rises a cycle before the
first request can be accepted, and no request is shown in a cycle with
``gct_flush``, because the GCT decides an interrupt one cycle before its
flush. A request accepted in that cycle would go out for an instruction
that is then refetched.

A trap or return flush sends ``ATOM_CLEAR`` before any other atomic
request, so an SC after a trap handler fails. The unit keeps the exact
address of the last LR until the next SC or trap, because the D-cache
reserves a whole line and an SC to another word of that line must fail
as it does in the reference simulator. The SQ entry of an SC, AMO
or I/O store leaves without a drain once its group has completed.

FENCE is a serializer that waits at the head for ``lsu_gct_sq_empty``.
This meets every predecessor and successor set and FENCE.TSO, since all
older accesses are then performed and no younger one has been dispatched.

Exceptions
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - load or LR misaligned for its size
     - load address misaligned, ``tval`` = address
   * - store, SC or AMO misaligned
     - store address misaligned
   * - page, guest-page, PMP or range fault from ``mmu_lsu_resp``
     - the MMU's cause
   * - LR to the I/O region
     - load access fault
   * - SC or AMO to the I/O region
     - store access fault
   * - error answer of a head op
     - load or store access fault, as above, ``tval`` = virtual address
   * - error fill of an STA's ownership request before its group completes
     - store access fault reported after the finish, ``tval`` = virtual
       address (see Bus errors)
   * - head-op STA that finds the SQ's page register taken
     - ``EXC_FLUSH_ORDER``, so the group is refetched at the head
   * - TLB miss on an STA whose pipe's retry entry is taken
     - internal ordering-flush cause, so the group is refetched at the head
       after the walk

The PTE reads of the MMU's walkers run through LS1 in ``enc_lsu_walk``, and
STAs that missed the DTLB are sent again through LS1 from
``enc_lsu_sta_retry``, one entry per pipe, as the MMU specification
describes.

Access context
--------------

Every load and STA carries its translation context (``acc_ctx_t``) from RF
to its finish, and each MMU request sends it in ``tlb_req_t.ctx``. The pipe
chooses it in RF from the micro-op's ``rm`` marks and ``gct_csr``.

.. list-table::
   :header-rows: 1

   * - Op
     - ``virt``
     - ``priv``
     - ``hlvx``
   * - HLV, HSV (``rm[RM_HYP]``)
     - 1
     - S when ``gct_csr.spvp`` is set, else U
     - 0
   * - HLVX (``rm[RM_HYP]`` and ``rm[RM_HLVX]``)
     - 1
     - as for HLV
     - 1
   * - every other load, STA, LR, SC and AMO
     - ``gct_csr.ls_virt``
     - ``gct_csr.ls_priv``
     - 0

The GCT works out ``ls_virt`` and ``ls_priv`` (MPRV, with MPV only when MPP
is not M). Because ``gct_csr`` changes only at a refetch, the context of an
op never changes once it has passed RF, and we keep it wherever the op can
be sent to the MMU or can fault again:

* in ``ls_op_t`` from A0 to A3, and so in the STA retry entry, which holds
  the whole op
* in the LQ, one context per entry, written with the page record at the end
  of A2. A recycled load and an LR or I/O load taken by the head unit read
  it there.
* in the SQ's head-op page register, beside the virtual page. Only a head
  op can fault after A3, and a store that drains is not translated again.
* in the head unit's entry, which returns it with the result op through
  pipe 0

Apart from the context, HLV, HLVX and HSV are plain ``MEM_LOAD`` and
``MEM_STORE`` ops. They forward, take part in the ordering searches, are
rejected and recycled like any load or store, and one to the I/O region is
performed at the head.

Every fault that the LSU finishes has the virtual address as ``tval``, so
the finish also carries ``finish_t.htrap``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value on a finish with a fault
   * - ``gva``
     - ``ctx.virt``, for misaligned, access, page and guest-page faults
       alike, head ops included
   * - ``pte_read``, ``gpa_shift``
     - from ``tlb_resp_t.htrap`` for a load or store guest-page fault (cause
       21 or 23), else zero

The field is zero on a finish without a fault and with ``EXC_FLUSH_ORDER``
or ``EXC_FLUSH_SCALAR``. The MMU's ``gva`` is ignored.

The context costs one mux in RF and four bits in the ops of every stage,
the retry entries, the LQ and the SQ. A2 passes the guest-page values
through an AND into A3 flops, and GVA is formed from the context after the
exception select in A3. None of this is on the load-to-use path. In
``make synth-unit UNIT=lsu`` the unit grew from 54,251 to 54,627 cells and
from 8,173 to 8,415 flops, and met the 2.5 ns clock with 311 ps to spare,
against 300 ps before.

Verification
------------

The LSU's transaction-level model (``lsu_model_pkg``) is written from the
specification. It keeps architectural memory, takes each committed store
in program order, checks every committed load against the youngest older
store's bytes or memory, and checks that drains leave in commit order with
the right mask and data.

The testbench ``tb_lsu`` plays the IDU, map, ISU, FXU and GCT around the
LSU. It dispatches groups, issues loads and STAs out of order with random
delays and RF kills, sends store data at random, resolves branches with
mispredicts, flushes on ordering violations and traps (scalar when the
group holds more than one instruction), and checks that every load that
was never rejected writes back exactly five cycles after issue. A
behavioural D-cache (``lsu_dcache_model``) gives set mispredicts, misses
with MSHRs, refused misses, bank conflicts, snoop invalidations and
downgrades, refills with and without a separate victim invalidation, and
random drain and ownership backpressure, and reports any drain into a way
that does not hold the line in M or E. Its I/O channel answers an access
two cycles after taking it, on the behavioural memory below 0x1000_0000
and with an error above. Its atomic channel takes a step every other cycle
and works on the behavioural memory with one reservation, and the model
checks rd of every SC and AMO in program order. Like the GCT, the testbench takes an
ordering flush into its record one cycle later than a finish into its done
bits, and refetches a group whose STA finishes with ``EXC_FLUSH_ORDER``;
it fails the test if that STA is not an I/O store, SC or AMO, and
``tb_lsu_io`` reports the count of such refetches. The checker
``enc_lsu_sq_chk`` asserts that every live head op holds the SQ's page
register and that the head op offered to the head unit is its holder. A second build (``tb_lsu_dcu``) puts
the real ``enc_dcu`` and ``enc_mmu`` with a small AXI memory in its
place. That memory lets each write-back land and answer on B up to 40
cycles after its last beat, and fails the test on a read of a line whose
write-back is still unanswered (review finding 5). With the behavioural
D-cache the testbench also fails when an atomic request other than
``ATOM_CLEAR`` is the first after a trap or return flush, or when the last
such flush is never followed by ``ATOM_CLEAR``. Assertions of
``enc_lsu_chk`` run in every test, and those of ``enc_dcu_chk`` and
``enc_mmu_chk`` in ``tb_lsu_dcu``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``tb_lsu``
     - the six pairs of ``tb_lsu_disjoint``, an LR, a trap and an AMO to
       the LR's line, the hypervisor program below, then 3,000 random
       loads, stores and branches in a 256-byte window
   * - ``tb_lsu_alias``
     - the window on 12 pages of the same sets: evictions, snoops
   * - ``tb_lsu_reset``
     - reset in mid-traffic and dispatch in the first cycle after it
   * - ``tb_lsu_dcu``
     - the aliasing stream with the real D-cache and MMU, write-backs that
       answer late (findings 4 and 5 with the D-cache)
   * - ``tb_lsu_fwd3``
     - a load over three older stores, the middle one's data late
   * - ``tb_lsu_setpred_miss``
     - a set mispredict, then a miss to the same index
   * - ``tb_lsu_review1``
     - STA and younger load to the same bytes issued together (review
       finding 1)
   * - ``tb_lsu_sta_race``
     - STA and younger load of its group to the same bytes on the other
       pipe, the load one cycle ahead, in the same cycle and one cycle
       behind, issued and recycled, with the STA on either pipe; each timing
       is counted from the pipes' A1 and must be seen. An STA on pipe 0
       never meets a recycled load in the same cycle, since the LQ recycles
       on pipe 1 only beside a recycle on pipe 0
   * - ``tb_lsu_reject_race``
     - STA and younger load of its group to the same bytes of an absent
       line, the load one cycle ahead and in the same cycle, on both pipe
       orders. The load misses, and any ordering flush fails the test
   * - ``tb_lsu_review4``
     - invalidation and refill of the STA's way between its tag read and
       its SQ write (finding 4)
   * - ``tb_lsu_review10``
     - loads served wholly from the SQ while their line is absent
       (finding 10)
   * - ``tb_lsu_review13``
     - a store to an absent line asks for ownership from its STA (finding
       13)
   * - ``tb_lsu_load_order``
     - an older load that executes after an invalidation of the line a
       younger load has read
   * - ``tb_lsu_latency``
     - load-to-use from the cache and from the SQ
   * - ``tb_lsu_exceptions``
     - misaligned load and store, I/O load and I/O store with an error
       answer (each first replayed alone by a scalar flush), failed fill,
       store above the Bare range, each with its cause
   * - ``tb_lsu_atomics``
     - every AMO in both sizes behind a plain store to its doubleword, with
       operands where signed and unsigned compares disagree; LR and SC, an
       SC without a reservation, an SC after a trap, an SC to another line
       and one to another word of the LR's line; loads of every word
       written
   * - ``tb_lsu_io``
     - 400 loads, stores and branches, two fifths of them I/O accesses of
       every size, with an interrupt tried in one cycle of 16 wherever the
       GCT may take it. Each committed I/O access must have been sent
       exactly once and in program order
   * - ``tb_lsu_disjoint``
     - a store and a younger load of its group on other bytes of one
       doubleword, the load two cycles ahead of the STA to beside it, on
       both pipe orders; any ordering flush of such a pair fails the test
   * - ``tb_lsu_pingpong``
     - the aliasing stream with a set predictor indexed by the hash alone
   * - ``tb_lsu_bus_error``
     - stores to lines whose fills fail after 60 cycles. One completes
       first and must be discarded at the SQ head. Four whose data comes
       after the failed fill must take a store access fault with their
       address and GVA (two in U mode, an HSV from HS and a V=1 store), and
       a fifth must take it through a scalar replay, because it shares its
       group with a load whose address comes late. For each of two line
       kinds, 30 stores have their data arrive 50 to 79 cycles after
       dispatch, and both outcomes of that race must be seen. One kind fails
       every fill, so a completed store is discarded, and the other only the
       fills of A3 requests, so a completed store whose head request comes
       after the failed fill drains its data

The other builds index the behavioural set predictor by set and hash, so
that the livelock described under rejects does not stop them. Each
``dv/unit/lsu/tb_*.f`` builds with the simulator on its own seed, as the
project Makefile runs it, and ``tb_lsu`` also builds with Verilator
(``--binary --timing --assert``).

The hypervisor program (``+TEST=hypervisor`` alone, or at the start of
``tb_lsu``) runs HLV, HLVX and HSV beside ordinary loads and stores, first
in HS with SPVP set, then in M with MPRV and MPV at MPP U and SPVP clear.
It includes a read-back of an HSV by an HLV, an I/O HLV and ten faults:
guest-page faults of HLV, HSV and ordinary V=1 accesses, misaligned HLV
and V=1 store, access faults above the Bare range, and I/O errors at the
head through both queues. The Bare-mode MMU of the testbench answers a
V=1 access to one page with a guest-page fault, whose ``pte_read`` and
guest physical address it derives from the address, and leaves its
``gva`` and every other answer's trap values at random. Every MMU request
outside a flush or redirect must carry the context its op was built with,
every expected fault must finish with the expected ``htrap``, and every
other finish with zero.

Results: every test passes on seed 1, and the random tests also pass on
seeds 1 to 12 (``tb_lsu``), 1 to 18 (``tb_lsu_alias``), 1 to 6
(``tb_lsu_reset``), 1 to 4 (``tb_lsu_pingpong``) and 1 to 4
(``tb_lsu_dcu``). The directed tests fail when the logic they target is
removed: the STA search (``tb_lsu_review1``), the finish held back beside
an ordering flush of the op's own group (``tb_lsu_sta_race``), the A2 line
event check (``tb_lsu_review4``), the forwarding exemption from cache
rejects (``tb_lsu_review10``), the early ownership request
(``tb_lsu_review13``), the data-not-ready reject (``tb_lsu_fwd3``), the
load-load search (``tb_lsu_load_order``), the byte compare of the STA
search (``tb_lsu_disjoint`` and ``tb_lsu``, mutant M07), and the
reservation clear after a trap, the SC's address check and the signed and
unsigned AMO compares (``tb_lsu_atomics``), the side effect raised before a head request
can be accepted (``tb_lsu_io``), and the context of recycled loads, of both
head entries and GVA (``tb_lsu``). Verilator's line coverage of
``rtl/lsu`` over the seventeen tests that use the behavioural D-cache, on
seed 1, is 97.7% (907 of 928 lines). The lines not reached are the
TLB-miss paths and the load's MMU fault, which Bare mode never takes, the
periodic clear of the dependence predictor, an LR to the I/O region, an
error answer to an AMO's write, and the bodies of the two result
functions of ``enc_lsu_head``, which Verilator does not count although
``tb_lsu_atomics`` checks their results.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - load-to-use from the cache, correct set prediction
     - 4 cycles (issue to result 5 cycles), every load not rejected
   * - load-to-use from the SQ
     - 4 cycles
   * - ``tb_lsu_dcu``, re-reads of written-back lines
     - 728 to 788 a seed, none ahead of the write response
   * - ``enc_lsu`` in the synthesis of the core (``make synth``), with the
       head unit
     - 55,029 cells, 8,043 of them flops, 7,428 um2 of standard cells (10.4%
       of the core), every endpoint met, see Timing and area

Known weaknesses:

* An STA that misses the TLB while its pipe's retry entry is taken has its
  group refetched.
* A fill for an STA's ownership request rejects a load that meets it in
  the line pipe, 7 cycles each time. In ``ltu_cache`` with Sv48 the fill
  for the ``tohost`` store lands on one load of the chase.
* When an STA's search finds a load beside it in A2 that is then rejected,
  and also a younger load that is not, the flush still starts at the
  rejected load, because the pipe keeps only the oldest hit. This flushes
  more than needed but never too little.
* The load-load search does not skip rejected loads.
* The STA search flushes loads that took the bytes from a younger store.
* In the unit testbenches, snoops reach the LSU only from the behavioural
  D-cache.
* The ownership request of the SQ head is repeated only after a line event,
  so a lost ownership answer would stall the SQ.
* An STA whose A3 request the D-cache does not take (a stale tag read
  beside a drain, a busy allocation) is not marked, so its first ownership
  request is the SQ head's, after its group completed.
* Set-mispredicted loads are recycled one at a time, which costs
  throughput where many loads alias in the set predictor. With the real
  D-cache about 1,200 of the 3,000 instructions of ``tb_lsu_dcu`` take a
  set-mispredict reject, since the base and displacement hash of the
  aliasing stream spreads poorly.
* A refill marks every recorded load of its set, so same-address ordering
  flushes more often than needed.
* The testbench's ISU does not model consumers of a load, so the
  cancellation that follows a reject is not checked here.
* LR, SC and AMOs are serializers, so younger work waits for each of them
  even without aq or rl, and every FENCE drains the SQ, also one whose
  predecessor set has no W.
* The SQ holds the virtual page of one head op at a time, so of two
  head ops in flight the younger one is refetched when its STA passes A2
  before the older one has left the SQ. Back-to-back I/O stores, and an
  SC or AMO right behind an I/O store, pay one refetch each. The top-level
  ``io`` program (``make test``, seed 1) takes 499 cycles grouped and 489
  scalar, against 476 and 442 in the build before the register, which
  reported the physical address.
* An SC or AMO is checked by PMP for write permission only.
* No unit test sends an HLV or HSV through the STA retry entry, because
  the testbench's Bare-mode MMU never misses. The entry keeps the whole
  op, context included.
* LR, SC and AMOs run in ``tb_lsu_atomics`` only, not in the random
  streams, and the D-cache's side of them only in the top-level ``amo``
  program.

Load-to-use in the measurement chases
-------------------------------------

``make dv-measure`` runs ``ltu_cache`` and ``ltu_sq`` in M mode and in S
mode with Sv39 and Sv48. The figure is the mean from a load's issue to the
issue of its first consumer over the loads that were never rejected. The
pipe monitor also gives the mean over every load and counts each reject,
of the first issue and of every recycle, by the reason code in the pipe's
A3.

.. list-table:: Load-to-use, target 4 cycles (``make dv-measure``)
   :header-rows: 1

   * - Source
     - Mode
     - Loads not rejected
     - Mean
     - Worst
     - Every load
     - Rejects
   * - cache
     - M
     - 64
     - 4.00
     - 4
     - 4.00 (64 loads)
     - none
   * - cache
     - S, Sv39
     - 64
     - 4.00
     - 4
     - 4.00 (64 loads)
     - none
   * - cache
     - S, Sv48
     - 63
     - 4.00
     - 4
     - 4.11 (64 loads, worst 11)
     - one ``REJ_BANK_CONFLICT``
   * - SQ
     - M
     - 36
     - 4.00
     - 4
     - 4.00 (36 loads)
     - none
   * - SQ
     - S, Sv39
     - 27
     - 4.00
     - 4
     - 4.00 (27 loads)
     - none
   * - SQ
     - S, Sv48
     - 31
     - 4.00
     - 4
     - 4.00 (31 loads)
     - none

A chase has one load in flight, so no other load takes its bank or
retrains the set predictor. Its rejects come from the line pipe of the
D-cache, from the first touch of a line or a page, and from the stores
around it. We found these causes.

.. list-table:: Rejects in the chases
   :header-rows: 1

   * - Run
     - Reason code
     - Cause
   * - ``ltu_sq``, S mode, first load of the first chase, before the fix
     - ``REJ_STORE_ADDRESS``
     - An STA that came back from its DTLB retry entry flushed the load
       while the load waited for its line, as described under Ordering.
       The refetched load was held by the dependence predictor and its
       consumer issued 12 cycles after it. Fixed, ``tb_lsu_reject_race``
   * - every run, before the fix
     - ``REJ_MISS``
     - an access refused by the D-cache, recorded as a miss. Fixed, the
       code is now ``REJ_BANK_CONFLICT``
   * - ``ltu_cache``, Sv48, one load of the ring
     - ``REJ_BANK_CONFLICT``
     - The STA of the ``tohost`` store after the chase issues early, finds
       its line absent and asks for ownership at once. LP0 of the fill
       reads the victim's row in every bank beside the load. In M mode and
       with Sv39 the fill falls between two loads
   * - ``ltu_sq``, loads that read the cache
     - ``REJ_BANK_CONFLICT``
     - the fills of the next block's lines, which its STAs ask to own at
       once (Sv48, twice), the SQ head asking again for a line it owns
       (M mode), because the refill of that line came between its STA's
       tag read and its SQ write and dropped the way, and the lookups of
       I-cache misses in the D-cache (M mode and Sv48)
   * - ``ltu_sq``, Sv39, first load of one line
     - ``REJ_SET_MISPREDICT``
     - The line came in by its stores' ownership request. A refill does
       not write the set predictor, whose entry for the load's hash named
       another way of the set
   * - ``ltu_sq``, S mode, first load of the first chase
     - ``REJ_MISS``, with Sv48 ``REJ_TLB_MISS`` first
     - first touch of the line and of the data page. The block's STAs miss
       the DTLB as well, and those that find their pipe's retry entry
       taken refetch their group at the head, with the load. The monitor
       drops a flushed load, so this reject is in no tally, and the
       refetched load reads the SQ in 4 cycles

Every remaining reject is one that the architecture calls for: the line
pipe has priority over the load pipes and a load that meets it is rejected
for bank conflict, an STA asks for ownership as soon as it finds its line
absent, and a set prediction is learnt from a load. Each costs 7 cycles
over the target (11 in place of 4). The loads of ``ltu_sq`` that read the
cache are no target figure. Some of them wait up to 16 cycles without a
reject, because their consumer, the first load of the next block, has not
been fetched yet. The program is unrolled, so each block runs through an
I-cache line that was never fetched before. We traced one such load in M
mode: the demand miss for the line of the next block went out on AR at once,
but the L2 model first returned the ownership read of the block's stores and
the next-line prefetch sent after the miss, and the demand line came back 37
cycles after its AR. Dispatch stopped at the last instruction of the line
before it, and the consumer issued 16 cycles after its load. The stall is a
cold I-cache miss, outside the LSU, and the order in which the L2 answers
reads of different IDs is its own to choose, so we changed nothing.

Timing and area
---------------

The LSU's slowest paths were its queue searches. Synthesis kept every loop
of conditional assignments that picked a queue entry as a priority chain,
and the recycle pick ran three such searches in series: the first
set-mispredicted load, the oldest ready load, then the next one. We changed
the following without changing any cycle of behaviour:

* The shared searches (``first_from``, ``last_before``) are one-hot selects
  over masks taken from the start index, with the binary index encoded
  after them. Forwarding selects the data and flags of the youngest store
  of each byte with the one-hot vector.
* The two recycle picks are found side by side, as described under Rejects
  and recycle.
* The LQ's live test and the age test of its searches compare indexes with
  the head, the tail and the search id, in place of a distance from the
  head.
* The PMP check in the MMU, which feeds the A2 fault into the SQ, is
  described in the MMU's note.

.. list-table:: ``make synth``, whole core, slow corner
   :header-rows: 1

   * - Build
     - Worst slack in the LSU
     - Failing endpoints
     - Worst path
   * - before
     - -51 ps
     - 64
     - ``u_mmu/pmp_addr_q`` through the PMP check into ``u_sq.mask_q``
   * - after
     - +115 ps
     - 0
     - ``u_sq.head_q`` into ``u_lq.exposed_q``

The layout estimate that the same run prints for the whole core meets
2.5 ns with 26 ps to spare, on a path from ``u_head.result_q`` to
``u_head.write_data_q`` (the AMO result into its write data).

