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
