Instruction fetch unit (enc_ifu)
================================

The IFU reads the I-cache one aligned 16-byte chunk a cycle and hands each
chunk to the IDU as a fetch packet, with the first and last valid bytes,
the prediction of the taken branch inside it and the metadata of its FTQ
entry. F0 guesses the chunk stream ahead of the FTQ and F2 checks every
chunk against it, so fetch can start at a redirect address before the BPU
has predicted anything. The ITLB translates the fetch address in F0, PMP
is checked through the MMU and fetch from the I/O region faults.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - Next chunk address to the tag and data arrays of all four ways.
       A redirect address goes to the arrays in the cycle it arrives.
   * - F1
     - Tag compare, way select of the data, PMP request and I/O check.
   * - F2
     - Check the chunk against the expected address and the FTQ entry at
       the check pointer, trim it, mark the prediction, load the output
       register. A miss allocates a miss buffer.

A redirect visible in cycle 1 reads the arrays in cycle 1, and on a hit the
first packet is valid to the IDU in cycle 4. The BPU's first entry for the
new address arrives in cycle 3, straight from its B2 stage, in time for F2.

Following the FTQ
-----------------

FTQ entries are taken into a window of four entries as soon as there is
room. The window has two read pointers. F0 walks the entries to guess the
next chunk, going to the target after the last chunk of a taken entry and
running sequentially when it has no entry yet. F2 is the authority. It
keeps the expected address and the entry at the check pointer, which is
the window head or, while the window is empty, the entry arriving from the
BPU in the same cycle.

* A chunk at the expected address, with its entry present and the output
  register free, is delivered. The expected address moves to the next chunk,
  or to the entry's target or end once the entry is done, and the entry
  leaves the window.
* A chunk at any other address was guessed wrong. It is dropped and F0
  restarts at the expected address, which costs three cycles.
* A chunk whose entry has not arrived waits in F2.

A taken entry ends right after its branch, because the BTB keeps the
branch's length. The IFU still takes the length from the fetched bytes to
cut the packet. The packet holding the branch's first byte has
``pred_taken`` set, ``pred_offset`` at that byte and ``last`` at the end of
the branch. A 4-byte branch that starts in the last halfword of a chunk
ends in the next packet, which then holds only its last two bytes. For
other entries ``last`` follows ``end_pc``. ``pred_kind``, ``pred_target``
and ``meta`` are copied from the entry in every packet, and ``sdt_taken``
gets the entry's eight surprise-table bits of the chunk.

The BTB entry and the fetched instruction can disagree, after a store and
FENCE.I, between address spaces that share a virtual address, or between
addresses whose BTB tags alias. F2 follows the fetched bytes, and F0
follows the entry until F2 resteers it, so a disagreement costs at most one
resteer each time the entry is used:

* The instruction is shorter than the entry says and the entry ends in the
  next chunk. F2 ends the entry at the instruction and expects the target.
  F0 has fetched the next chunk, which F2 drops, and F0 restarts at the
  target.
* The instruction is a 4-byte one in the last halfword while the entry ends
  in the same chunk. F2 expects the next chunk for the last two bytes. F0
  has gone on to the target, so F2 resteers it to the next chunk with the
  branch's tail pending. F0 then fetches that chunk as the entry's last
  chunk, where it would otherwise skip it as lying past a taken entry, and
  goes on to the target.

The IDU gets the prediction on the instruction as fetched. A non-branch
predicted taken is sent on to the next address by a decode redirect, and a
branch of another kind or target resolves as a mispredict.
``enc_ifu_chk`` asserts that the first chunk F2 takes after a resteer is
the expected one, so a resteer that F0 undoes is caught at once.

A fault (address above 48 bits, below 0x8000_0000, PMP, or a line that came
back with an error) is delivered as a packet with ``exc`` set to an
instruction access fault and its data zeroed. Fetch then stops until the
next redirect. PMP is judged per 4-byte granule. A packet whose first
granule is refused faults, and a packet with a refused later granule ends
before it with ``pmp_cut`` set, so that the faulting packet follows it. A decode redirect with ``stop`` set also stops fetch.

A fault of a V=1 fetch also has trap values for the hypervisor
(``hyp_trap_t``). They follow the chunk from the ITLB lookup in F0 through
F1 and F2 beside its fault, and when F2 delivers a fault they are written
into a register that drives ``ifu_gct_fetch_htrap_o``. ``gva`` is the V of
the fetch for every fetch fault, and ``pte_read`` and ``gpa_shift`` are
those of an instruction guest-page fault and zero otherwise. Nothing is
delivered after a fault until a redirect, because F2 clears F1 and itself
and F0 is stopped. The register therefore always holds the values of the
oldest fetch fault the IDU has, which is the only one that can reach the
GCT head. ``enc_ifu_chk`` checks that a delivered fault stops fetch and
that the register changes only when a fault is delivered.

I-cache
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Notes
   * - Tags
     - 4 ways x 128 sets x 36 bits
     - valid and pa[47:13], one one-port RAM wrapper per way
   * - Data
     - 4 ways x 512 rows x 128 bits
     - row is set and chunk, one one-port RAM wrapper per way
   * - Entry window
     - 4 FTQ entries
     - flops
   * - Miss buffers
     - 2
     - line, way and state in flops

The set index is pa[12:6]. Arrays are not reset.

Misses
------

A chunk that misses in F2 asks for a miss buffer unless one already holds
its line, and F0 waits until a fill ends. The victim is the first invalid
way of the set, else a round-robin way, and never the way an active fill
in the same set is using. A free buffer requests its line on
``ifu_dcu_iline`` and keeps the request on the channel until it is taken.
The four beats are written straight into the data array. The first beat
also clears the way's tag, and a clean last beat writes the new tag. A line
with an error beat is not installed, its buffer holds the error until the
faulting chunk takes it or a redirect clears it. Fills own the arrays in
the cycles they write, and F0 waits in those cycles.

F2 also sees when a fill ended after its chunk read the tags. Such a chunk
is fetched again without a new request, so one line is never filled twice.

Both buffers can be busy when a chunk misses while a fill to another line
has not ended.

Prefetch
--------

Two sources feed the prefetcher. The BPU sends the target of each taken
entry that leaves its branch's line on ``bpu_ifu_prefetch_i`` (a hint), and
every demand miss that allocates a miss buffer in F2 also names the next
sequential virtual line (a next-line candidate). Both are virtual line
addresses and go through the same steps, so a prefetch is checked exactly
as demand fetch would be, in translated and untranslated fetch alike.

We keep two pending candidates, the latest next line and the latest hint.
A newer candidate replaces a waiting one of its own kind, and P0 takes the
next line first. A hint for a line already pending is merged with it and is
not a candidate of its own, because the BPU sends the same target on every
turn of a loop. A candidate then passes three stages, one candidate at a
time, and a new probe starts only when P1 and P2 are empty.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - Translation of the candidate and, if fetch may use the page, tag
       read of the physical set. The candidate stops pending.
   * - P1
     - Tag compare, PMP check of the line's first 16 bytes and I/O check.
   * - P2
     - Check of the line against the miss buffers, then allocation of a
       buffer. The candidate waits here until a buffer may be taken.

P0 takes a cycle in which F0 does not issue, no fill writes the arrays, no
tag walk runs, and there is no redirect, no SFENCE.VMA and no FENCE.I
request or fence in progress. F1 must be empty, pass its chunk on, or hold
its chunk with no miss buffer requesting or filling. F1 holds a chunk when
F2 cannot take it, mostly because the IDU holds fetch. A probe beside a
held chunk overwrites the array output that F1 compares, so in P1 the
prefetcher reads F1's row again and F1 keeps its chunk for that cycle.
Since no buffer was requesting or filling in P0, no fill writes the arrays
in P1. F1 compares again from the next cycle, and a hold that ends in P1
costs one cycle of fetch. P0 translates the candidate in one of three ways:

* Without translation the candidate is its own physical address.
* While F0 waits for a fill or is stopped (``miss_wait_q`` or ``stop_q``
  set, both registers), F0 does not use the ITLB, and the candidate is
  looked up on the ITLB's single port. The same registers select the port's
  address, so the demand path gains one 2:1 mux level on the fetch address
  ahead of the ITLB and no second compare.
* In any other idle cycle, a candidate in the same 4 KiB page as the last
  chunk F0 issued takes that chunk's translation from F1's registers, if
  that chunk was translated without a fault and no SFENCE.VMA, and no
  redirect that issued nothing, came since. A candidate in another page
  stays pending until a cycle of the second kind.

Because F0 does not issue in P0, F1 in P1 is empty or keeps its chunk for
the re-read, so the PMP port to the MMU carries the prefetch line. F1
takes a PMP answer only in a cycle it passes its chunk on. The MMU judges
the line with the current privilege, as it does a chunk in F1. The ITLB
lookup uses the current privilege, ``satp`` and ASID. A candidate is
dropped, and counted under one reason, when:

.. list-table::
   :header-rows: 1

   * - Stage
     - Condition
     - Reason
   * - P0
     - looked up in the ITLB, no entry matches
     - ITLB miss
   * - P0
     - looked up in the ITLB, the matching leaf has X clear, or U set in
       S mode, or U clear in U mode
     - no execute
   * - P0
     - looked up in the ITLB and not canonical, or the ITLB holds a walk
       fault for the page, or untranslated with any of bits 63:48 set
     - other
   * - P1
     - physical line below 0x8000_0000 (I/O region)
     - other
   * - P1
     - PMP refuses execute of any of the line's first four granules
     - PMP
   * - P1
     - a fill ends, which may have written the line after P0 read the tags
     - other
   * - any
     - replaced by a newer candidate of its kind, or cleared by a
       redirect, SFENCE.VMA or FENCE.I
     - other

The I/O and PMP checks come before the cache check. A candidate whose line
is valid in the tags in P1, or held by a busy miss buffer in P2, is not
requested and not dropped, but counted as already cached. Every candidate
thus ends in exactly one of three ways: a line request, already cached, or
dropped with a reason. A dropped candidate never asks the MMU for a walk
(the ITLB request is raised only by F0), never raises an exception and
never puts an address on ``ifu_dcu_iline_o``.

P2 allocates a miss buffer for the line when all of these hold:

* one buffer is idle and the other holds no prefetch (requesting, filling
  or holding an error);
* no demand miss allocates a buffer in that cycle;
* no demand miss is waiting for a buffer (a miss that found both buffers
  busy, until it allocates or a redirect comes).

Until then the candidate waits in P2, and P0 starts no probe. New
candidates still become pending meanwhile. A waiting candidate is
cleared by a redirect, SFENCE.VMA or FENCE.I like any other. If a buffer
takes its line in the meantime, for a demand miss, the candidate ends as
already cached. A fill that ends while it waits cannot be of its line,
because a buffer holding the line is busy in the cycle its fill ends and
ends the candidate first. A candidate that waits behind a prefetch buffer
holding an error is cleared by the redirect that clears the error.

At most one prefetch is in flight, so a demand miss finds a buffer whenever
no other demand fill is outstanding. The fill takes the first invalid way of
the set, else the prefetcher's own round-robin way, and never the way of an
active fill in the same set. A demand miss to a line being prefetched waits
for that fill like any other miss to a busy line. If that fill is killed by
a fence (below), the chunk is fetched again when the fill ends, misses and
allocates its own buffer.

The prefetcher adds no compare port. The ITLB and the PMP port are shared,
and the page of the last issued chunk is read from F1's registers. Its own
state is the two pending lines (58 bits each), the P1 physical line (42
bits), the stage valid bits, the re-read bit, the chosen way, a round-robin
way, the page-valid and demand-waiting bits and a prefetch and a kill bit
per miss buffer. In ``make synth-unit UNIT=ifu`` the IFU has 6,679 flops
and 17,279 um2, against 6,620 flops and 17,233 um2 with one pending
candidate, no wait in P2 and no re-read of F1's row. The worst path starts
and ends at the fetch address, with 312 ps of slack in 2.5 ns.

Race with a redirect
~~~~~~~~~~~~~~~~~~~~

A redirect in cycle N clears the pending candidates, P1 and P2 at the end
of cycle N, and a candidate arriving in cycle N is dropped. No probe and no
allocation happen in cycle N. A prefetch fill already allocated continues
and is installed, because its line was checked under the translation and
privilege in force when it was requested and demand fetch checks again when
it reads the line.

Race with FENCE.I
~~~~~~~~~~~~~~~~~

In every cycle in which ``gct_ifu_fence_i_i`` is high, the pending
candidates, P1 and P2 are cleared and no probe or allocation happens. A
prefetch buffer that is requesting or filling in such a cycle is killed in
that same cycle. A killed buffer still sends its request and takes its four
beats, but writes neither tags nor data and keeps no error, so a fill
requested before the invalidation is never installed after it. If its first
beat had already arrived, that beat cleared the way's tag and the way stays
invalid. The
fence's drain waits only for fills that will install a line, so a killed
prefetch does not delay the fence. A prefetch fill whose last beat arrived
before the request was installed and is cleared by the walk.

Race with SFENCE.VMA
~~~~~~~~~~~~~~~~~~~~

In the cycle ``mmu_ifu_sfence_i.valid`` is high (cycle N), the ITLB entries
the fence names are removed at the end of the cycle. Whatever the fence's
address and ASID, the pending candidates, P1 and P2 are cleared, no probe or
allocation happens in cycle N, and every prefetch buffer that is requesting
or filling is killed as for FENCE.I, from cycle N on. A last beat arriving
in cycle N is therefore not installed. A prefetch can thus never be
installed from a translation that a fence removed.

FENCE.I
-------

While ``gct_ifu_fence_i_i`` is high the IFU stops allocating miss buffers
and stops F0. Once ``lsu_gct_sq_empty_i`` is high and no buffer holds a
fill that will install a line, it clears the tags of all 128 sets, one set a
cycle, pulses ``ifu_gct_fence_i_done_o`` for one cycle and waits for the
request to drop. A demand fill that started before the fence therefore
lands before the invalidation (design review finding 8), and a prefetch fill
in flight is killed as described under Prefetch.

Reset
-----

The tag walk clears the 128 sets after reset. Fetch then restarts at
``boot_addr_i`` as if redirected there, and F2 waits for the BPU, whose own
walk is longer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_flush_i``, ``fxu_redirect_i``, ``idu_redirect_i``
     - in
     - restart address and stop
   * - ``bpu_ifu_ftq_i``, ``bpu_ifu_ftq_valid_i``, ``ifu_bpu_ftq_ready_o``
     - in, in, out
     - FTQ entries, valid/ready. Ready is low in a redirect cycle and
       until the tag walk is over.
   * - ``ifu_idu_fetch_o``, ``ifu_idu_fetch_valid_o``, ``idu_ifu_fetch_ready_i``
     - out, out, in
     - fetch packets, valid/ready. Valid is low in a redirect cycle.
   * - ``ifu_mmu_pmp_o``, ``mmu_ifu_pmp_fault_i``
     - out, in
     - physical address of the chunk in F1, or of a prefetch line in P1
       while F1 is empty, fault in the same cycle
   * - ``ifu_dcu_iline_o``, ``dcu_ifu_iline_ready_i``, ``dcu_ifu_iline_i``
     - out, in, in
     - line requests and their four beats
   * - ``gct_ifu_fence_i_i``, ``ifu_gct_fence_i_done_o``, ``lsu_gct_sq_empty_i``
     - in, out, in
     - FENCE.I
   * - ``ifu_mmu_itlb_req_o``, ``mmu_ifu_itlb_fill_i``, ``mmu_ifu_sfence_i``, ``gct_csr_i``
     - out, in, in, in
     - ITLB (``enc_ifu_itlb``) in F0, as the MMU specification describes
   * - ``bpu_ifu_prefetch_i``
     - in
     - prefetch hint, a virtual address valid for one cycle
   * - ``ifu_gct_fetch_htrap_o``
     - out
     - trap values of the fetch fault last delivered, from a flop


Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``enc_ifu``
     - redirects, FTQ entry window, F0 fetch address, page record of the
       prefetcher, wiring
   * - ``enc_ifu_fence``
     - tag walk after reset, FENCE.I sequence, fetch start
   * - ``enc_ifu_itlb``
     - ITLB lookup in F0 and its requests to the MMU
   * - ``enc_ifu_array``
     - tag and data arrays
   * - ``enc_ifu_f1``
     - F1 registers, tag compare, way select, PMP port
   * - ``enc_ifu_f2``
     - F2 check against the FTQ, miss allocation, packet, output register
   * - ``enc_ifu_miss``
     - two miss buffers, line requests and fills
   * - ``enc_ifu_prefetch``
     - prefetch candidates, P0 to P2


Known limits
------------

* After a redirect, a taken branch in the first block whose entry comes
  after F0 has passed it also costs a restart.
* Replacement is round-robin, not LRU.
* A BTB entry is not dropped when its slot holds a non-branch, and its
  length is not corrected while a jump of another length there is
  predicted right. Each use then costs the resteer above, and a decode
  redirect for a non-branch, until the entry is replaced or trained.
* PMP checks only the first 16 bytes of a prefetched line, the address put
  on the bus. A line whose later granules are refused can be prefetched,
  as a demand miss on an allowed chunk can fetch them, and fetch checks
  PMP again when it reads the line.
* With translation on, a candidate outside the page of the last fetched
  chunk waits until F0 waits for a fill or is stopped, also while the IDU
  holds fetch. While fetch streams from hits, such candidates are replaced
  by newer ones and dropped.
* One hint is pending at a time, so a hint is often replaced by the next
  hint before it is probed.
* The 512-deep data arrays are mapped to macros by the RAM wrapper's tiling.

Verification
------------

The testbench (``dv/unit/ifu``) fills a 64 KiB memory with random bytes and
plays the BPU with random FTQ entries (a third of them taken, with random
targets, some into the I/O region), the DCU with random latency, gaps and
error lines, the PMP with a faulting page, and the IDU with random
backpressure. It cuts every accepted entry into the packets it expects,
finding branch lengths from memory, and checks each delivered packet's
address, bytes, first, last, prediction, entry metadata and fault. It also
gives random redirects of all three kinds, stops, FENCE.I with the memory
rewritten while the SQ drains (packets between the request and the
refetch are not checked), and a reset in mid-traffic. For 7,000 cycles the
targets fall on eight lines of one set and redirects come every 25 cycles
on average, so fetch returns to lines while they are being replaced. After
each reset an FTQ entry is offered for 100 cycles and must not be taken
while the tags are walked. Fifteen directed
redirects to cached lines check the four-cycle packet latency and that a
chunk streams every cycle. After that window, prefetch hints to random
lines of the memory come every 16 cycles on average, and the run must start
at least 20 prefetch fills. The bound checker asserts both handshakes, the
line request hold, packet shape, that a packet cut before a refused granule
is followed by that granule's fault, FENCE.I order, that reads never meet
fills. For prefetch it asserts that a probe takes only an idle array and,
in its turn at the ITLB, an allowed translation of its own address, or
else the page of the last issued chunk, that only F0's address asks for a
walk, that a probe beside a chunk held in F1 comes with no buffer
requesting or filling and is followed by the re-read of F1's row with F1
held and no fill, that every prefetch line was translated by the last probe
and found clean by PMP and outside I/O space in the cycle after it, that a
prefetch takes a buffer only with one idle, no other prefetch buffer in
use, no demand miss waiting or allocating and no fence or redirect, that
it never requests a line a buffer holds, and that a prefetch buffer in
flight at a FENCE.I or SFENCE.VMA writes neither data nor tags from that
cycle on. ``make test-units`` runs the test with the unit's RTL and checker.


.. list-table::
   :header-rows: 1

   * - Run (seed 1, 40,000 cycles, ``make test-units``)
     - Result
   * - Packets checked
     - 7,244, of them 865 with a prediction and 136 faults
   * - Line requests
     - 2,146, of them 94 with an error
   * - Prefetch fills (hints and next lines)
     - 1,056
   * - FENCE.I
     - 10 requested, 10 done
   * - Packets with the IDU always ready
     - 1,455 in 1,500 cycles (15 redirects)
   * - Redirect latency checks
     - 15, all ready in cycle 4
   * - FTQ offers refused during the tag walks
     - 199
   * - Errors
     - none

``tb_ifu`` runs untranslated. ``tb_ifu_prefetch_fence`` checks translated
prefetch in S mode with Sv39, with F0 stopped so that every hint takes the
ITLB. It expects exactly these line requests: the boot miss and its next
line, and a hint to an executable page. Hints to a cached line, a page
missing from the ITLB, a page without X, a user page, a page PMP refuses,
the I/O region and a non-canonical address must put nothing on the bus and
must each be counted under their reason. A prefetch fill that an SFENCE.VMA
or a FENCE.I overtakes must not be installed, so the same hint must request
the line again, and the FENCE.I must end before the killed fill's beats
arrive, which the test delays past the tag walk.

``tb_ifu_btb_length`` plays a BPU with one BTB entry that is taken in the
last halfword of a chunk (offset 0x0e and 0x1e of a routine), against
memory that holds another instruction there. The pairs are a 4-byte
``addi``, ``jal``, ``ret``, ``jalr`` or ``bne`` under the entry of a 2-byte
``c.j``, ``c.jr`` or ``c.beqz``, and the other way round, plus two entries
that match. Each routine is called cold and from the cache, and the IDU
must get the packets of the routine up to the end of the fetched
instruction, the prediction at its first byte and then the target's chunk,
within 200 and 20 cycles of the redirect. A matching entry must stream
those packets in back-to-back cycles.
