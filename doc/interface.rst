Interface specification
=======================

The core has one clock, one active-low reset, a handful of configuration and
interrupt inputs, and one AXI4 master with the ACE snoop channels that ends at
its private L2. Everything software sees of it is the RISC-V privileged
architecture (machine and supervisor modes, Sv39 and Sv48) plus one custom
CSR. This page gives what a testbench or an integrator needs: the ports, the
bus rules, the CSR map, the memory map and the outcome wherever two requests
meet on one address or resource.

Ports
-----

Every input is sampled and every output driven on the rising edge of
``clk_i``. Outputs come from flops unless the table says otherwise.

Clock, reset, configuration and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ``clk_i``
     - in
     - 1
     - Core clock, 400 MHz.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset of the core and of its bus interface.
       Release is synchronized inside the core, so the first edge at which
       the core leaves reset is the second rising edge after ``rst_ni``
       rises.
   * - ``boot_addr_i``
     - in
     - 64
     - PC of the first instruction after reset. Must stay stable while
       ``rst_ni`` is low and for two cycles after it rises.
   * - ``hart_id_i``
     - in
     - 64
     - Value of ``mhartid``. Static.
   * - ``irq_m_ext_i``
     - in
     - 1
     - Machine external interrupt, level, drives ``mip.MEIP``.
   * - ``irq_s_ext_i``
     - in
     - 1
     - Supervisor external interrupt, level, ORed into ``mip.SEIP``.
   * - ``irq_m_timer_i``
     - in
     - 1
     - Machine timer interrupt, level, drives ``mip.MTIP``.
   * - ``irq_m_soft_i``
     - in
     - 1
     - Machine software interrupt, level, drives ``mip.MSIP``.
   * - ``time_i``
     - in
     - 64
     - Platform time, read by the ``time`` CSR. Sampled every cycle.

The interrupt inputs are synchronous to ``clk_i``. An interrupt is taken at a
group boundary, at the earliest two cycles after the input rises.

AXI4 master with ACE
~~~~~~~~~~~~~~~~~~~~

All AXI signals follow AMBA AXI4 and ACE. Widths: 4-bit IDs, 48-bit
addresses, 128-bit data. Only the signals below exist. The core never uses
AxLOCK (0), AxQOS, AxREGION or AxUSER, and always drives AxBURST = INCR.

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``axi_aw*_o`` (valid, id, addr, len, size, burst, lock, cache, prot)
     - out
     - AXI4
     - Write address. ``awsnoop`` (3), ``awdomain`` (2), ``awbar`` (2) as in
       the request table below. ``awready_i`` is the input.
   * - ``axi_w*_o`` (valid, data, strb, last)
     - out
     - 128
     - Write data, in the order of the AW handshakes. ``wready_i`` in.
   * - ``axi_b*_i`` (valid, id, resp)
     - in
     - 2
     - Write response. ``bready_o`` is always high once reset is done.
   * - ``axi_wack_o``
     - out
     - 1
     - High for one cycle, the cycle after each B handshake.
   * - ``axi_ar*_o`` (valid, id, addr, len, size, burst, lock, cache, prot)
     - out
     - AXI4
     - Read address. ``arsnoop`` (4), ``ardomain`` (2), ``arbar`` (2).
   * - ``axi_r*_i`` (valid, id, data, resp, last)
     - in
     - 128
     - Read data. ``rresp[1:0]`` is the AXI response, ``rresp[2]``
       PassDirty, ``rresp[3]`` IsShared. ``rready_o`` is high once reset is
       done, except for up to four cycles while an I-cache line found in
       the D-cache is being returned and a beat for IDs 6 or 7 arrives.
   * - ``axi_rack_o``
     - out
     - 1
     - High for one cycle, the cycle after the R handshake of each last beat.
   * - ``ace_ac*`` (valid, ready, addr, snoop, prot)
     - in/out
     - 48
     - Snoop address from the L2. ``ace_acready_o`` is low while the core is
       in reset and until the D-cache tags are clear.
   * - ``ace_cr*`` (valid, ready, resp)
     - out/in
     - 5
     - Snoop response, one for every AC handshake, in AC order.
   * - ``ace_cd*`` (valid, ready, data, last)
     - out/in
     - 128
     - Snoop data, four beats, for the responses with DataTransfer set, in
       CR order.

Requests the core makes
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 16 12 28

   * - Request
     - IDs
     - Length
     - Snoop and domain
     - AxCACHE
     - Made for
   * - ReadNotSharedDirty
     - R 0 to 5
     - 4 beats
     - ARSNOOP 0011, inner
     - 1111
     - load miss, walker read
   * - ReadUnique
     - R 0 to 5
     - 4 beats
     - ARSNOOP 0111, inner
     - 1111
     - store, SC or AMO to an absent line
   * - CleanUnique
     - R 0 to 5
     - 0 beats
     - ARSNOOP 1011, inner
     - 1111
     - store to a line held in S (ARLEN 0, one beat whose data is ignored)
   * - ReadOnce
     - R 6, 7
     - 4 beats
     - ARSNOOP 0000, inner
     - 1111
     - I-cache miss not found in the D-cache
   * - WriteBack
     - W 0 to 7
     - 4 beats
     - AWSNOOP 011, inner
     - 1111
     - dirty victim
   * - ReadNoSnoop
     - R 8
     - 1 beat
     - ARSNOOP 0000, system
     - 0000
     - I/O load (ARSIZE = access size)
   * - WriteNoSnoop
     - W 8
     - 1 beat
     - AWSNOOP 000, system
     - 0000
     - I/O store (WSTRB = access bytes)

Line requests are aligned to 64 bytes, ARSIZE/AWSIZE = 16 bytes, beats in
address order. AxPROT and AxBAR are always 000 and 00. A given ID has at most one request
outstanding, so responses never need reordering inside an ID.

What the core expects of the L2
-------------------------------

* Responses on different IDs may come in any order, and read and write
  channels are not ordered against each other. The core itself holds a read
  of a line that has a WriteBack outstanding until that write's response
  (design review finding 5).
* After it sends the last R beat of a line request, the L2 sends no snoop to
  that line until it has seen the RACK. After a B response to a WriteBack it
  sends no snoop to that line until it has seen the WACK.
* A snoop to a line with a read request of the core outstanding finds the
  line in the state it had before the request (for ReadUnique and
  ReadNotSharedDirty: absent; for CleanUnique: S or already invalid).
  CleanUnique that crosses an invalidating snoop completes with the line
  absent, and the core then repeats the ownership request as ReadUnique.
* ReadNotSharedDirty never returns IsShared and PassDirty together. The core
  asserts that it does not (a MESI cache cannot hold SharedDirty).
* ReadUnique and CleanUnique return IsShared = 0. A line granted with
  PassDirty = 1 is installed in M, otherwise in E (unique) or S (IsShared).
* The L2 is reset together with the core through ``rst_ni`` and drops every
  transaction in flight, including a WriteBack whose data is partly sent and
  a snoop without its response.

Snoop responses
~~~~~~~~~~~~~~~

The core answers every snoop type it can receive from the state of the line
in the D-cache, its MSHRs and its eviction buffer. CRRESP bits: [0]
DataTransfer, [1] Error (always 0), [2] PassDirty, [3] IsShared, [4]
WasUnique.

.. list-table::
   :header-rows: 1

   * - Snoop
     - Line in M
     - Line in E
     - Line in S
     - Line absent
   * - ReadOnce
     - data, stays M, IsShared=0
     - data, stays E
     - data, stays S
     - no data
   * - ReadShared, ReadClean, ReadNotSharedDirty
     - data with PassDirty, to S
     - data, to S
     - data, stays S
     - no data
   * - ReadUnique
     - data with PassDirty, to I
     - data, to I
     - data, to I
     - no data
   * - CleanShared
     - data with PassDirty, to E
     - stays E
     - stays S
     - no data
   * - CleanInvalid
     - data with PassDirty, to I
     - to I
     - to I
     - no data
   * - MakeInvalid
     - to I, no data
     - to I
     - to I
     - no data

A line in M that is snooped by ReadShared, ReadClean or ReadNotSharedDirty
passes its data with PassDirty = 1 and IsShared = 1 and is kept in S, so the
duty to write the line back moves to the L2. Every response to a line that
stays valid sets IsShared, and WasUnique is set when the line was in E or M.
A line in the eviction buffer answers as M and is then dropped from
it when the snoop invalidates it; the WriteBack still goes out if it had
started. The exact state machine and every race are in the coherence notes.

Error responses
---------------

SLVERR and DECERR are treated alike. A response with an error never installs
a line and never completes a store.

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - Load miss (ReadNotSharedDirty)
     - Every load waiting on the MSHR takes a precise load access fault.
   * - I-cache miss (ReadOnce)
     - The fetch takes a precise instruction access fault.
   * - Walker read
     - The access that caused the walk takes a precise access fault of its
       kind (instruction, load or store).
   * - Ownership for a store not yet completed (STA in flight)
     - The store is marked and takes a precise store access fault when its
       group reaches the head.
   * - Ownership for a completed store at the SQ head
     - The store is discarded, ``mcause``-style data is kept in the bus
       error record and the bus error interrupt is raised (see the known
       issues for its state).
   * - WriteBack
     - The line is dropped and the bus error record is written.
   * - I/O load
     - Precise load access fault.
   * - I/O store
     - Precise store access fault (I/O stores wait for their response at
       the head of the completion table).

Memory map
----------

.. list-table::
   :header-rows: 1

   * - Physical range
     - Kind
     - Rules
   * - 0x0000_0000_0000 to 0x0000_7FFF_FFFF
     - I/O
     - Uncached, one access at a time at the head, in program order, no
       fetch (instruction access fault), no LR, SC or AMO (access fault).
   * - 0x0000_8000_0000 to 0xFFFF_FFFF_FFFF
     - Memory
     - Cacheable, coherent (inner shareable).

Physical addresses are 48 bits. In Bare mode an address with any bit above
bit 47 set takes an access fault. PMP applies to every physical access
including walker reads.

Reset
-----

While ``rst_ni`` is low every control flop is reset, every AXI and ACE valid
output is low, ``ace_acready_o`` is low and no transfer is accepted. After
release the core walks the I-cache tags, the D-cache tags, the BTB and the
other predictor tables clear. No AXI request leaves and ``ace_acready_o``
stays low until the D-cache walk is done (64 cycles), and fetch starts at
``boot_addr_i`` when every walk is done. The core has a single clock domain,
so there is no partial reset. The reset of the bus interface is the core's
reset (design review finding 9).

Control and status registers
----------------------------

The CSRs follow the RISC-V privileged architecture for machine and
supervisor mode. The table lists what is implemented, with reset values and
the fields that are fixed. An access to any other address, a write to a
read-only CSR, or an access from too low a privilege raises an illegal
instruction exception.

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 54

   * - Address
     - Name
     - Reset
     - Notes
   * - 0x001-0x003
     - fflags, frm, fcsr
     - 0
     - Illegal while mstatus.FS is Off. Writes set FS to Dirty.
   * - 0xC00, 0xC01, 0xC02
     - cycle, time, instret
     - —
     - Read-only shadows; lower modes need mcounteren/scounteren bits.
   * - 0x100
     - sstatus
     - —
     - View of mstatus: SIE, SPIE, SPP, FS, SUM, MXR, UXL (2), SD.
   * - 0x104, 0x144
     - sie, sip
     - 0
     - Views of mie/mip through mideleg.
   * - 0x105
     - stvec
     - 0
     - MODE WARL: Direct (0) or Vectored (1). BASE 4-byte aligned.
   * - 0x106, 0x10A
     - scounteren, senvcfg
     - 0
     - scounteren bits CY, TM, IR writable; senvcfg reads zero.
   * - 0x140-0x143
     - sscratch, sepc, scause, stval
     - 0
     - sepc bit 0 reads zero.
   * - 0x180
     - satp
     - 0
     - MODE WARL: Bare, Sv39 (8), Sv48 (9); a write with another mode is
       ignored whole. ASID 16 bits, PPN 44 bits. Illegal in S mode when
       mstatus.TVM.
   * - 0xF11-0xF15
     - mvendorid, marchid, mimpid, mhartid, mconfigptr
     - 0, 0, 0, ``hart_id_i``, 0
     - Read-only.
   * - 0x300
     - mstatus
     - MPP = M, FS = Off, SXL = UXL = 2
     - WARL MPP (M, S or U). MPRV, SUM, MXR, TVM, TW, TSR, SIE, MIE, SPIE,
       MPIE, SPP writable. SD reads FS == Dirty.
   * - 0x301
     - misa
     - 0x8000_0000_0014_112D
     - RV64IMAFDCSU, read-only (writes ignored).
   * - 0x302, 0x303
     - medeleg, mideleg
     - 0
     - medeleg: every synchronous cause but 11; mideleg: SSI, STI, SEI.
   * - 0x304, 0x344
     - mie, mip
     - 0
     - MSIP, MTIP, MEIP follow the inputs and are read-only. SEIP reads as
       the written bit ORed with ``irq_s_ext_i``. SSIP, STIP writable.
   * - 0x305
     - mtvec
     - 0
     - As stvec.
   * - 0x306, 0x30A, 0x320
     - mcounteren, menvcfg, mcountinhibit
     - 0
     - mcounteren CY, TM, IR writable; menvcfg and mcountinhibit read zero.
   * - 0x340-0x343
     - mscratch, mepc, mcause, mtval
     - 0
     - mepc bit 0 reads zero.
   * - 0x3A0, 0x3A2
     - pmpcfg0, pmpcfg2
     - 0
     - Sixteen 8-bit entry configurations: R, W, X, A (OFF, TOR, NA4,
       NAPOT), L. Bits 6:5 read zero. A locked entry ignores writes to its
       pmpcfg and pmpaddr, and the pmpaddr below a locked TOR entry.
       R = 0 with W = 1 is reserved and written as R = W = 0.
   * - 0x3B0-0x3BF
     - pmpaddr0 to pmpaddr15
     - 0
     - Bits 45:0 hold physical address bits 47:2; upper bits read zero.
   * - 0xB00, 0xB02
     - mcycle, minstret
     - 0
     - Writable; minstret counts instructions, not micro-ops.
   * - 0x7C0
     - mdispctl
     - 0
     - Custom, machine read/write. Bit 0 SCALAR: dispatch one instruction
       per group. Other bits read zero. A write ends with a refetch, so the
       next instruction is the first dispatched in the new mode.

A CSR write and every instruction that changes fetch, translation or
privilege (FENCE.I, SFENCE.VMA, MRET, SRET, a trap) ends with a refetch of
the next instruction. CSR reads of ``cycle`` and ``instret`` return the
count before the reading instruction.

The register header ``sw/enc_csr.h`` gives the custom CSR's address and
fields for software.

Where requests meet
-------------------

The core is one hart. The outcome below is the one the testbench may check;
where the order is free, the testbench must accept either.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Store, then a load to some of the same bytes
     - Each load byte takes the youngest older store's byte, or memory
       (byte-wise forwarding), whether the store has drained or not. A
       load that executed before the store's address was known is flushed
       and repeated (ordering violation).
   * - Two loads to one address
     - In program order: a younger load never returns older data than an
       older load to the same bytes. The core keeps this against snoop
       invalidations and evictions by flushing from the younger load.
   * - Store drain against the load pipes
     - A load takes its bank first. A completed store gets its bank when
       no load uses it, when the SQ is full, or after the head store has
       been refused a fixed number of times, so every completed store
       becomes visible in bounded time.
   * - Snoop against a fill to the same line
     - The snoop is answered with the line absent while the fill is
       outstanding; the fill installs after the RACK obligation, which the
       L2 rule above orders.
   * - Snoop against an upgrade (CleanUnique)
     - An invalidating snoop that arrives first makes the line absent; the
       CleanUnique result is then not trusted and ownership is requested
       again as ReadUnique.
   * - Snoop against an eviction
     - A line in the eviction buffer answers with its data as M and is
       then marked clean; its WriteBack is either not sent or, when it had
       started, completes and is harmless because the L2 saw the newer
       owner.
   * - Snoop against an LR reservation
     - A snoop to a reserved line is held for up to 128 cycles, then
       answered; an answer that takes the line clears the reservation.
   * - Snoop against an AMO or SC
     - Snoops and evictions to the line are held from the AMO's read (or
       the SC's reservation check) until its write is in the bank, so the
       read-modify-write is atomic.
   * - I/O loads and stores
     - One at a time, in program order, only at the head of the completion
       table and alone in their group; an I/O load waits for the response of
       every earlier I/O store. An I/O access found in a larger group is
       replayed alone by a scalar flush before anything is sent. No I/O
       access is repeated by a flush. An I/O store is sent before its
       instruction completes, since an error answer must give a precise
       store access fault.
   * - LR, SC and AMOs
     - Performed at the head of the completion table once every older
       store has drained, alone in their group, and nothing younger is
       dispatched until they complete. Every aq and rl setting is met this
       way. An SC fails unless it names the exact address of the hart's
       last LR, and a trap or a return between an LR and its SC makes the
       SC fail.
   * - FENCE, FENCE.TSO
     - Every predecessor and successor set waits at the head until the SQ
       is empty, and nothing younger is dispatched before it completes.
   * - Fetch against the core's own stores
     - Not coherent: stores reach fetch only through FENCE.I, which drains
       the SQ, waits for both I-cache miss buffers and invalidates the
       I-cache.
   * - Dispatch resources (GCT, registers, queues)
     - Dispatch stalls whole; a group never dispatches in part.
