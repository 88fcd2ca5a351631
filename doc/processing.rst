Processing datapaths
====================

The processing pass runs every source picture through two datapath units, the de-interlacer ``memc_deint`` and the noise reducer ``memc_nr``. Both take one beat of four pixels per cycle, luma and chroma together, and never stall on their own. Their arithmetic is that of the interface specification (De-interlacer, Noise reducer), and their types are in ``memc_pkg``. The processing-pass shell ``memc_proc`` reads the windows out of its tile caches, feeds the units in block order and writes P(*s*). The units fetch nothing and keep no picture state, so the order of beats is free and every beat is computed from its own fields alone.

.. code-block:: text

   memc_proc caches --deint_in_t--> memc_deint --nr_in_t--> memc_nr --proc_beat_t--> tile writer

Progressive beats pass ``memc_deint`` as original lines, which it copies bit for bit. With noise reduction off the shell sets ``first`` on every ``nr_in_t`` beat, which passes the input unchanged, while ``memc_deint`` still sees the picture's own ``first``.

Streams and timing
------------------

Every stream is valid/ready, and a beat moves on a rising edge where both are high. A unit holds ``out_valid`` and ``out_beat`` while ``out_ready`` is low. Inside, the pipeline moves every cycle and ends in an output FIFO. A beat is accepted only when the FIFO has a place reserved for it, so ``in_ready`` comes from a register and has no path from ``out_ready``. With ``out_ready`` held high a unit takes one beat per cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pipeline stages
     - Rising edges from acceptance to the earliest output transfer
     - Beats held
   * - ``memc_deint``
     - 10
     - 11
     - 12
   * - ``memc_nr``
     - 6
     - 7
     - 8

``cfg`` is sampled by every beat as it passes the stage that needs it, so the shell changes it only while ``idle`` is high. ``idle`` is high when the unit holds no beat. Each unit is reset by ``rst_n`` alone, and while it is low and in the first cycle after it ``in_ready`` and ``out_valid`` are low.

Samples and beats
-----------------

Samples are ``store_t``, 12 bits (10.2). ``proc_data_t`` is four ``proc_pixel_t`` (``y`` in the low 12 bits, ``c`` above), pixel 0 in the low bits, and pixel *i* of a beat is column *x0* + *i* of its line, with *x0* a multiple of 4. Chroma is Cb on even columns and Cr on odd ones, as on the video ports. ``last`` is carried from input to output unchanged, for the shell to mark the end of a block or a pass.

.. list-table:: ``deint_in_t``, from the most significant field
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``upper``
     - 120
     - ``deint_line_t`` of line *u*. On an original line and on a woven line it holds that line itself
   * - ``lower``
     - 120
     - ``deint_line_t`` of line *l*, ignored on original and woven lines
   * - ``pred_upper``
     - 48
     - luma prediction *M_Y* at line *u*, columns *x0* to *x0* + 3, with the offsets of the missing pixels
   * - ``pred_lower``
     - 48
     - the same at line *l*
   * - ``pred``
     - 96
     - prediction *F_mc* of the beat's own line, luma and chroma
   * - ``original``
     - 1
     - the line is an original line of the field, or the input is progressive
   * - ``weave``
     - 1
     - the line is a missing line taken from the partner field, which ``upper`` holds
   * - ``first``
     - 1
     - the picture has no predecessor or is decided with a cut
   * - ``last``
     - 1
     - carried to the output

.. list-table:: ``deint_line_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``luma``
     - 72
     - six luma samples, columns *x0* - 1 to *x0* + 4, index 0 first, clamped to [0, *W*-1]
   * - ``chroma``
     - 48
     - four chroma samples, columns *x0* to *x0* + 3

.. list-table:: ``nr_in_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``data``
     - 96
     - input *F*, the de-interlaced or captured beat
   * - ``pred``
     - 96
     - prediction *F_mc* of the same pixels
   * - ``first``
     - 1
     - the picture has no predecessor or is decided with a cut, or noise reduction is off
   * - ``last``
     - 1
     - carried to the output

``proc_beat_t`` is ``data`` (96 bits, ``proc_data_t``) above ``last``.

De-interlacer
-------------

.. list-table:: ``memc_deint``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 
     - clock and asynchronous active-low reset
   * - ``cfg``
     - in
     - ``deint_cfg_t``
     - ``delta``, the field ``DELTA`` of ``DEINT_CTRL``
   * - ``in_valid``, ``in_ready``, ``in_beat``
     - in, out, in
     - ``deint_in_t``
     - one beat of a frame line of P(*s*)
   * - ``out_valid``, ``out_ready``, ``out_beat``
     - out, in, out
     - ``nr_in_t``
     - the de-interlaced beat with its prediction, ready for ``memc_nr``
   * - ``idle``
     - out
     - 
     - no beat in the unit

Type parameters ``in_t`` and ``out_t`` default to ``deint_in_t`` and ``nr_in_t``.

On a beat with ``original`` or ``weave`` set, ``out_beat.data`` is columns *x0* to *x0* + 3 of ``upper`` (luma entries 1 to 4 and the four chroma entries), bit for bit. Otherwise every pixel is mixed as the specification gives, with ``first`` forcing *P* = 256. ``out_beat.pred`` is ``in_beat.pred``, and ``first`` and ``last`` are passed on.

The stages are these:

1. The three direction differences and sums of every luma pixel, the chroma sum, *A* and *B*.
2. The direction choice and *A* + *B*.
3. *F_i* and ``F_i - F_mc`` for luma and chroma, and *N*.
4. Magnitudes of both differences and *D*.
5. The comparison of *N* with *D*, the leading one of *D* and the table index.
6. The table read.
7. ``N * REC[i]`` with its rounding constant.
8. The shift and the limit to 256, then the choice of *P* by ``first``.
9. ``P * |d|`` with its rounding constant for luma and chroma.
10. The shift, the sign and the sum with *F_mc*, and the copy of original and woven lines.

The reciprocal table is the module ``memc_deint_recip``, generated by ``scripts/tables/deint_recip.py``.

Noise reducer
-------------

.. list-table:: ``memc_nr``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 
     - clock and asynchronous active-low reset
   * - ``cfg``
     - in
     - ``nr_cfg_t``
     - ``gain``, ``slope`` and ``threshold``, the fields of ``NR_CTRL``
   * - ``in_valid``, ``in_ready``, ``in_beat``
     - in, out, in
     - ``nr_in_t``
     - one beat of P(*s*) before filtering, with its prediction
   * - ``out_valid``, ``out_ready``, ``out_beat``
     - out, in, out
     - ``proc_beat_t``
     - the filtered beat
   * - ``idle``
     - out
     - 
     - no beat in the unit

Type parameters ``in_t`` and ``out_t`` default to ``nr_in_t`` and ``proc_beat_t``. The motion detector window never leaves the beat, so a beat needs no neighbour.

The stages are these:

1. ``F - F_mc`` and its magnitude for every sample.
2. The detector sum *m* of every pixel.
3. ``max(0, m - THRESHOLD)``.
4. The product with ``SLOPE``, shifted, plus ``GAIN``.
5. The limit to 64, or 64 for ``first``, and ``K*|d|`` with its rounding constant.
6. The shift, the sign and the sum with *F_mc*.

Processing-pass shell
---------------------

``memc_proc`` runs one pass per ``proc_cmd_t``. It works through the 4x4 blocks of P(*s*) in raster order, block row by block row, which is also the raster order of tiles, so every 32 beats make one tile. Every block takes its vector, sends one or two cache blocks to each tile cache in use, joins the windows that come back, predicts its rows and sends its four beats through ``memc_deint`` and ``memc_nr`` to the tile writer.

.. code-block:: text

   E(s) --> vecread --vec_t--> blocks --cache_blk_t--> caches R(s), partner, P(s-1)
                                                          |
                                                          | cache_win_t
                                                          v
   P(s) <-- writer <-- memc_nr <-- memc_deint <--deint_in_t-- gather, bilinear

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Job
   * - ``memc_eroded_read``
     - records of E(*s*) in block order, read as bursts of 16 beats into a 32-beat landing FIFO, or constant records of ``CONST_VEC`` clamped to the range (zero without a predecessor). The shell takes ``bwd`` of each record, and the up-converter reads E through the same module
   * - ``memc_proc_blocks``
     - cache block positions of every block, one item per cycle, forked to the caches in use
   * - ``memc_tile_cache``
     - three instances, see below
   * - ``memc_proc_gather``
     - joins the windows of a block, predicts every window row, keeps the block and sends its beats into a 16-beat FIFO
   * - ``memc_proc_bilinear``
     - bilinear prediction of a window row, four stages
   * - ``memc_proc_writer``
     - two tile buffers, one six-beat write per tile, the acknowledgement count

The caches are those of the up-converter, each its own read client.

.. list-table:: Caches
   :header-rows: 1

   * - Cache
     - Read ID
     - Ways
     - Lines
     - Used
   * - R(*s*)
     - 8
     - ``FieldWays``
     - *H*, or *H*/2 for a field
     - always
   * - partner
     - 9
     - ``FieldWays``
     - *H*/2
     - woven fields
   * - P(*s*-1)
     - 10
     - ``PrevWays``
     - *H*
     - pictures with a predecessor

Block positions
~~~~~~~~~~~~~~~

A block at column *c* and block row *r* has *x0* = 4 *c*, and the vector (*v_x*, *v_y*) gives the offset (4 *v_x*, 4 *v_y*) in 1/16 pel. A cache window row *k* holds lines *k* and *k* + 1 from the position of its block, five luma samples, three chroma pairs and the fractions. The block sends these positions, in 1/16 pel:

.. list-table::
   :header-rows: 1

   * - Cache
     - Input
     - ``x16``
     - ``y16``
     - Window rows used
   * - P(*s*-1)
     - both
     - 16 *x0* + 4 *v_x*
     - 64 *r* + 4 *v_y*
     - 0 to 3, the prediction of block rows 0 to 3
   * - P(*s*-1), second
     - field
     - the same
     - the same plus 16 for a top field, minus 16 for a bottom field
     - 3 for a top field, 0 for a bottom field, the prediction one line outside the block
   * - R(*s*)
     - progressive
     - 16 *x0*
     - 64 *r*
     - 0 to 3, line 0
   * - R(*s*)
     - field
     - 16 (*x0* - 1)
     - 16 (2 *r* - *b*)
     - 0 and 1
   * - R(*s*), second
     - field
     - 16 (*x0* + 1)
     - 16 (2 *r* - *b*)
     - 0 and 1, luma column 3 only
   * - partner
     - woven field
     - 16 (*x0* - 1)
     - 32 *r*
     - 0

``cx16`` is half of ``x16`` for the zero-vector caches and 8 *x0* + (4 *v_x* >> 1) for P(*s*-1), as the Interpolation section gives. Field window row *m* holds the field lines 2 *r* - *b* + *m* and 2 *r* - *b* + *m* + 1, which are the lines *u* and *l* of the missing line of block rows 2 *m* and 2 *m* + 1 and the original line of the other row. The clamp of the cache gives the lines *u* and *l* at the top of a bottom field and the bottom of a top field. The two field positions give the six luma columns *x0* - 1 to *x0* + 4 of ``deint_line_t`` (columns 0 to 4 of the first and column 3 of the second), and chroma pairs 1 and 2 of the first give columns *x0* to *x0* + 3. On a missing line of block row 0 of a bottom field and of the last block row of a top field, *M_Y* beyond the block is replaced by the row inside it, because there *u* and *l* are the same original line.

Throughput
~~~~~~~~~~

Every cache sends one window per cycle, so a progressive block takes four cycles and a field block eight, and the shell keeps up with either. The gather joins the windows of all caches in use in the same cycle, and a block joins only when its four beats have room in the output FIFO, so nothing after the join stalls. ``memc_deint``, ``memc_nr`` and the writer take a beat per cycle, and the writer sends six beats per 32 it takes. The E reader sends one beat per eight blocks. The caches hide DRAM latency as in the up-converter, with 128 cache blocks of lookahead, which is 64 field blocks.

With every block four or eight cycles, a 3840x2160 picture takes about 2.08 M cycles and a 1920x1080 frame made from fields about 1.04 M cycles, plus the latency of the first reads and the last writes.

Ports
~~~~~

.. list-table:: ``memc_proc``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 
     - clock and asynchronous active-low reset
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``proc_cmd_t``
     - one pass, ``cmd_ready`` is high while no pass runs
   * - ``done_valid``, ``done``
     - out
     - ``proc_done_t``
     - one-cycle pulse when every tile write of the pass is acknowledged and the units are idle, with the picture number, the AXI error of any read or write of the pass and the cycles from the command
   * - ``rd_valid``, ``rd_ready``, ``rd_cmd``
     - out, in, out
     - ``cmd_t`` [4]
     - read clients 0 to 3 are IDs 8 to 11 (``RdProcCur`` to ``RdProcVec``)
   * - ``rd_rdata_valid``, ``rd_rdata``
     - in
     - ``rdata_t``
     - read data with one valid per client, no ready
   * - ``wr_valid``, ``wr_ready``, ``wr_cmd``
     - out, in, out
     - ``cmd_t``
     - write client ``WrProc``, one six-beat command per tile
   * - ``wdata_valid``, ``wdata_ready``, ``wdata``
     - out, in, out
     - ``wdata_t``
     - write beats, offered only after their command has been accepted
   * - ``wr_done_valid``, ``wr_done_err``
     - in
     - 
     - one acknowledgement per command
   * - ``busy``
     - out
     - 
     - a pass runs

Parameters are ``Cfg``, ``Sets`` (``Cfg.CacheSets``), ``PrevWays`` (``Cfg.CacheWays``), ``FieldWays`` (4, the fewest ways the cache accepts) and the types ``cmd_t``, ``rdata_t`` and ``wdata_t``. The fields of ``proc_cmd_t`` are those of the picture's context: sizes, ``interlaced`` and ``bottom`` of *s*, ``first``, ``weave``, ``nr_enable``, ``vec_const`` and ``const_vec``, ``deint_cfg_t`` and ``nr_cfg_t``, and the bases of R(*s*), the partner, P(*s*-1), E(*s*) and P(*s*). ``first`` is set for a picture without a predecessor and for one decided with a cut, and then P(*s*-1) and E(*s*) are not read. ``weave`` is set only for a field whose partner has the opposite parity. Bases that the pass does not read are ignored.

The shell reads its command into a register, so the sequencer may change ``cmd`` after the handshake. A command is accepted only while no pass runs, and never in reset or in the first cycle after it. The caches start empty. ``rst_n`` clears the pass, every cache and FIFO and the write count, so a pass stopped by reset is started again from its command. An AXI error response sets ``done.axi_err``, and the data is used as returned.

Checks
------

Both units carry concurrent assertions on their streams (``in_ready`` low in reset, the output held under backpressure, the FIFO never offered a beat it has no room for) and on the invariants of the specification:

- ``memc_deint``: a beat accepted with ``original`` or ``weave`` leaves with the centre of its ``upper`` line unchanged, a mixed sample lies between its *F_i* and *F_mc*, and a mixed sample of a ``first`` beat equals *F_i*;
- ``memc_nr``: every output sample lies between the input sample and its prediction, both included, and a ``first`` beat leaves unchanged.

The pipelines never stall, so a beat reaches the output FIFO a fixed number of cycles after it was accepted, and the invariant checks compare it with the input beat of that cycle.

The shell and its modules check their handshakes (commands, cache blocks, vectors and AXI requests held under backpressure) and these invariants:

- ``memc_proc``: caches that the pass does not use stay quiet, every cache is idle when a pass starts, ``weave`` comes only with a field, and ``done_valid`` is a single pulse;
- ``memc_proc_gather``: a push into the output FIFO always has room, reserved and held beats never exceed its depth, window rows arrive in slot order and every prediction belongs to the window row of its slot;
- ``memc_eroded_read``: read data always has landing space and arrives only for an issued read, and a picture is a whole number of tiles;
- ``memc_proc_writer``: write data follows its accepted command, every acknowledgement belongs to the pass, and the ``last`` flag of every beat marks row 3 of its block.

Testbenches
-----------

``memc_deint`` and ``memc_nr`` each have a unit testbench (``make unit-deint``, ``make unit-nr``) that drives random beats under random backpressure and compares every output sample with its own reading of the arithmetic in the DPI source.

The pass testbench ``tb_memc_proc_pass`` runs whole passes of ``memc_proc`` against a DRAM responder and compares every tile of P(*s*) bit for bit with ``process_picture`` of the reference model. The responder is ``memc_tb_dram`` of ``dv/unit/common/memc_tb_pkg.sv``, which the estimator, post-processor and up-converter reader testbenches use as well. It holds the bursts, their latencies and the acknowledgements, and the testbench supplies the data and the rates of its case. With it the pass testbench does the following:

- it answers the four read clients after 1 to 250 cycles, in order per client and one beat per cycle over all of them, with at most 40 reads outstanding;
- it drops every ready at random (reads, tile writes, write beats) and delays every acknowledgement;
- it returns error responses on the clients and acknowledgements a case names, with the stored data, so the tiles still match the model only if that data is used;
- it places the buffers in random order with free pages between them, so a read outside the buffer of its client is seen.

Per pass it also checks that the clients the pass does not use stay silent, that E(*s*) is read in address order as bursts of 16 beats, that P(*s*) is written as one six-beat write per tile in raster order, that ``done`` carries the picture number, an ``axi_err`` equal to whether any error response was seen and ``cycles`` within one cycle of the pass, and that ``busy`` and ``cmd_ready`` follow the pass, with ``cmd_ready`` low in the first cycle after reset. The command is overwritten with random bits right after its handshake.

The cases of ``make unit-proc`` are these: progressive pictures with noise reduction, with and without a predecessor; fields of both parities, with and without a predecessor; woven fields; constant vectors, some with register values beyond the vector range; E(*s*) vectors at the ends of the range, far past the picture edges, and random 64-bit records; widths of 64 and 3840; error responses on each read client in turn, on all of them and on the acknowledgements; a reset inside a pass with the same command again zero to two cycles after reset; heavy backpressure with a few reads outstanding; random mixes of all of these. Two cases report the cycles per block at DRAM latency 250 with every ready high. ``make unit-proc-long`` adds a 3840x2160 progressive pass and a 1920x1080 frame from fields and checks them against their budgets.

``make unit-proc-nr-drift`` feeds 256 progressive pictures of a static 256x128 texture, each with its own Gaussian noise of sigma 4 steps of 10 bits, drawn in the testbench's C++ from a fixed seed. Every P(*s*) written by the pass is read back as P(*s*-1) of the next pass, with ``NR_ENABLE``, ``VEC_CONST`` and a zero vector and the reset values of ``NR_CTRL``. The noise power is the mean squared difference between the luma of a picture and the clean texture, in 10-bit steps, and the input has about 16.2. The drift is the largest mean difference over the 256 pictures. These figures are measured on the pass unit with its DRAM traffic, because the full converter simulates too slowly for 256 pictures.

Each test has a Verilator twin with the suffix ``-vl``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Cycles of a 3840x2160 progressive pass, DRAM latency 250
     - at most 2.1 M
     - 2,074,423
     - ``make unit-proc-long``
   * - Cycles of a 1920x1080 frame from fields, DRAM latency 250
     - at most 1.1 M
     - 1,037,637
     - ``make unit-proc-long``
   * - Cycles per block at 3840x64 and of a 1920x128 frame from fields, the same settings
     - 
     - 4.05 to 4.06 and 8.05
     - ``make unit-proc``
   * - Noise power of the 16th picture against the input, static texture with sigma 4
     - down at least 6 dB
     - down 7.93 dB (16.20 to 2.61)
     - ``make unit-proc-nr-drift``
   * - Largest mean difference from the texture over 256 pictures, luma and chroma
     - less than 0.25 of a 10-bit step
     - 0.030 and 0.028
     - ``make unit-proc-nr-drift``

Timing
------

All three units met the clock at the slow corner with the constraints used before the port budgets between units, which gave the far side of every port a third of the period. The layouts in the timing notes use the present unit constraints. Slacks are in ps, in the columns of the timing note (synthesis estimate, netlist as synthesized, netlist after load repair). ``memc_proc`` is synthesized with 16 of the 128 sets of each cache, as the cache unit is. The full-size cache of eight ways is timed within ``memc_upconv``, and the full-size caches of four ways have not been timed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Synthesis
     - Netlist
     - Repaired
     - Worst path after repair
     - Make target
   * - ``memc_deint``
     - 18,757
     - 6,173
     - 990
     - 951
     - 951
     - ``in_beat`` -> ``edge_1``
     - ``make timing-unit UNIT=memc_deint``
   * - ``memc_nr``
     - 7,172
     - 2,083
     - 84
     - 243
     - 266
     - ``cfg`` -> ``raw_gain_4``
     - ``make timing-unit UNIT=memc_nr``
   * - ``memc_proc``, 16 sets
     - 184,284
     - 42,762
     - 28
     - 591
     - 758
     - ``u_reach/u_look_fifo`` read pointer -> ``u_tags/rank_q`` of the P(*s*-1) cache
     - ``make timing-unit UNIT=memc_proc``

The worst path of ``memc_nr`` starts at the ``cfg`` port, which the constraints give a third of the period, and ends after the product with ``SLOPE``. In the shell ``cfg`` comes from a register. Most registers of ``memc_deint`` carry the prediction and the copy of the original line along the pipeline and sit in its output FIFO.
