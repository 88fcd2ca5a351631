Post-processing design
======================

Post-processing is two units. ``memc_vpost`` is the pass that turns the block fields F(*s*) and B(*s*) into the eroded field E(*s*), with the statistics of the picture and the 64 samples of the fitter. ``memc_gmf`` is the global motion fitter, a small sequential datapath that takes those samples and keeps the parameters of the parametric candidate. The arithmetic of both is that of the interface specification (Vector post-processing, Global motion fitter), and the types are in ``memc_pkg``.

.. code-block:: text

   seq --vpost_cmd--> memc_vpost --sample--> memc_gmf --params--> seq (me_cmd)
                        |    ^                  ^
          AXI rd 7 <----+    +----> AXI wr 2    +---- gmf_cmd, clear from seq

The sequencer sends the fit command of *s* together with the pass command of *s*, because the pass does not end before the fitter has taken its samples. It sends no fit command for a picture without a predecessor. It pulses ``clear`` at the start of every sequence and when the estimation of a picture decided with a cut starts. No fit runs at that point, because the estimation of a picture waits for the fit of the one before.

Vector post-processing
----------------------

The pass works through E row by row, one record per cycle. A 3840x2160 picture has 518,400 records, so the pass takes about 0.52 M cycles against its budget of 0.6 M. Each E row costs three extra cycles to fill the window, and the pass a few hundred more for the first two block rows to arrive and the last bursts to be acknowledged.

- **Row fetch.** F and B rows are read one block row at a time, F row then B row, each as one command of ceil(*W*/256) beats. Read data is written straight into a row RAM (``memc_ram_1r1w``, 128 entries of 512 bits) that holds four block rows of both fields, so the client needs no landing FIFO and can keep every command in flight that it has room for. Block row *r* goes to slot *r* mod 4 and is fetched as soon as row *r*-4 is no longer needed, that is while block row *r*-2 is processed.
- **Column feeder.** For each E row the feeder walks the block columns -1 to *BW*, clamped, and sends the words of block rows *by*-1, *by* and *by*\+1 (clamped) of both fields as one column. It reads the three beats of each field into registers whenever the column crosses a beat, and a small FIFO decouples it from the window, so the refill of six beats every 16 columns costs no record.
- **Window.** Three columns of both fields give the 3x3 block neighbourhood of the block under the records. Clamping in the feeder gives exactly the clamped quadrant grid of the specification, because a median with two equal inputs returns that input.
- **Erosion pipeline.** Each record selects from the window the three block vectors of each of its three quadrants, takes their medians and then the median of the three quadrants, for F and B and both components at once. The consistency value, the match error and the flags follow in the next stages, seven in all. The pipeline never stalls, because a record enters only when the write FIFO has a beat reserved for it.
- **Write.** Eight records make a beat, and a FIFO holds 32 beats. A write command of 16 beats (the last one shorter) is issued only when all its beats wait in the FIFO, because a command whose data is not ready would hold the W channel against the other write clients.
- **Statistics and samples.** Every block is counted once, on the first E row of its block row. The sample grid is computed from *BW* and *BH* at the start of the pass, and the sample vectors are caught from the window as the blocks pass. They are sent to the fitter in order after the last record.

A picture without a predecessor skips the fetch and the feeder, and the pipeline writes the fixed record.

.. list-table:: ``memc_vpost``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``vpost_cmd_t``
     - one pass; ``cmd_ready`` is high while idle
   * - ``done_valid``, ``done``
     - out, out
     - ``vpost_done_t``
     - one-cycle pulse when the last write is acknowledged and every sample is taken
   * - ``rd_valid``, ``rd_ready``, ``rd_cmd``, ``rdata_valid``, ``rdata``
     - out, in, out, in, in
     - ``mem_cmd_t``, ``mem_rdata_t``
     - read client 7 (``RdVpost``)
   * - ``wr_valid``, ``wr_ready``, ``wr_cmd``
     - out, in, out
     - ``mem_cmd_t``
     - write client 2 (``WrVpost``), commands
   * - ``wdata_valid``, ``wdata_ready``, ``wdata``
     - out, in, out
     - ``mem_wdata_t``
     - write data, in command order
   * - ``wr_done_valid``, ``wr_done_err``
     - in, in
     - 
     - one pulse per acknowledged command
   * - ``sample_valid``, ``sample_ready``, ``sample``
     - out, in, out
     - ``gmf_sample_t``
     - the 64 samples in order, ``last`` on sample 63, none for a picture without a predecessor
   * - ``idle``
     - out
     - 
     - no pass open and no read outstanding

The command carries the picture number, the size, ``first`` (no predecessor), ``cut`` (the picture is decided with a cut, copied into every record), the two bounds of ``VPOST_CTRL``, the V buffer base and the E buffer base. The pass finds B at ``vec_base + BH*VP`` itself. ``done.axi_err`` is the OR of the ``err`` bits of the read data and the write acknowledgements, and ``done.cycles`` counts from the accepted command to done, saturating. ``done.stats`` holds the values of the ``VEC_*`` registers.

Global motion fitter
--------------------

The fitter keeps its samples in a 64-entry RAM and computes with one 18x18 unsigned multiplier, a set of accumulators and a restoring divider. Signs are handled apart from the magnitudes. A product of operands below 2^18 takes one cycle, and a wider one (up to 36 bits each) takes four partial products, shifted by 0, 18 or 36 bits into its accumulator. No stage holds more than one multiply or two adds.

A fit runs these steps:

- **Sums.** Four cycles per sample, for x², x·dx, y² and y·dy, with the plain sums formed alongside. A dropped sample takes its four cycles with its products suppressed, so every fit has the same schedule.
- **Solve.** For each component the six wide products of the determinant and the two numerators, 24 cycles.
- **Divide.** ``floor(|num| * 2^(f+1) / det)`` one quotient bit per cycle, 19 bits for every parameter, after one compare that finds a quotient of 2^19 or more (which clamps in every format). Rounding, sign and clamping take one more cycle. The remainder is 58 bits wide, enough for every sample set that ``gmf_sample_t`` can carry.
- **Residuals.** After the first fit, two cycles per sample for ``p3*x`` and ``p4*y``.

By this schedule a fit that reaches the refit ends about 980 cycles after its last sample, and one with a degenerate first fit ends earlier. That is small against the 5.3 M cycles of a source picture at 4K60.

.. list-table:: ``memc_gmf``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clear``
     - in
     - 
     - one-cycle pulse that zeroes the parameters, and the running fit then ends without loading its result
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``gmf_cmd_t``
     - one fit; ``cmd_ready`` is high while idle
   * - ``sample_valid``, ``sample_ready``, ``sample``
     - in, out, in
     - ``gmf_sample_t``
     - 1 to 64 samples after the command, ``last`` on the final one; ``sample_ready`` is high from the command to the last sample
   * - ``done_valid``, ``done``
     - out, out
     - ``gmf_done_t``
     - one-cycle pulse when the fit ends
   * - ``params``
     - out
     - ``gmf_params_t``
     - the parameters in use, zero after reset and ``clear``
   * - ``idle``
     - out
     - 
     - no fit open

``done`` carries the picture number, the result of the fit, ``degenerate``, ``refit_degenerate``, the number of kept samples and ``loaded``, which is low when a clear came during the fit. With ``loaded`` high, ``params`` takes the result in the cycle of ``done_valid``. The unit accepts positions over the whole range of ``gmf_sample_t``, not only those of the grid, so its testbench can drive any sample set.

Checks
------

Each module ends with its assertions:

- handshakes: read and write commands and samples held until taken, write data never ahead of its command, the beat FIFO never full at a push and never fuller than its reservations;
- the row RAM: read data ends each command on its last beat, and the slot being written is never one of the three rows being read;
- order: the window full whenever a record enters, no column taken for a picture without a predecessor, no read for it, the samples sent before done and the column FIFO empty at done;
- the fitter: at most 64 samples with ``last`` on the 64th, no product in flight when a fit is checked, operands within their limbs, the model of a residual within its width, the divider started only when idle, with a nonzero divisor and with operands that fit its remainder.
