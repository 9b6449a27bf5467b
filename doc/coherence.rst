Coherence of the data cache
===========================

The D-cache keeps each line in one of the four MESI states and reaches the
rest of the system only through its private L2, over AXI4 with the ACE
snoop channels. The L2 orders all traffic to a line. It takes our
requests, our write-backs and the requests of other agents one at a time
per line, and it snoops us on their behalf. The rules below were checked
on two models before the RTL that touches line states was written.

Line states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Reached by
   * - I
     - not present
     - reset, eviction, invalidating snoop, silent drop of a clean line
   * - S
     - clean, other copies may exist
     - ReadNotSharedDirty answered with IsShared, or a downgrading snoop
   * - E
     - clean, only copy
     - ReadNotSharedDirty or ReadUnique without IsShared and PassDirty,
       CleanUnique on a line held in S
   * - M
     - dirty, only copy
     - a store drained into E, or a fill answered with PassDirty

The D-cache has no SharedDirty state. We therefore read with
ReadNotSharedDirty, never ReadShared, for loads and page-table walks, so
the L2 never hands us responsibility for a line that others also hold. A
fill that arrives with both IsShared and PassDirty breaks the protocol and
is caught by an assertion.

A clean victim (E or S) is dropped without telling the L2. A dirty victim
moves to the eviction buffer and leaves as WriteBack.

Requests
--------

All cacheable requests are one line (four 128-bit INCR beats), inner
shareable, with AxCACHE 1111 and AxBAR 00.

.. list-table::
   :header-rows: 1

   * - Request
     - ARSNOOP / AWSNOOP
     - Sent for
     - AXI IDs
   * - ReadNotSharedDirty
     - 0011
     - load or walker miss
     - read 0 to 5 (MSHR)
   * - ReadUnique
     - 0111
     - store, LR, SC or AMO to an absent line
     - read 0 to 5 (MSHR)
   * - CleanUnique
     - 1011
     - store, LR or AMO to a line held in S
     - read 0 to 5 (MSHR)
   * - ReadOnce
     - 0000
     - I-cache line that missed in the D-cache
     - read 6, 7 (I-cache buffer)
   * - WriteBack
     - 011
     - dirty victim
     - write 0 to 7 (eviction buffer entry)
   * - ReadNoSnoop, WriteNoSnoop
     - 0000, 000 (system domain)
     - I/O access
     - read 8, write 8

The fill state follows RRESP[3:2]: IsShared gives S, PassDirty gives M,
neither gives E. CleanUnique completes with a single R transfer and no
data. RACK is raised in the cycle after each last R beat and WACK in the
cycle after each B handshake.

Snoop responses
---------------

Snoops take the line pipe like fills, one at a time, ahead of every other
line pipe op. The LP1 step compares the tags, reads the line state, the
MSHRs and the eviction buffer, sets the new state and, when data is sent,
reads the line from all eight banks. The answers, the CR and CD timing and
the holds are given in the interface specification (section Snoop
responses). The reasoning behind the table:

* We never hold SharedDirty, so a line in M that is read by another cache
  passes its dirtiness to the L2 (PassDirty) and stays as a clean S copy.
* In S the L2 has a clean copy of the line, so we never send data from S.
* ReadOnce and CleanShared leave us unique. We still answer IsShared for
  ReadOnce, because we keep a copy, and the L2 ignores it for these two.
* WasUnique tells the L2 that no other cache needs a snoop for the line.

A victim in the eviction buffer answers like a line in M that is leaving
the cache. Its WriteBack still goes out, whatever the snoop, because the
entry also holds back our own misses to the line until B (finding 5 of the
design review). After ReadOnce the entry keeps answering with IsShared, so
the L2 still stores the WriteBack, which carries the only dirty copy. After
any other snoop the entry stops answering (its live bit is cleared), and
the L2 drops the WriteBack when it arrives.

What the core expects of the L2
-------------------------------

* Transactions to one line are ordered at the L2, one at a time.
* After sending the R data of our read, the L2 sends no snoop for that line
  until it has our RACK. After a B response to our WriteBack it sends no
  snoop for that line until our WACK.
* The L2 never makes an R beat or a B response wait for our answer to a
  snoop.
* The L2 stores a WriteBack only while it records us as the unique holder of
  the line. A WriteBack from a core that a snoop has since taken the line
  from completes with OKAY and is not stored.
* ReadOnce and CleanShared leave a unique holder unique. Any other snoop
  answered with IsShared leaves us in S.
* ReadNotSharedDirty is never answered with IsShared and PassDirty together.
* An error is given on every beat of an R burst (RRESP[1] set) or on B.
* The L2 is reset with the core and drops every outstanding transaction.

Races and their outcomes
------------------------

Snoop against a fill
  The L2 answers our read only after any snoop it ordered earlier, so a
  snoop that reaches us while our MSHR waits for R finds the line absent
  and is answered with all bits clear.

Snoop against an arrived fill
  RACK leaves in the cycle after the last R beat, before the fill has been
  through the line pipe, so the L2 may snoop the line while its data still
  sits in the MSHR. Such a snoop is held until the fill's LP1 step and is
  then answered from the installed state. The fill may itself wait for a
  free eviction buffer entry, which is why the L2 must not hold B back for
  a snoop answer.

Snoop against an upgrade
  A snoop that invalidates a line in S while its CleanUnique is in flight
  leaves the MSHR without data. When the CleanUnique answer arrives the
  line pipe looks the line up again. If the line is gone the MSHR sends
  ReadUnique on the same ID and nothing is installed. The same path covers
  a line in S that is evicted by a fill while its CleanUnique is in flight.

Upgrade against a second ownership request
  A store whose STA reads its line in S in the cycle that the line's
  CleanUnique completes would otherwise allocate a second CleanUnique,
  because the first MSHR is freed in that cycle. The DCU refuses that A3
  request as it does after a fill, and the store takes ownership from the
  line event. A CleanUnique answer that still finds its line in E or M
  frees the MSHR and leaves the line as it is. Sending ReadUnique there
  would refill the line over the stores drained since the first upgrade,
  and install it in a second way.

Snoop against an eviction
  The victim answers from the eviction buffer as described above. Its
  WriteBack still goes out, and the L2 discards it if the snoop took the
  line.

Miss against an eviction
  AXI does not order a read after a write, so a miss or I-cache line
  request to a line in the eviction buffer holds its AR until that entry's
  B has arrived (the entry is freed on B). The L2 then returns the written
  data.

Snoop against a store drain
  A drain into the snooped set is refused in the cycle of the snoop's LP1
  step, so the snoop's bank read and state change are one step. A drain
  accepted before that step is part of the data sent. After an
  invalidation or downgrade the way is no longer in E or M and every later
  drain to it is refused. The line event drops the way captured by SQ
  entries and by an STA between its tag read and its SQ write (finding 4
  of the design review), and the store asks for ownership again.

Snoop against a performed load
  The invalidation event marks every load to the line whose address is
  recorded, in the pipe or returned. An older load to the same bytes that
  executes later flushes from the marked younger load, which keeps two
  loads to one address in order against another core's store.

Snoop against an LR reservation
  A snoop to the reserved line waits for the SC, a clear or an eviction
  that ends the reservation, or for 128 cycles, and is then answered. An
  answer that leaves the line in S or I ends the reservation, so a later
  SC fails. ReadOnce and CleanShared keep it. A constrained LR/SC loop of
  the RISC-V ISA reaches its SC well within 128 cycles once its line is
  owned, so it succeeds under any snoop load.

Snoop against an AMO or SC
  Snoops and evictions to the line are held from the AMO read (ATOM_LOCK)
  until its write (ATOM_WRITE) is in the bank. An SC checks its
  reservation and writes the bank in one LP1 step, and a snoop takes the
  line pipe only between steps, so nothing falls between the two. Without
  this an AMO increment can be lost and an SC can report success for a
  write that lands after another core has taken the line. The AMO hold
  does not count against the 128-cycle limit, and the locked way is never
  chosen as a fill victim.

Bus errors
  An errored fill is never installed. Its MSHR ends with a line event that
  has ``err`` set, so the LSU can raise a precise access fault for loads,
  walks and atomics. When the SQ head's ownership request started or
  joined the MSHR, the store is already completed, so it is discarded and
  reported to the bus error record. An errored ReadOnce is passed to the
  IFU with ``err`` on its beats. A WriteBack error loses the line and is
  reported to the bus error record. Every case frees its MSHR or eviction
  buffer entry, so nothing waits on it.

Store drain against polling loads
  A drain marked ``urgent`` takes its bank ahead of both load pipes, which
  are rejected for bank conflict in that cycle. The LSU raises ``urgent``
  when the SQ is full or its head has been refused a fixed number of
  times, so a completed store always becomes visible.

Models
------

Both models are in ``model/`` and run with ``make model`` (not in CI). The
verifier is compiled with -O2 -mcx16, and fields that are idle are
undefined so that they do not multiply the states.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time
     - Result
   * - message model (``dcu_line.m``)
     - one line, our cache with one MSHR whose fill arrives (RACK) before
       it is installed, one eviction buffer entry, the AMO and SC windows
       and an LR reservation, one peer cache, the L2
     - 146,804
     - about 4 s
     - no error, liveness holds
   * - pipeline model (``dcu_pipe.m``)
     - one set of two ways, three lines, both tag copies, line pipe LP0 and
       LP1, one STA stream, one SQ entry, one MSHR, one eviction buffer
       entry
     - 190,465
     - about 45 s
     - no error (safety only)

The message model checks one writer at a time, that every valid copy and,
when nobody is dirty, memory hold the newest value, that every snoop type
gets a legal answer, and that stores, misses and evictions always
complete. It leaves out more than one peer, more than one line, and the
data beats of each message. The peer's requests stand for the snoops they
cause, and the 128-cycle reservation hold is two steps.

The pipeline model checks that a drain only ever writes the way that holds
the store's line, that a drained store is never lost through an eviction,
that both tag copies agree and that a line is never in two ways. Its STAs
read tag copy 1 while the line pipe reads copy 0. It leaves out loads and
the misses they cause, the set predictor, the data beats of a fill and
I-cache requests, and it checks no liveness property, because the
liveness pass alone took longer than the five-minute limit. Progress is
checked by the message model and by the testbench watchdog. A variant in
which load misses also take the MSHR found the stale miss below, but it did
not finish within the limit (over 800,000 states in five minutes) and is
not part of ``make model``.

Findings
--------

Each of these was a counterexample of a model. The fix is in the RTL, in
this note or both.

* A ReadOnce snoop answered from the eviction buffer must say IsShared, or
  the L2 drops the WriteBack that still carries the only dirty copy.
* After an invalidating snoop the eviction buffer entry must stop
  answering, or a later ReadOnce returns data that another core has since
  overwritten.
* CleanShared must leave us unique, or a store after it is written back
  and then discarded by the L2.
* With the AMO and SC holds turned off the model loses an increment. With
  the miss hold on the eviction buffer turned off a fill returns old data.
* RACK leaves before the line pipe installs the fill, so a snoop that the L2
  sends after the RACK can find the line still absent. Answered as absent,
  it lets the peer take the line in E while our fill installs it in E too.
  The snoop unit holds a snoop while an MSHR of its line has arrived
  (``HOLD_ARRIVED_FILL`` in the message model).
* The tag RAMs have one port, so the line pipe cannot read a set in the
  cycle LP1 writes one. A new line-pipe op enters LP0 only while LP1 is
  empty. Without this, two fills of one line took two ways.
* A drain to a way that the line pipe is refilling was accepted after the
  victim's data had been read, and the store was lost. The DCU refuses a
  drain to a way from the LP0 of its fill until the cycle after its event.
* A miss must not allocate an MSHR when a fill wrote its set after the
  miss read its tags, or the line is filled twice into two ways (found by
  the variant with load misses). The DCU refuses such a miss in A3 (no
  ``ack``), and the LSU recycles the op, which then hits.
* An STA that read its tags before a fill wrote the set must not keep the
  old way. The DCU rejects it in A2 (bank conflict) and the LSU also
  compares the event of its A2. In the model as run, where only the STA's
  own store can have a fill in flight, neither measure is needed, so this
  case rests on the argument here and on the variant above.

Each counterexample that the unit can show alone is a directed test in the
unit testbench (see the data cache note): the miss to an evicted dirty line,
the CleanUnique that loses its line, the AMO line kept from eviction, the SC
after its line was evicted, bus errors, and the drain that meets a refill of
its way, which random traffic hits and the testbench counts. The three
snoop findings are directed tests too: ReadOnce of a victim must answer
IsShared and the victim must stop answering after a snoop takes it (the
eviction buffer test), and CleanShared must leave a line in M unique (the
test of every snoop against every state). The lost AMO increment is the
AMO hold test, in which the other agent increments the word between two
AMOs, and the snoop after RACK is the test of a snoop against an arrived
fill, which keeps the fill waiting behind a full eviction buffer.
