Interface specification
=======================

Brno-MEMC converts a stream of progressive or interlaced pictures into a stream of output pictures at a higher picture rate. Every input picture is captured into DRAM, and every output picture is interpolated from two captured pictures along motion vectors. This document gives everything that is seen at the ports and registers. A verifier can write the transaction model and the tests from it without the RTL.

All ports are synchronous to ``clk`` (320 MHz). ``rst_n`` is the only reset. It is asynchronous on assertion and may be released at any time, because the block synchronizes its release (see Reset).

Features marked *not in this build* are specified so that software and the model can be written now, but a commit that asks for them is refused (see Refusal rules).

Ports
-----

Video streams
~~~~~~~~~~~~~

Both streams are AXI4-Stream with four pixels per beat. A transfer happens on a rising edge where ``tvalid`` and ``tready`` are both high.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``s_vid_tvalid``
     - 1
     - in
     - input beat valid
   * - ``s_vid_tready``
     - 1
     - out
     - input beat accepted
   * - ``s_vid_tdata``
     - 80
     - in
     - four pixels, pixel 0 in bits 19:0
   * - ``s_vid_tuser``
     - 2
     - in
     - bit 0 start of picture, bit 1 bottom field
   * - ``s_vid_tlast``
     - 1
     - in
     - last beat of a line
   * - ``m_vid_tvalid``
     - 1
     - out
     - output beat valid
   * - ``m_vid_tready``
     - 1
     - in
     - output beat accepted
   * - ``m_vid_tdata``
     - 80
     - out
     - four pixels, pixel 0 in bits 19:0
   * - ``m_vid_tuser``
     - 2
     - out
     - bit 0 start of picture, bit 1 bottom field
   * - ``m_vid_tlast``
     - 1
     - out
     - last beat of a line

Pixel *i* of a beat is ``tdata[20*i+19:20*i]``, with luma Y in the low ten bits and chroma C in the high ten bits. Chroma is 4:2:2 co-sited: C is Cb on even pixels and Cr on odd pixels of a line. Pixels are sent left to right and lines top to bottom. The start-of-picture bit is set on the first beat of a picture only. For interlaced input, bit 1 of ``tuser`` on the start-of-picture beat gives the field parity (1 for the bottom field, which holds the odd frame lines). It is ignored on other beats and for progressive input.

The input may insert any gaps. The output never withdraws ``tvalid`` or changes ``tdata`` while a beat waits for ``tready``.

AXI4 master
~~~~~~~~~~~

``m_axi_*`` is a 512-bit AXI4 master with 40-bit addresses. It carries the usual AW, W, B, AR and R channel signals (``m_axi_awid`` to ``m_axi_rready``), with ``awid`` and ``arid`` 4 bits, ``awlen`` and ``arlen`` 8 bits, and ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot`` and ``awqos`` and their read twins. The block issues:

- INCR bursts of full 64-byte beats (``axsize`` = 6, ``wstrb`` all ones), 64-byte aligned, of 1 to 16 beats, never crossing a 4 KB boundary;
- ``axlock`` = 0, ``axcache`` = 4'b0011, ``axprot`` = 3'b000;
- ``arqos`` = 1 for the output-path clients and 0 for the others, ``awqos`` = 0;
- the client number of the table below as ``arid`` or ``awid``.

At most 64 read bursts are outstanding. Of these, 24 are kept for the output-path clients, so other clients issue only while fewer than 40 reads are outstanding. ``rready`` and ``bready`` are held high except during reset and its release (see Reset). The master expects responses in order within an ID and accepts any order across IDs, including read beats of different IDs interleaved. W beats of a burst are sent only after its AW has been accepted, in AW order. The interconnect and the memory are reset with the block.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Client
     - Direction
     - Output path
   * - 0
     - up-converter, previous picture P(s-1)
     - read
     - yes
   * - 1
     - up-converter, next picture P(s)
     - read
     - yes
   * - 2
     - up-converter, eroded vectors
     - read
     - yes
   * - 3
     - up-converter, co-located tiles
     - read
     - yes
   * - 4
     - capture statistics, D(n-1) and D(n-2)
     - read
     - no
   * - 5
     - estimation, search window and grid blocks from D
     - read
     - no
   * - 6
     - estimation, temporal vector rows of V(s-1)
     - read
     - no
   * - 7
     - vector post-processing, F and B of V(s)
     - read
     - no
   * - 8
     - processing pass, R(s)
     - read
     - no
   * - 9
     - processing pass, partner field of a weave
     - read
     - no
   * - 10
     - processing pass, P(s-1)
     - read
     - no
   * - 11
     - processing pass, records of E(s)
     - read
     - no
   * - 0
     - capture, picture tiles and decimated plane
     - write
     - 
   * - 1
     - estimation, vector rows of F and B
     - write
     - 
   * - 2
     - vector post-processing, records of E
     - write
     - 
   * - 3
     - processing pass, tiles of P(s)
     - write
     - 

APB4
~~~~

``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr`` (12 bits), ``apb_pwdata`` (32), ``apb_pstrb`` (4), ``apb_pprot`` (3), ``apb_pready``, ``apb_prdata`` (32) and ``apb_pslverr`` follow APB4. ``apb_pready`` is high in every access phase except during reset and its release (see Reset), so accesses take two cycles. ``apb_pstrb`` is honoured per byte. ``apb_pprot`` is ignored. An address whose bits 1:0 are not zero is unmapped. An access to an unmapped address completes with ``apb_pslverr`` high, reads zero and changes nothing. A write to a read-only register is ignored without an error.

Interrupt
~~~~~~~~~

``irq`` is a level output, high while any bit of ``IRQ_STATUS`` and the same bit of ``IRQ_ENABLE`` are both set. It is registered, so it follows a change of either register by one cycle. A status bit is set at most three cycles after the event that sets it.

Stripe link
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``link_stats_valid_i``
     - 1
     - in
     - statistics from the previous instance in the chain
   * - ``link_stats_i``
     - 467
     - in
     - ``link_stats_t``
   * - ``link_stats_valid_o``
     - 1
     - out
     - statistics passed on
   * - ``link_stats_o``
     - 467
     - out
     - ``link_stats_t``
   * - ``link_decision_valid_i``
     - 1
     - in
     - record from the leader
   * - ``link_decision_i``
     - 42
     - in
     - ``link_decision_t``
   * - ``link_decision_valid_o``
     - 1
     - out
     - record sent by this instance
   * - ``link_decision_o``
     - 42
     - out
     - ``link_decision_t``

The link has no ready. A valid is a one-cycle pulse that carries one record. ``link_decision_t`` runs from most to least significant bit: ``pic`` 16, ``cadence`` 2 (0 video, 1 3:2, 2 2:2), ``phase`` 3, ``weave_prev``, ``repeat_pic``, ``cut``, ``restart``, ``apply_pic`` 16 and ``apply`` (bit 0). ``link_stats_t`` is the ``restart`` bit (bit 466) above ``pic_stats_t``, which runs from most to least significant bit: picture number 16, ``prev_valid``, ``same_valid``, ``sad_prev`` 32, ``sad_same`` 32, then the 16 histogram bins of 24 bits, bin 15 first.

For each captured picture *n* an instance sends on ``link_stats_o`` the sum of its own statistics of *n* and, in stripe mode when it is not first in the chain, of the record for *n* received on ``link_stats_i``. Sums saturate at the field width. The valid flags are ANDed. The record is sent one or more cycles after the capture of *n* has completed and the input record for *n* has arrived. Records arrive in picture order. An instance holds up to eight input records, one for each of the next eight pictures it has still to send. A record for any other picture is dropped and sets ``ERR_STATUS.LINK``. Standalone, and first in the chain, an instance sends its own statistics.

Eight records are enough, because the upstream instance can run at most eight pictures ahead. Let *n* be the next picture an instance has to send. The detector decides *n* only after the chain record of *n* has passed every instance. Until its decision has been taken, every instance still holds the buffer that capture wrote for *n*, R(*n*) when the processing pass runs and P(*n*) otherwise (see Film in the passes). A ring has at most eight buffers, so the upstream instance cannot have started a picture after *n* + 7. Film detection takes the upstream instance furthest ahead, because a film picture is decided up to *L* pictures after its own record (see Output delay) and interlaced film needs rings of 4 + *L* = 8 buffers.

Own records wait for their upstream records in a queue of two. Let *n* be the next picture an instance has to send. While the records of *n* and *n* + 1 wait, the capture of *n* + 2 does not complete (``IRQ_STATUS.IN_DONE`` waits with it), and because an instance has at most two pictures in capture, the start of picture of *n* + 4 is held until the record of *n* has been sent, whatever buffers are free. An instance in the chain therefore runs at most four pictures ahead of the records it has received. The chain cannot deadlock on this, because the first instance sends its records without waiting.

The restart bit changes these rules as Restart requests gives. The decision link carries the leader's decisions, applies and restarts to the four instances, with the records and rules of Stripe decisions.

Reset
-----

Reset returns every register to its reset value, clears every pass, every buffer and its ownership and all outstanding-transaction counts, and discards the committed settings. The next picture after reset is picture 0 of a new sequence.

``rst_n`` resets the block asynchronously, without waiting for a clock edge. Its release passes through two synchronizer flops and then one register per unit, so the logic stays in reset up to the third rising edge of ``clk`` at which ``rst_n`` is high and takes its first step at the fourth. Cycle 1 of the release is the cycle that ends with the first of these edges.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Outputs
     - Transfers
   * - ``rst_n`` low
     - quiet
     - none accepted
   * - 1 to 4
     - quiet
     - none accepted
   * - 5 on
     - as specified
     - accepted as specified

A record presented on the stripe link in cycle 4 is taken at the edge of the first step, and records in earlier cycles leave no trace. The first step sends the reset records of Stripe decisions and of Restart requests, so ``link_decision_valid_o`` and ``link_stats_valid_o`` are high in cycle 5 and low in cycle 6.

While the outputs are quiet, ``s_vid_tready``, ``m_vid_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_bready``, ``apb_pready``, ``irq``, ``link_stats_valid_o`` and ``link_decision_valid_o`` are low. From cycle 5 on ``apb_pready`` is high in every access phase and ``m_axi_rready`` and ``m_axi_bready`` are high. An APB access or a stream beat may be presented in any cycle of the release and is accepted in cycle 5 at the earliest. An APB access whose setup phase is in cycle 4 therefore completes in cycle 5.

The first flop of the synchronizer can resolve either way when ``rst_n`` rises within its recovery time before an edge. Seen from the pin, the outputs then stay quiet for four or five cycles after ``rst_n`` rises.

Register map
------------

All registers are 32 bits wide. Fields not listed read zero and ignore writes. Access types are RW (read and write), RO (read only), W1C (write one to clear), and W1S (write one to set).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 
     - 31:0
     - RO
     - 0x4D454D43
     - block identifier
   * - 0x004
     - ``VERSION``
     - 
     - 31:0
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - ``CTRL``
     - ``ENABLE``
     - 0
     - RW
     - 0
     - capture new pictures
   * - 
     - 
     - ``COMMIT``
     - 1
     - W1S
     - 0
     - request a commit of the working settings, reads 1 while pending
   * - 0x00C
     - ``STATUS``
     - ``PENDING``
     - 0
     - RO
     - 0
     - a commit is waiting for the next start of picture
   * - 
     - 
     - ``CONFIGURED``
     - 1
     - RO
     - 0
     - a commit has been applied since reset
   * - 
     - 
     - ``IN_BUSY``
     - 2
     - RO
     - 0
     - a picture is being captured
   * - 
     - 
     - ``OUT_BUSY``
     - 3
     - RO
     - 0
     - an output picture is being made or sent
   * - 
     - 
     - ``DRAINING``
     - 4
     - RO
     - 0
     - the old sequence is being output before a new one starts
   * - 
     - 
     - ``ME_BUSY``
     - 5
     - RO
     - 0
     - an estimation pass is running or a captured picture waits for one
   * - 
     - 
     - ``PROC_BUSY``
     - 6
     - RO
     - 0
     - a processing pass is running or a captured picture waits for one
   * - 
     - 
     - ``VPOST_BUSY``
     - 7
     - RO
     - 0
     - a picture captured with ``ME_ENABLE`` waits for its post-processing and fit or is in them
   * - 0x010
     - ``IRQ_STATUS``
     - ``IN_DONE``
     - 0
     - W1C
     - 0
     - a picture has been captured or dropped
   * - 
     - 
     - ``OUT_DONE``
     - 1
     - W1C
     - 0
     - an output picture has been sent
   * - 
     - 
     - ``APPLIED``
     - 2
     - W1C
     - 0
     - a commit has been applied
   * - 
     - 
     - ``REFUSED``
     - 3
     - W1C
     - 0
     - a commit has been refused
   * - 
     - 
     - ``ERROR``
     - 4
     - W1C
     - 0
     - a bit of ``ERR_STATUS`` has been set
   * - 
     - 
     - ``CAD_LOCK``
     - 5
     - W1C
     - 0
     - the cadence detector locked
   * - 
     - 
     - ``CAD_UNLOCK``
     - 6
     - W1C
     - 0
     - a lock of the cadence detector ended
   * - 
     - 
     - ``CUT``
     - 7
     - W1C
     - 0
     - the cadence detector found a scene cut
   * - 0x014
     - ``IRQ_ENABLE``
     - 
     - 7:0
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x018
     - ``ERR_STATUS``
     - ``SHORT_LINE``
     - 0
     - W1C
     - 0
     - an input line ended before the programmed width
   * - 
     - 
     - ``LONG_LINE``
     - 1
     - W1C
     - 0
     - an input line ran past the programmed width
   * - 
     - 
     - ``EARLY_SOP``
     - 2
     - W1C
     - 0
     - a start of picture came before the last line of a picture
   * - 
     - 
     - ``STRAY``
     - 3
     - W1C
     - 0
     - beats came outside a picture and were dropped
   * - 
     - 
     - ``AXI_READ``
     - 4
     - W1C
     - 0
     - a read response was SLVERR or DECERR
   * - 
     - 
     - ``AXI_WRITE``
     - 5
     - W1C
     - 0
     - a write response was SLVERR or DECERR
   * - 
     - 
     - ``DROPPED``
     - 6
     - W1C
     - 0
     - a picture was dropped in drop mode
   * - 
     - 
     - ``LINK``
     - 7
     - W1C
     - 0
     - a stripe link record was dropped in error, or an apply found no pending set
   * - 0x01C
     - ``AXI_ERR_CLIENT``
     - ``READ``
     - 11:0
     - W1C
     - 0
     - read clients that received an error response, by ID
   * - 
     - 
     - ``WRITE``
     - 19:16
     - W1C
     - 0
     - write clients that received an error response, by ID
   * - 0x020
     - ``REFUSE_CAUSE``
     - 
     - 15:0
     - RO
     - 0
     - rules broken by the last refused commit, one bit per rule
   * - 0x024
     - ``SIZE``
     - ``WIDTH``
     - 12:0
     - RW
     - 1920
     - pixels per line, including the stripe guards
   * - 
     - 
     - ``HEIGHT``
     - 28:16
     - RW
     - 1080
     - frame lines
   * - 0x028
     - ``FORMAT``
     - ``INTERLACED``
     - 0
     - RW
     - 0
     - input is fields
   * - 
     - 
     - ``DROP_MODE``
     - 1
     - RW
     - 0
     - drop input pictures instead of stalling
   * - 
     - 
     - ``NR_ENABLE``
     - 2
     - RW
     - 0
     - noise reduction
   * - 
     - 
     - ``OUT_INTERLACED``
     - 4
     - RW
     - 0
     - send one field of each output picture
   * - 
     - 
     - ``OUT_FIRST_BOTTOM``
     - 5
     - RW
     - 0
     - parity of output picture 0
   * - 
     - 
     - ``VEC_CONST``
     - 8
     - RW
     - 1
     - vectors from ``CONST_VEC``; 0 selects estimated vectors
   * - 
     - 
     - ``ME_ENABLE``
     - 9
     - RW
     - 0
     - estimate F and B for every picture with a predecessor
   * - 0x02C
     - ``RATE``
     - ``IN``
     - 15:0
     - RW
     - 60
     - source pictures (fields when interlaced) per unit time
   * - 
     - 
     - ``OUT``
     - 31:16
     - RW
     - 120
     - output pictures per the same unit time
   * - 0x030
     - ``GUARD``
     - ``LEFT``
     - 7:0
     - RW
     - 0
     - guard columns cropped on the left of the output
   * - 
     - 
     - ``RIGHT``
     - 23:16
     - RW
     - 0
     - guard columns cropped on the right of the output
   * - 0x034
     - ``CONST_VEC``
     - ``X``
     - 10:0
     - RW
     - 0
     - horizontal vector, quarter pels, two's complement
   * - 
     - 
     - ``Y``
     - 25:16
     - RW
     - 0
     - vertical vector, quarter pels, two's complement
   * - 0x038
     - ``LINK``
     - ``STRIPE_MODE``
     - 0
     - RW
     - 0
     - instance is one of four stripes
   * - 
     - 
     - ``CHAIN_FIRST``
     - 1
     - RW
     - 0
     - first instance of the statistics chain
   * - 
     - 
     - ``LEADER``
     - 2
     - RW
     - 0
     - last instance of the chain, which decides
   * - 0x040 + 16c
     - ``RING_BASE_LO[c]``
     - 
     - 31:12
     - RW
     - 0
     - base address bits 31:12 of ring *c*
   * - 0x044 + 16c
     - ``RING_BASE_HI[c]``
     - 
     - 7:0
     - RW
     - 0
     - base address bits 39:32 of ring *c*
   * - 0x048 + 16c
     - ``RING_STRIDE[c]``
     - 
     - 31:12
     - RW
     - 0
     - distance between buffers of ring *c*, bytes
   * - 0x04C + 16c
     - ``RING_COUNT[c]``
     - 
     - 3:0
     - RW
     - 0
     - buffers in ring *c*, 0 to 8
   * - 0x0A0
     - ``IN_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - pictures captured
   * - 0x0A4
     - ``OUT_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - output pictures sent
   * - 0x0A8
     - ``DROP_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - pictures dropped
   * - 0x0AC
     - ``SEQ_POS``
     - ``PIC``
     - 15:0
     - RO
     - 0
     - number of the last captured picture
   * - 
     - 
     - ``ALPHA``
     - 22:16
     - RO
     - 0
     - phase of the last output picture started
   * - 0x0B0
     - ``LAST_SAD_PREV``
     - 
     - 31:0
     - RO
     - 0
     - ``sad_prev`` of the last captured picture, own stripe
   * - 0x0B4
     - ``LAST_SAD_SAME``
     - 
     - 31:0
     - RO
     - 0
     - ``sad_same`` of the last captured picture, own stripe
   * - 0x0C0
     - ``ME_PENALTY``
     - ``SPATIAL``
     - 7:0
     - RW
     - 0
     - added to the SAD of the two spatial candidates
   * - 
     - 
     - ``TEMPORAL``
     - 15:8
     - RW
     - 8
     - added to the SAD of the three temporal candidates
   * - 
     - 
     - ``UPDATE``
     - 23:16
     - RW
     - 32
     - added to the SAD of the two update candidates
   * - 
     - 
     - ``ZERO``
     - 31:24
     - RW
     - 16
     - added to the SAD of the zero vector
   * - 0x0C4
     - ``ME_PENALTY_PARAM``
     - ``PARAM``
     - 7:0
     - RW
     - 0
     - added to the SAD of the parametric candidate
   * - 0x0C8
     - ``ME_CYCLES``
     - 
     - 31:0
     - RO
     - 0
     - cycles taken by the last estimation pass that finished, saturating
   * - 0x0D0
     - ``VPOST_CTRL``
     - ``OCCLUSION``
     - 7:0
     - RW
     - 8
     - forward and backward vectors disagree by more than this many quarter pels in an inconsistent block or occluded record
   * - 
     - 
     - ``DIVERGENCE``
     - 15:8
     - RW
     - 4
     - divergence of the forward field beyond which an occluded record is covered or uncovered, quarter pels
   * - 0x0D4
     - ``GMF_CTRL``
     - ``BOUND``
     - 9:0
     - RW
     - 16
     - largest residual of a sample kept for the refit, quarter pels
   * - 
     - 
     - ``MIN_SAMPLES``
     - 22:16
     - RW
     - 16
     - fewest samples of a fit that is not degenerate
   * - 0x0D8
     - ``GMF_P1``
     - 
     - 15:0
     - RO
     - 0
     - fitted p1, quarter pels with 4 fraction bits, two's complement
   * - 0x0DC
     - ``GMF_P2``
     - 
     - 15:0
     - RO
     - 0
     - fitted p2, same format
   * - 0x0E0
     - ``GMF_P3``
     - 
     - 17:0
     - RO
     - 0
     - fitted p3, quarter pels per pixel with 16 fraction bits, two's complement
   * - 0x0E4
     - ``GMF_P4``
     - 
     - 17:0
     - RO
     - 0
     - fitted p4, same format
   * - 0x0E8
     - ``GMF_STATUS``
     - ``PIC``
     - 15:0
     - RO
     - 0
     - picture of the last fit loaded
   * - 
     - 
     - ``ACCEPTED``
     - 22:16
     - RO
     - 0
     - samples kept for the refit
   * - 
     - 
     - ``DEGENERATE``
     - 24
     - RO
     - 0
     - the first fit was degenerate and the parameters are zero
   * - 
     - 
     - ``REFIT_DEGENERATE``
     - 25
     - RO
     - 0
     - the refit was degenerate and the first fit was kept
   * - 0x0EC
     - ``VEC_PIC``
     - 
     - 15:0
     - RO
     - 0
     - picture of the vector statistics below
   * - 0x0F0
     - ``VEC_SUM_X``
     - 
     - 31:0
     - RO
     - 0
     - sum of the horizontal forward block vectors, two's complement
   * - 0x0F4
     - ``VEC_SUM_Y``
     - 
     - 31:0
     - RO
     - 0
     - sum of the vertical forward block vectors, two's complement
   * - 0x0F8
     - ``VEC_SQ_X``
     - 
     - 31:0
     - RO
     - 0
     - sum of their squares shifted right by 4
   * - 0x0FC
     - ``VEC_SQ_Y``
     - 
     - 31:0
     - RO
     - 0
     - sum of their squares shifted right by 4
   * - 0x100
     - ``VEC_INCONSISTENT``
     - 
     - 31:0
     - RO
     - 0
     - blocks whose forward and backward vectors disagree
   * - 0x104
     - ``VEC_ERR_SUM``
     - 
     - 31:0
     - RO
     - 0
     - sum of the forward and backward match errors
   * - 0x108
     - ``VPOST_CYCLES``
     - 
     - 31:0
     - RO
     - 0
     - cycles taken by the last post-processing pass, saturating
   * - 0x110
     - ``DEINT_CTRL``
     - ``DELTA``
     - 7:0
     - RW
     - 16
     - δ of the de-interlacing mixer, in 12-bit sample steps, 0 acts as 1
   * - 0x114
     - ``NR_CTRL``
     - ``GAIN``
     - 6:0
     - RW
     - 16
     - noise-filter gain of a still area, 1/64
   * - 
     - 
     - ``SLOPE``
     - 15:8
     - RW
     - 8
     - rise of the gain per step of the motion detector sum above ``THRESHOLD``, 1/4096
   * - 
     - 
     - ``THRESHOLD``
     - 29:16
     - RW
     - 96
     - motion detector sum up to which an area is still
   * - 0x118
     - ``PROC_CYCLES``
     - 
     - 31:0
     - RO
     - 0
     - cycles taken by the last processing pass, saturating
   * - 0x120
     - ``UPC_MEDIAN``
     - ``THRESHOLD``
     - 5:0
     - RW
     - 4
     - ``consist`` up to which a block takes no median
   * - 
     - 
     - ``SLOPE``
     - 14:8
     - RW
     - 8
     - rise of the median weight per step of ``consist`` above ``THRESHOLD``, 1/64
   * - 0x140
     - ``CAD_CTRL``
     - ``FILM_32``
     - 0
     - RW
     - 1
     - detect 3:2 pull-down
   * - 
     - 
     - ``FILM_22``
     - 1
     - RW
     - 1
     - detect 2:2 pull-down
   * - 
     - 
     - ``CUT``
     - 2
     - RW
     - 1
     - detect scene cuts
   * - 
     - 
     - ``LOCK_PERIODS``
     - 11:8
     - RW
     - 3
     - consistent cadence periods before a lock, 0 acts as 1
   * - 
     - 
     - ``AVG_SHIFT``
     - 14:12
     - RW
     - 3
     - shift of the running averages, 0 acts as 1
   * - 0x144
     - ``CAD_THRESH``
     - ``SMALL``
     - 7:0
     - RW
     - 4
     - a measure is small up to this fraction of its average, 1/16
   * - 
     - 
     - ``LARGE``
     - 15:8
     - RW
     - 12
     - a measure is large from this fraction of its average, 1/16
   * - 
     - 
     - ``FLOOR``
     - 23:16
     - RW
     - 8
     - average difference per decimated sample below which no class is given, 1/16
   * - 
     - 
     - ``PAIR``
     - 31:24
     - RW
     - 12
     - ``sad_prev`` is small up to this fraction of the one before, 1/16
   * - 0x148
     - ``CUT_THRESH``
     - ``RATIO``
     - 7:0
     - RW
     - 64
     - ``sad_prev`` of a cut is at least this multiple of its average, 1/16
   * - 
     - 
     - ``HIST``
     - 15:8
     - RW
     - 32
     - histogram change of a cut is at least this fraction of the sample count, 1/256, 0 off
   * - 
     - 
     - ``RAMP_STEP``
     - 23:16
     - RW
     - 16
     - weight of the repeated picture lost per output after a cut, 1/64, 0 acts as 64
   * - 0x14C
     - ``CAD_STATUS``
     - ``CADENCE``
     - 1:0
     - RO
     - 0
     - 0 video, 1 locked to 3:2, 2 locked to 2:2, after the last record or flush
   * - 
     - 
     - ``PHASE``
     - 6:4
     - RO
     - 0
     - phase predicted for the next picture while locked
   * - 
     - 
     - ``RUN``
     - 11:8
     - RO
     - 0
     - longest run of consistent periods among the hypotheses
   * - 
     - 
     - ``PIC``
     - 31:16
     - RO
     - 0
     - picture of the last record, kept by a flush
   * - 0x150
     - ``CAD_LOCK_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - cadence locks
   * - 0x154
     - ``CAD_UNLOCK_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - broken locks
   * - 0x158
     - ``CUT_COUNT``
     - 
     - 31:0
     - RO
     - 0
     - scene cuts
   * - 0x15C
     - ``CUT_PIC``
     - 
     - 15:0
     - RO
     - 0
     - picture after the last scene cut

Ring *c* is 0 for R (raw), 1 for D (decimated), 2 for V (F and B vectors), 3 for E (eroded) and 4 for P (processed). The counters wrap. Registers from ``SIZE`` to ``RING_COUNT[4]``, ``ME_PENALTY``, ``ME_PENALTY_PARAM``, ``VPOST_CTRL``, ``GMF_CTRL``, ``DEINT_CTRL``, ``NR_CTRL``, ``CAD_CTRL``, ``CAD_THRESH`` and ``CUT_THRESH`` are working registers. They read back what was written. The design uses them only through a commit.

Busy bits and pass results
~~~~~~~~~~~~~~~~~~~~~~~~~~

An APB read returns the registers as they stand in its access cycle. A register that is updated at a clock edge reads its old value in the access cycle that ends with that edge and its new value from the next one.

Three bits of ``STATUS`` follow the passes of the captured pictures. Each counts the pictures that still need its passes and reads 1 while that count is nonzero.

.. list-table::
   :header-rows: 1

   * - Bit
     - Pictures counted
     - Results
   * - ``ME_BUSY``
     - pictures with a predecessor captured with ``ME_ENABLE``, until both estimation passes have ended or the decision makes the picture a follower
     - ``ME_CYCLES``
   * - ``VPOST_BUSY``
     - pictures captured with ``ME_ENABLE``, until the post-processing pass and the fit have ended or the decision makes the picture a follower
     - ``VEC_*``, ``VPOST_CYCLES``, ``GMF_P1`` to ``GMF_P4``, ``GMF_STATUS``
   * - ``PROC_BUSY``
     - pictures captured to R, until the processing pass has ended or the decision makes the picture a follower
     - ``PROC_CYCLES``

A picture is counted from the same clock edge that sets ``IRQ_STATUS.IN_DONE`` for it. It leaves the count at least one cycle after the edge that updates the results of its last pass, so a read that finds the bit clear, made after ``IN_DONE`` of a picture, finds the results of that picture and of every picture before it. A pass that updates no result (a picture without a predecessor runs no fit, and a fit cut short by a clear changes nothing) still ends before its picture leaves the count. Software that waits for a result polls the bit, not the result registers.

Settings, commits and refusal
-----------------------------

Software writes the working registers and then writes ``CTRL`` with ``COMMIT`` set. In the cycle after that write the working set is checked against the rules below.

- If a rule is broken, the commit is refused. ``IRQ_STATUS.REFUSED`` is set, ``REFUSE_CAUSE`` shows every broken rule, and the settings in use do not change. A commit that was already pending stays pending.
- Otherwise the working set is copied into the pending set, which replaces any earlier pending set, and ``STATUS.PENDING`` is set. Later writes to working registers do not change the pending set.

``CTRL.COMMIT`` reads 1 while a set is pending, and from the write until the commit is applied or refused. A pending set is applied when the capture of the next picture starts (``IRQ_STATUS.APPLIED``). That picture and everything after it use the new set. In stripe mode (the set in use has ``STRIPE_MODE``) it waits for the apply picture that the leader announces, see Stripe decisions. An APB write to a working register in the cycle a commit is applied only changes the working register. ``ENABLE`` is not shadowed and acts at once.

.. list-table:: Refusal rules
   :header-rows: 1

   * - Bit
     - Rule broken
   * - 0
     - ``WIDTH`` is a multiple of 32 from 64 to 3840
   * - 1
     - ``HEIGHT`` is a multiple of 8 from 8 to 4320
   * - 2
     - ``RATE.IN`` and ``RATE.OUT`` are nonzero and ``RATE.IN`` is at most ``RATE.OUT``
   * - 3
     - each guard is a multiple of 4 and at most 128, and the two leave at least 32 columns
   * - 4
     - every ring in use has at least its minimum count and at most 8
   * - 5
     - every ring in use has a stride at least its buffer size
   * - 6
     - drop mode is not set in stripe mode
   * - 7
     - reserved, reads 0
   * - 8
     - ``LEADER`` and ``CHAIN_FIRST`` are set only in stripe mode
   * - 9
     - ``VEC_CONST`` is set, or ``ME_ENABLE`` is set

The rings in use and their minimum counts are: D always (4 + *L*), P always (4 + *L* when capture writes P, otherwise 3 + *L*), R when the processing pass runs (4 + *L*), V and E when ``ME_ENABLE`` is set (3 each). *L* is the output delay of the working set: 0 when ``CAD_CTRL.FILM_32`` and ``CAD_CTRL.FILM_22`` are both clear, otherwise 4 for interlaced and 2 for progressive input (see Output delay). Capture writes P when the input is progressive and noise reduction is off. Otherwise it writes R, and the processing pass makes P. Buffer sizes in bytes, with *W* the width and *H* the frame height, are ``(W/32)*(H/4)*384`` for P and for R with progressive input, ``(W/32)*(H/8)*384`` for R with interlaced input, ``ceil(W/64)*(H/8)*128`` for D, ``2*ceil(H/16)*ceil(W/256)*64`` for V (see Vector fields), and ``W*H/2`` for E (see Vector post-processing). The rule on D uses the same size for fields and frames. Rings may overlap each other in memory, and software must avoid that.

Sequences
~~~~~~~~~

A *sequence* is a run of pictures captured with the same width, height, input format, noise-reduction setting, ``ME_ENABLE``, rings and film enables (``CAD_CTRL.FILM_32`` and ``FILM_22``, which set the output delay and the ring minimums). The rings are every ``RING_*`` register, also those of a ring not in use. When an applied commit changes any of these, the picture whose capture applies it starts a new sequence. Before that picture is captured the old sequence is drained: every picture of the old sequence is captured and estimated, every output picture that the old sequence can make is made and sent, and every buffer becomes free. Only then are the new rings loaded and the picture given its buffers. If that picture is discarded because ``ENABLE`` is low, the set stays pending and the rings are loaded again before the next picture that applies it, so that picture takes buffer 0 first. A commit written during a drain replaces the pending set as usual, and the set pending when the drain ends is the one applied. The picture then starts a new sequence even if that set no longer differs from the old one. While draining, ``STATUS.DRAINING`` is set and the input is stalled (``s_vid_tready`` low on the start-of-picture beat) in both input modes. No buffer of the new rings is written while any buffer of the old rings is held, so capture never overwrites a picture that is still being read.

A commit that changes only other settings (rates, guards, output format, vector, penalties, the other cadence fields, drop mode and link bits) takes effect with the picture that applies it and does not start a new sequence.

A sequence also ends without a drain where its chain breaks: at a dropped picture, at a picture captured after ``ENABLE`` was low, and at a restart. The next sequence then keeps the rings, and the buffers of the old one are retired as their last readers finish, P of the last output once the time base has passed the last picture of the old sequence (see Time base and phase).

Capture
-------

Numbering and the start of picture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Captured pictures are numbered 0, 1, 2 and so on from reset, in 16 bits, wrapping. Dropped and discarded pictures get no number. After a restart (see Stripe decisions) the next captured picture is numbered *r*.

While ``CTRL.ENABLE`` is 0, or no commit has been applied and none is pending, the input accepts and discards every beat without an error. Otherwise a start-of-picture beat is held (``s_vid_tready`` low) until the sequencer has given the picture its buffers, then accepted as the first beat of the picture. Clearing ``ENABLE`` takes effect at the next start of picture. A start-of-picture beat that is held while ``ENABLE`` goes low stays held until the sequencer has given the picture its buffers. The sequencer reads ``ENABLE`` in the cycle in which it is given the D buffer, the last of them, or in drop mode in the cycle a buffer is refused. If ``ENABLE`` is low in that cycle, the picture is discarded like every beat while ``ENABLE`` is 0, without a number, a count or an error, and a pending set stays pending. Its beats are discarded with it, without an error, also after ``ENABLE`` is set again. If ``ENABLE`` is high again by then, the picture is captured. The beat is accepted at least five cycles after that cycle, so a write that clears ``ENABLE`` acts on a start of picture only when its write edge comes six or more cycles before the edge at which the beat is accepted. The gap is exactly five cycles for a picture without a predecessor when the writer has finished the previous picture and the input FIFO has room. It is longer for a picture with a predecessor, by the cycles the buffer manager takes to hold D(*n*-1) and D(*n*-2), while the writer is still finishing the previous picture and while the input FIFO is full. A clear written within that gap leaves the picture captured. A start of picture held for its buffers is judged with a set that becomes pending while it waits, and a dropped picture applies a pending set as a captured one does. A picture whose capture starts after ``ENABLE`` has been low in any cycle since the previous capture started, a picture that follows a dropped picture, and the first picture after a restart have no predecessor.

The capture of a picture needs a free D buffer and a free P buffer, or a free R buffer when the processing pass runs. In stripe mode it also waits for room for its own statistics record (see Stripe link). In stall mode the start-of-picture beat waits until both are free. In drop mode, if either is missing when the start of picture arrives, the picture is dropped: its beats are accepted and discarded up to the next start of picture, ``DROP_COUNT`` is incremented, ``ERR_STATUS.DROPPED`` and ``IRQ_STATUS.IN_DONE`` are set, and the next captured picture has no predecessor.

Line and picture errors
~~~~~~~~~~~~~~~~~~~~~~~

A picture has ``HEIGHT`` lines of ``WIDTH/4`` beats, the last beat of each line carrying ``tlast``.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``tlast`` before the last beat of a line
     - the rest of the line takes the value of pixel 3 of the ``tlast`` beat, ``SHORT_LINE``
   * - no ``tlast`` on the last beat of a line
     - beats after it are discarded up to and including the next ``tlast``, ``LONG_LINE``
   * - start of picture before the last line is complete
     - missing pixels of the open line and all missing lines take the value of the last pixel stored in the picture, the picture is complete, ``EARLY_SOP``; the beat starts the next picture
   * - beats with no picture open and no start of picture, with ``ENABLE`` set and a set applied or pending
     - accepted and discarded, ``STRAY``

Beats with ``tlast`` that would begin a line past the last are stray. The ``LONG_LINE`` rule holds for the last line too, and its tail up to the next ``tlast`` is not stray. A long line does not end the picture early, and a short line still counts as one line. Each case sets its ``ERR_STATUS`` bit once per occurrence and ``IRQ_STATUS.ERROR``. The picture still completes and is used.

Picture buffers
~~~~~~~~~~~~~~~

A picture buffer holds a picture as tiles of 32 pixels by 4 lines, in raster order of tiles. Tile (*tx*, *ty*) starts at byte ``base + (ty*(W/32) + tx)*384``. Its first 192 bytes hold luma and the next 192 chroma. Within each part, sample *r*\*32 + *c* (line *r* of the tile, pixel *c*) occupies bits ``12*i+11:12*i`` of the part read as one little-endian 1536-bit number (byte 0 holds bits 7:0). Chroma samples are stored in pixel order, so Cb and Cr alternate. A stored sample is the 10-bit input sample shifted left by two. The capture writes each tile as one six-beat write, split at a 4 KB boundary.

A frame buffer has *H*/4 tile rows. A field buffer has *H*/8 tile rows of field lines (R with interlaced input).

Decimated plane
~~~~~~~~~~~~~~~

The decimated plane D is luma at 8 bits, *W*/2 samples by *H*/2 rows for frames and fields alike. For a frame, with input luma *Y* at ten bits,

``D[y][x] = min(255, (Y[2y][2x] + Y[2y][2x+1] + Y[2y+1][2x] + Y[2y+1][2x+1] + 8) >> 4)``

and for a field, with *Y* its lines,

``D[y][x] = min(255, (Y[y][2x] + Y[y][2x+1] + 4) >> 3)``.

D is stored as tiles of 32 samples by 4 rows, ``ceil(W/64)`` tiles per row. Tile (*tx*, *ty*) starts at ``base + (ty*ceil(W/64) + tx)*128``, and sample *r*\*32 + *c* is byte *r*\*32 + *c* of the tile. Samples right of *W*/2 in the last tile column are zero. Each tile is one two-beat write.

Statistics
~~~~~~~~~~

For each captured picture *n* the capture computes ``pic_stats_t`` over its decimated plane, padding excluded:

- ``hist[b]``, the number of samples whose top four bits equal *b*;
- ``sad_prev``, the sum of ``|D(n) - D(n-1)|`` over all samples, and ``prev_valid``, when *n* has a predecessor in its sequence, otherwise both zero;
- ``sad_same``, the same against D(n-2), and ``same_valid``, when *n*-1 and *n*-2 are in the sequence without a gap, otherwise both zero.

Sums saturate at 32 bits and counts at 24 bits. ``sad_same`` always compares with D(n-2), which for alternating fields is the previous field of the same parity. D(n-1) and D(n-2) are read from DRAM during the capture of *n* (read ID 4).

Motion estimation
-----------------

With ``ME_ENABLE`` set, every source picture *s* that has a predecessor gets two block vector fields: the forward field F(*s*) on the block grid of its source predecessor *s*' with *s* as reference, and the backward field B(*s*) on the grid of *s* with *s*' as reference. For true motion *m* per pair, F is close to *m* and B to -*m*. Both are estimated by 3-D recursive search on the decimated planes D(*s*') and D(*s*). In video every picture is a source picture and *s*' is *s*-1, and in film *s*' and *s* are the first pictures of two consecutive film frames (see Film in the passes). Below, *s*-1 stands for *s*' wherever it names the reference picture of *s*. A picture without a predecessor is not estimated and its vectors are zero. It gets no V buffer, and neither does a follower.

Blocks and scan
~~~~~~~~~~~~~~~

A block is 8 by 8 samples of the decimated plane, 16 by 16 pixels. With *W* and *H* as captured, the grid has *BW* = *W*/16 columns and *BH* = ceil(*H*/16) rows, and *DW* = *W*/2 and *DH* = *H*/2 are the width and height of the decimated plane. The last block row may reach below the plane. Blocks are numbered *n* = 0 to *BW* *BH* - 1 in a meandering scan: block *n* is in row *by* = *n* / *BW*, at column *bx* = *n* mod *BW* on even rows and *BW* - 1 - (*n* mod *BW*) on odd rows. The scan direction *dir* is +1 on even rows and -1 on odd rows. The forward pass runs before the backward pass.

Matching
~~~~~~~~

A vector *v* = (*v_x*, *v_y*) is in quarter pels of full resolution, which are eighths of a decimated sample. The SAD of block (*bx*, *by*) at *v* compares the grid picture *G* with the reference picture *R*:

``SAD(v) = sum over i, j in 0..7 of |G(8 bx + i, 8 by + j) - r(i, j)|``

where *G*(*x*, *y*) is read with *y* clamped to [0, *DH*-1]. The reference sample is interpolated bilinearly in eighths:

- ``X = 8*(8 bx + i) + v_x`` and ``Y = 8*(8 by + j) + v_y + phase``;
- ``xi = X >> 3``, ``fx = X & 7``, ``yi = Y >> 3``, ``fy = Y & 7``;
- ``h0 = R(xi, yi)*(8-fx) + R(xi+1, yi)*fx`` and ``h1`` likewise on row ``yi+1``;
- ``r = (h0*(8-fy) + h1*fy + 32) >> 6``, an 8-bit sample.

Every *R* read is clamped to columns [0, *DW*-1] and rows [0, *DH*-1]. For frames the phase is 0. For fields it is ``4*(grid_bottom - ref_bottom)`` in eighths of a row, because a bottom field sits half a decimated row below a top field. A static interlaced scene therefore estimates zero vectors.

Candidates
~~~~~~~~~~

Each block evaluates twenty candidates. The index gives the order for ties and is not the order of evaluation.

.. list-table::
   :header-rows: 1

   * - Index
     - Candidate
     - Vector
     - Penalty
   * - 0
     - previous block
     - result of block *n*-1 of this pass, zero for *n* = 0
     - ``SPATIAL``
   * - 1
     - ahead
     - result of this pass at (clamp(*bx* + *dir*), *by* - 1), zero on row 0
     - ``SPATIAL``
   * - 2
     - temporal, same block
     - same field of *s*-1 (F for the forward pass, B for the backward pass) at (*bx*, *by*)
     - ``TEMPORAL``
   * - 3
     - temporal, ahead
     - same field of *s*-1 at (clamp(*bx* + *dir*), *by*)
     - ``TEMPORAL``
   * - 4
     - temporal, below
     - same field of *s*-1 at (*bx*, min(*by* + 1, *BH* - 1))
     - ``TEMPORAL``
   * - 5
     - zero
     - (0, 0)
     - ``ZERO``
   * - 6
     - parametric
     - from the global motion model, see below
     - ``PARAM``
   * - 7
     - previous block update
     - candidate 0 plus ``U[n mod 16]``
     - ``UPDATE``
   * - 8 + 2 *m*, *m* = 0 to 5
     - ahead probe *m*
     - candidate 1 plus ``S[m]``
     - ``UPDATE``
   * - 9 + 2 *m*, *m* = 0 to 5
     - negated ahead probe *m*
     - candidate 1 minus ``S[m]``
     - ``UPDATE``

clamp(*c*) limits a block column to [0, *BW*-1]. The temporal candidates are zero when *s*-1 has no vectors (it had no predecessor) and when *s* is decided with a cut. Every candidate, the sums of the updates and probes included, is clamped to [-512, 512] horizontally and [-256, 256] vertically before it is matched.

The update set *U* holds quarter-pel, half-pel and whole-pel steps, in quarter pels:

.. list-table::
   :header-rows: 1

   * - Entries
     - Vectors (x, y)
   * - 0 to 3
     - (1, 0), (-1, 0), (0, 1), (0, -1)
   * - 4 to 7
     - (4, 0), (-4, 0), (0, 4), (0, -4)
   * - 8 to 11
     - (2, 0), (-2, 0), (0, 2), (0, -2)
   * - 12 to 15
     - (12, 0), (-12, 0), (0, 8), (0, -8)

The probes reach across the whole vector range, so that a block far from its true vector can land near it and pass it on to its neighbours. They are taken from a lattice *L* of 16 pixels by 8 lines. With *k0* to *k7* the bits of *k* from the least significant, entry *k* is

``L[k] = (64*(i - 8), 32*(j - 8))`` in quarter pels, where ``i = 8*k0 + 4*k2 + 2*k4 + k6`` and ``j = 8*k1 + 4*k3 + 2*k5 + k7``.

Block *n* takes six entries from an offset *o* of the picture, and probe *m* is that entry scaled down by 1, 2 or 4:

``S[m] = L[(6*n + m + o) mod 256] / 2^(m mod 3)``, both components divided exactly.

The offset is 0 for a picture estimated without temporal candidates. For any other picture it is ``(o' + 157) mod 256``, where *o'* is the offset of its source predecessor *s*'. Both passes of a picture use the same offset. Without it a block would try the same entries in every picture, so a false vector that the spatial candidates spread over a region could hold it for several pictures, and a vector that only one block of a small picture can reach would be found late. 157 is close to 256 divided by the golden ratio, which keeps the offsets of successive pictures far apart.

Each probe is tried with both signs, so both ends of the range are reached from every ahead vector in every pass. The bits of *k* are interleaved and reversed, so that neighbouring blocks probe far apart and the first blocks of a pass already spread evenly over the range. The scaled probes cover the 64 by 32 pixels around the ahead vector at 8 by 4 and at 4 by 2 pixels, because on detailed content a SAD falls toward the true vector only within a few pixels of it. The small steps of *U* then refine the vector to a quarter pel.

The cost of a candidate is its SAD plus the penalty of its type from ``ME_PENALTY`` and ``ME_PENALTY_PARAM``, as committed for picture *s*. The candidate with the lowest cost wins, and of equal costs the lowest index wins. The block's result is the winning vector with the match error ``SAD >> 3`` of the winner, without its penalty.

Parametric candidate
~~~~~~~~~~~~~~~~~~~~

The global motion model has four parameters: *p1* and *p2* in quarter pels with 4 fraction bits (16 bits signed), and *p3* and *p4* in quarter pels per pixel with 16 fraction bits (18 bits signed). For block (*bx*, *by*) with its centre at ``xc = 16 bx + 8 - W/2`` and ``yc = 16 by + 8 - H/2`` pixels (frame lines for fields too), the forward candidate is

``P_x = (p1*4096 + p3*xc + 32768) >> 16`` and ``P_y = (p2*4096 + p4*yc + 32768) >> 16``,

each clamped to the vector range. The backward pass uses (-*P_x*, -*P_y*) of the same block position. The parameters are zero after reset, at the start of every sequence and for a picture decided with a cut. Otherwise they are those of the last fit of the global motion fitter (see Global motion fitter).

Vector fields
~~~~~~~~~~~~~

A block result is one 32-bit word: the match error in bits 31:21, *v_y* in bits 20:11 and *v_x* in bits 10:0, both two's complement (``block_vec_t``). A field is *BH* rows of *BW* words, word *bx* of a row at byte 4 *bx*, with rows ``VP = ceil(W/256)*64`` bytes apart. Words past *BW* in a row are zero. A V buffer holds F(*s*) from its base and B(*s*) from ``base + BH*VP``. Each row is written as one burst when its last block is estimated.

V buffers are taken in ring order, one for each estimated picture. Source picture *s* is estimated once its capture is complete, its decision has been taken, the estimation of *s*' has finished and the fit of *s*' has ended. The passes of *s* hold D(*s*'), D(*s*) and V(*s*') as readers, V(*s*') only when it is read. V(*s*') is retired when both passes of *s* and the post-processing of *s*' have finished, when the picture after the last follower of *s*' turns out to have no predecessor (a gap or a drop) and the post-processing of *s*' has finished, when the estimation of *s* starts and *s* is decided with a cut, or when its sequence ends. For fields, the half-row phase of Matching follows the parities of *s*' and *s*. With ``VEC_CONST`` set, estimation and post-processing never delay an output picture. With it clear, an output waits for its E field (see Time base and phase). A D buffer that estimation still reads is not free for capture, so a slow estimation stalls the input in stall mode and drops pictures in drop mode.

``ME_CYCLES`` counts the cycles from the start of a pass to the acknowledgement of its last row write and is updated when each pass ends.

An AXI error response during estimation is recorded as for every client, the data is used as returned and the pass completes.

Vector post-processing
----------------------

Every picture *s* with estimated vectors gets an eroded field E(*s*), one 64-bit record per 4 by 4 pixels, which the up-converter reads. The post-processing pass of *s* reads F(*s*) and B(*s*) once, erodes each to one vector per 4x4 pixels, and adds to every record a consistency value, a match error and two occlusion flags. It also collects statistics of the field and the 64 sample vectors of the global motion fitter. A picture without a predecessor gets an E field as well, so the up-converter needs no special case.

Records
~~~~~~~

A record is one little-endian 64-bit word (``eroded_rec_t``). Vectors are in quarter pels, two's complement, as in the block fields.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 63
     - ``cut``
     - the picture is decided with a cut, see Scene cuts in the passes
   * - 62
     - ``covered``
     - background is being covered, see Occlusion
   * - 61
     - ``uncovered``
     - background is being uncovered
   * - 60
     - ``first``
     - the picture has no predecessor
   * - 59:52
     - ``err``
     - match error, saturated
   * - 51:46
     - ``consist``
     - 0 consistent to 63 worst
   * - 45:42
     - 
     - zero
   * - 41:32
     - ``bwd.y``
     - eroded backward vector
   * - 31:21
     - ``bwd.x``
     - 
   * - 20:11
     - ``fwd.y``
     - eroded forward vector
   * - 10:0
     - ``fwd.x``
     - 

E has *H*/4 rows of *W*/4 records. Record (*c*, *r*) covers pixels 4 *c* to 4 *c* + 3 of frame lines 4 *r* to 4 *r* + 3 and is stored at byte ``base + 8*(r*W/4 + c)``. A row is 2 *W* bytes, a multiple of 64, so every row starts on a beat and the field is contiguous, *W* *H*/2 bytes in all. The pass writes it in address order as bursts of 16 beats from the base, the last burst shorter.

Erosion
~~~~~~~

Erosion follows the block erosion of "Motion-compensated video format conversion IC" (section 2.1), applied twice: a part of a block takes the median of its own vector and the vectors of the horizontal and vertical neighbours nearest to it. The first step goes from 16x16 blocks to 8x8 quadrants, the second from quadrants to 4x4 records. F and B are eroded alike, each on its own.

Medians are taken per component, ``med(a, b, c) = max(min(a, b), min(max(a, b), c))``. *V*(*bx*, *by*) is the vector of the field at block (*bx*, *by*), with *bx* clamped to [0, *BW*-1] and *by* to [0, *BH*-1].

- Quadrant (*u*, *w*), with *u* in 0 to 2 *BW* - 1 and *w* in 0 to 2 *BH* - 1, lies in block (*bx*, *by*) = (*u* >> 1, *w* >> 1) at position (*qx*, *qy*) = (*u* & 1, *w* & 1). Its vector is ``Q(u, w) = med(V(bx, by), V(bx + 2qx - 1, by), V(bx, by + 2qy - 1))``.
- Record (*c*, *r*) lies in quadrant (*u*, *w*) = (*c* >> 1, *r* >> 1). With *hx* = 2(*c* & 1) - 1 and *hy* = 2(*r* & 1) - 1 it takes ``Qo = Q(u, w)``, ``Qh = Q(u + hx, w)`` and ``Qv = Q(u, w + hy)``, where *u* + *hx* is clamped to [0, 2 *BW* - 1] and *w* + *hy* to [0, 2 *BH* - 1]. The eroded vector is ``med(Qo, Qh, Qv)``.

``fwd`` is the eroded vector of F(*s*) and ``bwd`` that of B(*s*).

Consistency and match error
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For true motion the backward vector is the negated forward vector, and the field is smooth. The record measures both, in quarter pels:

- ``d_fb = |fwd.x + bwd.x| + |fwd.y + bwd.y|``;
- ``d_s = max(|Qo.x - Qh.x| + |Qo.y - Qh.y|, |Qo.x - Qv.x| + |Qo.y - Qv.y|)`` for each field, with the quadrant vectors of the record's own erosion;
- ``consist = min(63, d_fb + max(d_s(F), d_s(B)))``.

``err = min(255, max(eF, eB))``, where *eF* and *eB* are the match errors of F(*s*) and B(*s*) at block (*c* >> 2, *r* >> 2).

Occlusion
~~~~~~~~~

A foreground object moving over the background makes the field converge at its leading edge, where the background is being covered, and diverge at its trailing edge, where it is uncovered. There the forward and backward vectors also disagree, because one of the two pictures does not show the area. With (*bx*, *by*) = (*c* >> 2, *r* >> 2) and positions clamped as above, the divergence of the forward block field is

``div = F(bx+1, by).x - F(bx-1, by).x + F(bx, by+1).y - F(bx, by-1).y``

and a record is ``covered`` when ``d_fb > OCCLUSION`` and ``div < -DIVERGENCE``, ``uncovered`` when ``d_fb > OCCLUSION`` and ``div > DIVERGENCE``. ``OCCLUSION`` and ``DIVERGENCE`` are the fields of ``VPOST_CTRL``.

Statistics and samples
~~~~~~~~~~~~~~~~~~~~~~

The pass sums over the *BW* *BH* blocks of the fields. The sums are exact in their registers.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - ``VEC_SUM_X``, ``VEC_SUM_Y``
     - sum of F.x and of F.y, two's complement
   * - ``VEC_SQ_X``, ``VEC_SQ_Y``
     - (sum of F.x squared) >> 4 and (sum of F.y squared) >> 4
   * - ``VEC_INCONSISTENT``
     - number of blocks with ``|F.x + B.x| + |F.y + B.y| > OCCLUSION``, F and B of the same block
   * - ``VEC_ERR_SUM``
     - sum of *eF* + *eB*

Software forms the mean as the sum over *BW* *BH* and the variance from the sum of squares. All of them, ``VEC_PIC`` and ``VPOST_CYCLES`` are updated together when a pass ends.

The 64 samples of the fitter lie on a fixed 8 by 8 grid of blocks. For *k* and *l* in 0 to 7, ``bx_k = ((2k+1)*BW) >> 4`` and ``by_l = ((2l+1)*BH) >> 4``. Sample 8 *l* + *k* is the vector of F(*s*) at block (*bx_k*, *by_l*) with the position of its centre, ``x = 16 bx_k + 8 - W/2`` and ``y = 16 by_l + 8 - H/2``, as the parametric candidate uses. Small pictures repeat blocks in the grid, and the repeated samples count as often as they occur.

Pictures without a predecessor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A picture without a predecessor has no V buffer. Its pass reads nothing and writes every record as zero vectors with ``consist``, ``err``, ``covered`` and ``uncovered`` zero, ``first`` set and ``cut`` as for any picture. Its statistics are zero and it sends no samples, so no fit runs.

Scheduling
~~~~~~~~~~

The pass of *s* starts when both estimation passes of *s* have finished and an E buffer is free. For a picture without a predecessor it starts once the decision of *s* has been taken. It holds V(*s*) as reader 8 and reads with AXI ID 7 and writes with ID 2. V(*s*) is retired as Vector fields gives, with the next source picture in place of *s*\+1. The estimation of the next source picture starts after the fit of *s* has ended, so its parametric candidate comes from the samples of *s* unless it is decided with a cut. Only source pictures are post-processed. E(*s*) is retired with P(*s*'), when no later output can use the pair. The E ring needs at least 3 buffers of *W* *H*/2 bytes.

The pass must not take more than 0.6 M cycles for 3840x2160. An AXI error response is recorded as for every client, the data is used as returned and the pass completes.

Global motion fitter
--------------------

The fitter fits the model of the parametric candidate, ``D_x = p1 + p3 x`` and ``D_y = p2 + p4 y``, to the 64 samples of picture *s* by least squares. It fits once over all samples, drops the samples that lie far from that fit and fits again over the rest. The result feeds the parametric candidate of the next estimation. All arithmetic is on exact integers, and each parameter is rounded once.

Fit
~~~

A fit over a set of *n* samples with positions (*x_i*, *y_i*) and vectors (*dx_i*, *dy_i*) solves each component on its own. For the horizontal one, with *a_i* = *x_i* and *d_i* = *dx_i*:

- ``S1 = sum a_i``, ``S2 = sum a_i^2``, ``Sd = sum d_i``, ``S12 = sum a_i d_i``;
- ``det = n*S2 - S1^2``, ``num_slope = n*S12 - S1*Sd``, ``num_offset = S2*Sd - S1*S12``;
- ``p3 = R(num_slope, det, 16)`` and ``p1 = R(num_offset, det, 4)``.

The vertical component gives ``p4`` and ``p2`` in the same way from *y_i* and *dy_i*. ``R(num, det, f)`` is ``num * 2^f / det`` rounded to the nearest integer with halves away from zero, that is ``sign(num) * floor((floor(|num| * 2^(f+1) / det) + 1) / 2)``, then clamped to the signed range of the parameter (16 bits for p1 and p2, 18 bits for p3 and p4). A fit is degenerate when *n* is less than ``GMF_CTRL.MIN_SAMPLES`` or either determinant is zero.

Procedure
~~~~~~~~~

1. The first fit runs over all samples of the picture. If it is degenerate, the result is zero, ``GMF_STATUS.DEGENERATE`` is set and the procedure ends.
2. Every sample is checked against the first fit. With ``P_x = (p1*4096 + p3*x + 32768) >> 16`` and ``P_y = (p2*4096 + p4*y + 32768) >> 16`` (the parametric candidate without its clamp), the residual is ``|dx - P_x| + |dy - P_y|`` quarter pels. A sample is kept when its residual is at most ``GMF_CTRL.BOUND``.
3. The refit runs over the kept samples. If it is degenerate, the result is the first fit and ``GMF_STATUS.REFIT_DEGENERATE`` is set. Otherwise the result is the refit.

The result replaces the parameters when the fit ends, and ``GMF_P1`` to ``GMF_P4`` and ``GMF_STATUS`` are updated with it. ``GMF_STATUS.ACCEPTED`` is the number of samples kept in step 2, and zero when step 2 did not run. The parameters are zero after reset, from the post-processing of the first picture of every sequence (also one that starts at a chain break, without a drain) and from the start of the estimation of a picture decided with a cut. A picture of the old sequence that is estimated after the first picture of the new one has been captured still uses the old parameters. If the parameters are cleared while a fit runs, that fit ends without changing them or the registers.

Agreement with a double-precision fit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``num / det`` is the exact least-squares solution, so a parameter that is not clamped lies within half an LSB of the double-precision least-squares solution over the same samples, scaled by 2^4 or 2^16. A reference in floating point should allow one LSB, because its own rounding can move a value across a half-way point. A double-precision reference that checks residuals against its own unrounded first fit can keep or drop differently only the samples whose residual is within 1.5 quarter pels of ``BOUND``. Its refit agrees to one LSB whenever no sample lies in that band.

Processing pass
---------------

The processing pass makes the frame P(*s*) of every source picture *s* when the input is interlaced or ``NR_ENABLE`` is set. It reads R(*s*), runs the de-interlacer on fields and then the noise reducer, and writes P(*s*) as tiles of a frame (see Picture buffers). With progressive input and noise reduction off the pass never runs, because capture writes P(*s*) itself. Followers get no pass and no P. In this section *s*-1 stands for the source predecessor *s*', so P(*s*-1) is P(*s*'), the frame made before P(*s*).

Vectors
~~~~~~~

Every 4x4 block of P(*s*), pixels 4 *c* to 4 *c* + 3 of frame lines 4 *r* to 4 *r* + 3, has one vector. It is ``bwd`` of record (*c*, *r*) of E(*s*) when ``VEC_CONST`` is clear and -``CONST_VEC``, clamped to the vector range, when it is set. Every prediction of the block, *F_mc* on its own lines and *M_Y* on the lines *u* and *l* of its missing lines, uses this vector, even where *u* or *l* lies in the block above or below (see Compensated prediction).

Windows
~~~~~~~

A beat of P(*s*) holds pixels *x0* to *x0* + 3 of frame line *y*, with *x0* a multiple of 4. For an original line, and for every line of a progressive picture, it needs those samples of R(*s*) and *F_mc* of the same pixels. A missing line needs luma columns *x0* - 1 to *x0* + 4 and chroma columns *x0* to *x0* + 3 of the field lines *u* and *l*, *F_mc* on line *y* and *M_Y* on lines *u* and *l*. A woven line needs columns *x0* to *x0* + 3 of line *y* of the partner, and *F_mc* when the noise reducer is on.

Reads and writes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Buffer
     - Read ID
     - Reader
     - What is read
   * - R(*s*)
     - 8
     - 9
     - every sample of the picture or field
   * - partner R(*s*\+1)
     - 9
     - 10
     - for a woven field, the missing lines of every block at zero vector
   * - P(*s*-1)
     - 10
     - 11
     - the tiles that the displaced block reaches, one line more above or below for a field
   * - E(*s*)
     - 11
     - 12
     - every record once, in address order, as bursts of 16 beats from the base, the last burst shorter

The pass writes P(*s*) with write ID 3, one six-beat write per tile in raster order of tiles, split where it crosses a 4 KB boundary. Tiles of R(*s*), of the partner and of P(*s*-1) may be read more than once, and their reads are in no fixed order. Every sample read is clamped to its picture: columns to [0, *W*-1], chroma indices to [0, *W*/2-1], frame lines of P(*s*-1) to [0, *H*-1] and field lines to [0, *H*/2-1]. The clamp of field lines gives the lines *u* and *l* at the top of a bottom field and at the bottom of a top field (see Intra-field interpolation).

A picture without a predecessor reads neither P(*s*-1) nor E(*s*), and neither does a picture decided with a cut. Its missing lines use *F_i* alone and the noise reducer passes its samples unchanged. With ``VEC_CONST`` set E(*s*) is not read. The partner is read only for a woven field, and every other missing line is mixed.

Scheduling
~~~~~~~~~~

The sequencer starts the pass of *s* when all of these hold:

- the capture of *s* is complete;
- the decision of *s* has been taken;
- the pass of *s*' has finished, unless *s* has no predecessor;
- the post-processing of *s* has finished, when ``VEC_CONST`` is clear, *s* has a predecessor and *s* is not decided with a cut;
- the capture of the partner *s*\+1 is complete and its decision has been taken, for a woven field;
- a P buffer is free.

At the start the sequencer takes the P buffer for writing and holds R(*s*) as reader 9, the partner as reader 10, P(*s*') as reader 11 and E(*s*) as reader 12, each only when it is read. When the pass is done it releases them and completes P(*s*) with the number of *s*. R(*s*) and the partner R(*s*\+1) are retired when the pass has finished. R of a follower that no pass reads (the third field of a 3:2 frame, or any follower of a progressive film frame) is retired when its decision has been taken. P(*s*') and E(*s*) are retired as their own sections give. Every R buffer is also retired when its sequence ends. Passes of one sequence run one at a time and in picture order. An output picture that needs P(*s*) waits until the pass of *s* is done, and a drain ends only after the pass of every source picture of the old sequence.

The command's ``weave`` bit is set exactly for a woven field (see Film in the passes), and the partner is read only then.

``PROC_CYCLES`` counts the cycles from the acceptance of the pass command to the acknowledgement of its last tile write and is updated when each pass ends.

The pass must not take more than 2.1 M cycles for 3840x2160 progressive input or 1.1 M cycles for a 1920x1080 frame made from fields, which is four cycles per 4x4 block of a picture and eight per block of a field. Both budgets hold with a DRAM latency of 250 cycles and with estimation and post-processing running beside the pass. An AXI error response is recorded as for every client, the data is used as returned and the pass completes.

De-interlacer
-------------

With interlaced input the processing pass turns every field *s* into a frame P(*s*) of *H* lines. A field of parity *b* holds the frame lines *y* with *y* mod 2 = *b*. These are the original lines, and they are copied into P(*s*) unchanged. Every other line is a missing line, and each of its samples is mixed from an intra-field interpolation *F_i* and the compensated prediction *F_mc* by the mixer of "Motion-compensated video format conversion IC" (section 2.2):

``F_o = p F_i + (1 - p) F_mc``

The gain *p* makes the flicker of the interpolated sample along the motion trajectory equal to that of the original lines next to it, so a good vector gives a small *p* and a wrong one falls back toward *F_i*. With progressive input every line is an original line and P(*s*) is the captured picture, before noise reduction.

All samples are the stored 12-bit samples (10.2). Arithmetic is on integers, ``>>`` is an arithmetic shift, and sign(*d*) is -1, 0 or 1.

Compensated prediction
~~~~~~~~~~~~~~~~~~~~~~

*F_mc*(*x*, *y*) is the sample of P(*s*-1) found as in Interpolation (Output pictures), with the bilinear arithmetic, chroma positions and clamping given there, at the offset ``(o_x, o_y) = (4*bwd.x, 4*bwd.y)`` in 1/16 pel. *bwd* is the backward vector of record (*x* >> 2, *y* >> 2) of E(*s*) when ``VEC_CONST`` is clear, and -``CONST_VEC``, clamped to the vector range, when it is set. P(*s*-1) is always a frame, so frame line *y* of field *s* needs no parity phase. The noise reducer uses the same prediction.

Where the mixer needs the prediction on an original line *y'* next to a missing sample (*x*, *y*), it takes it at line *y'* with the offset of (*x*, *y*), not of the record that holds line *y'*. This is written *M*(*x*, *y'*) below.

Intra-field interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~

For a missing line *y* the line above is *u* = *y* - 1 and the line below is *l* = *y* + 1. At the top of a bottom field *u* is *y* + 1, and at the bottom of a top field *l* is *y* - 1, so both are original lines. *U* and *L* are the samples of field *s* on lines *u* and *l*, with columns clamped to [0, *W*-1].

Luma follows the edge with the smallest difference among three directions *k* = -1, 0 and 1:

- ``e_k = |U_Y(x+k) - L_Y(x-k)|``;
- the direction is 0 unless ``min(e_-1, e_1) < e_0``, and then -1 when ``e_-1 <= e_1`` and 1 otherwise;
- ``F_i = (U_Y(x+k) + L_Y(x-k) + 1) >> 1`` for the chosen *k*.

Chroma is interpolated vertically, ``F_i = (U_C(x) + L_C(x) + 1) >> 1``, so Cb and Cr are never mixed.

Mixer gain
~~~~~~~~~~

The gain is computed from luma in 1/256, as *P* from 0 to 256:

- ``A = U_Y(x) - M_Y(x, u)`` and ``B = L_Y(x) - M_Y(x, l)``;
- ``N = |A + B| + δ`` and ``D = 2*|F_i - F_mc| + δ``, with *F_i* and *F_mc* of luma at (*x*, *y*) and δ = max(1, ``DEINT_CTRL.DELTA``);
- *P* = 256 when *N* >= *D*;
- otherwise, with *e* the position of the leading one of *D* (*D* is below 2^14, so *e* <= 13) and *i* bits 12:6 of ``D << (13 - e)``, ``P = min(256, (N * REC[i] + 2^(e+1)) >> (e + 2))``.

``REC`` is a constant table of 128 entries, ``REC[i] = round(2^18 / (257 + 2i))``, that is 2^17 over 128 + *i* + 1/2, the middle of the values of the top eight bits of ``D << (13 - e)`` that share index *i*. No entry lies half-way between two integers. The entries run from 1020 down to 513. The table is generated and committed with the RTL, and a model should compute it from this formula.

Mix
~~~

Luma and chroma of the sample are mixed with the same *P*. With ``d = F_i - F_mc`` of the component,

``F_o = F_mc + sign(d) * ((P*|d| + 128) >> 8)``.

Halves are rounded away from *F_mc*, so a difference that is symmetric about zero gives no bias. *F_o* always lies between *F_i* and *F_mc*, both included, and needs no saturation. *P* = 256 gives *F_i* and *P* = 0 gives *F_mc*, bit for bit.

Pictures without a predecessor and woven fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A field without a predecessor has no P(*s*-1). Its missing lines use *P* = 256, that is *F_i* alone. A field decided with a cut is made in the same way.

A field that is woven with its film partner (see Film in the passes) takes its missing lines from the partner field, which holds exactly those lines, at zero vector. This is the mixer with *P* = 0 and *F_mc* replaced by the partner's sample at (*x*, *y*). The partner must have the opposite parity. A weave asked for with a partner of the same parity is not done, and the field is mixed as above.

Fields of one parity in a row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a field is lost or doubled in the input, two consecutive fields have the same parity. The second is processed like every other field. Its missing lines follow from its own parity, and its prediction comes from the frame P(*s*-1), so no parity correction is needed. It is never woven with the field before it. The estimator treats the pair as any same-parity pair (phase 0).

Noise reducer
-------------

With ``NR_ENABLE`` set, every sample of P(*s*) passes a first-order recursive filter with motion compensation in its loop, as in "Motion-compensated video format conversion IC" (section 2.4). The input *F* is the de-interlaced sample for interlaced input, or the captured sample for progressive input, and *F_mc* is the compensated prediction from P(*s*-1) (see Compensated prediction), which is itself the filtered previous picture. Original lines are filtered like the others. The output is

``F_r = F_mc + sign(d) * ((K*|d| + 32) >> 6)`` with ``d = F - F_mc``,

where the gain *K*, from 0 to 64 in 1/64, is set per pixel by a motion detector. Halves are rounded away from *F_mc*, because a truncating recursion in 10.2 drifts by about 0.3 LSB of 10 bits over a long static run. *F_r* always lies between *F* and *F_mc*, both included, and *K* = 64 gives *F*. Chroma uses the gain of its pixel.

Motion detector
~~~~~~~~~~~~~~~

The detector looks at the luma difference in a window of three pixels inside the pixel's group of four (pixels 4 *g* to 4 *g* + 3 of a line, with *g* = *x* >> 2). With ``a_j = |F_Y(4g+j) - F_mc,Y(4g+j)|`` and *j* = *x* & 3:

- ``m = a_max(j-1, 0) + 2*a_j + a_min(j+1, 3)``, four times the weighted mean difference, from 0 to 16380;
- ``K = min(64, GAIN + ((max(0, m - THRESHOLD) * SLOPE) >> 6))``, with the fields of ``NR_CTRL``.

Up to ``THRESHOLD`` the area is taken as still and filtered with *K* = ``GAIN``, which at the reset value of 16 leaves about a seventh of the noise power. Above it the gain rises by ``SLOPE``/64 per step of *m* until the filter passes its input.

A picture without a predecessor uses *K* = 64 everywhere, so it passes its input unchanged and starts the recursion. A picture decided with a cut does the same.

``DEINT_CTRL`` and ``NR_CTRL`` are working registers, used through a commit like ``SIZE``. Every pass takes them, with ``NR_ENABLE``, from the settings of its picture.

Cadence and scene cuts
----------------------

The cadence detector decides for every captured picture whether it is part of film carried by 3:2 or 2:2 pull-down, and whether a scene cut lies between it and its predecessor. It runs in the leader, or in a standalone instance, on the statistics record of each picture (see Statistics), which in stripe mode is the sum over the chain. The sequencer waits for the decision of each picture before its passes and outputs, and a cut acts on the passes and the outputs of the picture. A film decision sets which pictures are processed, how fields are woven and where the output phase is taken (see Film in the passes).

The detector gets one record per captured picture, in picture order, and flushes. Standalone the record is the picture's own statistics, and in the leader it is the chain record sent on ``link_stats_o``. An instance in stripe mode that is not the leader gives its detector nothing. ``interlaced``, ``bottom`` and the ``CAD_CTRL``, ``CAD_THRESH`` and ``CUT_THRESH`` fields of a record are those of the picture's settings in the instance. A chain record with its restart bit set goes to the detector as a flush. A flush is sent after the last picture of a sequence as soon as it is known, that is after the record of the newest picture once a new sequence starts, a picture is dropped or ``ENABLE`` is low in a cycle after a capture started, and at once when a restart is taken. No flush is sent when no record has been sent since the last flush or reset.

All arithmetic is on unsigned integers without rounding, except the running averages, where ``>>`` is an arithmetic shift.

Measures and averages
~~~~~~~~~~~~~~~~~~~~~

For the record of picture *n* the detector forms:

- *P* = ``sad_prev`` and *S* = ``sad_same``, and *P'*, the *P* of the last picture before;
- the sample count *N*, the sum of the 16 bins of ``hist``;
- the histogram change *H*, the sum over the bins of ``|hist[b] - hist'[b]|``, where ``hist'`` is that of the last picture before, used only when ``prev_valid`` is set.

Whether *n* is a cut (see Scene cuts) is found first. *P* is usable when ``prev_valid`` is set and *n* is not a cut, and *P'* is usable when *P* of the last picture before was usable, no flush came after that picture and ``prev_valid`` of *n* is set. *S* is usable when ``prev_valid`` and ``same_valid`` are set and neither *n* nor the picture before it is a cut, because *S* then compares two shots.

The detector keeps two running averages, *AP* of *P* and *AS* of *S*. Each holds a 32-bit value and a count *w* from 0 to 4 of the measures it has taken, and it is empty while *w* is 0. A record is classified with the averages as they were before it. After that, an average whose measure *m* is usable is updated and *w* is incremented up to 4:

- when *w* is 0 it is loaded with *m*;
- when *w* is 1 to 3 it becomes ``max(A, m)``;
- when *w* is 4 it becomes ``A + ((m - A) >> k)`` with ``k = max(1, AVG_SHIFT)``.

Both averages become empty at reset, at a record without a predecessor, at a flush and at a cut. The first four measures are combined by their maximum because in film the first measure may come from two fields of one frame, and an average that starts from it would make the next picture look like a cut.

Classes
~~~~~~~

A measure *m* with its average *A* is given one of four classes:

- still when *m* is not usable, *A* is empty or ``16*A < FLOOR*N``;
- small when ``16*m <= SMALL*A``;
- large when ``16*m >= LARGE*A`` and it is not small;
- middle otherwise.

*cP* is the class of *P* with *AP*, and *cS* that of *S* with *AS*. The pair class *cQ* compares *P* with *P'* instead of an average:

- still when *P* or *P'* is not usable, *AP* is empty or ``16*AP < FLOOR*N``;
- small when ``16*P <= PAIR*P'``;
- large when ``16*P' <= PAIR*P`` and it is not small;
- middle otherwise.

``SMALL``, ``LARGE``, ``FLOOR`` and ``PAIR`` are the fields of ``CAD_THRESH``. 2:2 fields are told by *cQ*, because the difference between the two fields of a film frame holds the vertical detail of the picture and is seldom small against the average. A scene with too little motion to tell the patterns apart gives still classes only.

Patterns
~~~~~~~~

A cadence has a period of *T* pictures, and within it a picture has a phase from 0 to *T* - 1. With 3:2 fields, phases 0 and 1 are the two fields of one film frame, and phases 2 to 4 are the three fields of the next, phase 4 repeating phase 2. With 3:2 frames (24 pictures in 60), phases 0 and 1 show one film frame and phases 2 to 4 the next. With 2:2, phases 0 and 1 show one film frame. Every phase not listed as small is expected large.

.. list-table::
   :header-rows: 1

   * - Cadence
     - Input
     - *T*
     - Class
     - Small at phases
     - ``weave_prev`` at phases
     - ``repeat_pic`` at phases
   * - 3:2
     - fields
     - 5
     - *cS*
     - 4
     - 1, 3, 4
     - 4
   * - 3:2
     - frames
     - 5
     - *cP*
     - 1, 3, 4
     - none
     - 1, 3, 4
   * - 2:2
     - fields
     - 2
     - *cQ*
     - 1
     - 1
     - none
   * - 2:2
     - frames
     - 2
     - *cP*
     - 1
     - none
     - 1

A class contradicts a phase when it is small at a phase expected large, or large or middle at a phase expected small. A still class contradicts nothing. A middle class at a phase expected small ends film because the repeat that should confirm the pictures before it is in doubt. A record *breaks* when it has no predecessor, is a cut, or is a field with the same parity as the field before it.

Hypotheses and lock
~~~~~~~~~~~~~~~~~~~

The detector numbers the records in *q*, which is 0 for the first record after reset or a flush and for a record without a predecessor, and one more than before for every other record. Every cadence keeps *T* hypotheses *h* from 0 to *T* - 1, and under hypothesis *h* the record *q* has phase ``(q + h) mod T``. Each hypothesis has a run *r* from 0 to 15 and two evidence bits, one for a small class and one for a large class. For each record, with its class for that cadence and its phase under the hypothesis:

1. If the record breaks, the cadence is disabled in ``CAD_CTRL`` (``FILM_32``, ``FILM_22``) or the class contradicts the phase, *r* and both bits are cleared.
2. Otherwise a small or large class sets its bit. At phase *T* - 1, *r* is incremented, saturating at 15, when both bits are set, and is kept otherwise. Both bits are then cleared.

A run therefore counts the periods in a row that each show the expected small and large classes without a contradiction. Periods with still and middle classes only neither count nor break it.

The detector is either in video or locked to a cadence, with a predicted phase for the next record. A hypothesis qualifies at a record when it is at phase *T* - 1 and its run, after the record, is at least ``max(1, LOCK_PERIODS)``. A locked detector leaves the lock at a flush and at a record that breaks, has that cadence disabled, or has a class that contradicts the predicted phase. A detector locked to 2:2 also leaves it at a record where a 3:2 hypothesis qualifies. Otherwise the record holds the lock at the predicted phase, and the next record is predicted one phase later, modulo *T*.

A detector in video after these steps locks when a hypothesis qualifies, and the next record is predicted at phase 0. If both cadences qualify, 3:2 wins. The record that locks is itself decided as video, and a record that leaves the lock may also lock again. The 3:2 cadence takes precedence because the pairs of fields in 3:2 film also pass the 2:2 test for up to two periods in a row.

Decisions
~~~~~~~~~

The detector gives one decision (``link_decision_t``) per picture, in picture order, with ``restart``, ``apply`` and ``apply_pic`` zero. A record that holds the lock at a phase expected small, with a small class, confirms the film pictures before it. Records that hold the lock at other phases wait for such a record. A record that holds the lock at a phase expected small with a still class confirms nothing, because a repeat or a weave is made only where a measure shows it. The lock still holds, so a scene that is briefly too still for the measures does not lose it.

.. list-table::
   :header-rows: 1

   * - Record
     - Decisions given with the record
   * - holds the lock at a phase expected small, small class
     - the waiting pictures and the record's picture as film
   * - holds the lock at a phase expected small, still class
     - the waiting pictures and the record's picture as video
   * - holds the lock at a phase expected large
     - none, the picture waits
   * - leaves the lock, or the detector is in video
     - the waiting pictures as video, then the record's picture as video
   * - flush
     - the waiting pictures as video

A film decision has the locked ``cadence`` (``Cad32`` or ``Cad22``), the picture's ``phase``, ``weave_prev`` and ``repeat_pic`` from the table of patterns, and ``cut`` zero. A video decision has ``cadence`` ``CadVideo`` and ``phase``, ``weave_prev`` and ``repeat_pic`` zero, and ``cut`` set when the picture is a cut. A picture that waits is decided as video when the lock ends before it is confirmed, or when the record at the next phase expected small has a still class.

A film picture at phase *p* is decided with the record of the next phase expected small. With 3:2 fields that is up to four fields later (phase 0 waits for phase 4), and in the other cadences at most one picture later. Video pictures are decided with their own record. Both lie within the delay *L* of Output delay. A lock starts at phase 0 and film is confirmed up to a phase 4 with 3:2 fields, so every woven field is decided together with the field it is woven with.

Scene cuts
~~~~~~~~~~

Record *n* is a cut when ``CAD_CTRL.CUT`` and ``prev_valid`` are set, *AP* has taken four measures (*w* = 4) and all of the following hold:

- ``16*P >= RATIO*AP``;
- ``16*P >= FLOOR*N``;
- ``256*H >= HIST*N``, which always holds with ``HIST`` zero.

``RATIO`` and ``HIST`` are the fields of ``CUT_THRESH``. A cut lies between *n* - 1 and *n*, so the decision of *n* carries it. A cut empties both averages and breaks, which ends a lock and clears every run. No cut can be found in the four pictures after a cut. Cuts in film are common at film-frame boundaries, and the lock is not kept across them because the averages restart and the patterns cannot be checked for the next pictures.

Sequences
~~~~~~~~~

Reset clears the detector: video, averages empty, runs and evidence bits cleared, nothing waiting. A record without a predecessor decides the waiting pictures as video and clears the detector in the same way before it is classified. A flush does the same without a picture. A flush must follow the last picture of every sequence and every picture after which the input stops or a picture is dropped, as soon as that is known, so that the decisions of the last pictures are not held back.

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

``CAD_STATUS`` shows the detector after each record and each flush, and a flush leaves ``PIC``. ``CAD_LOCK_COUNT`` counts locks, ``CAD_UNLOCK_COUNT`` counts locks that end, ``CUT_COUNT`` counts cuts and ``CUT_PIC`` holds the picture of the last cut. The counters wrap and are cleared by reset only. Three interrupt causes of ``IRQ_STATUS`` are set by the detector: ``CAD_LOCK`` after a record that locks, ``CAD_UNLOCK`` after a record or flush that ends a lock, and ``CUT`` after a cut. They are bits 5 to 7. In a stripe instance that is not the leader the detector gets no record, so its status, counters and causes stay at their reset values.

``CAD_CTRL``, ``CAD_THRESH`` and ``CUT_THRESH`` are working registers, used through a commit, and every record is classified with the settings of its picture. A change of ``FILM_32`` or ``FILM_22`` starts a new sequence. The other fields take effect with the picture that applies them.

Scene cuts in the passes
------------------------

Every captured picture gets one decision (see Decisions), and the estimation, post-processing and processing passes of a picture start only after its decision has been taken. Capture never waits for a decision. A video picture is decided with its own record, and a picture that waits for a film confirmation holds its passes back by up to *L* pictures (see Output delay). The detector is flushed after the last picture of every sequence, so a drain waits for the decisions of the old sequence and then for its passes, and never for a decision that cannot come.

A picture *c* decided with ``cut`` set follows a scene cut between *c*-1 and *c*. It keeps its predecessor for capture, statistics and the sequence, but its passes take nothing from the shot before the cut:

- The estimation of *c* runs both passes as usual on D(*c*') and D(*c*), with the temporal candidates zero as if *c*' had no vectors, and with the parametric candidate zero. The fitter is cleared when the estimation of *c* starts, before its first pass, and V(*c*') is retired then because it is not read.
- The post-processing of *c* sets ``cut`` in every record of E(*c*). The fit of the samples of *c* feeds the estimation of the next source picture as usual.
- The processing pass of *c* is made as for a picture without a predecessor: the missing lines use *F_i* alone and the noise reducer passes its input. It reads neither P(*c*') nor E(*c*) and does not wait for E(*c*).

A film decision never carries a cut, so *c* is always video in the passes and a source picture, and *c*' is its source predecessor (see Film in the passes).

A cut decided for a picture without a predecessor only clears the fitter and sets ``cut`` in its records, because its passes read nothing before it anyway. A decision is taken once per picture, and a decision for a picture this instance does not hold is dropped.

Film in the passes
------------------

The sequencer turns the film decisions into film frames. Each film frame is made once, from its first picture, and the pictures that only repeat it or complete it start no pass. The outputs are interpolated between consecutive frames on a timeline where the frames of a cadence are evenly spaced, so locked film is shown without judder. A picture decided as video is a frame of its own, as before.

Film frames
~~~~~~~~~~~

The first phases of a cadence are 0 and 2 for ``Cad32`` and 0 for ``Cad22``. Picture *n* is *film in the passes* when its decision has a film cadence and either its phase is a first phase, or *n* has a predecessor and *n*-1 is film in the passes with the same cadence at the phase before. Every other picture is *video in the passes*, whatever its decision.

A picture that is film in the passes at a first phase starts a film frame, and every later one of the run joins that frame until the next first phase. A frame started at phase 0 can hold phases 0 and 1, and one started at phase 2 can hold phases 2 to 4. With fields, and with 2:2 frames, the detector decides every picture of a period with one record, so a frame holds all its pictures. With 3:2 frames, phase 4 is decided on its own record and may be video while phases 2 and 3 are film, and the frame then ends at phase 3.

The first picture of every film frame and every picture that is video in the passes is a *source picture*. Every other picture is a *follower* of the frame it joins. The *source predecessor* *s*' of a source picture *s* that has a predecessor is the last source picture before *s* in its sequence. It is *s*-1 unless a frame with followers lies just before *s*. The first picture of every sequence is video, because the detector starts in video.

Passes
~~~~~~

Only source pictures are estimated, post-processed and processed, each with its source predecessor in place of the picture before it:

- The estimation of *s* runs between D(*s*') and D(*s*), so in film it pairs the first pictures of two consecutive frames. For fields that is the decimated plane of each frame's first field. The temporal candidates come from V(*s*'), the pair before.
- The post-processing of *s* reads V(*s*) as for any picture, and its samples feed the fit for the next source picture.
- The processing pass of *s* reads P(*s*') and E(*s*).

With interlaced input, the first field *s* of a film frame that has a follower is *woven*. Its follower *s*\+1 is the *partner*. The pass keeps the lines of *s*, takes every missing line from R(*s*\+1) at zero vector (see Pictures without a predecessor and woven fields) and then runs the noise reducer on the woven frame with *F_mc* from P(*s*') at the vector of E(*s*). The two fields always have opposite parities, because a field with the parity of the field before it breaks the cadence. A picture that is video in the passes is never woven, so a field whose pair is not confirmed is de-interlaced on its own and no frame holds fields of two shots. With progressive input, a film frame is the picture of its first picture, processed as any picture.

Followers start no estimation, post-processing or processing pass and get no V, E or P. Their buffers are retired as soon as nothing reads them:

- R of a partner is read by the pass of the woven field and retired when that pass has finished. R of any other follower is retired when its decision has been taken.
- P that capture wrote for a follower (progressive input with noise reduction off) is retired when its decision has been taken.
- D(*n*) of every picture is read by the statistics of *n*\+1 and *n*\+2. D of a follower is retired once its decision has been taken and the capture of *n*\+2 is complete, or *n*\+2 is known not to follow it in the sequence. D of a source picture is also read by the estimation of the next source picture, and it is retired once that estimation has finished as well, or that picture is known not to exist in the sequence.

Every buffer is also retired when its sequence ends. P of the last source picture of a sequence is not held for the followers after it. It is retired once the time base has passed the last of them (see Time base and phase). Passes of one kind run in picture order over the source pictures.

Stripes, cuts and edits
~~~~~~~~~~~~~~~~~~~~~~~

Every instance derives the film frames from the decisions it receives alone, so the four instances of a stripe chain make the same frames, weave the same fields and take the same pairs and phases. The decisions carry ``cadence``, ``phase``, ``weave_prev`` and ``repeat_pic``, and the rules above use ``cadence`` and ``phase``. ``weave_prev`` and ``repeat_pic`` agree with them and are not needed.

A record that leaves the lock decides the pictures that wait for a confirmation, and its own, as video (see Decisions), so an edit or a cut ends film processing at the latest at the first field that contradicts the cadence. Fields before it that were never confirmed are de-interlaced as video. An output whose pair spans a cut repeats the nearer picture, as Block vectors and weights gives.

Example
~~~~~~~

1080i film with 3:2 pull-down enters at 60 fields per second and is converted to 120 pictures per second (``RATE.IN`` 1, ``RATE.OUT`` 2, so *t_k* = *k*/2). The detector is locked and every picture from 55 to 120 is decided as film, with phase 0 at every multiple of 5. Pictures 60 to 64 are decided with the record of 64, and the period repeats every five fields.

.. list-table::
   :header-rows: 1

   * - Picture
     - Phase
     - Role
     - Passes and reads
     - Retired
   * - 60
     - 0
     - first picture of frame A, shown at 61.5
     - estimation on D(57) and D(60) with V(57), post-processing to E(60), processing of R(60) woven with R(61), P(57) and E(60) into P(60)
     - R(60) after its pass, D(60) after the estimation of 62
   * - 61
     - 1
     - partner of 60
     - none
     - R(61) after the pass of 60, D(61) at its decision and the capture of 63
   * - 62
     - 2
     - first picture of frame B, shown at 64
     - estimation on D(60) and D(62) with V(60), post-processing to E(62), processing of R(62) woven with R(63), P(60) and E(62) into P(62)
     - R(62) after its pass, D(62) after the estimation of 65
   * - 63
     - 3
     - partner of 62
     - none
     - R(63) after the pass of 62
   * - 64
     - 4
     - repeat of frame B
     - none
     - R(64) at its decision, D(64) at its decision and the capture of 66

The outputs around these frames are:

.. list-table::
   :header-rows: 1

   * - *k*
     - *t_k*
     - Pair (*b*, *e*)
     - α
   * - 118
     - 59
     - (57, 60)
     - 0, P(57) alone
   * - 119 to 122
     - 59.5 to 61
     - (57, 60)
     - 13, 26, 38, 51
   * - 123
     - 61.5
     - (60, 62)
     - 0, P(60) alone
   * - 124 to 127
     - 62 to 63.5
     - (60, 62)
     - 13, 26, 38, 51
   * - 128
     - 64
     - (62, 65)
     - 0, P(62) alone
   * - 129 to 132
     - 64.5 to 66
     - (62, 65)
     - 13, 26, 38, 51

For output 119, *X* = 2 and *G* = 10 (see Time base and phase), so α = floor(266/20) = 13. Output 123 is the first with *b* = 60, and when it starts P(57) and E(60) are retired. Output 119 waits for the capture of picture 64 (output delay 4) and for the decision of 61, the last picture of frame A, which both come with the record of 64.

If instead the record of 107 leaves the lock, pictures 105 to 107 are decided as video with it. Frame B of the period at 100 is then followed by source picture 105, shown at its own time. Output 208 (*t* = 104) is P(102) alone, output 209 (*t* = 104.5) is (102, 105) at α = 32, and output 210 is P(105) alone. Picture 105 is estimated against D(102) and de-interlaced with P(102) as its prediction. No output is repeated or skipped. When the detector locks again, the first film frame is shown 3/2 after its first picture, and the outputs before it are interpolated toward it from the last video picture.

With 2:2 film in 60 progressive frames per second (``RATE.IN`` 1, ``RATE.OUT`` 2) the frames are two pictures apart and every frame is shown four times, at α 0, 16, 32 and 48.

Output pictures
---------------

Time base and phase
~~~~~~~~~~~~~~~~~~~

Output pictures are numbered *k* = 0, 1, 2 and so on from reset. Each has a time *t_k* on the source timeline, an exact fraction kept as an integer part *a_k* (a picture number) and a numerator *m_k* over ``RATE.OUT``:

- *t_0* = 0, the time of picture 0;
- *t_{k+1}* = *t_k* + ``RATE.IN``/``RATE.OUT``, with the rates of the settings of picture *a_k*. If the settings of picture *a_{k+1}* have different rates from those of *a_k*, *m_{k+1}* is set to 0 (the time snaps to the start of that picture). Only the rates in the commit count, so re-committing the same rates changes nothing.

The time advances by input pictures in every mode, film included. The decisions choose only the pair and the phase of each output, so every *k* is made once, and no output is repeated or skipped when a cadence locks or breaks.

Every source picture *s* (see Film in the passes) is shown at a time τ(*s*), a multiple of 1/2, and *h*(*s*) = 2 τ(*s*):

- a picture that is video in the passes is shown at its own time, τ(*s*) = *s*;
- the first picture of a 3:2 frame started at phase 0 is shown at *s* + 3/2, and that of a frame started at phase 2 at *s* + 2, so the two frames of a period are 5/2 apart;
- the first picture of a 2:2 frame is shown at *s* + 3/2;
- where this would not place *s* before the next source picture *u* of its sequence, τ(*s*) is *u* - 1/2. That happens only to a 3:2 frame of progressive pictures started at phase 2 whose phase 4 is video, which is then shown at *s* + 3/2.

Display times increase with the picture number. Frames are shown later than their first pictures so that every decision an output needs is taken within the output delay (see Output delay).

Output *k* is interpolated between the source pictures *b* and *e*. *b* is the last source picture of the sequence of *a_k* with τ(*b*) at most *t_k*, and *e* is the next source picture after *b* in that sequence, if there is one. With *R* = ``RATE.OUT`` of the rates that gave *t_k*,

``X = 2 m_k + R (2 a_k - h(b))`` and ``G = R (h(e) - h(b))``,

and the phase is α = floor((128 *X* + *G*) / (2 *G*)), the fraction (*t_k* - τ(*b*)) / (τ(*e*) - τ(*b*)) rounded to the nearest 1/64 with halves up. Between two video pictures this is floor((128 *m_k* + *R*) / (2 *R*)). If α is 64, the output is made as α = 0 with *e* in place of *b*. Output *k* uses P(*b*) as P(*s*-1) and P(*e*) as P(*s*) of Interpolation, and E(*e*) as E(*s*). With α = 0 only P(*b*) is used.

If *b* is the last source picture of its sequence, every output with that *b* is made at α = 0 from P(*b*), with the output settings of *b*. The one exception is an output whose video phase floor((128 *m_k* + *R*) / (2 *R*)) is 64: it is made as α = 0 from picture *a_k* + 1, the first picture of the next sequence, with its settings, once that picture is complete and decided. Otherwise output *k* uses the output settings (guards, output format and vector) of *e*, or of *b* when α is 0.

Output *k* starts when P(*b*) is complete and, for α > 0, P(*e*) is complete. With ``VEC_CONST`` clear and α > 0 it also waits until E(*e*) is complete. Before that, *b*, *e* and their display times must be known. Decisions come in picture order, and the output waits until picture *a_k* + 1 and every picture up to the last one that the frame of *e* can hold have been decided. That last picture is *e* itself when *e* is video in the passes, phase 1 for a frame started at phase 0, and phase 4 for a 3:2 frame started at phase 2. Pictures that are known to lie past the end of the sequence of *a_k* are not waited for. It also waits for the output delay below.

With *L* = 0 no picture is film, *b* is *a_k* and *e* is *a_k* + 1, and the output waits only for the decisions of the pictures it reads: that of P(*a_k*), and that of P(*a_k* + 1) when α > 0 and *a_k* + 1 has a predecessor. The sequence is known to end after *n* from the moment the start of picture of *n* + 1 begins a new sequence, or, when *n* is the newest captured picture, from the moment a picture is dropped, ``ENABLE`` is low in a cycle after the capture of *n* started, or a restart is taken (see Stripe decisions). The outputs are then made without waiting for another picture. Output pictures are made and sent strictly in order. The block does not keep real time: the pace is set by the input and by ``m_vid_tready``.

A restart numbers the next captured picture *r* instead of *n* + 1, where *n* is the last picture started before it. The time base takes *r* as the picture after *n* and is otherwise unchanged, so *a* + 1 above means *r* where *a* is *n*. A restart taken before the first picture after reset makes *r* the picture at *t_0*. Picture numbers in display times are counted in the same way.

A buffer of P is retired when no later output can use it, that is, once an output with a later *b* has started or the time base has passed the last picture of its sequence. At the end of a sequence P(*b*) of the last output is retired once every output with *a_k* up to the last picture *n* of the sequence has started, also when followers of *b* lie between *b* and *n*. A restart or a chain break therefore never keeps it until the first output of the next sequence. An output whose video phase is 64 and which is made from the first picture of the next sequence retires P(*b*) when it starts. A P buffer of a follower is retired as Film in the passes gives.

Output delay
~~~~~~~~~~~~

Film decisions need the statistics of later pictures, so while film detection is enabled the output runs a fixed number *L* of pictures behind the capture. *L* is 0 when both ``CAD_CTRL.FILM_32`` and ``CAD_CTRL.FILM_22`` are clear in the settings of the sequence, and otherwise 4 for interlaced input and 2 for progressive input. With *L* = 0 the conditions of Time base and phase are the only ones.

With *L* above 0, output *k* also waits until the capture of picture *a_k* + 1 + *L* is complete, or until the sequence of *a_k* is known to end before that picture, that is, some picture from *a_k* to *a_k* + *L* is known to have no successor (by the events of Time base and phase). *L* is that of the sequence of *a_k*, and *a_k* is the integer part of *t_k* also where α is 64. At the end of the input the outputs of the last *L* + 1 pictures are therefore made only once the sequence is known to end, for example when ``ENABLE`` goes low.

A 3:2 film picture is confirmed by the record of a field up to four fields after it (see Decisions), and every film frame is shown at least 3/2 after its first picture. The last picture that the frame of *e* can hold is therefore decided by a record captured within the delay for every output, in video, in film and where a cadence locks or breaks. The output keeps its fixed lag behind the input, and the time base stays continuous because it is kept in input pictures in every mode.

The capture runs up to *L* pictures further ahead of the output, so the minimum counts of the D, P and R rings grow by *L* (refusal rule 4).

Interpolation
~~~~~~~~~~~~~

An output picture is made in blocks of 4 by 4 pixels. Block (*c*, *r*) covers pixels 4 *c* to 4 *c* + 3 of lines 4 *r* to 4 *r* + 3, the area of record (*c*, *r*) of E. Each block has a vector (*D_x*, *D_y*) in quarter pels, a mode (normal, covered or uncovered), a median weight *wm* and a ramp weight *wr*, both from 0 to 64 in 1/64. Block vectors and weights below says where they come from. With ``VEC_CONST`` set every block is normal, *D* is ``CONST_VEC`` clamped to [-512, 512] and [-256, 256], and *wm* is 0.

All arithmetic below is on integers. ``>>`` is an arithmetic shift, which rounds toward minus infinity.

Offsets in 1/16 pel for the two pictures, with the vector of the pixel's block:

- ``op_x = (-(α*D_x) + 8) >> 4`` and ``op_y = (-(α*D_y) + 8) >> 4`` for P(s-1);
- ``on_x = ((64-α)*D_x + 8) >> 4`` and ``on_y = ((64-α)*D_y + 8) >> 4`` for P(s).

For output pixel (*x*, *y*), *W* by *H* as captured, and offset (*o_x*, *o_y*) of a picture *S* with luma *S_Y*, its sample is found as follows.

- Luma: ``X = 16x + o_x``, ``Y = 16y + o_y``, ``xi = X >> 4``, ``fx = X & 15``, ``yi = Y >> 4``, ``fy = Y & 15``.
- Chroma of pixel pair *j* = *x*/2 (Cb for even *x*, Cr for odd): ``CX = 16j + (o_x >> 1)``, ``ci = CX >> 4``, ``cfx = CX & 15``, with the same ``yi`` and ``fy``. Chroma sample *i* of a line means Cb or Cr at pixel 2*i* or 2*i*\+1.
- Every sample read is clamped to the picture: luma column to [0, *W*-1], chroma index to [0, *W*/2-1], line to [0, *H*-1].
- Bilinear: ``h0 = s(xi, yi)*(16-fx) + s(xi+1, yi)*fx``, ``h1`` likewise on line ``yi+1``, ``v = h0*(16-fy) + h1*fy``, result ``(v + 128) >> 8``, a 12-bit sample. Chroma uses ``ci``, ``cfx`` and ``fy``.

*A* is the sample from P(s-1) and *B* the sample from P(s). The co-located samples *N0* and *N1* are the stored samples of P(s-1) and P(s) at the pixel itself, without offset: luma at (*x*, *y*), and for chroma the Cb (even *x*) or Cr (odd *x*) stored at pixel *x* of line *y*. Each component of the output pixel is then found in four steps.

1. Compensated sum, in 1/64 of a stored step: ``T0 = wp*A + wn*B``, with (*wp*, *wn*) = (64-α, α) for a normal block, (64, 0) for a covered block and (0, 64) for an uncovered block.
2. Median, with ``M = med(2A, 2B, N0 + N1)`` in halves of a stored step and med as in Erosion: ``T1 = (64-wm)*T0 + wm*32*M``.
3. Ramp toward the nearer picture, with *Nn* = *N0* for α below 32 and *N1* otherwise: ``T2 = (64-wr)*T1 + wr*4096*Nn``.
4. Output: ``min(1023, (T2 + 2^19) >> 20)``.

Every term is non-negative and ``T2`` is below 2^31. Where *wm* and *wr* are zero the output is ``min(1023, (T0 + 128) >> 8)``, and *N0* and *N1* are not read. At α = 0 every block is normal with zero offsets and *wm* = *wr* = 0, so the output is the captured input, bit for bit, whatever the records and the ramp. For a field of one vector *m* (``fwd`` = *m*, ``bwd`` = -*m*, ``consist`` 0, no flag) the output equals that of ``CONST_VEC`` = *m*, which is P(s-1) and P(s) shifted along *m* and averaged.

The accuracy targets compare this output with a double-precision evaluation of the same algorithm. That evaluation keeps the block vectors, modes and weights, the 1/16-pel offsets, the sample positions and the clamping above, and computes the bilinear, blend, median and ramp steps without rounding. *A* and *B* lie within half a stored step of their unrounded values, and the later steps are weighted averages and a median of such values, so outside saturation the output lies within 0.625 of a 10-bit step of the double-precision result.

Block vectors and weights
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``VEC_CONST`` clear and α above 0, output *k* between P(*s*-1) = P(*b*) and P(*s*) = P(*e*) takes its block vectors from E(*s*) = E(*e*), record (*c*, *r*) for block (*c*, *r*). With ``VEC_CONST`` set, or at α = 0, E is not read. The flags ``first`` and ``cut`` and the match error ``err`` are not used.

Both vectors of the record are clamped to [-512, 512] and [-256, 256]: *F* = ``fwd`` clamped, and *Bv* = -``bwd`` clamped, negated before the clamp. The mode of the block and its vector *D* are:

.. list-table::
   :header-rows: 1

   * - Record
     - Mode
     - *D*
   * - ``covered`` set
     - covered, P(s-1) alone
     - *F*
   * - ``uncovered`` set, ``covered`` clear
     - uncovered, P(s) alone
     - *Bv*
   * - neither flag, α below 32
     - normal
     - *F*
   * - neither flag, α from 32
     - normal
     - *Bv*

A normal block takes the field of the nearer picture. The output block samples the vector field at its own position, but ``fwd`` describes the motion that starts at that position in *s*-1 and ``bwd`` the motion that ends there in *s*. At the edge of a moving object the vector is thus taken α times the motion away from where it belongs in F, and 1-α times the motion in B. The nearer field keeps that error below half the motion per picture. Where the field is consistent, *F* and *Bv* agree and the choice changes nothing.

An occluded block takes the one picture that shows its area, along the vector of the field whose grid is that picture. A covered area is seen in *s*-1 only. On the grid of *s*-1 the forward field follows the background there, while ``bwd`` at the same position in *s* belongs to the object that covers it. An uncovered area is seen in *s* only, where B follows the background and ``fwd`` at that position belongs to the object that has left.

The median weight follows "Motion-compensated video format conversion IC" (section 2.3), whose up-converter passes the median of the two compensated samples and the non-compensated average. For a good vector *A* and *B* agree and the median is their value, while for a wrong one the average of the two pictures at the pixel is likely to be passed. The output moves toward that median as the block's consistency value rises:

``wm = min(64, max(0, consist - THRESHOLD) * SLOPE)``

for a normal block at α above 0, with the fields of ``UPC_MEDIAN``, and *wm* = 0 otherwise. ``SLOPE`` = 0 turns the median off. Covered and uncovered blocks take no median, because their two compensated samples disagree by nature.

The ramp weight *wr* moves the whole picture toward the nearer source picture at zero vector, so *wr* = 64 repeats P(*s*-1) for α below 32 and P(*s*) otherwise. It is one value per output picture and comes from the cut decisions (see Scene cuts). An output whose pair spans a cut repeats the nearer picture in full, so the two shots are never blended, and the outputs after it ramp back to the compensated picture:

.. list-table::
   :header-rows: 1

   * - Output *k*
     - *wr*
   * - α = 0, or output *k* has no *e*
     - 0
   * - *e* decided with ``cut`` (the pair spans the cut)
     - 64
   * - no output has spanned a cut since reset or since the time base reached the first picture of the sequence of *a_k*
     - 0
   * - any other
     - max(0, 64 - *d* ``RAMP_STEP``)

*d* is the number of outputs since the last output that spanned a cut, so the output after it has *d* = 1, and outputs at α = 0 count too. ``CUT_THRESH.RAMP_STEP`` comes from the settings of output *k*, and 0 acts as 64. A sequence here starts at every picture without a predecessor.

There is no ramp before a cut. It would need the decision of the cut ahead of the outputs before it, and a picture that waits for a film confirmation can hold that decision back until the end of the output delay, so those outputs cannot learn of the cut in a fixed time. The repetition at every output that spans the cut keeps the two shots apart.

``UPC_MEDIAN`` is a working register, used through a commit like ``SIZE``. ``UPC_MEDIAN`` and ``RAMP_STEP`` are output settings and are taken with the vector, from the settings of picture *e* (or *b* when α is 0).

Vector and co-located reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vector reader reads E(*s*) once, in address order from its base, in bursts of up to 16 beats with AXI ID 2. A beat holds the eight records of one 32 by 4 tile. Landing space is reserved for every burst, and at most 32 beats are in flight or landed. The next burst is asked for when 16 beats are free, so the records run up to 256 blocks ahead of the caches' prefetch.

A block reads *N0* and *N1* when its *wm* or *wr* is above 0. Blocks and tiles are both four lines high and aligned, so block (*c*, *r*) lies in tile (*c* >> 3, *r*) of each picture. Both tile caches read a window of every output line of every block at α above 0, whatever its mode, and where the cache can read the co-located samples in the same cycle it passes them along with the window. Otherwise the co-located reader fetches the tile from DRAM.

A tile cache keeps each tile line as two halves of 16 samples, the left and the right half, luma and chroma apart. In one cycle it reads at most one half-line for each line position in the tile (0 to 3) and each half position, so two half-lines of the same positions in different tiles, or in different lines of one tile, cannot be read together. The window of output line 4 *r* + *k* of a block reads, in the tiles that the block reaches, its two window lines in the halves that hold its first and its last sample, for luma and for chroma. The co-located samples of that line are the half-line at line *k* of tile (*c* >> 3, *r*) in half position *h* = (*c* mod 8) >> 2. The block passes picture *S* when the co-located half-lines of all four lines can be read together with the windows and lie in tiles that the block reaches.

With (*o_x*, *o_y*) the offset of block (*c*, *r*) in picture *S* as in Interpolation, (*op_x*, *op_y*) for P(*s*-1) and (*on_x*, *on_y*) for P(*s*), let

- ``dx = o_x >> 4``, ``dcx = o_x >> 5``, ``dy = o_y >> 4`` and ``e = 4*(c mod 8)``;
- the luma units ``U1 = cl(4c + dx, W-1) >> 4`` and ``U2 = cl(4c + dx + 4, W-1) >> 4``, and the chroma units ``V1 = cl(2c + dcx, W/2-1) >> 3`` and ``V2 = cl(2c + dcx + 2, W/2-1) >> 3``, where cl(*v*, *m*) limits *v* to [0, *m*];
- the co-located unit *u* = *c* >> 2, which is the same for luma and chroma.

The block passes *S* when all of the following hold:

- ``-e-4 <= dx <= 31-e``;
- ``dy`` is -1 or 0, or ``dy`` is from -4 to 3 with ``4r + dy >= 0`` and ``4r + dy + 4 <= H-1``;
- when ``dy`` is -4, -1, 0 or 3 (the window lines of output line *k* include line position *k*), each of ``U1``, ``U2``, ``V1`` and ``V2`` that has the parity of *u* equals *u*, and ``dy`` is -1 or 0 if any of them has that parity.

Where ``dy`` is -1 or 0 and the window reads unit *u*, the window itself reads the co-located half-line. Where the window reads no half-line at those positions, the cache reads the co-located one beside the window. The first two conditions keep tile (*c* >> 3, *r*) among the tiles the block reaches, so it is resident while the block is read. The caches tag, allocate and fetch nothing for co-located samples, so their reach, their misses and their reads on IDs 0 and 1 are those of a picture without any median or ramp. The rule uses the offsets only and is stricter than the cache's storage needs near the picture edges, where a block that could be served is fetched all the same.

The co-located reader fetches, in block order, each tile that holds at least one block that reads *N* and does not pass a picture, from that picture only: a six-beat read of P(*s*-1) if some such block does not pass P(*s*-1), then a six-beat read of P(*s*) if some such block does not pass P(*s*), both with AXI ID 3. A tile from which no picture is fetched takes no place in the reader. The reader learns the pictures of a tile once the last record of the tile has been decoded, so its requests trail the records by up to eight blocks and still run ahead of the blend by the caches' lookahead. It holds up to 32 tiles, each reserved before its first read, and frees a tile when the blend has taken the last block of that tile. The reader has its own storage and never takes a way of the tile caches.

A block whose fetched tile has not arrived waits, and once it has arrived the block takes four cycles as any other. The reader works ahead of the blend in the same order and every read has its landing space, so the oldest tile always arrives and a row where every block needs its tiles cannot deadlock. Such a row reads up to 12 beats for every eight blocks on top of the caches, 0.375 beats per cycle at four cycles per block, and the output can slow down while it lasts.

The worst case is every block on the median with vectors near the full range, so that no block passes either picture, while noise reduction and estimation run. The reader then fetches every tile of both pictures. A reader that fetched every tile with a needing block from both pictures took 10.9% of the port for 37% of the tiles in ``bw_dense`` (``make figures``), so all tiles take 10.9 / 0.37 = 29.5%. The tile caches took 34% and the other clients (capture, estimation, post-processing, the processing pass and the vector reader) 61.9 - 10.9 - 34 = 17.0% in that run. At full-range vectors the caches still fetch every tile of both pictures at least once per output, so the worst-case share is at least 29.5 + 34 + 17.0 = 80.5%, above the 60% limit. The output then slows to the pace of the port. The limit can hold only where most blocks on the median pass, as at small vectors. In ``bw_dense`` 93.2% of the co-located pictures pass, ID 3 takes 2.4% of the port and the share is 53.5%.

An AXI error response on ID 2 or 3 is recorded as for every client and the data is used as returned. Any record content gives a clamped vector and fetches clamped to the picture, so the picture completes.

Output stream
~~~~~~~~~~~~~

Each output line carries the pixels from ``GUARD.LEFT`` to *W* - ``GUARD.RIGHT`` - 1, four per beat, with ``tlast`` on the last beat. ``tuser[0]`` is set on the first beat of each output picture. With ``OUT_INTERLACED`` clear all *H* lines are sent and ``tuser[1]`` is 0. With it set, output *k* sends only the lines of parity *b* = ``OUT_FIRST_BOTTOM`` XOR (*k* mod 2) (odd lines when *b* is 1), and ``tuser[1]`` is *b* on every beat of the picture. ``IRQ_STATUS.OUT_DONE`` and ``OUT_COUNT`` follow the last beat of each picture.

Buffers
-------

Every class of buffer is a ring of ``RING_COUNT`` buffers, buffer *i* at ``base + i*stride``. Each buffer is free, being written, or complete with a picture number, and records which readers hold it. A writer is given only a free buffer, the first free one in ring order after the last one given. A buffer that is handed back unwritten still counts as given. The capture takes its P or R buffer before its D buffer. When no D buffer is free it hands the first back, and in stall mode it takes both again later. The ring can therefore pass over free buffers that were never written, and no port shows the hand-back. A reader is given only a complete buffer. A complete buffer becomes free when its picture is retired and no reader holds it. Two readers may hold one buffer. A retire while a reader holds the buffer takes effect when the last reader releases it. Rings are loaded only when all buffers of the class are free, and the first buffer given after a load is buffer 0.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AXI read or write response SLVERR or DECERR
     - the data is used as returned, ``ERR_STATUS.AXI_READ`` or ``AXI_WRITE`` and the client's bit of ``AXI_ERR_CLIENT`` are set
   * - invalid settings at commit
     - refused, see above
   * - input protocol errors
     - see Line and picture errors
   * - no free buffer at start of picture
     - stall mode waits, drop mode drops the picture

Where two events meet
---------------------

- An APB write and a commit being applied in one cycle: the write changes the working register only.
- A commit written while another is pending: the new set replaces the pending one if it is valid, and the pending one stays if it is refused.
- A commit applied while passes of earlier pictures run: each pass keeps the settings of its own picture.
- ``IRQ_STATUS`` set by the design and cleared by APB in one cycle: the bit stays set.
- Two readers of one buffer: both are served, in any order.
- A retire racing a reader's release: the buffer becomes free after both, in either order.
- A start-of-picture beat or an APB access in the release of reset: not accepted before cycle 5 of the release (see Reset).

Stripe decisions
----------------

In stripe mode the four instances must take the same decision for every picture and change settings at the same picture. The leader runs the detector on the chain sums and sends every decision, every announcement of a commit and every restart on ``link_decision_o``, which the SoC wires to ``link_decision_i`` of all four, the leader included. A standalone instance is its own leader. It passes its records to its own receiver inside. Apart from its reset record and the changes of mode below, it sends nothing on ``link_decision_o`` and does not read ``link_decision_i``. The endpoint that sends and receives the records is ``memc_dec_link``.

Records
~~~~~~~

A record is one ``link_decision_t``, and its kind is given by ``restart`` and ``apply``.

.. list-table::
   :header-rows: 1

   * - Record
     - ``restart``
     - ``apply``
     - Fields used, all others zero
   * - decision
     - 0
     - 0
     - ``pic``, ``cadence``, ``phase``, ``weave_prev``, ``repeat_pic`` and ``cut``, as given in Cadence and scene cuts
   * - apply
     - 0
     - 1
     - ``apply_pic``, the picture at which every instance applies its pending set
   * - restart
     - 1
     - 0
     - ``pic``, the first picture *r* of the new sequence
   * - reset
     - 1
     - 1
     - none

A record with both bits set is a reset record, whatever its other fields. Picture numbers are compared in serial order: *a* is before *b* when (*a* - *b*) mod 2^16 is 2^15 or more.

Sending
~~~~~~~

The leader sends at most one record per cycle. Each record is a one-cycle pulse of ``link_decision_valid_o``, and records may follow on consecutive cycles. Every instance must take every record in the cycle it arrives. An instance that is not the leader sends nothing but its reset record and ignores its detector and its requests.

- Every instance sends one reset record at its first step after reset (see Reset), whatever it is committed to later, and no reset record at any other time. Only the leader's reaches the other instances.
- A waiting restart is sent first, then a waiting apply, then a decision. While a restart or an apply waits, the leader takes no decision from the detector.
- A decision taken from the detector on edge *e* is sent on edge *e*, so ``link_decision_valid_o`` is high in the cycle after *e*. A request taken on edge *e* waits and is sent on edge *e* + 1 at the earliest.
- Decisions are sent in picture order, one per picture with consecutive numbers, except across a restart.
- When a commit of the leader becomes pending in stripe mode while no apply of its own is waiting to be taken, the leader sends an apply with ``apply_pic`` = *d* + 8, where *d* is the first picture whose decision it has not sent when the apply is sent. After it has sent a restart *r*, *d* is *r* until it sends a decision of *r* or later. A second request before the apply is sent replaces it.
- When the chain record of picture *n* reaches the leader with its restart bit set, the leader sends a restart with *r* = *n* + 8. It ignores such a request while a restart waits, and ignores requests for pictures before the last *r* it sent until it has sent a decision of *r* or later.
- After it has sent a restart *r*, the leader drops every decision of a picture before *r* without sending it, until it sends a decision of *r* or later. A leader that has entered stripe mode, after reset or later, drops every decision until it has received a restart since.

The gap of 8 keeps *r* and ``apply_pic`` clear of every picture number in use. When the leader gets the chain record of *n*, the decision of *n* has not been sent, so every instance still holds the buffer of *n*, and an instance holds at most eight captured pictures. No instance can therefore have started picture *n* + 8. In the same way, every instance still holds the buffer of *d* or has not started it when an apply arrives, so none has started *d* + 8 and all four apply the set at the same picture.

Receiving
~~~~~~~~~

Every instance samples the link on every rising edge, and acts on a record on the following edge. For a record sent on edge *e*, the decision, apply or restart it carries is offered to the sequencer from edge *e* + 2, and a record in error is reported to ``ERR_STATUS.LINK`` on edge *e* + 2 like the other error causes. The leader receives its own records in the same way.

The instance expects the decisions in picture order. It queues up to eight of them and offers the oldest to the sequencer with a valid and a ready, held until it is taken. An apply and a restart are each held, with their picture, until the sequencer takes them.

.. list-table::
   :header-rows: 1

   * - Record received
     - Outcome
   * - restart *r*
     - every queued decision is dropped, also one being offered, the next decision expected is that of *r*, and the restart is offered, replacing one not yet taken
   * - decision of the picture expected, fewer than eight queued
     - queued, the next picture is expected
   * - decision of any other picture, or with eight queued
     - dropped, ``ERR_STATUS.LINK``
   * - apply
     - offered with its ``apply_pic``, replacing a held one not yet taken
   * - reset
     - settles the pictures owed after leaving stripe mode, and the started pictures of an instance in stripe mode that holds an apply, as Reset of one instance gives, and is otherwise ignored without an error

An instance that has entered stripe mode, after reset or later, expects no picture. It drops decisions and applies without an error until it receives a restart. Standalone, an instance expects the decision of picture 0 after reset.

The sequencer and the registers follow these rules:

- The decision of picture *n* is taken before any pass of *n* is scheduled, and output *k* starts only when the decisions of all pictures it uses have been taken. The decision of *n* has arrived when the queue offers a decision with ``pic`` = *n*.
- A held restart is taken between the sequencer's tasks without waiting for a picture, before the next picture starts and before any decision queued after it. The rules for pictures and records before *r* apply from then on. A start of picture that waits for its buffers has not started until its D buffer is given, so a restart offered before then is taken first, the buffers given so far are handed back, and the picture is numbered *r*. The instance then ends its sequence and decides every picture whose decision it has not taken as video without a cut, so those pictures are processed and output as at the end of a sequence. It sends a flush to the detector when it is the leader, and numbers its next captured picture *r*, without a predecessor. Decisions of pictures before *r* that arrive later are dropped with ``ERR_STATUS.LINK``.
- A held apply is taken at the start of the first picture that is not before ``apply_pic``, and the pending set is applied with that picture. An instance that has no pending set then sets ``ERR_STATUS.LINK``. A picture that is discarded because ``ENABLE`` is low does not take the apply.
- The first commit after reset, which puts an instance into stripe mode, is applied at the next start of picture as standalone.
- A commit in an instance that is not the leader stays pending until an apply announces its picture. Software commits the three other instances first and the leader last, and commits a new set only after every instance has applied the one before, with ``STATUS.PENDING`` clear in all four. A commit that replaces the pending set of the leader after its apply was sent is applied at the announced picture without another apply.

Changes of mode
~~~~~~~~~~~~~~~

Software clears ``STRIPE_MODE`` with the software rule of commits above, and only once every instance has taken a restart since it entered stripe mode. An instance outputs no picture captured in stripe mode before it has taken a restart, so software can tell from the outputs. After a reset of the leader, software therefore commits the leader into stripe mode again and waits for its restart before it leaves. An instance reset once the leader has sent the apply that leaves stripe mode is committed standalone, because no apply reaches it in stripe mode after the leader has left.

A picture captured in stripe mode is decided as in stripe mode, also after the instance has left it. A commit that clears ``STRIPE_MODE`` takes effect with the picture *m* that applies it, while pictures before *m* may still wait for their decisions. An instance that had taken a restart since it entered stripe mode then owes the decisions of those pictures and goes on as follows until it owes none:

- The former leader sends the decisions of pictures before *m* on ``link_decision_o`` as in Sending, and sends a restart as in Sending for each chain record of those pictures whose restart bit asks for one, also for a request that was waiting when it applied the set. It sends the decisions of *m* and later to its own receiver, and a restart it has sent drops only decisions of pictures before *m*.
- Every instance takes the decisions of pictures before *m* from ``link_decision_i`` as in Receiving, and ignores applies and the decisions of *m* and later there without an error.
- A restart on ``link_decision_i`` settles the owed pictures as a restart does in stripe mode. The owed decisions queued are dropped, also one being offered, and every owed picture whose decision the sequencer has not taken is decided as video without a cut, in picture order. The instance then owes nothing. It neither ends its sequence nor renumbers its pictures, so *m* keeps *m* - 1 as its predecessor. A restart that was offered in stripe mode and is not yet taken when the set applies settles the owed pictures in the same way.
- A reset record on ``link_decision_i`` settles the owed pictures as Reset of one instance gives.
- Once the owed pictures are settled, the statistics records of those pictures that the instance has not sent are dropped without an error, together with the upstream records it holds, because no one decides those pictures from them any more. Upstream records of pictures before *m* that arrive later are dropped without an error until it sends a record of *m* or later.
- The decisions of its own detector for *m* and later wait, up to eight, and are queued after the last owed picture.

A restart reaches every instance that owes decisions, because the restarts of a chain still in stripe mode pass the same link. An instance that owes decisions therefore decides the owed pictures as the instances still in stripe mode do, whichever pictures the four apply the commit at. A reset of any instance while pictures are owed ends in a restart or a reset record that reaches every instance that owes them (Reset of one instance). A former follower drops the decisions of its own detector for pictures before *m* without an error. Its detector gets neither the chain records of those pictures nor the flush of a flagged one, because the detector of an instance takes the chain record of a picture, and the flush of a flagged one, only if the instance was the leader or standalone when it captured that picture. A picture that applies a set is captured under that set, so a former follower's detector gets the records from *m* on. Pictures captured standalone and still undecided when an instance enters stripe mode are decided as video when it takes its first restart (see Receiving).

Restart requests
~~~~~~~~~~~~~~~~

An instance in stripe mode that drops a picture, pads a picture (``SHORT_LINE`` or ``EARLY_SOP``) or sees stray beats sets the ``restart`` bit of ``link_stats_t`` in its own record of every picture from then on until it takes a restart. An instance that has not taken a restart since it entered stripe mode does the same. The bit for a padded picture is set when the capture of that picture completes, so a restart taken before then is followed by another. Standalone an instance sets the bit in a picture record for no cause of its own, also not in the records of pictures captured in stripe mode that it sends after it has applied a set that clears ``STRIPE_MODE``.

At its first step after reset every instance sends a reset record on ``link_stats_o``, with the bit set and every other field zero, so that the instance downstream sees the reset whatever the reset instance is committed to and whether or not it captures again. A record with the bit set and an all-zero histogram is a reset record, because a picture counts each of its samples in one bin. A standalone instance ORs a set bit on ``link_stats_i`` only into the next record it sends of a picture captured in stripe mode, and otherwise ignores it. Standalone the bit does not spare a picture record the error of Stripe link. In either mode a reset record sets no error and is never summed, and only its bit is used.

The chain ORs the bit, and the rules of Stripe link change as follows:

- An own record with the bit set is sent without waiting for the upstream record of its picture.
- An upstream record with the bit set is kept whatever its picture, without an error, and its bit is ORed into the next record the instance sends. A flagged record for one of the next eight pictures is summed into the own record of its picture like any other. The bit of a reset record is kept only by an instance that owes decisions or in which a set that clears ``STRIPE_MODE`` is pending, and is then still held after a restart that the instance takes before the bit has gone out in a record, unless that restart is the first the instance takes since it entered stripe mode, which its own flagged records ask for anyway. Any other instance drops a reset record without an error, so a reset of one instance in a chain that stays in stripe mode costs one restart, asked for by the reset instance's own flagged records.
- When the instance takes a restart, it drops the upstream records it holds and every own record until that of *r*, without an error. These are the records of pictures captured before the restart. After a reset of the leader their numbers can lie after *r*, so they are not told apart by serial order. Upstream records of pictures before *r* that arrive later are dropped without an error until it sends a record of *r* or later.

The leader passes a chain record with the bit set to the detector as a flush, because its sums mix pictures that the stripes no longer count alike.

Reset of one instance
~~~~~~~~~~~~~~~~~~~~~

An instance that is reset and brought back into stripe mode drops the decisions and applies it receives until the next restart and flags its own records. The leader sends a restart once the first flagged chain record reaches it, and all four start picture *r* together. When the leader itself is reset, the other instances keep their queued decisions and receive no record but its reset record until the leader's first flagged chain record has arrived and its restart has been sent. The reset record acts only in the cases below.

A reset can also meet the chain while it leaves stripe mode, once the leader has sent the apply of the set that clears ``STRIPE_MODE`` and before every instance has taken the decisions of the pictures it captured in stripe mode. The reset instance is then committed standalone (Changes of mode), and the others settle those pictures without it:

- When any instance but the leader is reset, its reset record on ``link_stats_o`` (Restart requests) reaches the instance downstream, which passes the bit on in its next record of a picture captured in stripe mode, without waiting for the upstream record of that picture, and so on to the leader. The leader, in stripe mode or after its apply, sends a restart for it, which settles the owed pictures in every instance (Changes of mode). Its chain record is at least *d*, so *r* is at least ``apply_pic``, and the instances still in stripe mode take the restart and apply the set at *r*.
- When the leader is reset, its reset record reaches the other instances. An instance that owes decisions keeps the owed decisions it has queued and decides every owed picture after the last one queued as video without a cut, in picture order. It then owes nothing, and neither ends its sequence nor renumbers its pictures. The leader sent each of its decisions to all four, so every instance that owes decisions settles the same pictures alike.
- An instance still in stripe mode that holds an apply when the reset record arrives settles the pictures it has started at once in the same way: it keeps the decisions it has queued and decides every started picture after the last one queued as video without a cut, in picture order, so their buffers are freed as usual. A restart it holds is taken first. It takes the apply at its next start of picture, whatever ``apply_pic`` it carries, and owes nothing when that set clears ``STRIPE_MODE``. An apply that the sequencer has taken is still held until its set is applied, and the picture that took it is not settled, because it starts under the new set. A picture whose D buffer is given on the edge that acts on the reset record has started. Until it receives a restart, the instance drops decisions without an error.
- Every other instance ignores the reset record.

Until it takes its first restart, a reset instance applies the rules of Stripe link to the records on ``link_stats_i`` as they stand, with picture 0 as the next picture it has to send. This holds before its first commit as well, while it is standalone, and then the restart bit of a record is ignored, except that a reset record sets no error and is not kept. Its upstream neighbour goes on numbering its own pictures, so a record from it is dropped and sets ``ERR_STATUS.LINK`` unless the record is for one of the next eight pictures the reset instance has to send or, once the reset instance is in stripe mode, carries the restart bit. A record that is kept adds to a flagged own record, which the leader takes as a flush. Software therefore clears ``ERR_STATUS`` of a reset instance after all four instances have taken the restart, and reads ``ERR_STATUS.LINK`` of that instance only from then on.

Checks and limits
~~~~~~~~~~~~~~~~~

The message model of the link (``dv/unit/declink/declink.m``, run by ``make model-declink``) has the leader and one other instance, which is first in the statistics chain, with 32 picture numbers, a gap of 5, a queue of 4 and rings of 4 buffers. It scales ``apply_pic`` to *d* plus its ring of 4. Pads request restarts at any time, either instance can be reset, and software clears ``STRIPE_MODE`` by the rule of Changes of mode, so either instance can apply that set first, before or after a restart. A leader reset before it has sent the leaving apply is committed into stripe mode again, and an instance reset after it is committed standalone. Such a reset can come at any point of the leaving window, before or after each instance applies the set and with owed decisions queued or not, and a reset follower may capture nothing afterwards. The model follows the follower's records to the leader, the reset records on both links and the restarts of a former leader.

It checks that decisions are received and taken in order and only for captured pictures, that two instances of one numbering decide every picture alike across a restart, that a former leader sends no restart before the ``apply_pic`` of an instance still in stripe mode, and that once pads and resets stop, every instance leaves stripe mode, owes nothing and holds no record of a settled picture. Covers in the model fail the run when a reset case of the leaving window is not reached. ``make model-declink`` explores about a million states in under a minute on two threads. The model shows that a restart must be taken before the next picture starts and that the leader must drop stale decisions by serial order. ``make model-declink-rules`` runs it with each rule of this section on leaving stripe mode left out in turn, and every run fails:

- An instance that ignores restarts while it owes decisions waits for good once the chain restarts.
- A former leader whose restart drops its own decisions of *m* and later stops.
- A follower that has already started ``apply_pic`` = *n* + 2 applies the set after the leader and owes decisions that no one sends.
- A follower that leaves before its first restart stays in stripe mode without a leader.
- Without the leader's reset record, an instance that owes decisions waits for good once the leader is reset.
- A former leader that ignores flagged records never decides a picture whose upstream record was lost with a reset.
- Without the reset record on ``link_stats_o``, or when a restart drops its bit, a reset follower that captures nothing leaves the leader waiting.
- A settled instance that keeps its unsent records of owed pictures holds them for good.
- An instance in stripe mode that holds an apply and settles only at its next start of picture waits for good when its ring is full.

One rule of the model differs from Receiving: a restart keeps the decisions queued, and the pictures without one are decided as video. With the rule as specified, where a restart drops them, the model finds a picture decided with its detector's decision in an instance whose sequencer took it a cycle before the restart and as video in one that still held it queued. That split is a known limit of this build.

The model takes the detector and the buffer bound as given, takes the records of a reset follower's new numbering as never matching a picture the leader waits for, starts no standalone picture after *m* and has no commit that keeps stripe mode. With one follower it has no instance in the middle of the chain to pass a bit on, and no second instance to compare with when a follower settles on a reset record. A follower reset between the leaving commit and the apply is taken as committed standalone, and the leader is then not followed further. The model sends no apply while one is held, so it does not check that an apply replaces a held one, and it does not check that all instances apply a set at the same picture.

The endpoint itself is checked in SymbiYosys (``formal/declink/memc_dec_link_leave.sby``). One ``memc_dec_link`` is wired to a small sequencer that applies sets, so that stripe mode is entered and left, either as a follower of a leader whose records are left free or with ``link_decision_o`` wired back to its own input. Picture numbers are narrowed to 7 bits and each queue holds two entries. The checks are:

- decisions are offered in picture order from the sequencer's next decision;
- a restart or a reset record settles the owed pictures, with the queued decisions first and then video without a cut, and video is made up only for started pictures and never for *m* or later;
- ``owes`` falls two cycles after a reset record that settles, and from the third cycle after a settle the sequencer finds a decision for every settled picture;
- the endpoint's own assertions on the settle and the reset record hold.

They hold from reset for 17 cycles as a follower and 20 cycles wired to itself, and covers reach a reset record settling owed pictures at cycle 13 and a former leader's restart at cycle 18. k-induction at depth 4 proves every one of these checks and every assertion of the endpoint without bound, with invariants that are themselves proved. The same checks run in the simulator on random traffic that settles at reset records in every seed. The harness's leader may send decisions of pictures the follower has not started, so it does not check that standalone decisions from *m* on come only from the own detector.

The link has these limits:

- The four instances count the same input pictures after a restart only when the restart reaches all four while each is inside the same input picture. A restart that arrives between the starts of one picture in two instances leaves them one picture apart without an error.
- A record lost on the link leaves every later decision out of order, so each is dropped with ``ERR_STATUS.LINK`` until a restart. Software recovers by resetting one instance.
- The software rule of Changes of mode needs to know whether the leader has sent the apply that leaves stripe mode. The leader sends it within a few cycles of its commit, later only while a restart waits to be sent, and no register shows it. A leader reset in that gap and committed standalone leaves the other instances in stripe mode without a leader, and one committed into stripe mode again waits for records that instances already standalone no longer send. A follower reset in that gap and committed into stripe mode again misses the apply. The message model does not follow the leader there.
- After a reset of the leader, *r* is counted from the leader's new numbering, so the other instances may still be reading pictures of that number. The sequencer keeps the pictures of the old and the new sequence apart.

