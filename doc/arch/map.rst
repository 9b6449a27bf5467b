Register mapper (enc_map)
=========================

The mapper renames one dispatch group of up to three micro-ops a cycle. It
holds the unified mapper, which gives the speculative physical register of
every logical register, the architected mapper, which gives the committed
one, and one free list per register type. A snapshot of the unified mapper
and both free-list head pointers is kept for every branch-queue entry, so a
mispredict is repaired in one cycle. Every other flush copies the
architected state back.

Logical register x0 has no physical register of its own. It maps to
integer physical register 0, is never allocated and never freed. At reset
xN maps to integer register N and fN to FP register N in both mappers, and
the remaining registers sit on their free lists in ascending order, as the
unit interface notes (section Physical registers) require.

Parameters
----------

The sizes are parameters of ``enc_map``. Their defaults are the values of
``enc_pkg`` and ``enc_map_pkg``, and the core's instance sets none of them.
The formal proof instantiates a reduced mapper through them.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``ARCH_REGS``
     - 32
     - logical registers of each type
   * - ``INT_PREGS``
     - 96 (``NUM_PREG_INT``)
     - integer physical registers
   * - ``FP_PREGS``
     - 64 (``NUM_PREG_FP``)
     - FP physical registers
   * - ``SNAP_ROWS``
     - 64
     - rows of the snapshot array
   * - ``SIDE_SNAPS``
     - 6 (``BQ_DEPTH``)
     - snapshot rows of side 0, with side 1 in the rows above

Each free list holds the physical registers less the logical ones, and
that size must be a power of two, because the pointers wrap by their index
bits. The snapshot row is built from the sizes (head pointers, then the
integer mapping of x1 up and the FP mapping). Logical register numbers on
the ports keep their five bits, so a reduced mapper must only be given
numbers below ``ARCH_REGS``.

State
-----

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
     - Notes
   * - Unified mapper
     - 32 x 7 bits integer, 32 x 6 bits FP
     - flops; entry x0 is held at zero
   * - Architected mapper
     - 32 x 7 bits integer, 32 x 6 bits FP
     - flops, written at completion
   * - Integer free list
     - 64 entries of 7 bits
     - circular FIFO, head, architected head
   * - FP free list
     - 32 entries of 6 bits
     - circular FIFO, head, architected head
   * - Snapshots
     - 12 rows of 422 bits
     - 1R1W RAM wrapper, padded to 64 rows
   * - Renamed group
     - one ``ren_group_t``
     - the D3 register

Free lists
----------

Each free list holds exactly as many entries as there are registers that
are not architected: 64 integer and 32 FP. Every completed destination
pushes exactly one replaced register, so the tail always stands one full
list above the architected head. We therefore keep no tail pointer. A
pointer carries a wrap bit above its index, and the FIFO has two regions:

* free, from the head up to the architected head plus the list size;
* held by groups in flight, from the architected head up to the head.

Every other register is named by the architected mapper.

Dispatch pops at the head in slot order, completion writes the replaced
registers at the tail in slot order and advances the architected head by
the number of destinations it completed. A list can never overflow, so
neither operation needs a check. The free counts sent to the IDU are
registered and already include the pops and pushes of the cycle before.

Rename
------

In G2 the group on ``idu_dispatch`` is renamed against the unified mapper.
The mapper is walked slot by slot, so a source reads the destination of an
earlier instruction of the same group when the logical registers match. A
micro-op that is not the first of its instruction reads the mapper as it was
before that instruction. This matters for the STD of an SC or AMO whose rd
is also its rs2. The STD must read the old rs2, because the new register is
written by the head op, which waits for the STD's data. A source that is not
valid is given physical register 0. The identifiers come from
the tails read in the same cycle:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``gct``
     - ``gct_map_tail``
   * - ``lq_id``
     - LQ tail plus the loads (``FU_LD``) of earlier slots
   * - ``sq_id``
     - SQ tail plus the STAs of earlier slots; an STD takes the entry of the
       STA in its own instruction
   * - ``bq_id``
     - side of the branch's micro-op and that side's branch-queue tail, on
       every slot of the group

``map_rename`` is registered and valid in D3. Its valid bit is cleared in a
cycle with ``gct_flush`` or ``fxu_redirect``, because the group renamed in
the cycle before is younger than anything that can flush then. The rename
logic itself is not gated by a flush, since the IDU never dispatches in
such a cycle (an assertion checks it) and the flush overrides the pointers
and the mapper through their register inputs anyway.

Snapshots
---------

When a group has a branch that owns a branch-queue entry, the mapper and
both head pointers as they stand after the branch's slot are written into
row ``{side, idx}`` of the snapshot array in G2, with side 1 at rows 6 to
11. The row holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - integer head pointer with wrap
     - 7
   * - FP head pointer with wrap
     - 6
   * - integer mapping of x1 to x31
     - 31 x 7
   * - FP mapping of f0 to f31
     - 32 x 6

The array goes through the 1R1W wrapper. Twelve rows are used, and the depth
is 64 so that synthesis maps it to register-file macros instead of 5,000
flops.

A mispredict on ``fxu_redirect`` starts the read of row ``bq_id`` in its own
cycle. In the next cycle the read data is used directly as the unified
mapper and both head pointers, and it is written into the registers at the
end of that cycle. A group dispatched in that cycle therefore already sees
the restored state. The free counts sent in that cycle were computed before
the restore and are lower than the true counts, which is safe. A second
mispredict in the next cycle (an older branch) simply starts another read.

Flush and completion
--------------------

``gct_complete`` writes the architected mapper in slot order. A later slot
that writes the same logical register frees the register of the earlier
slot, because the walk reads the architected mapper as updated by the
earlier slots. ``gct_flush`` copies the architected mapper, after that
cycle's completion, into the unified mapper and moves both heads back to
their architected heads. A flush wins over a snapshot restore in the same
cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``gct_flush_i``
     - in
     - valid only
   * - ``fxu_redirect_i``
     - in
     - valid and ``bq_id``
   * - ``idu_dispatch_i``
     - in
     - group in G2
   * - ``gct_map_tail_i``, ``lsu_map_lq_tail_i``, ``lsu_map_sq_tail_i``,
       ``isu_map_bq_tail_i``
     - in
     - identifiers of the G2 group
   * - ``map_idu_free_int_o``, ``map_idu_free_fp_o``
     - out
     - registered free counts
   * - ``map_rename_o``
     - out
     - renamed group, D3
   * - ``gct_complete_i``
     - in
     - per slot live, destination and physical register

Checker
-------

``enc_map_chk`` is bound into every instance and checks each cycle:

* every physical register appears exactly once in the free-list FIFOs or the
  architected mapper, and integer register 0 in neither (``a_owners``);
* a completing group frees, in slot order, the registers from the
  architected head on, so each held register is held by exactly the group
  that popped it (``a_complete_held``);
* every entry of the unified mapper names an architected or held register,
  except in the cycle in which a snapshot read is in flight;
* the heads stay within one list of their architected heads;
* dispatch never takes more registers than the free counts allow, and never
  comes with a flush or mispredict.

Formal proof
------------

``make formal`` proves the ownership of physical registers on a reduced
mapper (``dv/formal/map.sby``, harness ``enc_map_formal``). The harness
plays the IDU, the branch queue and the completion table. It keeps the
groups in flight, oldest first, with the live destinations that
``map_rename`` gave them. It completes the oldest group, and a mispredict
trims the slots after the branch and drops every younger group, as the
completion table does. Every physical register must have exactly one of
these owners:

* the free part of its free list, from the head in use (the restored head
  in the cycle after a mispredict) up to the architected head plus the list
  size;
* the architected mapper, where x0 owns integer register 0;
* a live destination slot of a group in flight, from the cycle its register
  leaves the free list, while the group is still in the rename register.

The same proof shows that the free counts never exceed the free registers.

.. list-table::
   :header-rows: 1

   * - Size
     - Proof
     - Core
   * - ``ARCH_REGS``
     - 2
     - 32
   * - ``INT_PREGS`` (free list)
     - 6 (4)
     - 96 (64)
   * - ``FP_PREGS`` (free list)
     - 4 (2)
     - 64 (32)
   * - ``SNAP_ROWS``, ``SIDE_SNAPS``
     - 4, 2
     - 64, 6
   * - Groups in flight
     - 4
     - 24
   * - Slots per group
     - 3
     - 3

The harness assumes that:

* nothing happens in the reset cycle;
* the IDU dispatches only outside flushes and mispredicts, with room among
  the groups in flight, with no more destinations of a type than the
  mapper's free count, with logical registers below ``ARCH_REGS``, and with
  a branch slot inside the group whose snapshot row no group in flight owns;
* a mispredict names a group in flight that has a branch and does not
  complete in the same cycle.

Completions and flushes are otherwise free, also together in one cycle.

The proof is unbounded, by k-induction of depth 1 with the SMT engine. It
has three tasks. ``invariants`` proves the invariants that the induction
needs:

* the held part of each free list, from the architected head to the head in
  use, lists the live destinations of the groups in flight in order, and its
  length is their number, at most the list size;
* the free-list entries and the architected mapper (x1 up) hold different
  registers, all in range;
* the snapshot row of every branch group in flight holds both heads as they
  stood just after its branch slot;
* the registered free count is the list size less the registered held
  length, and in the cycle of a restore the registered head is not behind
  the restored one;
* the harness and the mapper agree on the rename register, and the branch
  slot and snapshot row of every group in flight are in range.

``owners`` assumes these invariants and proves ownership in one step. This
is sound because ``invariants`` proves them in every reachable state. It
checks that the owner places hold different registers, all in range, and
that there are as many of them as registers, which gives every register
exactly one owner.

``cover`` shows that the assumptions leave the cases of interest reachable:
a full wrap of the integer list pointers (eight completed destinations,
reached at step 8), a restore that returns held registers, a flush with
registers of both types held, and a group that takes three integer
registers.

Two runs took 91 s and 96 s with the three tasks side by side, and 188 s
and 197 s of processor time (``make build/formal/map.pass``). In a copy of the RTL whose
completion writes the replaced registers one FIFO position too far, a
bounded run of the same harness fails at step 4.

The proof does not cover the full-size mapper. With 10 integer and 6 FP
registers, the ``invariants`` task did not finish within five minutes, so
the reduced sizes above are the ones proved.

Testbench
---------

``tb_map`` drives random traffic into the mapper and checks it against a
transaction-level model written from the renaming rules above, with its own
free lists as queues and its own copy of the mapper for every branch. Each
cycle it may complete the oldest group, send a flush or a mispredict on a
random unresolved branch, and dispatch a random group of one to three
micro-ops (ALU, load, FMA, store as STA and STD, branch, no-op) whose
registers are drawn often from a small set to force dependences inside a
group. Half of the STA and STD pairs stand for an SC or AMO, with a
destination on the STA that the STD often reads as its rs2. Every valid source, destination and identifier of ``map_rename`` is
compared with the model, and the free counts must equal the model's except
in the cycle after a mispredict, where they may be lower. Phases of 400
cycles change the completion, mispredict and flush rates, and one phase in
four fills the integer list. The reset is asserted once in mid-traffic and a
group is dispatched in the first cycle after it. The test fails if any of
these cases was not reached: dispatch in the cycle after a mispredict, two
mispredicts in consecutive cycles, completion together with a mispredict,
completion together with a flush, a dependence inside a group, an SC or
AMO whose rd is its rs2, a short integer list and the reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds run
     - Result
   * - ``tb_map``, 20,000 cycles, simulator
     - 1 to 10
     - passed
   * - ``tb_map``, simulator, random initial register state
     - 3
     - passed
   * - ``tb_map``, built with Verilator (``--binary --timing --assert``)
     - 1
     - passed

Five faults planted by hand in a copy of the RTL were all caught: renaming
against the stale mapper after a mispredict, a lost intra-group dependence,
freeing the register of the wrong slot, a flush from the stale architected
mapper, and an STD that reads the new rd of its own SC or AMO.

Synthesis
---------

The unit alone was synthesized at the ASAP7 slow corner under the project
constraints (inputs at 40% of the 2.5 ns period):

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Registers
     - 2,134
   * - Area, total / of that in 7 register-file macros
     - 3,723 um2 / 1,605 um2
   * - Clock, estimate with wires and clock tree
     - met with 26 ps to spare
   * - Clock, timing report without that estimate
     - 79 ps short, from ``gct_complete`` to the integer free count

The short path counts the completed destinations and adds them to the free
count. It only fails at the unit level, where ``gct_complete`` is taken to
arrive at 40% of the period although it comes straight from a GCT register.
The longest path in the estimate is the rename of a group, from
``idu_dispatch`` to the renamed-group register.
