Layout
======

We take the core to a routed layout one unit at a time, in ASAP7 at
400 MHz, with the stock OpenROAD flow scripts. Each unit is synthesized for
the slow corner, placed, given its clock tree, routed and timed at the slow
(WC) and fast (BC) corners, and its routed netlist is then proved equal to
its RTL by the equivalence checker. A unit that reaches the end with every
check met is a pass. ``tools/README.rst`` names the tool that runs each step.

Running it
----------

.. code-block:: sh

    make pnr UNIT=map

``UNIT`` is the short name of a unit (``map``, ``gct``, ``isu`` and so on),
and the top module is ``enc_<UNIT>``. The run takes its sources from
``rtl/common/enc_common.f`` and the unit's own file list, and it writes
everything below ``build/pnr/<UNIT>/``, which is never committed. The flow
runs on two cores (``NUM_CORES``). ``make pnr`` does not run in CI.

The steps are:

#. Synthesis of the unit from the flow's own variables, at the WC corner.
   The same run writes the stages of synthesis, which guide the
   equivalence checker.
#. The reference for equivalence: the RTL as read, in word-level cells.
#. The stock flow from floorplan to GDS, with the synthesized netlist as
   its input (``SYNTH_NETLIST_FILES``).
#. ``syn/pnr/final_checks.tcl`` on the final database: nets without wire,
   and the worst setup and hold slack at each corner with the extracted
   parasitics. It also writes the routed netlist without taps, fillers and
   decaps, which hold no logic.
#. Equivalence of that netlist to the reference.
#. The summary in ``build/pnr/<UNIT>/summary.txt``.

The summary reads the flow's own reports. It fails when a report or one of
its fields is missing, when a net is unrouted, when the router leaves a DRC
violation, when any slack is negative, when no GDS was written or when the
equivalence check does not end with a proof, and ``make pnr`` then fails.
The worst paths of each corner are in
``build/pnr/<UNIT>/reports/asap7/<UNIT>/base/7_paths.rpt``.

Settings
--------

All units share ``syn/pnr/config.mk``, which holds the flow's variables.
Macros are placed by the flow's macro placer. A unit's own file
``syn/pnr/<UNIT>.mk`` holds only what must differ. So far ``map.mk`` lowers
the core utilization for the seven register-file macros of the map, and
``bpu.mk`` widens the macro halo to 6 um and moves the macros as the MMU
does (below). With the shared halo of 4 um the router left six spacing
violations on M4 at the pins of one pattern-table macro of the BPU, where
its supply pins hem them in, and a second route seed left the same six.
With the 6 um halo alone and the present port budgets it left 15 on
M4 (10 spacing, 5 end of line) at five pins of one such macro, and with the
macros moved it left none.

``mmu.mk`` widens the halo to 8 um, and after the placer it moves
each macro by less than half a track so that its pins lie midway between
two M5 tracks (``syn/pnr/macro_tracks.tcl`` as ``POST_MACRO_PLACE_TCL``).
The register-file macros carry their signal pins on M4 at one edge, 24 nm
wide, and their own M4 supply straps begin 24 nm further in. Without the
move the MMU did not route clean. In a run with a 10 um halo, about 1,150
of the router's 1,204 violations lay at the pin edges of the four macro
columns whose pins an M5 track crossed. With the move and the shared 4 um
halo, three violations stayed at one pin of an L2 TLB macro, and with the
6 um halo none did. The units other than the MMU and BPU use the placer's
positions.

With the hypervisor extension the MMU grew, and the placer put the pin
edges of two L2 TLB macros 60 nm beside a pair of the core grid's M5
supply straps (VDD and VSS, 0.12 um wide, every 5.4 um). No M5 track
beside those pins was free, and the router left 732 violations, 676 of
them on M4 at that one edge. The script therefore also moves a macro by
whole M5 tracks, away from its pin edge, until that edge lies at least
1 um clear of the nearest strap pair outside it. Where that move would
overlap another macro, the macro moves across the pair instead, so that
its pin edge lies 1 um past it. In the first placement the two macros
moved by 0.96 um, and the MMU then routed without a violation.

The halo went from 6 to 8 um on the final RTL. The macro placer keeps the
halo on the pin edge of each macro alone (about 0.14 um on the other
sides), and it packed the eight L2 TLB macros into one row along the
bottom edge with each pin edge facing the back of its neighbour. The halo
is therefore the width of the channel through which the 210 or so pins
of an edge escape. With 6 um the channels were 5.8 to 6.5 um wide, and the
router left 18 violations on M4 (spacing, end of line and one short) at
five of those pin edges. Each lay in the 0.1 um between a pin and the
macro's obstruction, against the end of one of the macro's own M4 supply
straps. They sat at three pins, and two of those nets drive the same pin
of several macros and failed there on two or three of them. The two pin
edges that faced each other across 12 um stayed clean, as did one edge
with a 6.1 um channel. Global routing was not the cause. It ended with 24
gcell edges one track over their derated capacity, 16 of them on M4 in
the standard-cell area above the macros, and no layer was used above 31%.
With 8 um every channel is 8.1 um or wider and the detailed route closed
with no violation.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - ``asap7``, RVT cells
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), ``CORNERS = WC BC``
   * - Macros
     - the platform's fake RAM and register-file models, one Liberty view
       each, used at both corners
   * - Core margin, aspect ratio
     - 2 um, 1
   * - Macro halo
     - 4 um (``bpu`` 6 um, ``mmu`` 8 um)
   * - Core utilization
     - 40% (``map`` 35%)
   * - Placement density
     - 0.60

Constraints
-----------

Each unit is laid out from its own constraints, ``syn/units/<UNIT>.sdc``,
which ``make synth-unit`` reads too. They are generated by
``syn/units/make_sdc.py`` from the shared template
``syn/unit_constraints.sdc`` and the budget table
``syn/units/budgets.txt``, and the generator is run again and its output
committed whenever either of them or the nets of ``enc_core`` change. It
refuses a table in which a net does not add up.

* One clock ``clk`` on ``clk_i`` at 2,500 ps.
* Port delays on ``clk`` with a reference pin, the clock pin of one
  register of the unit (the first that the timer lists). The neighbouring
  units' registers are taken to sit on a tree like this one, so a port is
  timed from the clock at that register, at each corner with that corner's
  tree. Before the clock tree is built this is the ideal clock.
* A setup uncertainty of 100 ps, as in the core constraints, and a hold
  uncertainty of 20 ps. Hold compares one edge with itself, so cycle jitter
  does not enter, and skew is timed on the real tree. With 100 ps on hold,
  every register that keeps its value through an enable needed padding on
  its own feedback path, and the flow ran out of hold buffers on
  ``enc_map``.
* Maximum input and output delays from the port budgets (below).
* Minimum delays of 0 ps on every input and output. A driver is checked to
  hold its outputs past the clock edge by its own hold margin, and a
  receiver takes its inputs to change right at the edge, so what one side
  guarantees is what the other assumes.
* A driving cell on every input (``BUFx2_ASAP7_75t_R``, the last buffer of
  the route from the other unit) and a load of 10 fF on every output, for
  the first stretch of that route (about 50 um at the platform's
  0.17 fF/um) and the pin of its buffer.
* A maximum transition of 320 ps on the design.

The reset is timed as a data input with the default budget, because it
leaves the core's synchronizer as data does, and its recovery and removal
checks stay on.

We do not use a virtual clock that follows the tree. It has one early and
one late latency for both corners, the soonest arrival at BC and the
latest at WC, so every output and every path through the unit loses the
difference (120 to 170 ps on the FXU and DCU) at WC setup and again at BC
hold, and the hold buffers added for it cost setup at WC. The clock of the
reference register differs from that of the others by up to the unit's
skew, which in the present layouts is 3 to 11 ps in the units without macros and
62 to 255 ps in those with macros, where the tree builder spent skew on
timing. A port path is timed as if the neighbouring unit's register had
the reference register's clock.

Hold is repaired to 20 ps above the constraint (``HOLD_SLACK_MARGIN``).
Without that margin ``enc_isu`` ended with 31 outputs short of hold by up
to 9 ps at BC, because the parasitics of the detailed route differ from the
estimate of the last repair.

Both corners use one set of extraction rules, the platform's, and the same
parasitics.

Port budgets
~~~~~~~~~~~~

A path between two units runs from a register of the driver through its
output port, the wire between the units and an input port of the receiver
into a register. On every net the driver's output delay and the receivers'
input delay add up to the period less the setup uncertainty plus 100 ps,
which is what we allow for the wire:

.. code-block:: text

    output -max + input -max = 2,500 - 100 + 100 = 2,500 ps

The driver may then spend 2,400 ps less its output delay, the receiver
2,400 ps less its input delay, and the two with the wire never more than
the 2,400 ps that the core constraints give the path. The default is
1,250 ps on each side. The ports of the core keep the core constraints'
1,000 ps plus the wire (1,100 ps at the unit), and ``boot_addr_i`` and
``hart_id_i`` are not timed, as in the core constraints.

A path that passes through a unit without a register, from an input to an
output, is timed in that unit between the input delay of the one net and
the output delay of the other. Since both nets add up, a chain of units
adds up as well. Each unit may spend what its own constraints leave it, and
the chain with 100 ps for each wire stays within 2,400 ps. Such a path
cannot meet 1,250 ps on both of its ports, so at least one of its two nets
has its own split, which leaves the unit in the middle room for the path.
The other nets with their own split are those on which the driver or a
receiver needs more than 1,150 ps.

The ports that pass through a unit in the present RTL are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - From the inputs
   * - BPU
     - ``bpu_ifu_ftq_valid``
     - ``gct_flush``, ``fxu_redirect``, ``idu_redirect``
   * - IFU
     - ``ifu_bpu_ftq_ready``, ``ifu_idu_fetch_valid``
     - ``gct_flush``, ``fxu_redirect``, ``idu_redirect``
   * - IFU
     - ``ifu_mmu_itlb_req``
     - the three above, ``gct_csr``, ``bpu_ifu_ftq_valid``,
       ``idu_ifu_fetch_ready``, ``dcu_ifu_iline``, ``gct_ifu_fence_i``,
       ``mmu_ifu_sfence``
   * - IDU
     - ``idu_dispatch``
     - ``gct_flush``, ``fxu_redirect`` and the free counts of the GCT, map,
       ISU and LSU
   * - IDU
     - ``idu_redirect``
     - ``gct_flush``, ``fxu_redirect``
   * - Map
     - ``map_rename``
     - ``gct_flush``, ``fxu_redirect``
   * - ISU
     - ``isu_fx_kill``, ``isu_ls_kill``, ``isu_fp_kill``
     - ``lsu_isu_reject``
   * - GCT
     - ``gct_fxu_sys``
     - ``fxu_gct_sys``, ``mmu_gct_csr_rdata``, ``time_i``
   * - FXU
     - ``fxu_isu_wakeup``
     - ``isu_fx_issue``, ``gct_flush``
   * - FXU
     - ``fxu_gct_head_pc``
     - ``gct_head``
   * - FXU
     - ``fxu_gct_finish``, ``fxu_gct_sys``, ``fxu_isu_resolve``,
       ``fxu_lsu_std``
     - ``gct_flush``
   * - FPU
     - ``fpu_isu_wakeup``
     - ``isu_fp_issue``, ``gct_flush``, ``fxu_redirect``
   * - FPU
     - ``fpu_fxu_wb``, ``fpu_gct_finish``, ``fpu_lsu_std``
     - ``gct_flush``, ``fxu_redirect``
   * - LSU
     - ``lsu_dcu_req``, ``lsu_mmu_req``
     - ``fxu_lsu_base``, ``gct_flush``
   * - LSU
     - ``lsu_dcu_tag``
     - ``mmu_lsu_resp``
   * - LSU
     - ``lsu_dcu_drain``
     - ``dcu_lsu_event``
   * - LSU
     - ``lsu_mmu_walk_ready``
     - ``mmu_lsu_walk_req``
   * - LSU
     - ``lsu_dcu_miss``, ``lsu_gct_finish``, ``lsu_gct_order``,
       ``lsu_isu_reject``, ``lsu_wb``
     - ``gct_flush``, ``fxu_redirect``
   * - LSU
     - ``lsu_dcu_atomic``, ``lsu_dcu_io``, ``lsu_isu_recycle``
     - ``gct_flush``
   * - MMU
     - ``mmu_gct_csr_rdata``
     - ``gct_mmu_csr``
   * - MMU
     - ``mmu_ifu_pmp_fault``
     - ``ifu_mmu_pmp``, ``gct_csr``
   * - DCU
     - ``dcu_lsu_resp``
     - ``lsu_dcu_tag``
   * - DCU
     - ``dcu_lsu_miss``, ``dcu_lsu_io_ready``, ``dcu_lsu_atomic_ready``
     - the request of the same name
   * - DCU
     - ``dcu_lsu_drain_ready``
     - ``lsu_dcu_drain``, ``lsu_dcu_req``, ``lsu_dcu_own``,
       ``lsu_dcu_atomic``, ``ifu_dcu_iline``
   * - DCU
     - ``dcu_ifu_iline_ready``
     - ``ifu_dcu_iline``, ``lsu_dcu_own``, ``lsu_dcu_atomic``
   * - DCU
     - ``dcu_ifu_iline``
     - the AXI read data channel

We chose the split of each net from the port paths that ``make
synth-unit`` writes to ``build/synth_<UNIT>/ports.rpt``: the longest path
from each input to the registers, from the registers to each output, and
from each input to each output it reaches. Every unit was synthesized
with the constraints, the split of the nets whose paths missed was moved,
and this was repeated until the least slack of those paths was the same
on both sides of the tightest net. These runs used the unit synthesis
script at medium effort, the synthesis default, where ``make synth-unit``
uses low effort. Against the paths of the last of these runs the chosen
split leaves at least +62 ps on every port path. The tightest net is ``mmu_lsu_resp``, from the MMU's D-TLB registers into the
LSU's registers, with 1,013 ps in the MMU and 1,158 ps in the LSU of the
2,300 ps that the two share. After the MMU's first layout the split of
``gct_mmu_csr`` moved from 1,250/1,250 to 1,450/1,050 ps, because once
placed the CSR read through the MMU took 22% of the period.


Results
-------

Measured with ``make pnr UNIT=<name>`` for every unit with the constraints
above. The RTL column names the commit of the RTL each unit was laid out
from, and no unit's RTL changed between that commit and b2f58ce, except
that of the LSU, which has a second row for its layout from 53c1a79. Slack is
the worst over all endpoints, in ps, and areas are in um2.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Cell area
     - Macros
     - Die
     - Setup WC / BC
     - Hold WC / BC
     - DRC
     - Unrouted
     - Equivalence
     - Time
     - Result
   * - enc_map
     - 0d923c0
     - 22,855
     - 2,640
     - 7 (1,639)
     - 11,947
     - 193.9 / 424.9
     - 59.3 / 15.0
     - 0
     - 0
     - proved
     - 3.5 min
     - pass
   * - enc_idu
     - 0d923c0
     - 39,271
     - 5,133
     - none
     - 12,362
     - 60.2 / 160.2
     - 65.7 / 16.8
     - 0
     - 0
     - proved
     - 5.7 min
     - pass
   * - enc_bpu
     - 0d923c0
     - 44,745
     - 4,989
     - 30 (15,168)
     - 50,365
     - 143.1 / 282.8
     - 33.5 / 9.2
     - 0
     - 0
     - proved
     - 5.3 min
     - pass
   * - enc_isu
     - 0d923c0
     - 86,944
     - 9,981
     - 46 (4,699)
     - 34,947
     - 19.2 / 130.5
     - 65.1 / 18.2
     - 0
     - 0
     - proved
     - 13.3 min
     - pass
   * - enc_fpu
     - 0d923c0
     - 57,751
     - 7,219
     - none
     - 18,293
     - 59.5 / 194.2
     - 57.4 / 19.2
     - 0
     - 0
     - proved
     - 5.8 min
     - pass
   * - enc_fxu
     - 0d923c0
     - 114,765
     - 15,466
     - none
     - 36,129
     - 36.1 / 131.0
     - 56.0 / 14.9
     - 0
     - 0
     - proved
     - 13.6 min
     - pass
   * - enc_dcu
     - 0d923c0
     - 108,051
     - 11,837
     - 68 (17,460)
     - 70,825
     - -29.6 / 139.6
     - 27.1 / 10.8
     - 0
     - 0
     - proved
     - 9.7 min
     - fail
   * - enc_gct
     - b2f58ce
     - 31,388
     - 4,171
     - none
     - 9,709
     - 5.8 / 88.3
     - 64.8 / 18.9
     - 0
     - 0
     - proved
     - 3.3 min
     - pass
   * - enc_ifu
     - 29e4366
     - 50,711
     - 5,912
     - 12 (12,680)
     - 45,678
     - 3.9 / 122.7
     - 61.3 / 10.7
     - 0
     - 0
     - proved
     - 5.5 min
     - pass
   * - enc_mmu
     - 0622816
     - 88,284
     - 11,264
     - 16 (4,120)
     - 37,014
     - 16.4 / 210.2
     - 40.8 / 12.2
     - 0
     - 0
     - proved
     - 14.9 min
     - pass
   * - enc_lsu
     - b2f58ce
     - 72,198
     - 9,109
     - none
     - 21,226
     - -42.6 / 51.8
     - 50.8 / 11.2
     - 0
     - 0
     - proved
     - 12.4 min
     - fail
   * - enc_lsu
     - 53c1a79
     - 71,321
     - 9,031
     - none
     - 21,374
     - -3.7 / 70.8
     - 57.7 / 14.3
     - 0
     - 0
     - proved
     - 10.4 min
     - fail

Cell counts and areas are standard cells after layout, buffers of the
clock tree and of timing repair included, without fill and decap cells.
The time is the wall time of ``make pnr`` on an eight-core machine running
two units at a time beside simulation and synthesis runs, with the flow on
two cores each. A hold slack under the repair margin of 20 ps is still
met.

Two units fail:

* The DCU misses setup at WC by up to 29.6 ps on paths from
  ``lsu_dcu_req`` (input delay 1,450 ps) into the address pins of the data
  RAM macros, whose clock arrives 47 ps before that of the reference
  register. It was laid out twice, the first time with the port delays on
  a virtual clock, and the table gives the second.
* The LSU, on the RTL with the store ownership errors (b2f58ce), missed
  setup at WC by up to 42.6 ps on port paths: ``lsu_dcu_miss`` from its
  registers and from ``fxu_redirect``, ``lsu_dcu_tag`` from
  ``mmu_lsu_resp``, ``lsu_gct_order`` from ``fxu_redirect`` and
  ``lsu_dcu_drain`` from ``dcu_lsu_event``. The late store fault picked
  its store and muxed its report onto a finish bus in one cycle, that path
  missed the clock by far in synthesis, and synthesis relaxed the unit's
  clock for it, so the other port paths came out 110 to 400 ps longer.
  With the report picked a cycle ahead into a register (53c1a79) the LSU
  misses by 3.7 ps, on two bits of ``lsu_dcu_tag`` from
  ``mmu_lsu_resp``. That path holds only the input buffer, the select of
  a PTE read's page, one buffer and the output buffer, and it is 160 ps
  long in the split. The table gives both layouts.

The MMU's first layout on its final RTL, with the split of
``gct_mmu_csr`` at 1,250/1,250 ps, missed by 20 ps on the CSR read through
the unit before the detailed route. The repair of that path crowded the
wires at its pins until the router left 130 violations, and extraction
refused the layout. The table gives the second layout, with the split
moved.

The layouts under the earlier port budgets of 500 ps, which did not add
up, are no longer results of the design, and their tables are left to the
history of this note.

Known limits
------------

* The macros are the platform's models, with one timing view each, so the
  BC corner times them at their typical figures.
* The equivalence job lets an x of the RTL take any value, because the
  reference reads x where an index can run past an array. It compares the
  macros at their pins alone.
* The check for unrouted nets looks for signal nets of two or more pins
  without wire in the final database. Opens inside a net's wire are left to
  the router's own DRC count.
* Units are laid out alone and the whole core is not. Paths between units
  are covered by the port budgets, in which the route between two units is
  an allowance of 100 ps with a 10 fF load and a BUFx2 driver at its ends,
  the same for a net that reaches one unit as for a broadcast such as
  ``gct_flush`` that reaches nine. The clock trees of two units are taken
  to be alike.
* The split of the budgets rests on the RTL it was chosen on. A new path
  from an input to an output of a unit, or a longer path to or from a port,
  needs the split of its nets moved, and every unit on those nets laid out
  again.
