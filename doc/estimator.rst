Estimator design
================

The estimator runs one pass at a time, forward then backward, for every picture that the sequencer schedules. It is four modules. ``memc_me`` is the pass shell that the sequencer talks to. It splits each command into a command for the candidate generator ``memc_me_cand``, the match engine ``memc_match`` and the vector memory ``memc_vec_mem``, and reports done when the last row of the field has been written. The arithmetic of every step is that of the interface specification (Motion estimation). The types are in ``memc_pkg``.

.. code-block:: text

   seq --me_cmd--> memc_me --cand_cmd--> memc_me_cand <--neigh-- memc_vec_mem <--> AXI rd 6, wr 1
                      |                      |    ^                  ^
                      |                 cand |    | res              | result
                      |                      v    |                  |
                      +----match_cmd---> memc_match <--> AXI rd 5    |
                                             memc_me_cand -----------+

Block period
------------

The match engine takes one candidate per cycle and returns one SAD per candidate, in issue order, a fixed number of cycles later. The candidate generator issues the 18 candidates of block *n* that do not depend on block *n*-1 (ahead, its twelve probes, the three temporal, zero and parametric), then waits for the result of block *n*-1, then issues the previous-block candidate and its update, with ``last`` on the second. The independent candidates of block *n*\+1 follow at once and fill the pipeline while block *n* is in flight. The block period is therefore the time from the issue of a block's last candidate to its result plus two cycles, and never less than 20. The match latency is shorter than 18 cycles, so the period is 20 cycles whenever the match engine takes a candidate in every cycle. Every candidate of a block is issued before any of the next block.

Convergence after a cut
-----------------------

After a cut the temporal candidates and the parametric vector are zero, and the spatial candidates carry whatever the first blocks found. A block finds its true vector only when one of its probes lands close enough that the SAD there beats the incumbent. On detailed content that means within two or three pixels, because the SAD of an 8x8 block of the decimated plane falls toward the true vector only within a few pixels of it, and elsewhere it is about as high as at any wrong vector. This is why each block takes six lattice entries with both signs, two of them at half and two at a quarter of the lattice spacing, and why probes are taken relative to the ahead vector, so that a block that is already close looks near its own neighbourhood.

Once one block holds the true vector, the previous-block and ahead candidates carry it along its row and into the rows below within the same pass, and the parametric candidate carries it across the picture once the fit holds. Upward it moves only through the temporal candidate below, one block row per picture.

A false vector spreads the same way. A block whose ahead vector is false probes around that vector, so a region that takes a false vector early in a pass keeps it until one of its probes lands near the true vector. With a fixed lattice every block would try the same entries in every picture, and such a region could keep its false vector for several pictures. This happened on the first film pairs after the lock (``film_vectors``): the video pairs before the lock alternate between zero motion and a whole film frame, so the first pair of each kind starts from vectors that do not fit it. The same held for a vector that few probes reach. From a zero ahead vector only entry 1 at full scale gives 256 quarter pels vertically, and on a 128x192 picture only block 85, below the interior, tried it. The lattice therefore starts at an offset that moves on by 157 entries per picture, so a block tries other entries in each picture. ``memc_me`` keeps the offset of the last picture and clears it for a picture without temporal candidates.

Small pictures
~~~~~~~~~~~~~~

A pass tries 12 probes per block, so the chance that some block of the pass lands near the true vector grows with the number of blocks. A pass takes every lattice entry at all three scales only from 128 blocks on. With fewer than 43 blocks it leaves some entries out and takes the others at one scale each. A 128x64 picture has 32 blocks, and a pass takes 192 entries, 64 of them at a quarter of the spacing. On detailed content the convergence after a cut then depends on where these few probes land, and a false vector can hold for many pictures.

We measured this on the model with ``make me-search``. It runs twelve plane waves of 0.04 to 0.16 cycles per pixel from reset with default penalties. Every size runs the same 200 velocities, (74, 43) and 199 drawn evenly from -128 to 128 quarter pels horizontally and -64 to 64 vertically. A velocity is missed when F(6) or B(6) has fewer than 95% of its interior blocks within a quarter pel, with the interior of the top-level accuracy tests. The model's fields equal the design's in every estimation test.

.. list-table::
   :header-rows: 1

   * - Picture
     - Blocks
     - Missed at picture 6 (F, B)
     - Missed without the fit (F, B)
     - F misses that meet the target from a later picture on
   * - 128x64
     - 32
     - 45 (34, 22)
     - 75 (41, 45)
     - 33 of 34, from picture 10 (median) and 19 (last)
   * - 128x128
     - 64
     - 38 (30, 16)
     - 60 (35, 35)
     - 28 of 30, from picture 8 (median) and 19 (last)
   * - 256x64
     - 64
     - 12 (10, 3)
     - 24 (14, 11)
     - 10 of 10, from picture 11 (median) and 16 (last)
   * - 256x128
     - 128
     - 11 (10, 1)
     - 22 (12, 12)
     - 10 of 10, from picture 8 (median) and 13 (last)
   * - 384x192
     - 288
     - 6 (5, 1)
     - 20 (7, 14)
     - 5 of 5, from picture 8 (median) and 11 (last)
   * - 512x256
     - 512
     - 4 (4, 0)
     - 8 (7, 1)
     - 4 of 4, from picture 10 at the latest

Even at 512x256 the target is missed at 4 of the 200 velocities, so on this texture it holds at picture 6 for most velocities but not for all, and it is missed more often the smaller the picture.

A false vector holds for these reasons:

- On this texture the SAD of a block falls below that of wrong vectors only within about 6 quarter pels of the true vector. Block (2, 1) of F(6) at (74, 43) on 128x64 has a SAD of 312 at the true vector, 669 to 738 at 4 quarter pels from it and 1,150 to 1,258 at 8, as high as the wrong vectors that win in the passes before. The quarter-scale probes are 16 by 8 quarter pels apart, so one of them comes within 8 by 4 of any vector in its reach, and the coarser scales do so only now and then. Their reach is 128 by 64 quarter pels around the ahead vector.
- The winner of a block without a close probe is the lowest of many similar SADs. It is then offered to the rest of the region in every pass, as the previous-block and ahead candidate (penalty 0), as a temporal candidate (8) and, once the fit takes it up, as the parametric candidate (0). The probes of those blocks are taken around it.
- A true vector found in a lower row reaches the rows above only through the temporal candidate below, one block row per picture.
- A true vector more than 128 by 64 quarter pels from every vector the region holds must first be hit by a half-scale or full-scale probe. Those entries are 32 by 16 and 64 by 32 quarter pels apart, so few of them land within 6 quarter pels. On 256x128 the plane waves at (500, 0) and (-360, 180) leave F(6) wrong in every interior block, and at (-150, 90) and (0, -248) B(6) (``make figures``, ``me_sizes``).
- The fitter samples F alone, and the backward pass takes the negated fit. B therefore converges once F holds, while F gets nothing from a correct B. Without the fit feedback F and B miss about equally often. This is why a false F beside a correct B is far more common than the reverse.

At (74, 43) quarter pels per picture on 128x64 the interior blocks of F hold wrong vectors in passes 1 to 4, among them (0, 0), (1, 0), (320, 96) and (-512, -117), with SADs of 1,048 to 1,942 against 206 to 407 at the true vector. F takes (72, 43), half a pel off, in pass 5 and (73, 43) in pass 6. B holds (-60, 64) in most interior blocks in passes 2 and 3 and is within a quarter pel from pass 5. The design writes the same fields (``me_small`` in ``make test``), so the vector target is met at picture 6. The luma PSNR at alpha 32 between pictures 5 and 6 is 19.5 dB over the picture and 40.8 dB off the blocks at its edges, and with ``CONST_VEC`` at the true vector it is 26.8 dB and 43.4 dB. At this motion the PSNR of a small picture is therefore set by its edges:

- A strip of half the motion (9.25 pixels or 5.4 lines) at each edge is seen in only one of the two pictures. With true vectors this alone brings the picture down to 26.8 dB.
- The blocks whose displaced block leaves the plane seldom take the true vector, because the clamped reads raise its SAD. F(6) holds (0, 0), (2, 0), (2, 0) and (201, -37) in column 7, whose SADs at the true vector are 1,981 to 2,772 against 1,236 to 1,622 for these winners. B(6) misses in every block of row 0 and column 0.

The design follows the specification in all of this, and the misses are the limit of a search with 12 probes per block and a fit of F alone. Mending them would take more probes per block on small pictures, a second iteration of each pass, or fit samples from B as well. Each of these changes Motion estimation in the interface specification, and the first two the pass time.

Interfaces
----------

Every stream is valid/ready with the usual rules: a source holds valid and data until ready, and a transfer happens in a cycle where both are high. The results of the match engine (``res_*``) have no ready, because the candidate generator accepts one in every cycle.

``memc_me``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``me_cmd_t``
     - one pass
   * - ``done_valid``, ``done``
     - out, out
     - ``me_done_t``
     - one-cycle pulse when the pass has written and acknowledged its last row
   * - ``win_rd_*``
     - 
     - ``mem_cmd_t``, ``mem_rdata_t``
     - read client 5 (``RdMeWindow``) of the match engine
   * - ``vec_rd_*``
     - 
     - ``mem_cmd_t``, ``mem_rdata_t``
     - read client 6 (``RdMeVec``) of the vector memory
   * - ``vec_wr_*``
     - 
     - ``mem_cmd_t``, ``mem_wdata_t``
     - write client 1 (``WrMeVec``) of the vector memory

The read client ports are ``*_rd_valid``, ``*_rd_ready``, ``*_rd_cmd``, ``*_rdata_valid`` and ``*_rdata``, and the write client ports are ``vec_wr_valid``, ``vec_wr_ready``, ``vec_wr_cmd``, ``vec_wdata_valid``, ``vec_wdata_ready``, ``vec_wdata``, ``vec_wr_done_valid`` and ``vec_wr_done_err``, as on the AXI master (``memc_axi_rd``, ``memc_axi_wr``). A read client raises ``rd_valid`` only when it has room for every beat of the command, because read data has no ready.

The shell accepts a command only when all three units are idle. It computes the field bases (F at the buffer base, B at ``base + BH*VP``), the parity phase and the probe lattice offset, passes the model parameters unchanged, counts the cycles of the pass and ORs the ``err`` bits of its read data and write acknowledgements into ``done.axi_err``. The offset is set by the forward command of each picture and given to the candidate generator for both passes.

The sequencer clears ``temporal_valid`` when *s*-1 has no vectors and when *s* is decided with a cut, and the vector memory then offers zero temporal candidates without reading V(*s*-1). For a cut it also clears the fitter before the forward pass, so ``params`` is zero in both commands of *s*. It clears the fitter as well when it takes the job of a picture without a predecessor, which starts a sequence, so the first estimation of every sequence gets zero ``params`` while the pictures of the old sequence queued ahead of it keep the old fit.

``memc_me_cand``
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``cand_cmd_t``
     - one pass; ``cmd_ready`` is high while idle
   * - ``lattice_offset``
     - in
     - 8 bits
     - probe lattice entry of block 0, sampled with the command
   * - ``neigh_valid``, ``neigh_ready``, ``neigh``
     - in, out, in
     - ``me_neigh_t``
     - neighbours of each block in scan order
   * - ``cand_valid``, ``cand_ready``, ``cand``
     - out, in, out
     - ``match_cand_t``
     - candidates to the match engine
   * - ``res_valid``, ``res``
     - in, in
     - ``match_res_t``
     - SAD of each candidate, in issue order
   * - ``result_valid``, ``result_ready``, ``result``
     - out, in, out
     - ``block_vec_t``
     - result of each block in scan order
   * - ``idle``
     - out
     - 
     - no pass open

The generator derives the scan position, the update and probe indices and the parametric vector itself. In the backward pass it negates the parametric vector after rounding and clamping. It clamps every candidate and adds the penalties. The issue order within a block is ahead, the probes in index order, the three temporal candidates in index order, zero, parametric, previous block and previous block update. A block's result is sent as soon as the SAD of its last candidate has arrived.

``memc_match``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``match_cmd_t``
     - one pass; ``cmd_ready`` is high while idle
   * - ``cand_valid``, ``cand_ready``, ``cand``
     - in, out, in
     - ``match_cand_t``
     - one candidate per cycle
   * - ``res_valid``, ``res``
     - out, out
     - ``match_res_t``
     - one result per candidate, in order
   * - ``rd_valid``, ``rd_ready``, ``rd_cmd``, ``rdata_valid``, ``rdata``
     - 
     - ``mem_cmd_t``, ``mem_rdata_t``
     - read client 5
   * - ``idle``
     - out
     - 
     - no pass open and no read outstanding

The match engine fetches the grid blocks and its search window from the D buffers itself, in the meandering order, ahead of the candidates. ``cand_ready`` is low only while the window or the grid block of the offered candidate's block is not yet loaded. The pass ends after the result of the last candidate of block *BW* *BH* - 1, and no read is issued past what the pass needs.

The window must hold every sample that a block's candidates reach: 137 columns by 74 rows of the decimated plane around the block (plus or minus 64 columns and 32 rows of vector, the block, the bilinear neighbour and half a row of parity phase), with margin so the refill runs ahead of the scan. It is refilled from whole D tiles, never one DRAM read per candidate. A horizontal run of tiles in one tile row is contiguous in DRAM, so wider refills need fewer bursts. The estimation clients together may have at most 40 reads outstanding, and at a DRAM latency of 250 cycles that sets how fast the window can slide. Reads outside the plane are clamped in the window and never issued.

``memc_vec_mem``
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``vec_mem_cmd_t``
     - one pass; ``cmd_ready`` is high while idle
   * - ``neigh_valid``, ``neigh_ready``, ``neigh``
     - out, in, out
     - ``me_neigh_t``
     - neighbours of each block in scan order
   * - ``result_valid``, ``result_ready``, ``result``
     - in, out, in
     - ``block_vec_t``
     - result of each block in scan order
   * - ``rd_*``
     - 
     - ``mem_cmd_t``, ``mem_rdata_t``
     - read client 6
   * - ``wr_*``, ``wdata_*``, ``wr_done_*``
     - 
     - ``mem_cmd_t``, ``mem_wdata_t``
     - write client 1
   * - ``done_valid``, ``done_err``
     - out, out
     - 
     - one-cycle pulse when every row is written and acknowledged
   * - ``idle``
     - out
     - 
     - no pass open

The vector memory streams the temporal field of *s*-1 from DRAM ahead of the scan and keeps the rows it needs on chip (rows *by* and *by*\+1 while row *by* is scanned). It keeps the results of the row above for the ahead candidate and writes each row as one burst when its last result arrives. It offers the neighbours of block *n*\+1 only after it has received the result of block *n*-1, because the ahead candidate of the first block of a row is the second-last block of the row above. A block-row turnaround never waits on DRAM: the temporal rows of the next block row are fetched during the current one, and a row buffer is free again before it is needed.

Checks
------

Each module carries assertions on its handshakes (valid held until ready, data stable), on the block order (every candidate of a block before the next block, results in issue order) and on its counters. The match engine's pipeline latency and the block period are printed by the unit testbench and by the top-level ``me_throughput`` test.
