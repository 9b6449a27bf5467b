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
cut the packet, so a stale length only costs a refetch. The packet holding
the branch's first byte has
``pred_taken`` set, ``pred_offset`` at that byte and ``last`` at the end of
the branch. A 4-byte branch that starts in the last halfword of a chunk
ends in the next packet, which then holds only its last two bytes. For
other entries ``last`` follows ``end_pc``. ``pred_kind``, ``pred_target``
and ``meta`` are copied from the entry in every packet, and ``sdt_taken``
gets the entry's eight surprise-table bits of the chunk.

A fault (address above 48 bits, below 0x8000_0000, PMP, or a line that came
back with an error) is delivered as a packet with ``exc`` set to an
instruction access fault and its data zeroed. Fetch then stops until the
next redirect. PMP is judged per 4-byte granule. A packet whose first
granule is refused faults, and a packet with a refused later granule ends
before it with ``pmp_cut`` set, so that the faulting packet follows it. A decode redirect with ``stop`` set also stops fetch.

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

The BPU sends the target of each taken entry that leaves its branch's line
on ``bpu_ifu_prefetch_i``. The IFU keeps the newest hint in one register and
ignores hints for I/O space or above the physical range. A hint is a
predicted virtual address, so hints are also ignored while fetch is
translated, and no line is ever read through a mapping that the ITLB has
not checked. The hint probes the
tag arrays in a cycle without an F0 read, once F1 has passed its chunk on,
because F1 reads the array output until then, and never while a fill writes
the arrays. In the next cycle the probe compares the tags. A miss starts a
fill only while both miss buffers are idle and F2 allocates no demand miss
in that cycle, so a prefetch always leaves one buffer to demand fetch and
never delays a demand miss. The fill takes an invalid way or the
prefetcher's own round-robin way. A redirect drops the hint, and no prefetch
starts while a FENCE.I is in progress. A demand miss to a line being
prefetched waits for that fill like any other miss to a busy line.

FENCE.I
-------

While ``gct_ifu_fence_i`` is high the IFU stops allocating miss buffers and
stops F0. Once ``lsu_gct_sq_empty`` is high and both buffers are idle, it
clears the tags of all 128 sets, one set a cycle, pulses
``ifu_gct_fence_i_done`` for one cycle and waits for the request to drop.
A fill that started before the fence therefore lands before the
invalidation (design review finding 8).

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
     - physical address of the chunk in F1, fault in the same cycle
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
     - prefetch hint


Known limits
------------

* After a redirect, a taken branch in the first block whose entry comes
  after F0 has passed it also costs a restart.
* Replacement is round-robin, not LRU.
* A prefetch is not checked by PMP. It only fills the I-cache, and fetch
  checks PMP when it reads the line.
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
fills, and that a prefetch probes only an idle array and starts a fill only
with both miss buffers idle. ``make test-units`` runs the test with the unit's RTL and checker.

.. list-table::
   :header-rows: 1

   * - Run (seed 1, 40,000 cycles)
     - Result
   * - Packets checked
     - 6,617, of them 811 with a prediction and 115 faults
   * - Line requests
     - 1,437, of them 26 with an error
   * - Prefetch fills
     - 114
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
