Timing and layout
=================

The converter runs on one 320 MHz clock, so every register path has 3125 ps.
We sign it off unit by unit, as the requirements allow for a block of more
than 40,000 cells, at the two corners of the ASAP7 platform: WC (SS, 0.63 V,
100 C) and BC (FF, 0.77 V, 25 C). Each unit is taken from its RTL through
synthesis, placement, clock tree and routing to GDS with one configuration
and one SDC. A unit too large for the machine is laid out at a reduced size
from the same files. The whole converter is not laid out flat.

Method
------

- ``make synth-unit UNIT=<unit>`` synthesizes the unit against its own SDC
  (``syn/units/<unit>.sdc``) with the WC libraries.
- ``make pnr-unit UNIT=<unit>`` runs the stock OpenROAD-flow-scripts flow
  for ASAP7 with the router in place of OpenROAD, from that netlist to GDS.
  The settings are those of ``syn/config.mk`` and ``syn/units/<unit>.mk``. A
  reduced size is given as ``UNIT_PARAMS="Sets 8"`` with a folder name of its
  own in ``UNIT_RUN``.
- ``make synth`` and ``make pnr`` take the whole converter through the same
  steps with ``syn/units/memc_top.mk`` and its SDC, as ``make pnr-unit
  UNIT=memc_top`` does.
- A layout passes only if every stage finishes, the router leaves no
  violation and neither setup nor hold slack is negative at either corner
  with extracted parasitics. ``syn/final_corners.tcl`` writes the worst slack
  and the failing endpoints of each corner into ``6_corners.rpt``, and the
  pass is decided from it and from the router's count.
- ``make equiv-unit UNIT=<unit>`` proves the routed netlist equal to the RTL
  (Equivalence, below).
- ``make layout-report`` writes the tables of this page from the flow's
  reports with ``scripts/layout_table.py``. Neither it nor the layout runs in
  CI.

Every port has a maximum delay from its budget (Port budgets, below) and a
minimum of 20 ps, a flop delay at BC, against a virtual copy of the clock
(Port latency, below). The reset port has delays of its own (Reset, below).
Inputs are driven by a BUFx2 and outputs see 5 fF. Setup has 50 ps of clock
uncertainty. Hold is repaired to a target of 20 ps (``HOLD_SLACK_MARGIN``)
after the clock tree, where ``syn/cts_hold.tcl`` repeats the flow's repair
with a limit of 60 % of the cells for its buffers instead of 20 %, and again
after global routing. The router stops after 12 passes.

Port budgets
------------

The sign-off units are the instances directly under ``memc_top``. A wire
between two of them is timed in both unit SDCs, so the two budgets must add
up to one period, or a path can pass both units and still miss the clock in
the converter. We register every output that goes to another unit, with at
most a buffer after the flop, and split the period as below.

=============================================  ==========  ==========
Port                                            Far side    Own side
=============================================  ==========  ==========
Output to another unit                          80 %        20 %
Input from another unit                         20 %        80 %
Port at the converter's pins                    33 %        67 %
Port of a unit inside another unit              50 %        50 %
=============================================  ==========  ==========

- The driving unit keeps 625 ps for the clock-to-output delay and the drive,
  and the receiving unit has the rest of the period. A path from an input
  through a unit to an output is left no time, so the unit constraints
  reject every combinational path between units.
- The AXI, APB, video, stripe link and interrupt pins face registered
  interfaces and keep the budget of the converter's own pins. An output that
  goes both to a pin and to another unit (``link_stats_o``) takes the
  stricter budget.
- ``memc_tile_cache``, ``memc_deint``, ``memc_nr``, ``memc_match``,
  ``memc_me_cand`` and ``memc_vec_mem`` sit inside other units, whose
  sign-off times their ports as internal register paths. Their own SDCs
  only estimate them alone, with half the period on either side.
- ``memc_top`` has one SDC, ``syn/units/memc_top.sdc``, with every port at
  the budget of the converter's pins.

A few connections are combinational on purpose or pass a gate of
``memc_top``. Each has a split of its own in the SDCs of both sides, and the
shares add up to one period.

.. list-table::
   :header-rows: 1

   * - Connection
     - Split
     - Reason
   * - ``ctrl_enable`` and ``pend_valid`` through ``memc_seq`` to
       ``capture_en`` of ``memc_in_writer``
     - 20 % ``memc_regs``, 15 % ``memc_seq``, 65 % ``memc_in_writer``
     - The input and the sequencer must read ``CTRL.ENABLE`` in the same
       cycle, so that they agree about every picture around a write of it.
   * - ``link_apply_ready``, ``link_restart_ready`` and ``dec_ready`` of
       ``memc_seq`` to ``memc_dec_link``
     - 20 % ``memc_dec_link`` for the records, 45 % ``memc_seq``, 35 %
       ``memc_dec_link`` for the readies
     - The endpoint flushes its decision queue at a restart and flags an
       apply that arrives while one waits, so no buffer may hold records
       between the two units.
   * - ``link_restart_valid`` of ``memc_in_writer``, the AND of the
       endpoint's valid and the sequencer's ready
     - 65 % as above, 5 % for the gate, 30 % ``memc_in_writer``
     - The capture flags its own records in the cycle the restart is taken.
   * - ``link_err_pulse`` of ``memc_regs``, the OR of three error pulses
     - 20 % for the drivers, 5 % for the gate, 75 % ``memc_regs``
     - The three sources share ``ERR_STATUS.LINK``.
   * - ``link_stats_i`` of ``memc_in_writer``, whose restart bit is gated
       with ``link_stripe_mode`` of ``memc_seq``
     - 33 % as a pin
     - The gated bit arrives within the pin budget.

Exceptions
----------

Hold uncertainty
  Hold is checked with 20 ps of uncertainty, setup with 50 ps. Hold is
  timed on one edge with the tree propagated, so jitter and the estimated
  skew drop out. With 50 ps on hold as well, ``memc_vpost`` took 24,900 hold
  buffers in 34,000 cells, against 8,364 with 20 ps.

Port latency
  Ports are timed against the virtual clock ``clk_far`` with 40 ps of source
  latency. A neighbour on the same tree launches and captures at its own
  leaf latency (65 to 84 ps at BC in the small units), while a port timed
  against the ideal clock would launch at 0 ps and need hold buffers on
  every input. In ``memc_upconv``, ``memc_proc``, ``memc_me`` and
  ``memc_top`` the tree is several hundred ps deep, and 40 ps made every
  input miss hold after the tree (by up to 858 ps in ``memc_upconv``). There
  ``syn/port_latency.tcl`` runs once the tree is built and moves every port
  delay onto the real clock, measured from the clock pin of the register at
  the median insertion delay (``-reference_pin``), so that each corner gets
  the latency of its own tree. Each delay keeps the value of the unit SDC. The setup and hold repair of the tree step
  waits for it (``PORTS_FROM_TREE`` and ``SKIP_CTS_REPAIR_TIMING``).

Reset
  A unit's ``rst_n`` comes from a register of the reset synchronizer
  (``memc_reset_sync``), one copy per unit, on the same clock. Every unit
  SDC times it as that register's output, not as a data input. The port has
  the flop's clock-to-output delay at no load, 70 ps as its maximum (WC) and
  30 ps as its minimum (BC), and a ``DFFASRHQNx1`` as its driving cell, which
  adds the delay into the unit's own reset load. Every flop with an
  asynchronous reset checks recovery and removal against it, and the flow
  builds and repairs the reset tree like any other net.
  ``syn/port_latency.tcl`` keeps these two delays when it moves the ports
  onto the tree. At the converter's top ``rst_n`` only clears the
  synchronizer, whose first stage may go metastable, so
  ``syn/units/memc_top.sdc`` times no path from it there. ``make timing-unit`` leaves the reset pins out,
  because the reset is one unbuffered net before placement.

Macro pins
  The LEF views of ``fakeregfile_128x64`` and ``fakeram7_256x256`` place
  every signal pin on M4 at one vertical edge, 24 nm from the end of the
  macro's own M4 power strap. A via from M5 onto such a pin reaches past it
  towards the strap and breaks the end-of-line spacing of M4, which left
  2,742 to 5,958 violations per unit. ``syn/macro_pins.tcl`` (``POST_PDN_TCL``)
  blocks M5 over each column of macro pins, 36 nm wider on either side and
  48 nm longer at both ends, so the pins are reached on M4 from outside the
  macro.

Estimator hold target
  ``memc_me`` repairs hold to 50 ps. The write data of its search window
  macros lost up to 42 ps of hold between the repair after global routing
  and the routed layout, because the incremental route around the congested
  macro columns rewired them, and the unit missed hold at BC by 21.7 ps with
  a 20 ps target. The margin costs about 34,000 hold buffers instead of
  4,500. A target between 20 and 50 ps was not tried.

Other settings that differ between units:

- ``memc_axi_wr`` is filled to 20 % instead of 40 %, because its 2,912 pins
  need a die perimeter of about 280 um.
- ``memc_proc`` gives every macro a halo of 4 um instead of 2 um and fills
  its core to 30 %, because global routing found 2,193 nets to cross a
  channel of 1,792 tracks between four data macros of one cache.
- ``memc_in_writer`` is placed at a density of 0.50 instead of 0.60. At
  0.60 its statistics and protocol logic left 862 router violations in one
  spot.
- ``syn/config.mk`` raises ``SYNTH_MEMORY_MAX_BITS`` to 16384, because the
  way state of the full-size tile cache (128 sets by 96 bits of tag) is
  built from flops.

Results
-------

Slacks are in ps and areas in um². DRC is the router's count of violations
and Antenna the nets with an antenna fault. Wall time and peak memory are
those of the flow alone, on one core (two for the processing pass) of a
machine shared with other builds. A slack
marked (global route) was timed with global-route parasitics because
extraction refused the layout. Every row was made with ``make pnr-unit
UNIT=<unit>``, and the tables with ``make layout-report``. The row
``memc_tile_cache_small`` is the tile cache at the size of its unit
testbench (``UNIT=memc_tile_cache UNIT_PARAMS="Ways 4 Sets 8 Lookahead 32"
UNIT_RUN=memc_tile_cache_small``).

.. layout table begin

.. csv-table:: Layout at WC
   :header-rows: 1

   "Unit", "Size", "Setup", "Hold", "Cell area", "Macro area", "Utilization", "DRC", "Antenna", "Wall time", "Peak memory"
   "``memc_regs``", "full", "597", "50", "1,662", "0", "52 %", "0", "0", "5 min", "0.4 GB"
   "``memc_fbm``", "full", "530", "28", "1,092", "0", "44 %", "0", "0", "3 min", "0.4 GB"
   "``memc_axi_rd``", "full", "236", "36", "1,467", "0", "54 %", "0", "0", "3 min", "0.4 GB"
   "``memc_axi_wr``", "full", "459", "23", "1,438", "0", "28 %", "0", "0", "3 min", "0.4 GB"
   "``memc_cadence``", "full", "549", "41", "1,914", "0", "49 %", "0", "0", "3 min", "0.4 GB"
   "``memc_gmf``", "full", "475", "51", "3,334", "0", "45 %", "0", "0", "3 min", "0.5 GB"
   "``memc_vpost``", "full", "351", "28", "6,563", "4,775", "46 %", "0", "0", "11 min", "0.9 GB"
   "``memc_in_writer``", "full", "430", "40", "15,488", "17,680", "45 %", "0", "0", "24 min", "2.0 GB"
   "``memc_seq``", "full", "146", "35", "12,573", "0", "48 %", "0", "0", "6 min", "1.3 GB"
   "``memc_tile_cache_small``", "``Ways 4 Sets 8 Lookahead 32``", "969", "60", "7,408", "13,483", "44 %", "0", "0", "7 min", "1.4 GB"

.. csv-table:: Layout at BC
   :header-rows: 1

   "Unit", "Size", "Setup", "Hold", "Cell area", "Macro area", "Utilization", "DRC", "Antenna", "Wall time", "Peak memory"
   "``memc_regs``", "full", "805", "18", "1,662", "0", "52 %", "0", "0", "5 min", "0.4 GB"
   "``memc_fbm``", "full", "1,308", "20", "1,092", "0", "44 %", "0", "0", "3 min", "0.4 GB"
   "``memc_axi_rd``", "full", "640", "20", "1,467", "0", "54 %", "0", "0", "3 min", "0.4 GB"
   "``memc_axi_wr``", "full", "748", "21", "1,438", "0", "28 %", "0", "0", "3 min", "0.4 GB"
   "``memc_cadence``", "full", "1,671", "19", "1,914", "0", "49 %", "0", "0", "3 min", "0.4 GB"
   "``memc_gmf``", "full", "1,729", "19", "3,334", "0", "45 %", "0", "0", "3 min", "0.5 GB"
   "``memc_vpost``", "full", "1,252", "19", "6,563", "4,775", "46 %", "0", "0", "11 min", "0.9 GB"
   "``memc_in_writer``", "full", "741", "13", "15,488", "17,680", "45 %", "0", "0", "24 min", "2.0 GB"
   "``memc_seq``", "full", "591", "19", "12,573", "0", "48 %", "0", "0", "6 min", "1.3 GB"
   "``memc_tile_cache_small``", "``Ways 4 Sets 8 Lookahead 32``", "1,542", "16", "7,408", "13,483", "44 %", "0", "0", "7 min", "1.4 GB"

.. layout table end

Every unit in the tables routes with no violation and no antenna fault and
meets setup and hold at both corners with extracted parasitics. The worst
hold slack at BC lies between 13 and 21 ps, positive everywhere but below
the repair target of 20 ps in some units (Misses, below). The reset meets its
recovery checks by 2,252 ps or more at WC and its removal checks by 35 ps or
more at BC (the asynchronous group of ``6_finish.rpt`` from ``make pnr-unit``).

The buffer manager and both AXI masters were laid out from the RTL before
the read guards of ``memc_fifo`` and the candidate bank. None of the three
has a FIFO whose depth is not a power of two, so the guards leave their
logic as it was.

Equivalence
-----------

``make equiv-unit UNIT=<unit>`` proves the routed netlist of a unit equal to
its RTL, with the macros as black boxes compared at their pins, in two checks
that must both pass:

- The RTL against the synthesized netlist that the layout started from,
  guided by the inner stages of the synthesis. It runs one way: after two
  cycles of reset, every power-up of the netlist acts as one of the RTL.
  Registers without a reset power up unknown in the RTL, and synthesis ties
  some of them to a constant, so a two-way check cannot pass.
- The synthesized netlist against the routed one from the first cycle, each
  register paired with the register of the same name.

The units in ``EQUIV_X_UNITS`` (Makefile) take the RTL's unknown values as
don't-care in the first check. Under the default rule the checker must also
show that no unknown value reaches a compared point after reset, and a
netlist that differs from the RTL only where the RTL gives an unknown value
passes under the don't-care rule. The unknown values came from reads past
the end of a table whose length is not a power of two (``memc_fifo`` at 31
and 12 entries, the 20-entry candidate bank of the estimator) and from case
selections that match no arm, and the search under the default rule did not
end in the time. Those reads are now built as AND-OR multiplexers that read
zero past the last entry. With them the small tile cache passes under the
default rule in 22 s, where it was undecided after 20 minutes before, so it
left the list. Every unit in the table below passed both checks under the
default rule.

.. equiv table begin

.. csv-table:: Equivalence of the routed netlists
   :header-rows: 1

   "Unit", "Result", "x in the RTL", "Wall time", "Peak memory"
   "``memc_regs``", "equivalent", "free", "31 s + 4 s", "0.4 GB, 0.1 GB"
   "``memc_fbm``", "equivalent", "free", "7 s + 2 s", "0.3 GB, 0.1 GB"
   "``memc_axi_rd``", "equivalent", "free", "6 s + 1 s", "0.3 GB, 0.1 GB"
   "``memc_axi_wr``", "equivalent", "free", "9 s + 2 s", "0.3 GB, 0.1 GB"
   "``memc_cadence``", "equivalent", "free", "28 s + 5 s", "0.5 GB, 0.2 GB"
   "``memc_gmf``", "equivalent", "free", "30 s + 5 s", "0.7 GB, 0.2 GB"
   "``memc_vpost``", "equivalent", "free", "70 s + 17 s", "1.0 GB, 0.3 GB"
   "``memc_in_writer``", "equivalent", "free", "62 s + 16 s", "1.9 GB, 0.4 GB"
   "``memc_seq``", "equivalent", "free", "142 s + 8 s", "2.8 GB, 0.5 GB"
   "``memc_tile_cache_small``", "equivalent", "free", "22 s + 4 s", "1.4 GB, 0.2 GB"

.. equiv table end

Misses
------

Processing pass at full size
  ``memc_proc`` at full size (three caches of 128 sets, 475,838 cells and 789
  macros at floorplan) was laid out again with the wider macro halo and the
  reset timing above (``make pnr-unit UNIT=memc_proc``, two cores). The core
  is 970,359 um². Floorplan and power grid took 15 minutes, placement 30
  minutes at a peak of 5.6 GB and the clock tree 16 minutes at 6.9 GB. The
  ports are timed against a register at 954 ps at WC and 543 ps at BC, within
  sinks of 634 to 1,016 ps. After the tree the worst setup slack is 261 ps at
  WC, and 14,649 hold buffers closed hold at 9,557 endpoints. Global routing
  no longer stops on the channel between the data macros. Its first route left
  an overflow of 12,298 tracks on 10,133 edges of the grid, mostly among the
  cells beside the macros of ``g_cache[0]``, and the flow went on to repair.
  The repair met setup (+404 ps at WC) and brought hold to 20 ps with 11,485
  buffers, but the incremental routes after it, around the congestion, left
  hold at -75 ps at BC on the fill write data into a data macro of
  ``g_cache[0]``. With global-route parasitics the worst setup slack is then
  213 ps at WC, recovery 539 ps and removal 94 ps. The global routing stage
  took 54 minutes at a peak of 8.8 GB. Detailed routing had not finished when
  this page was written, so the best stage of the full-size processing pass is
  global routing, with that hold miss, and ``memc_proc_sets8`` stands as its
  reduced size. The hold loss on the macro write data is the one that led
  ``memc_me`` to a 50 ps hold target.

Units not laid out again
  - ``memc_upconv`` (full size, 879 macros) was routed once (``make pnr-unit
    UNIT=memc_upconv``), from the RTL before the pipelined way-state look-up
    of the tile cache and the reset synchronizer, and with the reset port
    timed as a data input. It met setup by 340 ps at WC and 734 ps at BC and
    hold by 25 ps and 8 ps, the last below the repair target, and its routed
    netlist was not checked for equivalence. The run took 147 minutes at a
    peak of 11.8 GB, more than the memory we may take on the shared machine,
    so it was not run again.
  - ``memc_tile_cache`` at full size was last routed from the RTL before the
    read guards, with the reset port timed as a data input (setup 378 ps at
    WC, hold 16 ps at BC, 16 minutes at 5.1 GB). Its 5.1 GB did not fit beside
    the processing pass.
  - The tile cache at 16 sets of 8 ways and the processing pass at 8 sets were
    last routed from the same earlier RTL, and both met setup and hold at both
    corners with no router violation. ``memc_proc_sets8`` met setup by 906 ps
    at WC and hold by 14 ps at BC.
  - ``memc_me`` (full size) was last routed from the RTL before the read
    guards and the reset timing, and met setup by 1,310 ps at WC and hold by
    37 ps at BC with its 50 ps target. No core was left for it beside the
    processing pass.

Whole converter
  ``memc_top`` was placed flat twice (``make pnr-unit UNIT=memc_top``, 1.22
  million cells and 1,829 macros at floorplan), from the RTL before the
  pipelined look-up and the reset synchronizer. The first attempt was stopped
  in global placement for memory (7.4 GB at iteration 80 with less than 2 GB
  left on the machine). The second placed for wire length alone
  (``GPL_TIMING_DRIVEN = 0``) and reached detailed placement, its best stage,
  where the worst register path missed setup by 2,521 ps at WC with an ideal
  clock. That path runs from the read pointer of the stripe link's ownership
  FIFO (``u_capture/u_link/u_own``) to ``link_stats_o``, almost all of it in
  buffers and wire, and meets the clock by 701 ps in ``memc_in_writer`` alone.
  From global placement on the flat layout needs 7.4 to 8.4 GB.

Hold below the repair target
  Hold is positive everywhere but lies below the 20 ps target at BC in some
  units (tables above), by up to 7 ps in ``memc_in_writer``, because detailed
  routing moves the short paths after the last repair.

Equivalence under the don't-care rule
  ``memc_me``, ``memc_tile_cache`` and ``memc_proc_sets8`` were last proved
  under the don't-care rule, from their earlier layouts and the RTL before the
  read guards. They were not laid out and checked again, so whether the case
  selections alone still leave them undecided under the default rule is not
  known.

Before layout
-------------

``make timing-unit UNIT=<unit>`` times the synthesized netlist of a unit at
WC against ``syn/memc.sdc`` with an ideal clock and no wires, before and
after load repair. In its last runs every unit met the clock after load
repair, the least by 156 ps (``memc_fbm``, from the request decode through
the slot times stride product to ``rsp_addr_q``). The flat netlist of
``memc_top`` failed at 4,608 endpoints as synthesized, all on the nets into
the macro fields, and met the clock after load repair with 483 ps on the
APB read multiplexer.

Gate-level simulation
---------------------

``make gls-cache`` runs the unit testbench of the tile cache at 8 sets, 4
ways and a look-ahead of 32 on its routed netlist from unknown values,
without timing. ``make gls-top`` runs one top-level test (``coloc``) on the
synthesized converter from unknown values, and ``make gls-flops`` then fails
if a flop with a reset went unknown after reset. Both ran last on
``memc_gls_small``, the converter with 8 cache sets, 4 ways and a look-ahead
of 32. Neither was run again for this sign-off. Synthesis of the full-size ``memc_top`` needs 6.4 to 7.9 GB for 14
minutes or more, which did not fit beside the layout of the processing pass
in the memory we may take on the shared machine, and no time was left after
it for the reduced size.

Not covered
-----------

- Sign-off DRC and LVS of the GDS. The violation counts are the router's.
- A layout of the converter with the routed units as hard blocks.
