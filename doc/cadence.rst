Cadence detector
================

``memc_cadence`` decides for every captured picture whether it belongs to film carried by 3:2 or 2:2 pull-down and whether a scene cut lies before it. It reads one statistics record per picture and writes one ``link_decision_t`` per picture, both in picture order. The rules it implements are those of the interface specification (Cadence and scene cuts), and its types are in ``memc_pkg`` under ``CADENCE``.

The detector runs once per picture, so it is a small sequential datapath and not a pipeline. A record is taken in, its histogram is summed over 16 cycles, the seven threshold products are formed in one stage and compared in the next, and the decision logic updates the detector in one more cycle. The decisions that the record releases then leave one per cycle.

.. code-block:: text

   capture --own stats--> memc_stats_link --chain sum--> cad_in_t --> memc_cadence --> link_decision_t
                                                            ^                |
   sequencer: context of picture n (format, parity, settings), flush        +--> status, lock/unlock/cut pulses

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - 320 MHz clock
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low
   * - ``in_valid``
     - 1
     - in
     - a record or a flush is offered
   * - ``in_ready``
     - 1
     - out
     - the unit is idle and takes the record, registered
   * - ``in_rec``
     - 527
     - in
     - ``cad_in_t``: ``flush``, ``interlaced``, ``bottom``, the settings ``cad_cfg_t`` of the picture and its ``pic_stats_t``
   * - ``out_valid``
     - 1
     - out
     - a decision is offered
   * - ``out_ready``
     - 1
     - in
     - the decision is taken
   * - ``out_dec``
     - 42
     - out
     - ``link_decision_t``, held while ``out_ready`` is low
   * - ``status``
     - 137
     - out
     - ``cad_status_t``: the fields of ``CAD_STATUS`` and the four counters
   * - ``lock_pulse``
     - 1
     - out
     - one cycle after a record that locks
   * - ``unlock_pulse``
     - 1
     - out
     - one cycle after a record or flush that ends a lock
   * - ``cut_pulse``
     - 1
     - out
     - one cycle after a record that is a cut

Both streams are valid/ready and move on a rising edge where both are high. ``in_t``, ``out_t`` and ``status_t`` are type parameters with the ``memc_pkg`` types as defaults.

Timing
------

A record taken on edge *e* has its first decision offered from edge *e* + 19, and with ``out_ready`` high the decisions transfer on edges *e* + 20 onward, one per edge. ``in_ready`` rises again after the last transfer, or on edge *e* + 19 when the record releases no decision. A flush taken on edge *e* offers its first decision from edge *e* + 1, because it skips the sums and the products and goes straight to the decision cycle. A record releases at most five decisions, so the unit is busy for at most 25 cycles per picture, well below the 64 cycles of the smallest field. The sequencer must still honour ``in_ready``, because a flush can follow a record at once.

Every stage holds at most one product or one compare of 40 bits, and the decision cycle holds the class logic, the hypothesis update and the running averages (a shift and one 33-bit add). ``make timing-unit UNIT=memc_cadence`` synthesizes the unit to 10,699 cells with 1,746 registers and leaves 414 ps of slack at the slow corner after load repair. The worst path is the product of ``CUT_THRESH.RATIO`` and *AP* into its register.

State
-----

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - detector
     - ``mode`` (``cadence_e``), predicted phase, record position modulo 5 and modulo 2, previous parity, previous cut
   * - averages
     - *AP* and *AS* of 32 bits, each with a count of 0 to 4
   * - picture before
     - 16 histogram bins, ``sad_prev`` and whether it was usable
   * - hypotheses
     - five 3:2 and two 2:2 runs of 4 bits, each with two evidence bits
   * - waiting pictures
     - count of 0 to 4, first picture and its phase

The waiting pictures are always consecutive, and a release is always one run of consecutive pictures that are all film or all video. With a record that leaves a lock the run ends with the record's own picture, which carries the cut flag. The unit therefore keeps only the first picture, the count and the first phase, and counts through the run as it sends.

Link endpoint
-------------

``memc_dec_link`` carries the decisions to every instance. In the leader, or standalone, it takes the detector's decisions and the apply and restart requests and sends them as records. In every instance it receives the records, checks their order, queues the decisions for the sequencer and holds an apply and a restart until they are taken. The records and every rule it keeps are those of the interface specification (Stripe decisions), and the numbers 8, 8 and 8 are ``LinkApplyLead``, ``LinkRestartGap`` and ``LinkQueueDepth`` in ``memc_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``stripe_mode``, ``leader``
     - 1 each
     - in
     - settings, the instance sends when ``leader`` is set or ``stripe_mode`` is clear
   * - ``mode_pic``
     - 16
     - in
     - first picture of the applied set, read when ``stripe_mode`` changes
   * - ``cad_valid``, ``cad_ready``, ``cad_dec``
     - 1, 1, 42
     - in, out, in
     - decisions of the detector, taken while no restart or apply waits and the own decisions have room
   * - ``apply_req``
     - 1
     - in
     - a commit of the leader is pending
   * - ``restart_req``, ``restart_req_pic``
     - 1, 16
     - in
     - a chain record with the restart bit, with its picture
   * - ``link_decision_*``
     - 1, 42
     - out, in
     - the link ports of the top level
   * - ``dec_valid``, ``dec_ready``, ``dec``
     - 1, 1, 42
     - out, in, out
     - oldest queued decision
   * - ``apply_valid``, ``apply_ready``, ``apply_pic``
     - 1, 1, 16
     - out, in, out
     - held apply
   * - ``restart_valid``, ``restart_ready``, ``restart_pic``
     - 1, 1, 16
     - out, in, out
     - held restart, the first picture of the new sequence
   * - ``err_pulse``
     - 1
     - out
     - one cycle for every record that sets ``ERR_STATUS.LINK``

The sender is one registered output stage behind a fixed priority, and the receiver is an input register, a compare of the picture number and a queue of eight decisions in flops. A decision that the detector hands over on edge *e* is offered by ``dec_valid`` in every instance from edge *e* + 2. ``make timing-unit UNIT=memc_dec_link`` synthesizes the unit to 3,644 cells with 923 registers. After load repair its slowest path at the slow corner, from the queue's read pointer to the ``dec`` port, keeps 202.3 ps of slack against the port budget.

When ``stripe_mode`` falls, the endpoint keeps the picture *m* of ``mode_pic`` and, if it was in step and its sequencer has not yet taken the decision of some picture before *m*, marks those decisions as owed. The endpoint counts the decisions the sequencer takes (``taken_pic``), so it knows the first picture not taken. While decisions are owed, decisions of pictures before *m* are sent on the link by the former leader and received from the link, and the endpoint's own records wait in a second queue of eight, which is emptied into the input register once the sequencer has taken the decision of *m* - 1. The detector is held while that queue holds seven records. It never needs to go further, because at most eight pictures are undecided and one of them is owed. A former follower drops its detector's decisions before *m* with the same filter that drops stale decisions after a restart. The filter of a restart drops no own decision of *m* or later, because *r* can lie after *m*.

A restart settles the owed pictures. It does so when it comes from the link after the mode change, and also when it was offered in stripe mode and is still waiting when ``stripe_mode`` falls. ``memc_seq`` holds the restart back in that first standalone cycle, and the endpoint withdraws it on the same edge. The endpoint then empties its queue, sets the next picture expected to the first one the sequencer has not taken, and queues a video decision without a cut for every picture up to *m* - 1, one per cycle. From then on it takes nothing from the link, and the own records follow once the sequencer has taken these decisions. A restart request that was waiting when the set applied, also one still on its way from the sequencer, goes on the link from the former leader, which receives it there like every other instance. Later requests follow the rules of a standalone instance and are ignored. When ``stripe_mode`` rises, the endpoint forgets any restart it has taken, any owed decisions and the filter, and empties the second queue.

The unit testbench (``unit-declink``) chains four instances as the SoC does, with the last as leader, and runs a fifth standalone. It checks every output on every edge against its own reading of Stripe decisions, and checks at the end that the four instances took the same decisions since the last restart. Besides normal traffic with backpressure it sends applies and restarts, stale decisions after a restart, stray records of every kind, decisions into a full queue, and resets of single instances, the leader included, at random points. The modes stay as set after reset. ``unit-declink-switch`` runs a leader and a follower through both changes of mode: leaving stripe mode at picture 12 while the decisions of 8 to 11 are still to come from the leader and the follower's detector has already decided 11 to 15, and entering stripe mode with two standalone pictures undecided, up to the restart, both from reset and after a restart taken in an earlier stripe period. It then sends restarts that meet an instance owing decisions: to a follower that has left stripe mode while the leader has not, from a former leader for a request waiting when the set applied (taken in the last stripe cycle, or reaching the endpoint in the first standalone cycle, with *r* after its own pictures 12 to 16) and none for a request after the apply, while the owed decisions have arrived but wait untaken, and to a follower that leaves stripe mode zero to four cycles after the restart is on the link while its sequencer takes no restart. The sequencer stand-in takes no decision while a restart waits and no restart in the first standalone cycle, as ``memc_seq`` does. The sequencer and the statistics chain are stand-ins in the testbench, so the rules they keep (Stripe decisions, Restart requests) are not tested here.

Connecting the unit
-------------------

The detector and ``memc_dec_link`` sit in ``memc_top`` of every instance. The decision side of the sequencer (``memc_seq_decide``) feeds the detector and takes the decisions.

- Records. Every record that ``memc_stats_link`` sends on ``link_stats_o`` is offered to the detector when the instance is the leader or standalone. That is the chain sum in the leader and the own record standalone. ``interlaced``, ``bottom`` and ``cfg`` come from a table of 16 entries, indexed by the low bits of the picture number and written at each start of picture, because the chain record arrives long after its picture started. A queue of two holds records and flushes for ``in_ready``. A record with its restart bit set goes in as a flush and its picture goes to ``memc_dec_link`` as ``restart_req``.
- Flushes. When the newest picture is known to have no successor (a new sequence, a drop, ``ENABLE`` low, a discarded start of picture), a flush is owed behind the record of that picture and is sent as soon as that record has gone in, even if the next sequence has started by then. A record that arrives in the cycle an owed flush goes in waits one cycle in a register of its own, because chain records of two pictures can leave the link on consecutive cycles. Taking a restart sends one at once. A flush is sent only when a record has gone in since the last one.
- Decisions. Every decision offered by ``memc_dec_link`` is taken at once and written into the context of its picture (``decided``, ``cut`` and the film role), except while a restart waits. A decision whose picture has no live context is dropped by the context table. The sequencer names its pictures by capture index, which counts the captured pictures from reset and runs on across a restart, and keeps the picture number only for the ports. After a reset of the leader the new numbering can reuse numbers of pictures that are still held, and the index keeps the two apart. The link offers the decisions in picture order, so the decision side gives each one the index after that of the last decision taken. When a restart is taken, the pictures from the one after the last decision taken up to the newest are decided as video without a cut, one per cycle, at most the 16 newest, and the next decision expected is that of *r*.
- Settings. The capture side applies a pending set of an instance in stripe mode only at the apply picture, sends ``apply_req`` when a commit of the leader becomes pending, takes restarts between its tasks, and keeps the restart bit of the own records (``stats_restart``).

``CAD_CTRL``, ``CAD_THRESH`` and ``CUT_THRESH`` are committed into ``post_set_t.cad``, ``CAD_STATUS`` and the counters read ``status``, and the three pulses set bits 5 to 7 of ``IRQ_STATUS``. The context table turns each decision into a film role, using only ``cadence``, ``phase`` and the role of the picture before: video, first picture of a frame at phase 0, first picture of the second 3:2 frame at phase 2, or follower. Followers start no pass. The processing pass weaves the first field of a frame with its follower, the estimator pairs consecutive source pictures, and the output side takes each output between the source pictures around its time on the display timeline, all as the interface specification gives (Film in the passes, Time base and phase). The unit testbench ``unit-decide`` checks the decision side alone against its own reading of these rules, with random records (two on consecutive cycles among them), sequence ends, restarts and decisions.

Limits
------

- An edit that lands on a field with ``weave_prev`` and keeps the repeated fields in phase is woven across the two shots unless it is found as a cut, because the repeat that confirms the period is then still small. Edits that move the cadence phase are caught at the next phase expected small.
- No cut is found in the four pictures after a cut or after the start of a sequence, while *AP* warms up. Two shots with close histograms are not cut while ``HIST`` is nonzero.
- A still scene, or one with too little motion against ``FLOOR``, gives no evidence, so film is neither found nor left there. The pictures of a lock held through such a scene are decided as video, because a still class at a phase expected small confirms nothing. A lock to the wrong cadence, such as 2:2 on 24-in-60 frames with ``FILM_32`` clear, therefore gives no false repeat or weave.
- 2:2 fields are found only where the difference between the two fields of a frame is clearly below the difference across frames, by the ``PAIR`` fraction. Pictures with strong vertical detail and slow motion stay video.
- Up to two periods of 3:2 fields also pass the 2:2 test. With ``LOCK_PERIODS`` below 3 the detector can lock to 2:2 on 3:2 film for a few pictures before 3:2 takes over.
- The unit testbench (``unit-cadence``) checks the detector against its own reading of this document.
