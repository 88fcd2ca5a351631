Timing at the slow corner
=========================

The converter runs on one 320 MHz clock, so every register-to-register path
has 3125 ps at the ASAP7 slow corner (SS, 0.63 V, 100 C). We synthesize it
unit by unit against ``syn/memc.sdc``: 50 ps of clock uncertainty, and a third
of the period taken by the far side of every input and output. Every unit
meets the clock before placement once its high-fanout nets are buffered, and
no RTL path fails.

Results
-------

Every row comes from ``make timing-unit UNIT=<unit>``, which runs ``make
synth-unit`` with the unit's settings in ``syn/units`` and then the static
timing script ``syn/netlist_timing.tcl``. The ``memc_top`` row uses the
settings of ``syn/config.mk``.

Slacks are in ps. The synthesis column is the synthesizer's own estimate of
the layout, with wires, clock tree and port buffers. The two netlist columns
come from static timing of the gate netlist with an ideal clock and no wires,
first as synthesized and then after load repair (buffers and sizes for slew
and load, as the flow adds them at placement). Only data pins are timed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size synthesized
     - Cells
     - Registers
     - Synthesis
     - Netlist
     - Repaired
     - Worst path after repair
   * - ``memc_fbm``
     - full
     - 6,044
     - 1,617
     - 4
     - 200
     - 156
     - ``req`` -> ``rsp_addr_q``
   * - ``memc_regs``
     - full
     - 8,289
     - 1,958
     - 54
     - 472
     - 472
     - ``apb_psel`` -> ``apb_prdata``
   * - ``memc_seq``
     - full
     - 67,329
     - 16,063
     - 0
     - 361
     - 363
     - ``link_apply_pic`` -> ``link_err_pulse``
   * - ``memc_axi_rd``
     - full
     - 7,980
     - 1,707
     - 4
     - 235
     - 235
     - ``cmd`` -> ``cmd_ready``
   * - ``memc_axi_wr``
     - full
     - 7,394
     - 1,609
     - 43
     - 283
     - 283
     - ``cmd_valid`` -> ``cmd_ready``
   * - ``memc_tile_cache``
     - 16 sets, 8 ways
     - 40,001
     - 6,968
     - 4
     - 534
     - 543
     - ``u_reach/u_look_fifo`` read pointer -> ``u_tags/rank_q``
   * - ``memc_in_writer``
     - full
     - 68,027
     - 17,819
     - 8
     - 71
     - 701
     - ``u_link/u_own`` read pointer -> ``u_link/link_stats_o``
   * - ``memc_upconv``
     - full, four read clients
     - 427,314
     - 73,116
     - 114
     - -115
     - 746
     - ``cmd`` -> ``u_vecread/issue_left`` (tile count of the picture)
   * - ``memc_match``
     - full
     - 75,733
     - 14,558
     - 324
     - 1,137
     - 1,137
     - ``rd_ready`` -> ``u_fetch/u_desc_fifo`` store
   * - ``memc_me_cand``
     - full
     - 5,179
     - 1,091
     - 605
     - 834
     - 834
     - ``res`` -> ``u_select/bank``
   * - ``memc_vec_mem``
     - full
     - 12,139
     - 3,096
     - 120
     - 395
     - 395
     - ``wr_ready`` -> ``u_write/cmd_addr``
   * - ``memc_vpost``
     - full
     - 33,936
     - 8,577
     - 43
     - 256
     - 392
     - ``rd_ready`` -> ``u_fetch/bwd_addr``
   * - ``memc_gmf``
     - full
     - 19,535
     - 4,814
     - -3
     - 235
     - 277
     - ``sum_dx`` -> ``sum_dx``
   * - ``memc_deint``
     - full
     - 18,757
     - 6,173
     - 990
     - 951
     - 951
     - ``in_beat`` -> ``edge_1``
   * - ``memc_nr``
     - full
     - 7,172
     - 2,083
     - 84
     - 243
     - 266
     - ``cfg`` -> ``raw_gain_4``
   * - ``memc_proc``
     - 16 sets in each cache
     - 184,284
     - 42,762
     - 28
     - 591
     - 758
     - ``u_reach/u_look_fifo`` read pointer -> ``u_tags/rank_q``
   * - ``memc_cadence``
     - full
     - 10,699
     - 1,746
     - 0
     - 414
     - 414
     - ``avg_prev`` -> ``jump_prev``
   * - ``memc_dec_link``
     - full
     - 1,995
     - 536
     - 1,083
     - 1,209
     - 1,209
     - ``cad_dec`` -> ``link_decision_o`` (stale-decision compare)
   * - ``memc_top``
     - full
     - 1,126,033
     - 224,959
     - -70
     - -681
     - 483
     - ``apb_psel`` -> ``apb_prdata``

The ``memc_tile_cache`` row was timed again after the cache fill and raster
addresses were copied per macro group, and its cell and register counts are
those of the first run. In ``memc_top`` the synthesis estimate is negative only
at the boundaries of the kept tag modules (the look-ahead set of the processing
pass's caches, -70 ps), where the estimate splits the budget between the
modules. The flat netlist meets the clock on those paths after load repair.

The estimator, post-processing, processing, cadence and decision link rows were timed after those units were written. The up-converter was timed again with its four read clients, so its vector and co-located readers are in its row, and again after the read addresses of the cache banks were given registers of their own. Its netlist as synthesized fails only on those address nets into the macro field, and meets the clock after load repair, where the worst path is the multiply of the picture's tile count from the command. The row was timed last after the way-state look-up of the tile cache was pipelined. Its synthesis estimate is now 114 ps, against -39 ps for the netlist of the fourth layout (Deep clock trees, below), which has 5,234 more cells. The fitter's estimate misses the clock by 3 ps on the remainder of its shift-subtract divider, while its netlist meets it with 277 ps after repair. The processing pass is timed with 16 sets in each of its three caches, as the tile cache row is.

The ``memc_seq`` row was timed again with film processing and the shared buffer take module. Its worst path runs from the stripe link's apply input through the capture side to the link error output. The ``memc_regs`` row was timed last with the processing and cadence registers, the three interrupt causes of the detector and refusal rule 4 with the output delay. Its synthesis estimate is now worst on the pixel count of the refusal check (54 ps). The ``memc_top`` row was timed last with every unit of the converter, the estimator, post-processing, the up-converter's readers, the processing pass with its three full-size caches of 128 sets, the cadence detector and the decision link included. As synthesized, 4,608 endpoints fail, all on the nets of the macro fields as in the up-converter's row, and after load repair every endpoint meets the clock. The worst path is then the APB read mux (483 ps).

The synthesizer gives spare time back as area, so an estimate of a few ps
means the clock is met and not that the unit is marginal. The netlist slack is
the figure to compare between units.

Worst paths
-----------

The table lists the three worst groups of paths per unit after load repair,
with the RTL that sets their depth.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Path
     - Logic
   * - ``memc_fbm``
     - 156
     - ``req`` -> ``rsp_addr_q``
     - class decode, free-slot pick, slot times stride pages (3 by 20 bits), 40-bit add of the ring base
   * -
     - 457
     - ``req`` -> ``state_q``
     - request decode and slot state update
   * -
     - 540
     - ``req`` -> ``retired_q``
     - request decode and retire update
   * - ``memc_regs``
     - 488
     - ``in_done_valid`` -> ``in_count_q``
     - 32-bit event counter
   * -
     - 691
     - ``apb_psel`` -> ``apb_prdata``
     - register read multiplexer, input to output
   * -
     - 763
     - ``out_sent_valid`` -> ``out_count_q``
     - 32-bit event counter
   * - ``memc_seq``
     - 959
     - ``pend_valid`` -> ``capture_en``
     - input to output
   * -
     - 971
     - ``cap_done`` -> ``in_done_sad_prev``, ``in_done_sad_same``
     - input to output
   * -
     - 1097
     - ``state_q`` -> ``apply_valid``
     - state decode
   * - ``memc_axi_rd``
     - 235
     - ``cmd`` -> ``cmd_ready``
     - page-crossing sum of each command, budget compare, arbitration, input to output
   * -
     - 1063
     - ``cmd`` -> ``head_q``
     - granted command into the AR head
   * -
     - 1146
     - ``cmd`` -> ``reserved_q``
     - burst budget
   * - ``memc_axi_wr``
     - 283
     - ``cmd_valid`` -> ``cmd_ready``
     - arbitration and budget, input to output
   * -
     - 929
     - ``cmd_valid`` -> ``reserved_q``
     - burst budget
   * -
     - 996
     - ``cmd_valid`` -> ``g_split[].u_split_fifo``
     - split FIFO push
   * - ``memc_tile_cache``
     - 587
     - ``u_reach/u_look_fifo`` -> ``u_tags/rank_q``
     - set read of the way state, eight tag compares, oldest idle way, LRU rank update
   * -
     - 635
     - ``u_reach/u_look_fifo`` -> ``u_tags/use_q``
     - the same look-up into the use counts
   * -
     - 875
     - ``u_reach/u_look_fifo`` -> ``u_tags/tag_q``
     - the same look-up into the tag write
   * - ``memc_in_writer``
     - 701
     - ``u_link/u_own`` -> ``u_link/link_stats_o``
     - FIFO head and upstream slot, saturating sums of SAD and histogram bins
   * -
     - 795
     - ``s_vid_tvalid`` -> ``s_vid_tready``
     - input to output
   * -
     - 856
     - ``u_stats/u_geom`` -> ``u_stats/rd_cmd``
     - read command address from the geometry FIFO
   * - ``memc_upconv``
     - 737
     - ``u_cache.u_reach/u_look_fifo`` -> ``u_cache.u_tags/rank_q``
     - as in ``memc_tile_cache``, with 128 sets
   * -
     - 748
     - ``u_cache.u_reach/u_look_fifo`` -> ``u_cache.u_tags/use_q``
     - as in ``memc_tile_cache``, with 128 sets
   * -
     - 868
     - ``u_cache.u_issue/read_ptr`` -> ``u_cache.u_issue/mem_cmd``
     - miss queue head into the read command
   * - ``memc_top``
     - 736
     - ``apb_psel`` -> ``apb_prdata``
     - register read multiplexer, input to output
   * -
     - 792
     - ``s_vid_tvalid`` -> ``s_vid_tready``
     - input to output
   * -
     - 796
     - ``u_upconv`` cache look-up -> ``u_tags/use_q``
     - as in ``memc_upconv``

In ``memc_top`` the sequencer drives the buffer manager request from
``u_seq/state_q`` without a register. That path ends at ``u_fbm/rsp_addr_q``
with 873 ps to spare, so the unit-level budget of a third of the period at
``req`` is pessimistic there.

Nets that need buffers
----------------------

The first run showed nets driven by one cell into very large loads. The fill
address of the tile cache (``head.set`` and ``head.way`` of the fill-order
FIFO) drove the write address of all 384 data macros of a cache and the tag
state, 389 pins on one bit, at -17,487 ps before buffering. The raster's line
buffer addresses drove 75 macros at -8,903 ps. Both now have a registered copy
per macro group: every bank of the cache has its own write enable and address
(24 macro pins per bit), and every macro column of the raster its own enables
and addresses (15 macros). Their paths have more than 2 ns of slack before
buffering.

The read address of the cache's data banks came from the descriptor head
through the per-bank read multiplexers and reached 96 macro pins per bit, 32
nets in ``memc_upconv`` at -614 ps before buffering. Every bank now takes its
read address from a register of its own (24 macro pins per bit). The head
descriptor is held in a register in front of the descriptor FIFO, so the head
and window row of the next cycle are known and the bank addresses are loaded
one cycle ahead. The cache's timing at its ports and its window latency are
unchanged, and the unit testbenches give the same cycle counts as before.
``memc_upconv`` was timed again after this change. Its netlist as synthesized
now fails only from these registers to their 24 macro pins, at -115 ps before
buffering, and meets the clock after load repair.

Full design
-----------

The way state of ``memc_tile_cache_tags`` is built from flops, and its tag
array (128 sets by 96 bits) is over the default memory limit of 4096 bits, so
``syn/config.mk`` raises ``SYNTH_MEMORY_MAX_BITS`` to 16384. With it the whole
design synthesizes (the row ``memc_top`` above). In the last run, ``make
synth`` gave 1,220,983 cells, 234,522 of them registers, in 14 minutes with a
peak of 6.4 GB, at a load of about 28 on the 8 cores of the machine. By the
synthesizer's own rough count, 47 % of the gates come from the way state of
the five full-size tile caches (``memc_tile_cache_tags``). At floorplan the
design has 1,217,339 standard cells and 1,829 macros, and the macros hold
516,271 um² of the 696,117 um² of cell area (74 %). In ``memc_in_writer`` the 54
macros hold 63 % of the area, and in ``memc_upconv`` the 879 macros hold 80 %.

Layout
------

Every unit is taken through the stock OpenROAD-flow-scripts flow for ASAP7,
with the router in place of OpenROAD, from its synthesized netlist to GDS. The
settings are those of ``syn/config.mk`` and the unit's file in ``syn/units``,
which also names the unit's own SDC. Setup and hold are repaired and reported
at both corners of the platform, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
25 C). ``make pnr-unit UNIT=<unit>`` runs one unit, and ``make layout-report``
writes the table below from the flow's reports.

The unit settings differ from ``syn/memc.sdc`` and ``syn/config.mk`` in
these ways:

- Ports are timed against a virtual clock with 40 ps of source latency. Once
  the tree is built, our own flops see their leaf latency (65 to 84 ps at BC in
  ``memc_fbm``, ``memc_regs``, ``memc_axi_rd``, ``memc_cadence`` and
  ``memc_gmf``), while a port timed against the ideal clock would launch at
  0 ps. Every input would then need hold buffers for that latency, which a
  neighbour on the same tree never needs.
- Hold has 20 ps of uncertainty and setup 50 ps. Hold is timed on one edge
  with the tree propagated, so jitter and estimated skew drop out. With 50 ps
  on hold as well, ``memc_vpost`` took 24,900 hold buffers in 34,000 cells,
  and with 20 ps it takes 8,364.
- ``memc_axi_wr`` is filled to 20 % instead of 40 %, because its 2,912 pins
  need a die perimeter of about 280 um.
- In ``memc_upconv``, ``memc_proc`` and ``memc_me`` the clock tree is
  hundreds of ps deep, and 40 ps of port latency made every input miss hold
  after the tree (by up to 858 ps in ``memc_upconv``). In these units
  ``syn/port_latency.tcl`` runs once the tree is built. It takes the register
  clock pin at the median insertion delay of the slow corner and moves every
  port delay onto the real clock, measured from that pin
  (``-reference_pin``), so that each corner gets the latency of its own tree.
  The setup and hold repair of the clock tree step runs after this
  (``PORTS_FROM_TREE`` and ``SKIP_CTS_REPAIR_TIMING`` in the unit settings).
  ``memc_top`` is set up the same way, with the virtual port clock in its own
  SDC.

Hold is repaired with a target of 20 ps (``HOLD_SLACK_MARGIN``), 50 ps in
``memc_me`` (Deep clock trees, below), and ``syn/cts_hold.tcl`` repeats the repair after the clock tree with a buffer
limit of 60 % of the cells instead of the flow's 20 %. ``syn/final_corners.tcl``
writes the worst slack and the failing endpoints per corner into
``6_corners.rpt``, which the table reads. The router stops after 12 passes.
``syn/macro_pins.tcl`` blocks M5 over the pins of every macro before
placement (Macro pins, below).

Results
~~~~~~~

Slacks are in ps, areas in um². A unit whose routing has shorts is refused by
extraction, and its final timing then comes from global-route parasitics (the
column Wires). DRC counts the router's violations, and the next column those
of them that lie within 0.3 um of a macro's vertical edge. Wall time and peak
memory are those of the flow alone, on two cores of a shared machine.

The row ``memc_tile_cache_small`` is the tile cache at the size of its unit
testbench ``tb_memc_tile_cache_small``, from the same settings:
``make pnr-unit UNIT=memc_tile_cache UNIT_PARAMS="Ways 4 Sets 8 Lookahead 32"
UNIT_RUN=memc_tile_cache_small``. The row ``memc_tile_cache_sets16`` is the
tile cache with 16 sets of 8 ways (``UNIT_PARAMS="Sets 16 Ways 8"``,
``UNIT_RUN=memc_tile_cache_sets16``). The table was written with ``make
layout-report LAYOUT_UNITS="..."`` naming every unit of the table.

.. layout table begin

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Wires
     - Cells
     - Cell area
     - Macros
     - Macro area
     - Utilization
     - DRC
     - DRC at macro edges
     - Antenna
     - Wall time
     - Peak memory
   * - ``memc_regs``
     - full
     - 601
     - 30
     - 811
     - 19
     - extracted
     - 13,325
     - 1,664
     - 0
     - 0
     - 52 %
     - 0
     - 0
     - 0
     - 3 min
     - 0.4 GB
   * - ``memc_fbm``
     - full
     - 556
     - 23
     - 1321
     - 19
     - extracted
     - 7,715
     - 1,098
     - 0
     - 0
     - 44 %
     - 0
     - 0
     - 0
     - 2 min
     - 0.4 GB
   * - ``memc_axi_rd``
     - full
     - 235
     - 44
     - 640
     - 20
     - extracted
     - 13,356
     - 1,468
     - 0
     - 0
     - 54 %
     - 0
     - 0
     - 0
     - 2 min
     - 0.4 GB
   * - ``memc_axi_wr``
     - full
     - 460
     - 31
     - 749
     - 21
     - extracted
     - 12,989
     - 1,437
     - 0
     - 0
     - 28 %
     - 0
     - 0
     - 0
     - 2 min
     - 0.4 GB
   * - ``memc_cadence``
     - full
     - 527
     - 53
     - 1592
     - 20
     - extracted
     - 15,340
     - 1,885
     - 0
     - 0
     - 49 %
     - 0
     - 0
     - 0
     - 2 min
     - 0.4 GB
   * - ``memc_gmf``
     - full
     - 231
     - 42
     - 1687
     - 18
     - extracted
     - 24,430
     - 3,325
     - 0
     - 0
     - 45 %
     - 0
     - 0
     - 0
     - 1 min
     - 0.5 GB
   * - ``memc_seq``
     - full
     - 177
     - 35
     - 608
     - 19
     - extracted
     - 94,463
     - 12,773
     - 0
     - 0
     - 49 %
     - 0
     - 0
     - 0
     - 9 min
     - 1.4 GB
   * - ``memc_vpost``
     - full
     - 336
     - 37
     - 1255
     - 18
     - extracted
     - 51,522
     - 6,415
     - 17
     - 4,775
     - 45 %
     - 0
     - 0
     - 0
     - 2 min
     - 0.9 GB
   * - ``memc_in_writer``
     - full
     - 256
     - 42
     - 672
     - 12
     - extracted
     - 132,080
     - 15,716
     - 54
     - 17,680
     - 47 %
     - 0
     - 0
     - 0
     - 25 min
     - 2.0 GB
   * - ``memc_tile_cache``
     - full
     - 378
     - 63
     - 1265
     - 16
     - extracted
     - 348,706
     - 37,156
     - 386
     - 108,426
     - 43 %
     - 0
     - 0
     - 0
     - 16 min
     - 5.1 GB
   * - ``memc_tile_cache_sets16``
     - ``Sets 16 Ways 8``
     - 627
     - 67
     - 1415
     - 17
     - extracted
     - 66,699
     - 7,996
     - 50
     - 14,045
     - 43 %
     - 0
     - 0
     - 0
     - 34 min
     - 1.5 GB
   * - ``memc_tile_cache_small``
     - ``Ways 4 Sets 8 Lookahead 32``
     - 874
     - 63
     - 1524
     - 13
     - extracted
     - 65,360
     - 7,426
     - 48
     - 13,483
     - 44 %
     - 0
     - 0
     - 0
     - 10 min
     - 1.4 GB
   * - ``memc_me``
     - full
     - 1310
     - 67
     - 1685
     - 37
     - extracted
     - 166,053
     - 19,366
     - 90
     - 25,281
     - 45 %
     - 0
     - 0
     - 0
     - 9 min
     - 2.7 GB
   * - ``memc_upconv``
     - full
     - 340
     - 25
     - 734
     - 8
     - extracted
     - 736,517
     - 78,702
     - 879
     - 246,908
     - 42 %
     - 0
     - 0
     - 0
     - 147 min
     - 11.8 GB
   * - ``memc_proc_sets8``
     - ``Sets 8``
     - 906
     - 22
     - 1542
     - 14
     - extracted
     - 251,222
     - 30,796
     - 165
     - 46,348
     - 42 %
     - 0
     - 0
     - 0
     - 19 min
     - 4.0 GB

.. layout table end

Every unit in the table routes with no violation and no antenna fault, and
meets setup and hold at both corners with extracted parasitics. The rows of
the units without macros are from the earlier run, because the macro pin
blockage leaves a unit without macros unchanged. ``memc_cadence`` was run
again after its command ready was held low in reset, and ``memc_seq`` after
the shared buffer take module was added. The rows of
``memc_vpost``, ``memc_in_writer``, the two sizes of ``memc_tile_cache``,
``memc_me``, ``memc_upconv`` and ``memc_proc_sets8`` were run with the blockage. The rows of
``memc_tile_cache_small``, ``memc_me`` and ``memc_proc_sets8`` are from the
last runs, made from the RTL with the pipelined way-state look-up of the tile
cache and the moving probe lattice of the estimator, and are the layouts of
the equivalence table below. ``memc_upconv`` was made from the RTL before the
look-up change. The wall times were measured while the machine carried a
load of 10 to 32 on 8 cores, so they are longer than on a quiet machine. The
worst hold slacks at BC are 8 ps in ``memc_upconv``, 12 ps in
``memc_in_writer``, 13 ps in ``memc_tile_cache_small`` and 14 ps in
``memc_proc_sets8``, positive but below the repair target of 20 ps.
``memc_upconv`` ran on three cores instead of two.

``memc_tile_cache`` at full size (128 sets of 8 ways, 386 macros) was laid
out for the first time from the RTL with the pipelined way-state look-up. It
routes with no violation in 16 minutes at a peak of 5.1 GB, on a machine that
was otherwise quiet, and meets setup and hold at both corners with extracted
parasitics. The look-up is no longer among its worst paths: after placement,
with an ideal clock, the worst setup path ran from the fill-order FIFO
(``u_fill/u_order_fifo``) to the read command (``u_issue/mem_cmd``) with
+587 ps at WC, where the look-up had missed by 119 ps in ``memc_upconv``
before the change. Its hold slack at BC, 16 ps, is below the repair target.
An earlier run of the same unit, on a machine with a load of about 30, was
stopped in detailed routing at the memory share it had.

Buffer manager hold
~~~~~~~~~~~~~~~~~~~

The earlier layout of ``memc_fbm`` missed hold at BC by 6.3 ps at 49
endpoints. Our first run through ``make pnr-unit``, still with 50 ps of hold
uncertainty, missed by 6.7 ps at 362 endpoints, all from register to register.
The worst were the loops of the enable flops of the picture and hold tables
(``pic_q``, ``hold_q``) through their own input multiplexers, two cells long.
After the clock tree 2,520 endpoints missed hold, and the flow's repair
stopped at its limit of 1,385 buffers. The second repair in
``syn/cts_hold.tcl`` added 1,935 buffers and closed hold with 19 ps to spare at
BC, still with 50 ps of uncertainty. No RTL was changed. The row above is
with 20 ps of hold uncertainty, where the clock tree step adds 440 hold
buffers instead of 3,380.

Macro pins
~~~~~~~~~~

The LEF views of the platform's ``fakeregfile_128x64`` and
``fakeram7_256x256`` place every signal pin (24 by 24 nm on M4) at one
vertical edge of the macro, 24 nm from the end of the macro's own M4 power
strap at the same height. The router reached many of these pins with a via
from M5 placed on the M5 track next to the pin centre. The M4 enclosure of
that via reaches 4 nm past the inner end of the pin, so the gap to the strap
drops to 20 nm, below the end-of-line spacing of M4. The M5 jogs of
neighbouring pins, all in the same column, then shorted each other. In the
last run this left 2,742 to 5,958 violations per unit, about 98 % of them
within 0.3 um of a macro edge.

``syn/macro_pins.tcl`` (the flow's ``POST_PDN_TCL``) now places a routing
blockage on M5 over each column of macro pins, 36 nm wider than the pins on
either side and 48 nm longer at both ends. The pins are then reached on M4
from outside the macro, and the first via lands clear of the pin. The
placement of the macros is not changed, and their pins were already on the M4
track grid. With the blockage every unit with macros that was run routes
with no violation (table above): ``memc_vpost``, ``memc_in_writer``, the tile
cache at 8 sets of 4 ways and at 16 sets of 8 ways, ``memc_me`` and
``memc_proc`` at 8 sets.

Deep clock trees
~~~~~~~~~~~~~~~~

The first layout of ``memc_upconv`` (full size, 679,129 cells and 879 macros
after placement) was stopped in the clock tree step after 44 minutes, with a
peak of 6.3 GB. Its tree has 75,243 sinks and a latency of 640 to 1,006 ps,
and against the virtual port clock of 40 ps the hold repair after the tree
started with 23,474 failing endpoints, the worst by 858 ps. After placement,
with an ideal clock, its worst register path missed setup by 119 ps at WC:
the look-up of the cache's way state, from the read pointer of the
look-ahead FIFO (``u_reach/u_look_fifo``) through the set read and the tag
compares to the use counts (``u_tags/use_q``), about 40 cells deep across the
macro field.

The ports of ``memc_upconv``, ``memc_proc`` and ``memc_me`` are now timed
against their own tree (``syn/port_latency.tcl``, Layout above). In the first run of ``memc_me``
with this port model, the reference register sat at 559 ps at WC and 315 ps
at BC, within sinks of 281 to 586 ps at WC, and the hold repair after the tree
started with 3,777 failing endpoints and added 4,524 buffers.

The second and third layouts of ``memc_upconv``, with this port model, were
stopped before the tree, in macro placement (after 24 minutes of flow) and in
global placement (after 15 minutes), the first to leave the machine to the
other units and the second because the shared disk was down to 3 GB.

The fourth layout of ``memc_upconv`` (``make pnr-unit UNIT=memc_upconv``) is
the first to pass the clock tree step. It used the RTL from before the
way-state look-up of the tile cache was pipelined. The netlist has 432,528
cells and 879 macros at floorplan, in a core of 773,992 um². The stages took the times
below on three cores of the shared machine, at a load of 15 to 30 on its 8
cores.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
   * - Floorplan, with the flow's setup repair
     - 5.5 min
     - 3.0 GB
   * - Macro placement
     - 7.3 min
     - 2.0 GB
   * - Taps and power grid
     - 0.7 min
     - 1.5 GB
   * - Global placement, both passes and pin placement
     - 17.5 min
     - 5.2 GB
   * - Resizer
     - 3.4 min
     - 3.1 GB
   * - Detailed placement
     - 6.5 min
     - 3.3 GB
   * - Clock tree, with ``syn/cts_hold.tcl``
     - 19.8 min
     - 7.0 GB
   * - Global route, with its repair
     - 10.8 min
     - 6.7 GB
   * - Detailed routing
     - 58.2 min
     - 11.8 GB
   * - Fill, GDS and final report with extraction
     - 4.4 min
     - 6.8 GB

The tree has 73,638 sinks, 7,960 buffers and 12 to 21 levels, with a latency
of 635 to 957 ps and a skew of 322 ps at WC. It took 3.3 minutes, and the
repair in ``syn/cts_hold.tcl`` took 14.6 minutes more. The ports are timed
against ``g_picture[1].u_cache/u_tags/use_q[75][8]``, at 909 ps at WC and
528 ps at BC. With the tree propagated, 6,331 endpoints missed setup, the
worst by 282 ps on the way-state look-up of the tile cache
(``u_tags/use_q``). The setup repair met every endpoint and ended at +309 ps,
with 111,113 cells resized, 16,436 buffers added, 23,759 removed and 3,514
cones of logic rebuilt. Hold then failed at 4,152 endpoints by up to 31 ps,
and 5,311 buffers closed it to the target of 20 ps. The second hold repair of
``syn/cts_hold.tcl`` found nothing left to do. The port model thus removes
the hold problem of the first run, where 23,474 endpoints failed by up to
858 ps against the virtual port clock.

After global routing, with its own repair and global-route parasitics, no
endpoint fails. The worst setup slack is 265 ps at WC, still on the way-state
look-up (``u_reach/u_look_fifo`` read pointer to ``u_tags/use_q``), and the
worst hold slack is 20 ps at BC. That repair added 5,405 more hold buffers at
920 endpoints. The unit then has 736,517
cells (78,702 um²) beside its 879 macros (246,908 um²). The global route
left an overflow of 1,158 tracks on 1,150 edges of the grid.

Detailed routing started from 60,518 violations after its first pass, which
took 46 minutes, and had 4,917 left after the fourth, most of them M4
spacing and V6 cut spacing, 3 after the fifth and none after the sixth. The
unit routes with no violation and no antenna fault. The router leaves out of its count 84 faults
that it places among cells, supplies and blockages (the first a short on
M5), as it did in ``memc_me`` (11) and ``memc_proc_sets8`` (21). We have not
examined them. With extracted parasitics the unit meets setup by 340 ps at WC
and 734 ps at BC, and hold by 25 ps at WC and 8 ps at BC (row
``memc_upconv`` in the table above). The BC hold slack is positive but below
the repair target of 20 ps, as in ``memc_proc_sets8``. The flow took 147
minutes in all, with a peak of 11.8 GB in detailed routing.

The first try of this global route was killed when the machine ran out of
memory, at 5.0 GB of its own, while other layouts ran beside it. The stage
was started again from the stored clock tree result with ``PNR_CONTINUE=1``
(see ``tools/README.rst``). The figures above are those of the second try,
and the 147 minutes of the table include the 10 minutes of the first.

``memc_me`` (full size) now routes with no violation and no antenna fault.
Its earlier run ended in detailed routing with 8,555 violations and unrouted
nets. With a hold target of 20 ps it met setup at both corners and hold at WC,
but missed hold at BC by 10.5 ps at 14 endpoints with extracted parasitics.
The worst was a register into the write data of a macro of the search window
(``u_match/u_window``, bank 12). The repair after global routing had brought
these paths to 20 ps, and the incremental global route that follows it,
around the congested macro columns, took them back to -21.7 ps before
detailed routing. ``syn/units/memc_me.mk`` therefore sets the hold target to
50 ps. The unit then meets hold at BC with 31 ps and at WC with 73 ps (row in
the table above). The margin is paid in area. The clock tree step adds 34,369
hold buffers instead of 4,524, because 22,382 endpoints lie below 50 ps after
the tree against 3,777 below 20 ps, and the routed unit has 167,725 cells
instead of 131,672. Setup at WC drops from 1,218 ps to 1,142 ps. A target
between 20 and 50 ps was not tried. In this run the reference register sits at
495 ps at WC and 264 ps at BC, within sinks of 230 to 511 ps at WC.

``memc_proc`` with 8 of its 128 sets in each cache (``UNIT_PARAMS="Sets 8"``,
``UNIT_RUN=memc_proc_sets8``) was run again with the blockage and the port
model. Its reference register sits at 604 ps at WC and 333 ps at BC, within
sinks of 374 to 616 ps at WC. The hold repair after the tree started with
12,887 failing endpoints and added 15,458 buffers, where the earlier run
added about 70,000 against the virtual port clock. It now routes with no
violation in 31 minutes (peak 4.1 GB) and meets setup and hold at both
corners with extracted parasitics (row ``memc_proc_sets8`` in the table
above).

``memc_proc`` at full size (three caches of 128 sets, 470,728 cells and 595
macros in the netlist) was run once, from the RTL with the pipelined way-state
look-up, on an otherwise quiet machine (``make pnr-unit UNIT=memc_proc``,
three cores). It passed floorplan, placement and the clock tree in 13
minutes at a peak of 7.0 GB. After the tree the register paths need a period
of 2,743 ps against 3,125 ps, and the only setup failure is the recovery check
of the ``rst_n`` port at -116 ps, which the unit's SDC times with the delay of
a data input, while in the converter the unit's reset comes from a register
of the reset synchronizer. The hold repair of the tree step added 12,311
buffers. Global routing then stopped with congestion after 14 minutes
(GRT-0116): 2,193 nets must cross a channel between four data macros of the
second cache (``g_cache[1].u_cache/u_data``) that has 1,792 tracks, and 1.4 %
of the die asks for more than detailed routing can fill. The best stage of the
processing pass at full size is therefore the clock tree. The next attempt
should give the macros of each cache more room (a wider halo or channel in
macro placement, or a lower utilization) and time the reset port as a
register output. It was not run in the time.

``memc_top`` was placed flat for the first time, with the settings of
``syn/units/memc_top.mk`` (``make pnr-unit UNIT=memc_top``). They are those
of ``syn/config.mk``, with an SDC of its own that times the ports as in the
units with deep trees (``syn/units/memc_top.sdc``), and the port model of
``syn/port_latency.tcl``. The run started from the netlist of ``make synth``,
which is synthesized against ``syn/memc.sdc``. ``make pnr-unit UNIT=memc_top``
would synthesize against the unit's SDC, which differs only in the virtual
port clock and in the hold uncertainty. The core is 1,741,125 um², filled to
40 %.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
   * - Floorplan, with the flow's setup repair
     - 9.9 min
     - 8.0 GB
   * - Macro placement
     - 26.4 min
     - 4.6 GB
   * - Taps and power grid
     - 4.4 min
     - 3.6 GB
   * - Global placement without pins, and pin placement
     - 4.9 min
     - 2.5 GB
   * - Global placement, stopped (first attempt, timing-driven)
     - 6.5 min
     - 7.4 GB
   * - Global placement (second attempt, wire length)
     - 3.9 min
     - 7.4 GB
   * - Resizer
     - 2.6 min
     - 8.1 GB
   * - Detailed placement, result not written
     - 2.4 min
     - 8.4 GB

The first attempt used the stock placement settings. Its timing-driven global
placement was stopped by hand after 6.5 minutes, at 7.4 GB and an overflow of
0.30 at iteration 80, because the machine had less than 2 GB of memory left
while ``memc_upconv`` and the layouts of other units ran beside it.

The second attempt places for wire length alone (``GPL_TIMING_DRIVEN = 0``),
with timing repaired from the resizer step on, and goes on from the stored
pin placement of the first (``PNR_CONTINUE=1``). Its global placement reached
an overflow of 0.17 at iteration 120 in about 6.7 minutes at 4.6 GB, and
there its memory rose to 6.9 to 7.4 GB. It was started five times beside the
global and detailed routing of ``memc_upconv`` (5.0 to 7.5 GB), and every start
was stopped: three when the machine had less than 1.8 GB free (two of them
before iteration 120), and two at iteration 120, when our two layouts
together came to the 14 GB that we had for them. One of these starts ran
without the routability mode (``GPL_ROUTABILITY_DRIVEN = 0``), and its memory
rose at the same point, so that mode is kept. The sixth start, once
``memc_upconv`` had finished, placed the design in 3.9 minutes (155
iterations, overflow 0.099, peak 7.4 GB; the time in the table). After global
placement, with an ideal clock and before any repair, the worst register path
misses setup by 22,225 ps at WC, from ``u_axi_rd/live_q`` on a net that is not
yet buffered, and the reset misses its recovery checks by up to 19.7 ns. The resizer then fixed
55,552 slew and 13,455 load violations with 168,295 buffers on 50,088 nets.

After detailed placement, still with an ideal clock, the worst register path
misses setup by 2,521 ps at WC. It runs from the read pointer of the
ownership FIFO of the stripe link (``u_capture/u_link/u_own``) to
``u_capture/u_link/link_stats_o`` and arrives at 5,566 ps, almost all of it
in buffers and wire. The same path meets the clock by 701 ps in the netlist of
``memc_in_writer`` alone (table above), so in the flat placement its loads lie
far apart. Detailed placement wrote its reports, but the shared disk was full
when it came to write its result, so the run stopped there, before the clock
tree step. We then removed the stored stages of ``memc_top`` to give the disk
back.

The best stage of ``memc_top`` is therefore detailed placement, with the
timing above from an ideal clock. It reached neither the clock tree nor
routing, and its slack at the two corners after a tree is not known. From
global placement on it needs 7.4 to 8.4 GB, so it can run only where no other
large layout runs beside it. Both attempts used the RTL from before the way-state
look-up of the tile cache was pipelined and before the reset synchronizer
was added. A hierarchical layout, with the routed units as hard blocks
(abstract LEF and timing models written from their final layouts), was not
tried, because ``memc_proc`` has not been placed at full size.

Equivalence
~~~~~~~~~~~

``make equiv-unit UNIT=<unit>`` proves the routed netlist of a unit equal to
its RTL, with the macros as black boxes compared at their pins. It runs two
checks, and both must pass:

- The RTL against the synthesized netlist that the layout started from,
  guided by the inner stages of that synthesis. This check runs one way:
  after two cycles of reset, every power-up of the netlist acts as one of the
  RTL. Registers without a reset power up unknown in the RTL, and synthesis
  ties some of them to a constant, so the two-way check cannot pass.
- The synthesized netlist against the routed one, from the first cycle, with
  each register paired to the register of the same name. The layout keeps
  the registers of the synthesis under their names and adds buffers, resizes
  cells and builds the clock tree, so this check takes seconds.

Together they show that every power-up of the routed netlist acts, after
reset, as one of the RTL. The rows of the units without macros, the
post-processor, the input writer and the tile cache at 16 sets were proved
earlier in a single check of the RTL against the routed netlist, and their
layouts were not run again. The rows of the tile cache at full size and at 8
sets, the estimator and the processing pass at 8 sets give the two checks in
this order. The full-size tile cache was laid out for the first time from the
current RTL (123 s + 8 s). The other three layouts were made again from it: ``memc_me`` with the
probe lattice offset kept in the estimation shell, and the small tile cache
and the processing pass with the way state loaded a cycle ahead. The three
were also checked before these changes, with the same result (``memc_me``
196 s + 26 s, its layout at the slacks of the layout table exactly, small
tile cache 102 s + 9 s, processing pass 213 s + 22 s).

In these four rows the x values of the RTL are taken as don't-care
(``EQUIV_X_UNITS`` in the Makefile). They come from reads past the end of a
table whose length is not a power of two, in ``memc_fifo`` (the descriptor
FIFO of the tile cache with 31 entries, the output FIFO of the de-interlacer
with 12) and in ``memc_me_cand_select`` (the candidate bank of 20 entries),
and from case selections that match no arm. Under the checker's default rule
the netlist has to agree with the RTL whatever value such an x holds, so the
checker must also show that no x reaches a compared point in any state after
reset, and that search did not end in the time. With the x taken as
don't-care the RTL allows any value there, as synthesis reads it. By reading,
each of these indexes is reset and wraps before the end of its table, or is
loaded before the entry it selects is used, so no x is reached after reset,
but no check proves that, and the case selections were not read one by one.
A netlist that differed from the RTL only where the
RTL gives x would pass. Tables of a power-of-two length, or reads guarded
against the end, would let the default rule be used again.

What had left the three checks undecided:

- The registers without a partner are the registers that synthesis merged
  with a twin, tied to a constant or removed as unread, and in
  ``memc_proc_sets8`` also those that the layout removed. In ``memc_me`` the
  983 are the difference of 20,717 register bits in the RTL and 19,734 in
  both netlists. The record of the synthesis lists 1,029 such bits (520
  merged, 268 tied to 0, 241 unread), and we did not trace the 46 that it
  counts more than the check. The hold buffers play no part, and the second
  check pairs all 19,734 registers. After the RTL change the counts are
  20,725 and 19,744. In ``memc_proc_sets8`` the
  2,250 of the undecided check were 1,932 from synthesis and 318 that the
  floorplan step removed as dead logic. After the way-state change they are
  1,835 and 318 (43,282 bits in the RTL, 41,447 synthesized, 41,129 routed).
  The second check compares every register that the routed netlist keeps,
  and passes with the 318 left out because nothing reads them.
- The open compare points follow from the x values, not from the layout. The
  RTL of ``memc_me`` against its synthesized netlist, under the default rule,
  was still undecided after 15 minutes, and passed in 182 s with the x as
  don't-care. The small tile cache under the default rule was stopped
  undecided after 11 minutes before the way-state change, and ended
  undecided at its budget of 20 minutes after it. The processing pass at
  8 sets was not run again under the default rule, and we did not find which
  x its open points in ``g_cache[2]`` depended on.

We planted faults in copies of the netlists to see that each check can fail.
An inverter of the match unit of ``memc_me`` turned into a buffer in the
routed netlist was found by the second check in 20 s. An AND gate that drives
``pass_ready`` of the small tile cache turned into an OR gate in its
synthesized netlist (before the way-state change) was found by the first
check in 578 s. An inverter of a FIFO pointer of the same netlist left the
first check undecided at its budget of 30 minutes, which also fails.

.. equiv table begin

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - x in the RTL
     - Wall time
     - Peak memory
   * - ``memc_regs``
     - equivalent
     - free
     - 15 s
     - 0.4 GB
   * - ``memc_fbm``
     - equivalent
     - free
     - 22 s
     - 0.3 GB
   * - ``memc_axi_rd``
     - equivalent
     - free
     - 12 s
     - 0.3 GB
   * - ``memc_axi_wr``
     - equivalent
     - free
     - 8 s
     - 0.3 GB
   * - ``memc_cadence``
     - equivalent
     - free
     - 24 s
     - 0.4 GB
   * - ``memc_gmf``
     - equivalent
     - free
     - 9 s
     - 0.6 GB
   * - ``memc_seq``
     - equivalent
     - free
     - 411 s
     - 2.3 GB
   * - ``memc_vpost``
     - equivalent
     - free
     - 49 s
     - 1.0 GB
   * - ``memc_in_writer``
     - equivalent
     - free
     - 143 s
     - 1.9 GB
   * - ``memc_tile_cache``
     - equivalent
     - don't-care
     - 123 s + 8 s
     - 5.7 GB, 0.7 GB
   * - ``memc_tile_cache_sets16``
     - equivalent
     - free
     - 287 s
     - 1.6 GB
   * - ``memc_tile_cache_small``
     - equivalent
     - don't-care
     - 61 s + 8 s
     - 1.7 GB, 0.2 GB
   * - ``memc_me``
     - equivalent
     - don't-care
     - 50 s + 9 s
     - 3.5 GB, 0.5 GB
   * - ``memc_upconv``
     - not run
     -
     -
     -
   * - ``memc_proc_sets8``
     - equivalent
     - don't-care
     - 129 s + 13 s
     - 5.7 GB, 0.6 GB

.. equiv table end

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls-cache`` runs the unit testbench of the tile cache
(``tb_memc_tile_cache_small``, 4 ways, 8 sets and a look-ahead of 32) on the
routed netlist of ``memc_tile_cache`` at that size, with the PDK's cell models
and our macro models, without timing. Every flop starts unknown. From the
second cycle after reset ``pass_ready``, ``blk_ready``, ``win_valid``,
``mem_valid`` and ``idle`` must be known on every cycle
(``syn/gls/memc_gls_known.sv``), and the testbench checks every window against
its model as in RTL simulation.

How it was run
--------------

Each unit has a settings file in ``syn/units`` that includes
``syn/config.mk`` and names the top, the nickname, the unit's SDC and, where
needed, its sources, top parameters and core utilization. A reduced size is
given on the command line, for example ``UNIT_PARAMS="Sets 16"`` with
``UNIT_RUN=memc_proc_sets16`` for a folder of its own. ``make synth-unit UNIT=<unit>`` synthesizes it, and ``make timing-unit
UNIT=<unit>`` also times the netlist with the router's static timing at the
slow-corner libraries of the PDK and the macros.

Since the layout runs, ``make synth-unit`` reads the unit's own SDC from
``syn/units``, while ``make timing-unit`` still times the netlist against
``syn/memc.sdc``. The rows at 16 sets of ``memc_tile_cache`` and
``memc_proc`` were made before their settings were set to full size.

Not covered:

- The reset net before placement. Its recovery checks fail before the flow
  builds a tree for it (-213 ps in ``memc_fbm``), so they were left out of
  the netlist timing. The layout times them.
- Sign-off DRC of the GDS. The counts in the table are the router's own.

The reads that could pass the end of an array (an index wider than its
table) in ``memc_axi_rd``, ``memc_seq``, ``memc_regs`` and ``memc_in_tiler``
were made provably in range, and ``make elab`` no longer reports them.
