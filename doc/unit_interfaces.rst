Unit interfaces
===============

The units talk over the packed structs of ``enc_pkg`` and the nets named in
``enc_core``. A net is named ``source_destination_meaning``, or
``source_meaning`` when it is broadcast. Every struct that carries ``valid``
is a one-cycle event unless a ready signal is named with it. This page gives
the cycle each net is valid in and the rule the receiver follows. Stage names
are those of the pipeline table in the architecture notes.

Broadcasts
----------

.. list-table::
   :header-rows: 1

   * - Net
     - Driver
     - Timing and meaning
   * - ``gct_csr``
     - GCT
     - Registered CSR state: privilege, effective load/store privilege,
       satp, SUM, MXR, FS, TVM, TW, TSR, frm and ``mdispctl.SCALAR``.
   * - ``gct_flush``
     - GCT
     - Registered. Removes every group in flight. Fetch restarts at
       ``pc``; ``scalar`` starts the three-instruction scalar window. Each
       unit drops all speculative state in the cycle it sees it.
   * - ``fxu_redirect``
     - FXU
     - Registered, the cycle after the branch's EX. Removes the younger slots
       of the branch's group and every younger group. Tags in flight compare
       by age with ``gct_older`` (wrap bit above the index). The map restores
       snapshot ``bq_id``, the LSU restores its LQ and SQ tails to ``lq_id``
       and ``sq_id``, the GCT sets its tail to the group after ``gct``.
       At most one is sent a cycle; when both ALUs mispredict the older wins.
   * - ``gct_head``
     - GCT
     - Registered tag of the oldest group. An op marked ``at_head`` is only
       issued (ISU) or sent to the bus (LSU) when its group is the head.
   * - ``gct_complete``
     - GCT
     - Registered. The head group completes: the map writes the architected
       mapper in slot order and frees the replaced registers, the LSU
       commits ``n_stores`` stores and frees ``n_loads`` LQ entries, the ISU
       releases the branch-queue entry and trains the BPU.

A flush and a dispatch never happen in one cycle: the IDU suppresses
``idu_dispatch.valid`` in a cycle in which ``gct_flush.valid`` or
``fxu_redirect.valid`` is high, and the map clears ``map_rename.valid`` in
such a cycle.

Front end
---------

The FTQ hands entries to the IFU valid/ready. A taken entry ends right after
its branch, at ``br_pc + 2`` or ``br_pc + 4``, and the IFU cuts the packet by
the length of the fetched branch. ``sdt_taken`` marks the block's halfwords
that the surprise table calls taken and the BTB does not hold, and each
packet carries the chunk's eight of them. ``bpu_ifu_prefetch`` is valid for
one cycle with the target of a taken entry in another line.
A fetch packet is at most one aligned 16-byte chunk. With ``pred_taken`` set,
``pred_offset`` names a halfword of the predicted branch and ``last`` ends
the packet at or after the branch's last byte, so the next packet is the
target. A predicted branch that straddles two chunks is predicted on the
second chunk with ``pred_offset`` 0. ``first``, ``last`` and targets are
always even. ``pmp_cut`` marks a packet that ends before a 4-byte granule
that PMP refuses to execute, and the next packet then starts at that
granule with an instruction access fault. The IDU drops a packet presented in a cycle that carries
``gct_flush``, ``fxu_redirect`` or ``idu_redirect``, and the IFU does not
present it again.

``idu_redirect`` is registered and valid for one cycle, never in a cycle
with ``gct_flush`` or ``fxu_redirect``. ``stop`` holds fetch until the next
redirect or flush. With ``br_kind`` = ``BRK_NONE``, ``br_pc`` is the address
of a stale prediction that the BPU drops; otherwise ``br_pc``, ``br_kind``,
``rvc``, ``taken`` and ``pc`` describe the branch for the history and
return-stack repair and a BTB install. ``fxu_redirect`` and ``isu_bpu_train``
carry the branch's ``rvc`` in the same way, taken from its branch-queue
entry (``group_branch_t.rvc``).

Dispatch
--------

Dispatch is one group a cycle in G2. ``idu_dispatch`` is the IDU's G2
register gated by the resource check, so ``valid`` means the group is
dispatched and every unit takes it. The check uses only registered counts
that already include earlier dispatches:

* ``gct_idu_free`` free GCT entries (one needed);
* ``map_idu_free_int`` and ``map_idu_free_fp`` free physical registers;
* ``isu_idu_free`` free entries per side (each side takes up to three
  micro-ops a cycle), and ``isu_idu_bq_free`` free branch-queue entries;
* ``lsu_idu_lq_free`` and ``lsu_idu_sq_free``.

Every valid micro-op counts against ``isu_idu_free`` of its side, STDs and
``FU_NONE`` exception carriers included. In the cycle after
``fxu_redirect``, ``map_idu_free_int`` and ``map_idu_free_fp`` may read
lower than the true counts.

``uop.side`` is chosen by the IDU at G1: multiply, divide and ``FU_SYS`` go
to side 0, the branch goes to the side whose branch queue has room, others
balance the sides. Every unit that allocates advances its own tail in G2.

In G2 the map renames the group and adds the identifiers from the tails
it reads in that cycle (``gct_map_tail``, ``lsu_map_lq_tail``,
``lsu_map_sq_tail``, ``isu_map_bq_tail``). A load's ``lq_id`` is its own LQ
entry and a store op's ``sq_id`` is its own SQ entry; for every other
micro-op they name the next entry to be allocated, which is the tail to
restore after a mispredict on that micro-op. STA and STD of one store carry
the same ``sq_id``. ``map_rename`` is the registered result, valid in the
cycle after G2 (D3). The ISU writes its entries and branch-queue payload
from it, the GCT writes the destination information of the entry it
allocated in G2, the FXU writes the group's start PC into its PC table at
index ``gct.idx``, and the LSU fills its LQ and SQ entries.

``gct_idu_empty`` is high while no group is in flight. After dispatching a
group with ``serial`` set, the IDU dispatches nothing more until a flush or
until ``gct_idu_empty`` is high.

Physical registers
------------------

Integer physical register 0 stands for x0. It reads as zero, is always
ready and is never allocated or freed. At reset logical register xN maps to
integer physical register N and fN to FP physical register N, in both the
unified and the architected mapper, and every other physical register is on
its free list in ascending order. A source that is not valid, or that is x0,
is ready.

Issue and execution
-------------------

The ISU selects in IS and its issue registers are valid in RF. For port
``p`` the op in RF is cancelled when ``isu_*_kill[p]`` is high in that cycle
(a load reject reached an operand); the unit drops it and the ISU issues it
again later. FX and LS register reads take place in the FXU, so the FXU
reads ``isu_ls_issue`` and ``isu_fp_issue`` too.

.. list-table::
   :header-rows: 1

   * - Net
     - Timing
   * - ``fxu_lsu_base``
     - Base register of the LS op that was in RF last cycle, valid in A0.
   * - ``fxu_fpu_operand``
     - Integer source of the FP op that was in RF last cycle, valid in its
       first execute cycle.
   * - ``fxu_lsu_std``, ``fpu_lsu_std``
     - Store data into SQ entry ``sq_id``, in the STD's EX.
   * - ``fxu_isu_resolve``
     - Branch outcome into the branch-queue entry, in EX.
   * - ``lsu_wb``
     - Load result in A3, to the integer or FP register file and bypass.
       FLW data is NaN-boxed (bits 63:32 all ones).
       A load issued in cycle t drives it in t+5, so its consumer issued in
       t+4 executes in t+6 with the data on the bypass.
   * - ``lsu_isu_reject``
     - High in A3 of a load on that pipe that did not produce its data. The
       ISU clears every ready bit carrying that load's shadow and kills
       the dependent ops in RF in the same cycle.
   * - ``lsu_isu_recycle``
     - In IS. The LSU takes the LS pipe for a load from the LQ (or a walker
       read). The ISU issues nothing on that LS port in that cycle and, when
       ``dst_valid``, wakes ``pdst`` as if a load had been issued then. The
       LSU enters the op into A1 three cycles later. The LSU also uses it to
       wake the destination of an SC or AMO; the ISU wakes nothing when it
       issues an STA.
   * - ``fxu_isu_wakeup``, ``fpu_isu_wakeup``
     - Divider and FP divide or square root: ``WAKE_AHEAD`` cycles before
       the result is written. Every divide is announced exactly once, naming
       integer register 0 when it has no destination. The unit announces
       only in a cycle whose write slot ``WAKE_AHEAD`` cycles later is free,
       which it sees from the op in its port's RF stage and its own
       pipeline. While a divide is in flight the ISU never claims a slot
       next to one already claimed, so such a cycle comes within two
       cycles.
   * - ``fpu_fxu_wb``
     - FP op with an integer destination, written through the FP write port
       of the integer register file.

The ISU owns all fixed latencies (``LAT_*`` in the package) and reserves the
write port of each fixed-latency result, so two results never meet on one
port.

Finish, system ops and flush requests
-------------------------------------

Each op reports ``finish_t`` once, on the finish bus of its port, when its
result is written (loads and STAs in A3, ALU ops and STDs in WB; store data reaches the SQ in EX). A
branch reports ``taken`` and ``next_pc`` when taken. Exceptions carry the
RISC-V cause and ``tval``.

``FU_SYS`` ops issue on FX0 only at the head. In EX the FXU sends
``fxu_gct_sys`` and receives ``gct_fxu_sys`` in the same cycle: the old CSR
value or an illegal-instruction verdict. The read uses the CSR address the
GCT kept when the op was dispatched; only one serializer is in flight and
``fxu_gct_sys.csr`` names the same address. A CSR write is applied at the
end of the next cycle, and a PMP write goes out on ``gct_mmu_csr`` in that
cycle. The GCT then performs the rest of the op at the head
(fences, traps, xRET, WFI) and ends with the flush the architecture calls
for.

A finish with ``exc.valid`` does not mark its slot finished. Every unit
drops its flushed ops and sends no finish for them, because a GCT tag is
reused once the tail moves back. A branch's finish never comes before its
``fxu_redirect``. Ops with ``FU_NONE`` and no exception are finished at
dispatch. ``gct_complete`` and the refetch or return flush that follows a
serializer come in separate cycles, and ``gct_idu_empty`` stays low between
them.

``lsu_gct_order`` names the group of a load that must be refetched. It is
valid in A3 of the op that finds the violation. That op reports its finish
in the same cycle, unless the flush names its own group: then it sends no
finish, so its group waits for the flush. The GCT
keeps it in its oldest-exception record and flushes when that group is the
head. ``lsu_gct_side_effect`` is high from the cycle after the LSU takes the
head group's LR, SC, AMO or I/O access until that group completes or is
flushed, so the access is never repeated. No such request leaves in a
cycle with ``gct_flush``. ``lsu_gct_sq_empty`` is high while the SQ
holds no store.

``fxu_gct_head_pc`` is the start PC of the group at ``gct_head``, read
combinationally from the FXU's PC table, which ``map_rename`` writes in D3.
The GCT uses it only once the head group is renamed. The GCT takes no
exception from the FX finish buses, because the system-op request and the
dispatched group already report every one of them.

``dcu_gct_bus_err`` is valid for one cycle for each discarded store or
failed WriteBack, with the physical address and whether it was a
WriteBack. The GCT keeps the first one in mbuserr and drops the others
while that record is valid.

Memory side
-----------

The LSU drives ``lsu_mmu_req`` and ``lsu_dcu_req`` in A0 from its address
adder (the arrays latch them at the end of A0). ``mmu_lsu_resp`` and
``dcu_lsu_resp`` are valid in A2, the latter after ``lsu_dcu_tag`` carries
the translated tag in the same cycle. Misses and ownership requests go in A3
on ``lsu_dcu_miss`` and are answered in the same cycle on
``dcu_lsu_miss``. Every refill, invalidation and downgrade is broadcast once
on ``dcu_lsu_event``; a refill that completes an MSHR names it.
``lsu_dcu_drain`` writes one doubleword with a byte mask into the captured
way when ``dcu_lsu_drain_ready`` is high in the same cycle; ``urgent`` gives
it priority over the load pipes. The I/O, atomic, ownership and I-cache line
channels are valid/ready, one request in flight per channel, answered on
their response struct.

A refill event also stands for the eviction of the line that was in its
way. ``dcu_lsu_miss.ack`` is also low when the line pipe wrote the set after
the request's tag read; the LSU then recycles the op at once.
``bank_conflict`` covers every array reject (bank, tag copy, reset walk,
stale tag read). An ownership request that finds its line in E or M is
answered by a ``LINE_FILL`` event with ``mshr_valid`` low. I/O and atomic
data are right-aligned and not sign-extended. The I/O response is valid the
cycle after the last R beat or the B handshake, and the atomic response the
cycle after ready. ``dcu_ifu_iline`` beats have no backpressure. A drained doubleword is visible to loads whose A1 is three or more
cycles after the cycle the drain is accepted; the LSU forwards it from the
SQ until then.

A snoop that invalidates or downgrades a line sends ``LINE_INVAL`` or
``LINE_DOWNGRADE`` with its set, way and new state in the cycle after its
line pipe step, like a refill. ``dcu_gct_bus_err`` is valid for one cycle
for each failed ownership request of a completed store and each failed
WriteBack, with the line address. The LSU drops the store at its SQ head
when a line event with ``err`` names that store's line.

Commit observation
------------------

The testbench's commit monitor is bound into ``enc_core`` and reads only
these points, so they keep their names:

* ``gct_complete``: the completing group, with its start PC and per slot the
  PC offset, the first-micro-op flag, the destination and its physical
  register;
* ``gct_flush``: traps, returns and refetches;
* ``fxu_redirect``: the group and slot of each mispredicted branch, for a
  cover point;
* ``u_fxu.u_rf.prf_q`` and ``u_fpu.prf_q``: the register file arrays, unpacked
  and indexed by physical register. A destination holds its value by the
  cycle its group completes;
* ``lsu_dcu_drain`` accepted with ``dcu_lsu_drain_ready``, and
  ``lsu_dcu_io``: stores leave in commit order, one doubleword each;
* ``dcu_lsu_io_resp``: the error of an I/O write, whose store then traps.
