Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked from the requirements and the plan alone. A second review of the plan followed. Each row below is a fault that was shown with a concrete case, with the fix that went into the plan or the specification and the check that covers it. A check named "not yet built" belongs to a unit that is not in this build. Test names are those of ``make test`` (top level) and of the unit testbenches under ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Noise reduction is switched off and committed while picture *s* is captured. The processing pass of *s* starts later, reads "off" and is skipped, so P(*s*) is never written and the output waits forever. A size change in the middle of the chain reads old buffers with the new geometry.
     - high
     - Every pass of a picture takes the settings of that picture's context, snapshotted at its start of picture. A change of size, format or bypass starts a new sequence.
     - ``commits`` for size and ring changes, ``nr_exact`` (``NR_CTRL`` and ``DEINT_CTRL`` committed within a sequence of frames and of fields, every P(*s*) against the model), ``seq_change_pass`` (noise reduction, size, format and ``ME_ENABLE`` changed with the new sequence offered at every stage of the pass chain, outputs and buffers against the model, no hang), ``nr_off_running`` (noise reduction off and on in a running chain)
   * - 2
     - Four stripes of 3:2 film with a changing logo in one stripe. Three stripes lock to film and one stays in video, so objects crossing a seam show at two times.
     - high
     - Statistics are summed along a stripe link and the leader decides for all four. An instance holds the upstream records of the next eight pictures, as far as the instance before it can run ahead while a film decision waits. Drop mode is refused in stripe mode.
     - ``link`` for the statistics chain, ``refusals`` for drop mode, ``seam`` (four instances against one whole-picture model with a logo in one stripe and a cut seen only in the chain sums: band vectors and PSNR, the cut repeated in all four). Every instance derives its film frames, weave and phases from the broadcast decisions alone: ``film_stripes`` (3:2 fields in four stripes against one whole-picture model that takes the leader's decisions: the same decision for every picture, the same woven frames in all four, the same pair and phase for every output, outputs at α 0 from a woven frame equal bit for bit and the seam bands at 38 dB or more, run in ``make regress``)
   * - 3
     - 3:2 film is locked and an edit replaces a field. The new field was already woven into the old frame before its statistics existed, so two shots are mixed.
     - high
     - Every field is captured on its own. The weave is decided only after the second field's statistics.
     - ``film_edit`` (3:2 fields cut inside a period and joined to another scene: the lock ends at the cut or at the first contradicting record, and no picture from the join on is decided film with a partner of the other shot), ``unit-cadence``, ``film_relock`` (two scenes spliced inside a 3:2 period: no P holds fields of two film frames, outputs against the model), ``film_convert`` (woven frames equal the film frames of the clip), ``unit-proc`` for the partner read. In four stripes ``film_stripes`` (every stripe weaves the same film frames, each exactly its part of the frame)
   * - 4
     - An object moves 32 lines vertically over a static background. A direct-mapped cache aliases within one block row, the prefetcher stalls on the background and the output waits a DRAM round trip at every object edge.
     - high
     - The tile cache has sets per tile column with 6 to 8 ways, a victim among ways with use count zero and at least 128 blocks of lookahead.
     - unit tests ``unit-cache`` and ``unit-cache-nostall`` (moving object, no wait on a fill after warm-up), ``throughput``
   * - 5
     - Progressive input with the processing pass bypassed writes P at capture. With a ring of three P buffers none is free at the next start of picture, and a complete P(*s*\+1) that nobody has read could be given to a writer.
     - high
     - Buffers are free, being written or complete. A complete buffer is freed only when retired with no readers. The P ring must hold four buffers when capture writes P, and a smaller commit is refused.
     - unit test ``unit-fbm`` (a ring of four P buffers written by capture), ``make formal``, ``refusals``, ``throughput``
   * - 6
     - Inconsistent blocks need the non-compensated average at their own position. Fetching it through the cache can alias two tags in one slot, and fetching it everywhere takes 89% of the read port.
     - high
     - A separate co-located reader per picture feeds a small FIFO, only for blocks whose median or ramp weight is nonzero. Where the displaced window of a tile cache already reads the co-located samples, the cache passes them with the window and the reader skips that picture of the tile. No way is tagged for co-located use, so no two tags can meet in one slot and the no-stall condition of the caches is unchanged.
     - ``coloc`` (inconsistent fields, outputs against the model, co-located read beats against the pass rule, both the cache and the reader path taken), ``cut_ramp`` (ramped outputs with estimated vectors against the model), ``unit-cache`` (co-located half-lines against the picture wherever a bank model of the testbench finds no clash), ``unit-upconv`` (pass bits, per-picture reads and reader samples against the rule)
   * - 7
     - In a static 1080i scene opposite-parity fields are half a decimated row apart, not a quarter, so field vectors settle half a line off and the de-interlacer falls back to intra.
     - medium
     - The match engine applies a half-row parity phase with a 74-row window.
     - unit tests ``unit-match`` (a static pair of opposite-parity fields has its lowest SAD at the zero vector, phases -4 and +4) and ``unit-me`` (forward and backward passes on fields of all four parity pairs against the model); at the top level ``static_1080i`` (static fields of both parities at the top level, zero vectors in every V buffer and E field, every P(*s*) against the model)
   * - 8
     - The estimation window refill needs about 0.68 beats per cycle, more reads than the output path leaves, so a block takes about 27 cycles rather than 14.
     - low
     - Budget corrected. It still fits a 4K60 source picture.
     - ``me_throughput`` (cycles per block from ``ME_CYCLES`` at 3840 wide, DRAM latency 250, against 40) and ``unit-me-long`` (a whole 3840x2160 pass pair, 17.1 cycles per block)
   * - 9
     - The noise recursion in 10.2 with truncation drifts about 0.3 LSB over a long static run.
     - low
     - The recursion rounds to nearest.
     - ``unit-proc-nr-drift`` (256 pictures of a static 256x128 texture with noise of sigma 4 on the processing pass with its DRAM traffic: mean drift 0.030 of a 10-bit step against 0.25) and ``nr_target`` (7.94 dB less noise power within 16 pictures at the top level)
   * - 10
     - A 1080p sequence runs and software commits 3840x2160 with the same base. Capture is given a free P buffer at the new stride and overwrites two pictures that the up-converter is still reading. Ownership is per buffer, so the proof and the assertions still pass.
     - high
     - A new sequence starts only after the old one has been output and every buffer is free. The input is stalled while the old sequence drains.
     - ``commits`` (rings moved during output), ``commit_drain``
   * - 11
     - 1080i input locks to 3:2 film. The first output after the lock needs a film frame whose pair is confirmed five fields after its first field, so the output stops for about six pictures.
     - high
     - The output runs with one fixed delay in every mode, long enough for 3:2 film, and the time base stays continuous across a lock or a break.
     - ``output_delay`` (each output waits for picture *a* + 1 + *L* with film detection on, none without, refusal rule 4 at the grown minimums), ``film_lock`` (lock and unlock on 3:2 and 2:2 clips with the delay in force, outputs against the model), ``film_convert`` (3:2 and 2:2 fields at 120 Hz: outputs step uniformly through every film frame), ``film_relock`` (lock, break and relock in one sequence: output count and numbering follow the time base), ``film_passes`` (only source pictures start passes, rings at their minimum counts). In four stripes ``film_stripes`` (with the delay in force every output takes the pair and phase of the whole-picture model, and no chain record is dropped while each stripe runs ahead of the next one by up to five records, of the eight it may hold)
   * - 12
     - Software commits a new source rate in each of the four stripes through its own APB port, and an output picture starts between the writes. From then on the stripes' time bases stay 0.3 of a picture apart and moving objects break at the seams.
     - high
     - In stripe mode the leader announces on the decision link the picture at which every instance applies its committed settings.
     - ``stripe_commit`` (one apply record at *d* + 8, ``apply_ahead`` with stripes ahead of the leader, ``apply_restart``, all four apply at the same picture, ``ERR_STATUS.LINK`` for an apply with no pending set), ``unit-declink``
   * - 13
     - One stripe loses a start of picture and counts every later picture one ahead, or one instance is reset and the other three wait forever for its statistics.
     - high
     - A lost or padded picture or a reset in stripe mode requests a restart, and the leader restarts all four at one picture number.
     - ``stripe_restart`` (a padded picture, stray beats and a reset of one instance: restart *r* = *n* + 8, all four go on from *r* without a predecessor, then a reset of the leader, whose *r* = 8 lies far behind the numbers of the other three), ``restart_jump`` (a phase of 64 on the last picture before a restart), ``film_stripes`` (with film detection on, the two outputs of the picture before the start-up restart are made at α 0 from it alone and the time base goes on at *r*), ``unit-declink``, ``unit-decide``, and ``model-declink`` outside CI
   * - 14
     - At a scene cut both vector fields are zero and agree, so the outputs between the shots are blends of two unrelated pictures while the cut ramp is only part of the way to repetition.
     - medium
     - Every output whose source pair spans a cut repeats the nearer picture in full, and the outputs after it ramp back. There is no ramp before the cut, because its decision can be held by a film confirmation until the end of the output delay.
     - ``cut_ramp`` and ``cut_film`` (a cut in video and in locked 3:2 film, estimated and constant vectors: every output spanning the cut equals the nearer stored picture, the ramp after it, the cut flag in E of the cut picture alone). In film the pair that spans the cut is the last film frame and the cut picture. In four stripes ``seam`` (a cut seen only in the chain sums is repeated in all four) and ``late_decision`` and ``late_decision_nr`` (the cut decision leaves the leader late, and the passes of the cut picture wait for it). No stripe test has a cut in film
   * - 15
     - ``rst_n`` reaches about 75,000 flops directly and may rise at any point of a cycle. Flops close to the pin leave reset one edge before those far from it, so a unit can take a command from a neighbour that still holds its reset values, and the layout cannot time the release as a normal net.
     - high
     - Two flops synchronize the release, and a register per unit drives that unit's reset tree. Every flop is still reset asynchronously. The ports stay quiet for four cycles of the release (Interface specification, Reset).
     - ``reset`` (reset alone, an APB write and a start of picture in the last quiet cycle, reset with reads in flight), ``reset_mid``, ``me_reset``, ``proc_reset``, ``stripe_restart`` (reset of one instance in the chain); the harness checks the outputs quiet in every cycle of the release and ``apb_pready``, ``m_axi_rready`` and ``m_axi_bready`` high from cycle 5. The synchronizer's assertions check the release after three edges and the copies equal. Mutants m0430 to m0434 (a stage skipped, the release not synchronized, the copies not asserted, one unit on ``rst_n`` directly, a third stage) are killed by ``reset``.
   * - 16
     - Blocks on the median with vectors at or near the ends of the range, so that no block passes either picture while noise reduction and estimation run. By the estimate of the interface specification from the ``bw_dense`` figures the read share is then at least 80.5%, above the 60% limit of the requirements. In ``bw_worst`` 18.7% of the blocks of the measured outputs took the median, the tile caches (IDs 0 and 1) took 40.5% of the port and ID 3 2.9%, and the output slowed to 2.719 pixels per cycle against the target of 3.6, with a read share of 58.6%.
     - high
     - Open. Passing the co-located samples through the tile caches saves the reads only where blocks on the median pass, as at small vectors (Interface specification, Vector and co-located reads), and the caches alone slow the output at the range ends.
     - ``bw_worst`` (``make figures``, a known issue): columns of two pans of (512, 256) and (512, 224) quarter pels per picture at 3840x1080, with the median threshold at 0, read share and pixels per cycle against their targets
   * - 17
     - After a reset of the leader its restart *r* lies behind the numbers the other instances still hold, so two pictures of one number are in the pipeline at once. A sequencer that finds its pictures by number alone mixes them: an output between two old pictures is made from the new picture of that number, and buffers of the old sequence are closed or read while the new one uses them.
     - high
     - The sequencer names every captured picture by a capture index that a restart never reuses, and its context table, passes and output side look pictures up by that index. The picture number stays for the link, the registers and the buffer manager.
     - ``link_restart_held`` (the leader reset, *r* = 8 while older pictures of those numbers wait, eight seeds over progressive and interlaced input, noise reduction and estimation), ``link_restart_behind`` (*r* three behind the next picture, outputs against the model), ``stripe_restart``, ``unit-decide``
   * - 18
     - Software clears ``LINK`` while pictures captured in stripe mode still wait for the leader's decisions. The decision endpoint switches to its own loop at the picture that applies the set, so a follower never takes those decisions and a leader never sends them, and the chain stops for good.
     - high
     - Pictures captured in stripe mode take their decisions over the link until every one is decided, while the decisions of the own detector wait in a second queue. An instance that enters stripe mode again counts as out of step until its next restart (Interface specification, Stripe decisions).
     - ``link_leave_follower``, ``link_leave_leader`` (3:2 fields and frames with the detector locked), ``unit-declink-switch``
   * - 19
     - Each unit is signed off alone, and every unit's constraints gave the far side of each port a third of the period. Between two units both sides took that share of one wire, so a register path could use about 4/3 of the period while both units passed, and the read master's ready was combinational from every client's request through its page check, budget and arbiter back into the client.
     - high
     - Every output from one unit to another leaves a register. The unit constraints give the driving side a fifth of the period and the receiving side four fifths, so both sides of a connection add to one period and a path through a unit to another has no time left. The read and write masters take commands into a buffer per client with a registered ready.
     - ``make timing-unit`` and ``make pnr-unit`` of every unit under these budgets (``doc/timing.rst``), the read master's proofs (``make formal``), ``throughput`` and ``upc_throughput`` (``make figures``) for the rate
   * - 20
     - An instance has left stripe mode and still owes decisions of pictures it captured in stripe mode when a padded picture, stray beats or a reset elsewhere in the chain makes the leader restart. The instance ignores restarts while it owes, the leader and the instances still in stripe mode decide those pictures as video and renumber, and no one sends the owed decisions, so their buffers stay held and the input stops. A former leader whose restart filter also drops its own later decisions stops the same way.
     - high
     - A restart on the link settles the owed pictures as video without a cut, without ending the sequence or renumbering. A former leader sends a restart that was waiting when it applied the set, ignores later flags, and drops only decisions of pictures before *m* (Interface specification, Changes of mode).
     - ``link_leave_restart``, ``link_leave_upstream_flag``, ``leave_pad``, ``leave_stray``, ``leave_reset``, ``leave_former_leader``, ``unit-declink-switch``, ``make model-declink-rules``
   * - 21
     - The leader announces a commit at the picture after next of its own input, but a follower whose input runs two or more pictures ahead has already started it, so it applies the set one or more pictures later than the others. Settings then change at different pictures in different stripes, and a commit that leaves stripe mode leaves that follower owing pictures no one decides. A second apply from a reset leader was dropped while the old one was held, with the same result.
     - high
     - The leader announces ``apply_pic`` = *d* + 8, *d* the first picture whose decision it has not sent, which no instance can have started. A new apply replaces a held one.
     - ``apply_ahead`` (stripes two to six pictures ahead of the leader), ``apply_restart``, ``apply_replace``, ``stripe_commit``, ``make model-declink-rules``
   * - 22
     - Software has cleared ``LINK`` and the leader has sent the apply, and one instance is reset before every instance has taken the decisions of the pictures it captured in stripe mode. A reset leader sends nothing more, and a reset instance upstream loses its records of those pictures and, standalone, flags none, so the instances that owe decisions hold their start of picture for good.
     - high
     - Every instance sends a reset record on both links at its first step after reset. The leader's reset record settles the pictures owed by the others as video after the decisions they have queued, and an instance in stripe mode that holds an apply, offered or taken, settles the pictures it has started and takes the apply at its next start of picture. The picture that has taken an apply is not settled, and the decision side takes the decision of a settled picture only once its start of picture has written its context. While decisions are owed or a set that leaves stripe mode is pending, a reset record on the statistics link is passed on as the restart bit to the leader, which restarts for a flagged chain record of an owed picture also after its own apply. After a settle the statistics link drops the records of the settled pictures by serial order (Interface specification, Reset of one instance).
     - ``link_leave_leader_reset`` (the leader reset while the instance owes decisions, and before *m* with the apply held and the ring full), ``link_leave_upstream_reset`` (the upstream neighbour of a former leader reset while it owes), ``leave_reset_leader``, ``leave_reset_after_apply``, ``leave_sweep``, ``unit-declink-switch`` (the reset record in the cycle after the first step of every release, received while owing with the queue held or taken, in stripe mode with an apply held, taken, keeping stripe mode, behind a restart not yet taken, with the D buffer of the next picture given on the settle edge, and with the apply or the restart taken or the set applied on the edge of the reset record, ignored otherwise, and the former leader's restart for a flagged owed record), ``unit-declink`` (reset records and the settle against the endpoint's reference model), ``unit-stats-link`` (the reset record sent, kept only while decisions are owed or a leaving set is pending and then over a restart, never summed, the upstream bit standalone, the drop after a settle, the reset record in the cycle of a restart or a settle), ``unit-capture``, ``unit-seq-capture`` (an apply marked for at once before, at and after the D grant, with the D ring full and behind a restart, and the first picture not started under the set in use, which stays on the picture that has taken an apply until the set is applied), ``link_settle_sop``, ``link_settle_sop_bare``, ``link_settle_sop_apply``, ``link_settle_full``, ``link_settle_upstream``, ``link_settle_mode_left``, ``link_apply_reset``, ``link_apply_reset_grant``, ``link_settle_cycle`` (the leader's reset record around a start of picture and its D grant, with the ring full, in the cycle of an upstream record or a restart), ``link_middle_upstream_reset``, ``link_middle_upstream_idle``, ``link_reset_bit_restart`` (an instance in the middle of the chain passing the bit on), ``link_leader_reset_sop``, ``link_leader_reset_twice``, ``link_follower_reset_twice`` (four instances), and the leave checks of ``make formal`` (``formal-declink-bmc``, ``formal-unbounded``)
