Timing and layout
=================

The converter runs on one 320 MHz clock, so every register path has 3125 ps.
We sign it off unit by unit, as the requirements allow for a block of more
than 40,000 cells, at the two corners of the ASAP7 platform: WC (SS, 0.63 V,
100 C) and BC (FF, 0.77 V, 25 C). Each unit is taken from its RTL through
synthesis, placement, clock tree and routing to GDS with one configuration
and one SDC. The up-converter and the processing pass are laid out with 8
sets in each of their tile caches, from the same files, and the tile cache
is laid out alone at full size. The whole converter is not laid out flat.

Method
------

- ``make synth-unit UNIT=<unit>`` synthesizes the unit against its own SDC
  (``syn/units/<unit>.sdc``) with the WC libraries.
- ``make pnr-unit UNIT=<unit>`` runs the stock OpenROAD-flow-scripts flow
  for ASAP7 with the router in place of OpenROAD, from that netlist to GDS.
  The settings are those of ``syn/config.mk`` and ``syn/units/<unit>.mk``. A
  reduced size is given as ``UNIT_PARAMS="Sets 8"`` with a folder name of its
  own in ``UNIT_RUN``.
- ``make pnr`` takes every sign-off unit through ``synth-unit``,
  ``pnr-unit`` and ``equiv-unit``, each in folders of its own. The sign-off
  units are the instances directly under ``memc_top``, the reset synchronizer
  among them, with ``memc_upconv`` and ``memc_proc`` at 8 cache sets
  (``memc_upconv_sets8``, ``memc_proc_sets8``) and ``memc_tile_cache`` alone
  at full size. Four runs go at a time with two cores each (``PNR_JOBS``,
  ``NUM_CORES``), longest first. A failed run does not stop the others, and
  the target fails if any step failed. It prints a line per run and step and
  keeps their logs in ``build/signoff``.
- ``make synth`` synthesizes the whole converter at full size with
  ``syn/units/memc_top.mk`` and times its netlist before placement (Before
  layout, below). The flat ``memc_top`` can still be laid out with ``make
  pnr-unit UNIT=memc_top``, which does not pass (Misses).
- A layout passes only if every stage finishes with extracted parasitics, the
  router leaves no violation, the final wiring has no open net or dead end,
  and neither setup nor hold slack is negative at WC or BC. Every clock must
  have a period of 3125 ps, and every port but the clock must have a minimum
  and a maximum delay as the router applied them. ``syn/final_corners.tcl``
  writes the worst slack and the failing endpoints of each corner into
  ``6_corners.rpt`` and the clocks and port delays into
  ``6_constraints.rpt``, and the pass is decided from these, from the
  router's count and from a check of the wiring of ``6_final.odb``. A
  missing report or a line that does not parse fails the layout
  (``tools/README.rst``). The same script writes the worst setup and hold
  slack of every port at each corner into ``6_ports.rpt``, a bus counted as
  one port.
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
     - 20 % ``memc_dec_link`` for the records (``link_apply_now`` among
       them), 45 % ``memc_seq``, 35 % ``memc_dec_link`` for the readies
     - The endpoint flushes its decision queue at a restart and replaces a
       held apply with a newer one, so no buffer may hold records between
       the two units.
   * - ``link_restart_valid`` of ``memc_in_writer``, the AND of the
       endpoint's valid and the sequencer's ready
     - 65 % as above, 5 % for the gate, 30 % ``memc_in_writer``
     - The capture flags its own records in the cycle the restart is taken.
   * - ``link_err_pulse`` of ``memc_regs``, the OR of three error pulses
     - 20 % for the drivers, 5 % for the gate, 75 % ``memc_regs``
     - The three sources share ``ERR_STATUS.LINK``.

The readies of ``memc_seq`` meet both of their shares in the routed units,
``memc_seq`` from the RTL of commit 5bae47a, in which ``dec_ready`` also
holds decisions while a started picture has no context and that hold is
decoded from the capture state, and ``memc_dec_link`` from the RTL of commit
f6b51c1. The table gives the setup slack at WC (``6_ports.rpt`` of ``make
pnr-unit``), at the outputs of ``memc_seq`` against the 35 % left to
``memc_dec_link`` and at the inputs of ``memc_dec_link`` against the 65 %
taken by its records and by ``memc_seq``. Hold on these ports is met by 28 ps
or more at BC.

.. list-table::
   :header-rows: 1

   * - Ready
     - Output of ``memc_seq``
     - Input of ``memc_dec_link``
   * - ``dec_ready``
     - 1,121 ps
     - 745 ps
   * - ``link_apply_ready`` (``apply_ready``)
     - 581 ps
     - 905 ps
   * - ``link_restart_ready`` (``restart_ready``)
     - 228 ps
     - 685 ps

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
  every input. In ``memc_upconv``, ``memc_proc``, ``memc_tile_cache``,
  ``memc_me``, ``memc_vpost``, ``memc_seq``, ``memc_in_writer`` and
  ``memc_top`` the tree is several
  hundred ps deep. There 40 ps made every input miss hold after the tree (by
  up to 858 ps in ``memc_upconv``), and it charged the depth of the tree to
  the share of every output (the post-processor, the sequencer and the input
  writer missed setup at WC by 44 to 237 ps on outputs to other units). In
  these units ``syn/port_latency.tcl`` runs once the tree is built and moves
  every port delay onto the real clock, measured from the clock pin of the
  register at the median insertion delay (``-reference_pin``), so that each
  corner gets the latency of its own tree. Each delay keeps the value of the
  unit SDC. The setup and hold repair of the tree step waits for it
  (``PORTS_FROM_TREE`` and ``SKIP_CTS_REPAIR_TIMING``).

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
- ``memc_upconv`` gives every macro a halo 8 um wide and 2 um high. Every
  signal pin of a register file lies on one vertical edge and escapes through
  the gap beside its column, and the macro placer stacks a column without gaps
  whatever the halo height. At 2 um it packed the 879 macros of the full-size
  unit into dense arrays at two edges of the die. The 8-set layout of
  ``make pnr`` takes the same setting.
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
those of the flow alone, with two cores for each unit, three units at a time
on six cores while CI ran on the other two. A slack marked (global route) was timed with global-route
parasitics because extraction refused the layout. Every row was made with
``make pnr``, through ``make pnr-unit UNIT=<unit>``, but for the two small
tile caches below, and the tables with ``make layout-report``.
Rows of a reduced size name it in the Size column and have a folder of their
own:

- ``memc_tile_cache_small`` is the tile cache at the size of its unit
  testbench (``UNIT=memc_tile_cache``).
- ``memc_tile_cache_sets16`` is the tile cache with 16 sets of 8 ways.
- ``memc_proc_sets8`` is the processing pass with 8 sets in each of its
  three caches (``UNIT=memc_proc``).
- ``memc_upconv_sets8`` is the up-converter with 8 sets in both of its
  caches (``UNIT=memc_upconv``).

Every row but the two small tile caches comes from one run of ``make pnr``
(``PNR_JOBS=3``) on a fresh clone of commit 8dae0e7, which took 36 minutes.
``memc_tile_cache_small`` and ``memc_tile_cache_sets16`` were laid out with
``make pnr-unit`` from the RTL of commit ee11f20, which is the same for the
tile cache, with the settings of this build, but without the check of the
uncounted router violations and of the port delays.

.. layout table begin

.. csv-table:: Layout at WC
   :header-rows: 1

   "Unit", "Size", "Setup", "Hold", "Cell area", "Macro area", "Utilization", "DRC", "Antenna", "Wall time", "Peak memory"
   "``memc_regs``", "full", "278", "39", "1,659", "0", "51 %", "0", "0", "2 min", "0.4 GB"
   "``memc_fbm``", "full", "176", "28", "1,098", "0", "44 %", "0", "0", "2 min", "0.4 GB"
   "``memc_axi_rd``", "full", "240", "36", "2,333", "0", "56 %", "0", "0", "2 min", "0.4 GB"
   "``memc_axi_wr``", "full", "194", "53", "1,823", "0", "29 %", "0", "0", "2 min", "0.4 GB"
   "``memc_cadence``", "full", "147", "39", "1,858", "0", "48 %", "0", "0", "1 min", "0.4 GB"
   "``memc_dec_link``", "full", "125", "30", "610", "0", "44 %", "0", "0", "1 min", "0.4 GB"
   "``memc_gmf``", "full", "159", "42", "3,339", "0", "45 %", "0", "0", "2 min", "0.5 GB"
   "``memc_vpost``", "full", "207", "29", "6,032", "4,775", "43 %", "0", "0", "3 min", "0.9 GB"
   "``memc_in_writer``", "full", "60", "14", "13,384", "17,680", "42 %", "0", "0", "7 min", "2.1 GB"
   "``memc_seq``", "full", "94", "29", "11,797", "0", "43 %", "0", "0", "5 min", "1.3 GB"
   "``memc_me``", "full", "139", "77", "19,177", "25,281", "45 %", "0", "0", "10 min", "2.6 GB"
   "``memc_tile_cache_small``", "``Ways 4 Sets 8 Lookahead 32``", "899", "42", "7,349", "13,483", "42 %", "0", "0", "5 min", "1.4 GB"
   "``memc_tile_cache_sets16``", "``Sets 16 Ways 8``", "861", "41", "8,628", "14,045", "42 %", "0", "0", "7 min", "1.6 GB"
   "``memc_tile_cache``", "full", "778", "52", "34,079", "108,426", "42 %", "0", "0", "24 min", "5.4 GB"
   "``memc_proc_sets8``", "``Sets 8``", "43", "16", "32,191", "46,348", "32 %", "0", "0", "17 min", "3.8 GB"
   "``memc_upconv_sets8``", "``Sets 8 ReadClients 4``", "149", "25", "26,932", "58,146", "42 %", "0", "0", "13 min", "3.9 GB"
   "``memc_reset_sync``", "full", "421", "74", "8", "0", "56 %", "0", "0", "1 min", "0.4 GB"

.. csv-table:: Layout at BC
   :header-rows: 1

   "Unit", "Size", "Setup", "Hold", "Cell area", "Macro area", "Utilization", "DRC", "Antenna", "Wall time", "Peak memory"
   "``memc_regs``", "full", "450", "21", "1,659", "0", "51 %", "0", "0", "2 min", "0.4 GB"
   "``memc_fbm``", "full", "397", "20", "1,098", "0", "44 %", "0", "0", "2 min", "0.4 GB"
   "``memc_axi_rd``", "full", "427", "20", "2,333", "0", "56 %", "0", "0", "2 min", "0.4 GB"
   "``memc_axi_wr``", "full", "398", "21", "1,823", "0", "29 %", "0", "0", "2 min", "0.4 GB"
   "``memc_cadence``", "full", "384", "19", "1,858", "0", "48 %", "0", "0", "1 min", "0.4 GB"
   "``memc_dec_link``", "full", "368", "21", "610", "0", "44 %", "0", "0", "1 min", "0.4 GB"
   "``memc_gmf``", "full", "384", "20", "3,339", "0", "45 %", "0", "0", "2 min", "0.5 GB"
   "``memc_vpost``", "full", "393", "18", "6,032", "4,775", "43 %", "0", "0", "3 min", "0.9 GB"
   "``memc_in_writer``", "full", "336", "5", "13,384", "17,680", "42 %", "0", "0", "7 min", "2.1 GB"
   "``memc_seq``", "full", "344", "12", "11,797", "0", "43 %", "0", "0", "5 min", "1.3 GB"
   "``memc_me``", "full", "363", "36", "19,177", "25,281", "45 %", "0", "0", "10 min", "2.6 GB"
   "``memc_tile_cache_small``", "``Ways 4 Sets 8 Lookahead 32``", "1,229", "14", "7,349", "13,483", "42 %", "0", "0", "5 min", "1.4 GB"
   "``memc_tile_cache_sets16``", "``Sets 16 Ways 8``", "1,217", "14", "8,628", "14,045", "42 %", "0", "0", "7 min", "1.6 GB"
   "``memc_tile_cache``", "full", "1,121", "8", "34,079", "108,426", "42 %", "0", "0", "24 min", "5.4 GB"
   "``memc_proc_sets8``", "``Sets 8``", "314", "9", "32,191", "46,348", "32 %", "0", "0", "17 min", "3.8 GB"
   "``memc_upconv_sets8``", "``Sets 8 ReadClients 4``", "364", "11", "26,932", "58,146", "42 %", "0", "0", "13 min", "3.9 GB"
   "``memc_reset_sync``", "full", "525", "24", "8", "0", "56 %", "0", "0", "1 min", "0.4 GB"

.. layout table end

Every unit in the tables routes with no violation and no antenna fault,
has no open in its final wiring and meets setup and hold at both corners
with extracted parasitics. The worst setup slack is 42.7 ps in
``memc_proc_sets8`` at WC. The worst hold slack at BC lies between 5 and
36 ps, positive everywhere but below the repair target of 20 ps in some
units (Misses, below). The units with macros keep 2 to 48 violations that
the router leaves out of its count, every one of them a supply strap on M5
crossing a blockage of ``syn/macro_pins.tcl`` (``drc.rpt`` of the run). The
reset met its recovery checks at WC by 1,305 ps or more and its removal
checks at BC by 26.6 ps or more in the layouts of commit ee11f20 (the
asynchronous group of ``6_finish.rpt``), which were not read again for the
final run.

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
show that no unknown value reaches a compared point after reset, while under
the don't-care rule a netlist that differs from the RTL only where the RTL
gives an unknown value passes. Reads past the end of a table whose length is
not a power of two (``memc_fifo`` at 31 and 12 entries, the 20-entry
candidate bank of the estimator) are built as AND-OR multiplexers that read
zero past the last entry, so that they give no unknown value. No unit is
listed, and every unit in the table below passed both checks under the
default rule. Each row checks the layout of the same name in the tables
above, from the same RTL.

.. equiv table begin

.. csv-table:: Equivalence of the routed netlists
   :header-rows: 1

   "Unit", "Result", "x in the RTL", "Wall time", "Peak memory"
   "``memc_regs``", "equivalent", "free", "8 s + 1 s", "0.4 GB, 0.1 GB"
   "``memc_fbm``", "equivalent", "free", "6 s + 1 s", "0.3 GB, 0.1 GB"
   "``memc_axi_rd``", "equivalent", "free", "4 s + 1 s", "0.4 GB, 0.1 GB"
   "``memc_axi_wr``", "equivalent", "free", "3 s + 1 s", "0.3 GB, 0.1 GB"
   "``memc_cadence``", "equivalent", "free", "6 s + 1 s", "0.5 GB, 0.1 GB"
   "``memc_dec_link``", "equivalent", "free", "2 s + 1 s", "0.2 GB, 0.1 GB"
   "``memc_gmf``", "equivalent", "free", "8 s + 1 s", "0.6 GB, 0.1 GB"
   "``memc_vpost``", "equivalent", "free", "14 s + 3 s", "1.0 GB, 0.2 GB"
   "``memc_in_writer``", "equivalent", "free", "31 s + 5 s", "2.0 GB, 0.3 GB"
   "``memc_seq``", "equivalent", "free", "78 s + 6 s", "2.7 GB, 0.4 GB"
   "``memc_me``", "equivalent", "free", "48 s + 6 s", "2.5 GB, 0.4 GB"
   "``memc_tile_cache_small``", "equivalent", "free", "31 s + 5 s", "1.6 GB, 0.3 GB"
   "``memc_tile_cache_sets16``", "equivalent", "free", "34 s + 5 s", "1.8 GB, 0.3 GB"
   "``memc_tile_cache``", "equivalent", "free", "130 s + 11 s", "4.2 GB, 0.8 GB"
   "``memc_proc_sets8``", "equivalent", "free", "93 s + 8 s", "4.5 GB, 0.6 GB"
   "``memc_upconv_sets8``", "equivalent", "free", "93 s + 6 s", "3.6 GB, 0.5 GB"
   "``memc_reset_sync``", "equivalent", "free", "1 s + 1 s", "0.1 GB, 0.1 GB"

.. equiv table end

Misses
------

Up-converter at full size
  ``memc_upconv`` at full size (879 macros, 823,363 instances after the
  hold repair) was laid out from the RTL with the registered ``done_valid``
  and the 8 um macro halo (``make pnr-unit UNIT=memc_upconv``, three cores).
  Global routing, its best stage, met setup by 55.6 ps and hold by 13.2 ps
  at WC with global-route parasitics, after 8,494 hold buffers, and left
  39,415 tracks of overflow on 23,664 edges. Detailed routing went from
  82,082 violations in its first pass through 28,855, 16,872, 14,066 and
  11,149 to 4,311, when it stopped with nets unrouted after 57 minutes. The
  flow took 1 h 38 min at a peak of 15.5 GB. The violations lie at the wires
  over the macros, worst over one data bank of the first cache. The macros
  block M1 to M4 and their columns leave no horizontal channel, so a wire
  across the macro field has only M6. It has no routed netlist to check for
  equivalence. Routing on M8 and M9, a placement of the macros in rows with
  channels between them, and fewer pins per cache bank were not tried.
  ``memc_upconv_sets8`` stands as its reduced size in ``make pnr``, and the
  full-size tile cache is laid out alone.

Processing pass at full size
  ``memc_proc`` at full size (three caches of 128 sets, 475,838 cells and 789
  macros at floorplan) has no layout with the port budgets above. Its last
  attempt, with a third of the period on every port, a 4 um macro halo and
  30 % utilization, reached global routing (54 minutes at a peak of 8.8 GB).
  There the incremental routes around the congestion beside the macros of
  ``g_cache[0]`` left hold at -75 ps at BC on the fill write data into one of
  its data macros, and detailed routing did not finish. It was not tried
  again. ``memc_proc_sets8`` stands as its reduced size in ``make pnr``.

Whole converter
  A flat layout of ``memc_top`` from the RTL of commit ee11f20, as ``make
  pnr-unit UNIT=memc_top`` makes it, stopped in global routing after 80
  minutes with too much congestion at a peak of 12.7 GB.
  Two earlier flat attempts, from older RTL, stopped in global placement for
  memory and in detailed placement with the worst register path 2,521 ps
  short at WC with an ideal clock, almost all of it in buffers and wire.

Outputs that do not leave a register
  The budget of an output to another unit assumes a flop with at most a
  buffer after it. Three outputs have logic after the flop: ``gmf_cmd`` of
  ``memc_seq`` comes from the head of its job queue through the read
  multiplexer, ``done`` of ``memc_in_writer`` from the head of its
  statistics FIFO, and ``done_valid`` of ``memc_proc`` from the idle state of
  its caches. All three meet their budget in the routed units, with the
  ports timed against the unit's own tree, ``done_valid`` of
  ``memc_proc_sets8`` by 73 ps at WC. The same output of the up-converter
  missed setup by 44 ps at WC in its first full-size attempt and is now taken
  from a register, one cycle after the caches and readers go idle.

Hold below the repair target
  Hold is positive everywhere but lies below the 20 ps target at BC in some
  units (tables above), because detailed routing moves the short paths after
  the last repair.

Before layout
-------------

``make timing-unit UNIT=<unit>`` times the synthesized netlist of a unit at
WC against the unit's own SDC, as synthesis copied it beside the netlist,
with an ideal clock and no wires, before and after load repair. We ran it on
``memc_seq`` from the RTL of commit 5bae47a, on ``memc_dec_link`` from that
of commit f6b51c1 and on every other unit of the tables above from that of
commit 0f0f307, which is the same for those units. For ``memc_dec_link``,
``memc_seq`` and ``memc_in_writer`` the netlist was the one their layouts
started from. Every unit met the clock before and after load repair. In
``memc_seq`` the repair took the worst slack down from 109.3 ps to 51.0 ps,
on the path from the read pointer of its job queue to ``gmf_cmd``. That
output is timed against the unit's own clock tree after the tree is built
(Port latency, above), and in the routed unit it is the worst setup path at
WC, with 94 ps.

``make synth`` synthesizes the full-size converter and times its flat netlist
in the same way against ``syn/units/memc_top.sdc``, and fails on a negative
slack. From the RTL of commit d3b8d08 the netlist has 1,260,990 cells, 241,788
of them registers, and 1,829 macros. None of its 388,695 timed endpoints
fails. As synthesized, the worst slack is 49.7 ps, into the write enable of a
store macro of ``memc_in_writer`` through a net of 53 loads that synthesis
left unbuffered. After load repair the worst slack is 429.9 ps, in the
divider of ``memc_gmf``. The reset pins are left out, as in ``make
timing-unit``. In the flat netlist a path between two units is a register
path of one full period, so it is timed against one period and not against
the port budgets. With two cores, synthesis took 6 min 44 s at a peak of
5.2 GB and the timing 2 min 43 s at 7.7 GB.

Gate-level simulation
---------------------

``make gls-cache`` runs the unit testbench of the tile cache at 8 sets, 4
ways and a look-ahead of 32 on its routed netlist from unknown values,
without timing. ``make gls-top`` runs one top-level test (``coloc``) from
unknown values on the synthesized ``memc_gls_small``, the converter with 8
cache sets, 4 ways and a look-ahead of 32, and ``make gls-flops`` then fails
if a flop with a reset went unknown after reset. The netlist of
``memc_gls_small`` keeps the ports of every module, so that the harness can
read the buffer manager by name. ``GLS_DUT=memc_top`` runs the same three
targets on the full-size converter.

``make gls-top`` and ``make gls-flops`` were last run at both sizes on the RTL
with the up-converter's registered done flag. ``make gls-cache`` was not repeated on
the RTL and layouts above.

Not covered
-----------

- Sign-off DRC and LVS of the GDS. The violation counts are the router's.
- A layout of the converter with the routed units as hard blocks, and with
  it the two gates of ``memc_top`` between units (the OR of the three link
  error pulses and the AND of the restart valid and ready), which no unit
  contains. Their shares of the split budgets are not laid out.
- ``memc_deint``, ``memc_nr``, ``memc_match``, ``memc_me_cand`` and
  ``memc_vec_mem`` alone. They are laid out inside the processing pass and
  the estimator.
