Interface specification
=======================

Brno-MEMC converts a stream of progressive or interlaced pictures into a stream of output pictures at a higher picture rate. Every input picture is captured into DRAM, and every output picture is interpolated from two captured pictures along motion vectors. This document gives everything that is seen at the ports and registers. A verifier can write the transaction model and the tests from it without the RTL.

All ports are synchronous to ``clk`` (320 MHz). ``rst_n`` is the only reset. It is asynchronous on assertion and must be deasserted synchronously to ``clk``.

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

At most 64 read bursts are outstanding. Of these, 24 are kept for the output-path clients, so other clients issue only while fewer than 40 reads are outstanding. ``rready`` and ``bready`` are held high except during reset and the first cycle after it. The master expects responses in order within an ID and accepts any order across IDs, including read beats of different IDs interleaved. W beats of a burst are sent only after its AW has been accepted, in AW order. The interconnect and the memory are reset with the block.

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
     - up-converter, eroded vectors (not in this build)
     - read
     - yes
   * - 3
     - up-converter, co-located tiles (not in this build)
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
   * - 7 to 11
     - post-processing and processing (not in this build)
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
   * - 2 to 3
     - post-processing and processing (not in this build)
     - write
     - 

APB4
~~~~

``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr`` (12 bits), ``apb_pwdata`` (32), ``apb_pstrb`` (4), ``apb_pprot`` (3), ``apb_pready``, ``apb_prdata`` (32) and ``apb_pslverr`` follow APB4. ``apb_pready`` is high in every access phase except during reset and the first cycle after it, so accesses take two cycles. ``apb_pstrb`` is honoured per byte. ``apb_pprot`` is ignored. An access to an unmapped address completes with ``apb_pslverr`` high, reads zero and changes nothing. A write to a read-only register is ignored without an error.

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
     - 466
     - in
     - ``pic_stats_t``
   * - ``link_stats_valid_o``
     - 1
     - out
     - statistics passed on
   * - ``link_stats_o``
     - 466
     - out
     - ``pic_stats_t``
   * - ``link_decision_valid_i``
     - 1
     - in
     - decision from the leader
   * - ``link_decision_i``
     - 42
     - in
     - ``link_decision_t``
   * - ``link_decision_valid_o``
     - 1
     - out
     - decision of this instance when leader
   * - ``link_decision_o``
     - 42
     - out
     - ``link_decision_t``

The link has no ready. A valid is a one-cycle pulse that carries one picture's record. The layout of both structs is that of ``memc_pkg`` (``pic_stats_t`` from most to least significant bit: picture number 16, ``prev_valid``, ``same_valid``, ``sad_prev`` 32, ``sad_same`` 32, then the 16 histogram bins of 24 bits, bin 15 first).

For each captured picture *n* an instance sends on ``link_stats_o`` the sum of its own statistics of *n* and, in stripe mode when it is not first in the chain, of the record for *n* received on ``link_stats_i``. Sums saturate at the field width. The valid flags are ANDed. The record is sent one or more cycles after the capture of *n* has completed and the input record for *n* has arrived. Records arrive in picture order. An instance holds up to four input records for the next pictures it has still to send, so the upstream instance may run up to four pictures ahead. A record for any other picture is dropped and sets ``ERR_STATUS.LINK``. Standalone, and first in the chain, an instance sends its own statistics.

The decision link is not in this build. ``link_decision_valid_o`` is held low and ``link_decision_i`` is ignored.

Reset
-----

While ``rst_n`` is low and in the first cycle after it rises, ``s_vid_tready``, ``m_vid_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_bready``, ``apb_pready``, ``irq``, ``link_stats_valid_o`` and ``link_decision_valid_o`` are low. An APB access or a stream beat presented in that first cycle is not accepted before the second cycle. Reset returns every register to its reset value, clears every pass, every buffer and its ownership and all outstanding-transaction counts, and discards the committed settings. The next picture after reset is picture 0 of a new sequence.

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
   * - 0x014
     - ``IRQ_ENABLE``
     - 
     - 4:0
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
     - a stripe link record matched no pending picture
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
     - input is fields (not in this build)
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
     - noise reduction (not in this build)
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
     - vectors from ``CONST_VEC``; 0 selects estimated vectors (not in this build)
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
     - 8
     - added to the SAD of the parametric candidate
   * - 0x0C8
     - ``ME_CYCLES``
     - 
     - 31:0
     - RO
     - 0
     - cycles taken by the last estimation pass that finished, saturating

Ring *c* is 0 for R (raw), 1 for D (decimated), 2 for V (F and B vectors), 3 for E (eroded) and 4 for P (processed). The counters wrap. Registers from ``SIZE`` to ``RING_COUNT[4]``, ``ME_PENALTY`` and ``ME_PENALTY_PARAM`` are working registers. They read back what was written. The design uses them only through a commit.

Settings, commits and refusal
-----------------------------

Software writes the working registers and then writes ``CTRL`` with ``COMMIT`` set. In the cycle after that write the working set is checked against the rules below.

- If a rule is broken, the commit is refused. ``IRQ_STATUS.REFUSED`` is set, ``REFUSE_CAUSE`` shows every broken rule, and the settings in use do not change. A commit that was already pending stays pending.
- Otherwise the working set is copied into the pending set, which replaces any earlier pending set, and ``STATUS.PENDING`` is set. Later writes to working registers do not change the pending set.

``CTRL.COMMIT`` reads 1 from the write until the commit is applied or refused. A pending set is applied when the capture of the next picture starts (``IRQ_STATUS.APPLIED``). That picture and everything after it use the new set. An APB write to a working register in the cycle a commit is applied only changes the working register. ``ENABLE`` is not shadowed and acts at once.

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
     - ``INTERLACED`` and ``NR_ENABLE`` are off and ``VEC_CONST`` is set (not in this build)
   * - 8
     - ``LEADER`` and ``CHAIN_FIRST`` are set only in stripe mode

The rings in use and their minimum counts are: D always (4), P always (4 when capture writes P, otherwise 3), R when the processing pass runs (4), V when ``ME_ENABLE`` is set (3), and E when the up-converter takes estimated vectors (3). Capture writes P when the input is progressive and noise reduction is off, which in this build is always. Buffer sizes in bytes, with *W* the width and *H* the frame height, are ``(W/32)*(H/4)*384`` for P and for R with progressive input, ``(W/32)*(H/8)*384`` for R with interlaced input, ``ceil(W/64)*(H/8)*128`` for D, and ``2*ceil(H/16)*ceil(W/256)*64`` for V (see Vector fields). The rule on D uses the same size for fields and frames. Rings may overlap each other in memory, and software must avoid that.

Sequences
~~~~~~~~~

A *sequence* is a run of pictures captured with the same width, height, input format, noise-reduction setting, ``ME_ENABLE`` and rings. When an applied commit changes any of these, the picture whose capture applies it starts a new sequence. Before that picture is captured the old sequence is drained: every output picture that the old sequence can make is made and sent, and every buffer becomes free. Only then are the new rings loaded and the picture captured. A commit written during a drain replaces the pending set as usual, and the set pending when the drain ends is the one applied. The picture then starts a new sequence even if that set no longer differs from the old one. While draining, ``STATUS.DRAINING`` is set and the input is stalled (``s_vid_tready`` low on the start-of-picture beat) in both input modes. No buffer of the new rings is written while any buffer of the old rings is held, so capture never overwrites a picture that is still being read.

A commit that changes only other settings (rates, guards, output format, vector, penalties, drop mode and link bits) takes effect with the picture that applies it and does not start a new sequence.

Capture
-------

Numbering and the start of picture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Captured pictures are numbered 0, 1, 2 and so on from reset, in 16 bits, wrapping. Dropped and discarded pictures get no number.

While ``CTRL.ENABLE`` is 0, or no commit has been applied and none is pending, the input accepts and discards every beat without an error. Otherwise a start-of-picture beat is held (``s_vid_tready`` low) until the sequencer has given the picture its buffers, then accepted as the first beat of the picture. Clearing ``ENABLE`` takes effect at the next start of picture. A picture whose capture starts after ``ENABLE`` has been low in any cycle since the previous capture started, and a picture that follows a dropped picture, have no predecessor.

The capture of a picture needs a free P buffer and a free D buffer. In stall mode the start-of-picture beat waits until both are free. In drop mode, if either is missing when the start of picture arrives, the picture is dropped: its beats are accepted and discarded up to the next start of picture, ``DROP_COUNT`` is incremented, ``ERR_STATUS.DROPPED`` and ``IRQ_STATUS.IN_DONE`` are set, and the next captured picture has no predecessor.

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
     - missing pixels of the open line and all missing lines take the value of the last pixel accepted, the picture is complete, ``EARLY_SOP``; the beat starts the next picture
   * - beats with no picture open and no start of picture
     - accepted and discarded, ``STRAY``

Beats with ``tlast`` that would begin a line past the last are stray. A long line does not end the picture early, and a short line still counts as one line. Each case sets its ``ERR_STATUS`` bit once per occurrence and ``IRQ_STATUS.ERROR``. The picture still completes and is used.

Picture buffers
~~~~~~~~~~~~~~~

A picture buffer holds a picture as tiles of 32 pixels by 4 lines, in raster order of tiles. Tile (*tx*, *ty*) starts at byte ``base + (ty*(W/32) + tx)*384``. Its first 192 bytes hold luma and the next 192 chroma. Within each part, sample *r*\*32 + *c* (line *r* of the tile, pixel *c*) occupies bits ``12*i+11:12*i`` of the part read as one little-endian 1536-bit number (byte 0 holds bits 7:0). Chroma samples are stored in pixel order, so Cb and Cr alternate. A stored sample is the 10-bit input sample shifted left by two. The capture writes each tile as one six-beat write, split at a 4 KB boundary.

A frame buffer has *H*/4 tile rows. A field buffer has *H*/8 tile rows of field lines (R with interlaced input, not in this build).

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

Sums saturate at 32 bits and counts at 24 bits. For fields, D(n-2) is the previous field of the same parity. D(n-1) and D(n-2) are read from DRAM during the capture of *n* (read ID 4).

Motion estimation
-----------------

With ``ME_ENABLE`` set, every captured picture *s* that has a predecessor gets two block vector fields: the forward field F(*s*) on the block grid of *s*-1 with *s* as reference, and the backward field B(*s*) on the grid of *s* with *s*-1 as reference. For true motion *m* per picture, F is close to *m* and B to -*m*. Both are estimated by 3-D recursive search on the decimated planes D(*s*-1) and D(*s*). A picture without a predecessor is not estimated and its vectors are zero. It gets no V buffer.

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

Each block evaluates nine candidates. The index gives the order for ties and is not the order of evaluation.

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
   * - 8
     - ahead update
     - candidate 1 plus ``U[(n + 8) mod 16]``
     - ``UPDATE``

clamp(*c*) limits a block column to [0, *BW*-1]. The temporal candidates are zero when *s*-1 has no vectors (it had no predecessor). Every candidate, the sums of the updates included, is clamped to [-512, 512] horizontally and [-256, 256] vertically before it is matched.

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

The cost of a candidate is its SAD plus the penalty of its type from ``ME_PENALTY`` and ``ME_PENALTY_PARAM``, as committed for picture *s*. The candidate with the lowest cost wins, and of equal costs the lowest index wins. The block's result is the winning vector with the match error ``SAD >> 3`` of the winner, without its penalty.

Parametric candidate
~~~~~~~~~~~~~~~~~~~~

The global motion model has four parameters: *p1* and *p2* in quarter pels with 4 fraction bits (16 bits signed), and *p3* and *p4* in quarter pels per pixel with 16 fraction bits (18 bits signed). For block (*bx*, *by*) with its centre at ``xc = 16 bx + 8 - W/2`` and ``yc = 16 by + 8 - H/2`` pixels (frame lines for fields too), the forward candidate is

``P_x = (p1*4096 + p3*xc + 32768) >> 16`` and ``P_y = (p2*4096 + p4*yc + 32768) >> 16``,

each clamped to the vector range. The backward pass uses (-*P_x*, -*P_y*) of the same block position. The parameters are zero after reset and at the start of every sequence, and stay zero in this build, because the global motion fitter is not in it.

Vector fields
~~~~~~~~~~~~~

A block result is one 32-bit word: the match error in bits 31:21, *v_y* in bits 20:11 and *v_x* in bits 10:0, both two's complement (``block_vec_t``). A field is *BH* rows of *BW* words, word *bx* of a row at byte 4 *bx*, with rows ``VP = ceil(W/256)*64`` bytes apart. Words past *BW* in a row are zero. A V buffer holds F(*s*) from its base and B(*s*) from ``base + BH*VP``. Each row is written as one burst when its last block is estimated.

V buffers are taken in ring order, one for each estimated picture. Picture *s* is estimated once its capture is complete and the estimation of *s*-1 has finished. The passes of *s* hold D(*s*-1), D(*s*) and V(*s*-1) as readers. V(*s*-1) is retired when both passes of *s* have finished, or when its sequence ends. Estimation runs alongside capture and output, and it never delays an output picture, which takes its vectors from ``CONST_VEC`` in this build. A D buffer that estimation still reads is not free for capture, so a slow estimation stalls the input in stall mode and drops pictures in drop mode.

``ME_CYCLES`` counts the cycles from the start of a pass to the acknowledgement of its last row write and is updated when each pass ends.

An AXI error response during estimation is recorded as for every client, the data is used as returned and the pass completes.

Output pictures
---------------

Time base and phase
~~~~~~~~~~~~~~~~~~~

Output pictures are numbered *k* = 0, 1, 2 and so on from reset. Each has a time *t_k* on the source timeline, an exact fraction kept as an integer part *a_k* (a source picture number) and a numerator *m_k* over ``RATE.OUT``:

- *t_0* = 0, the time of picture 0;
- *t_{k+1}* = *t_k* + ``RATE.IN``/``RATE.OUT``, with the rates of the settings of picture *a_k*. If the settings of picture *a_{k+1}* have different rates from those of *a_k*, *m_{k+1}* is set to 0 (the time snaps to the start of that picture). Only the rates in the commit count, so re-committing the same rates changes nothing.

The phase is α = floor((128 *m_k* + ``RATE.OUT``) / (2 ``RATE.OUT``)), the fraction rounded to the nearest 1/64 with halves up. If α is 64, the picture is made as α = 0 of *a_k* + 1, and the rules below apply to it with *a* = *a_k* + 1. Output *k* is interpolated between P(*s*-1) = P(*a*) and P(*s*) = P(*a*+1) at phase α. With α = 0 only P(*a*) is used.

If P(*a*+1) has no predecessor (it starts a new sequence, or follows a gap), every output picture with that *a* is made at α = 0 from P(*a*), with the output settings of picture *a*. Otherwise output *k* uses the output settings (guards, output format and vector) of picture *a*\+1, or of *a* when α is 0.

Output *k* starts when P(*a*) is complete and, for α > 0, P(*a*+1) is complete or is known to have no predecessor. P(*a*+1) is known to have no predecessor from the moment its start of picture begins a new sequence, or, when P(*a*) is the newest captured picture, from the moment a picture is dropped or ``ENABLE`` is low in a cycle after the capture of P(*a*) started. The outputs with that *a* are then made without waiting for another picture. Output pictures are made and sent strictly in order. The block does not keep real time: the pace is set by the input and by ``m_vid_tready``.

A buffer of P is retired when no later output can use it, that is, once an output with a larger *a* has started or its sequence has ended.

Interpolation
~~~~~~~~~~~~~

All arithmetic below is on integers. ``>>`` is an arithmetic shift, which rounds toward minus infinity. The vector is (*D_x*, *D_y*) in quarter pels, ``CONST_VEC`` clamped to [-512, 512] and [-256, 256].

Offsets in 1/16 pel for the two pictures:

- ``op_x = (-(α*D_x) + 8) >> 4`` and ``op_y = (-(α*D_y) + 8) >> 4`` for P(s-1);
- ``on_x = ((64-α)*D_x + 8) >> 4`` and ``on_y = ((64-α)*D_y + 8) >> 4`` for P(s).

For output pixel (*x*, *y*), *W* by *H* as captured, and offset (*o_x*, *o_y*) of a picture *S* with luma *S_Y*, its sample is found as follows.

- Luma: ``X = 16x + o_x``, ``Y = 16y + o_y``, ``xi = X >> 4``, ``fx = X & 15``, ``yi = Y >> 4``, ``fy = Y & 15``.
- Chroma of pixel pair *j* = *x*/2 (Cb for even *x*, Cr for odd): ``CX = 16j + (o_x >> 1)``, ``ci = CX >> 4``, ``cfx = CX & 15``, with the same ``yi`` and ``fy``. Chroma sample *i* of a line means Cb or Cr at pixel 2*i* or 2*i*\+1.
- Every sample read is clamped to the picture: luma column to [0, *W*-1], chroma index to [0, *W*/2-1], line to [0, *H*-1].
- Bilinear: ``h0 = s(xi, yi)*(16-fx) + s(xi+1, yi)*fx``, ``h1`` likewise on line ``yi+1``, ``v = h0*(16-fy) + h1*fy``, result ``(v + 128) >> 8``, a 12-bit sample. Chroma uses ``ci``, ``cfx`` and ``fy``.

With *A* the sample from P(s-1) and *B* from P(s), the output sample is ``min(1023, ((64-α)*A + α*B + 128) >> 8)``. At α = 0 this is the captured input, bit for bit.

The accuracy targets compare this output with a double-precision evaluation of the same algorithm. That evaluation keeps the 1/16-pel offsets, the sample positions and the clamping above, and computes the bilinear and blend steps without rounding.

Output stream
~~~~~~~~~~~~~

Each output line carries the pixels from ``GUARD.LEFT`` to *W* - ``GUARD.RIGHT`` - 1, four per beat, with ``tlast`` on the last beat. ``tuser[0]`` is set on the first beat of each output picture. With ``OUT_INTERLACED`` clear all *H* lines are sent and ``tuser[1]`` is 0. With it set, output *k* sends only the lines of parity *b* = ``OUT_FIRST_BOTTOM`` XOR (*k* mod 2) (odd lines when *b* is 1), and ``tuser[1]`` is *b* on every beat of the picture. ``IRQ_STATUS.OUT_DONE`` and ``OUT_COUNT`` follow the last beat of each picture.

Buffers
-------

Every class of buffer is a ring of ``RING_COUNT`` buffers, buffer *i* at ``base + i*stride``. Each buffer is free, being written, or complete with a picture number, and records which readers hold it. A writer is given only a free buffer, the first free one in ring order after the last one given. A reader is given only a complete buffer. A complete buffer becomes free when its picture is retired and no reader holds it. Two readers may hold one buffer. A retire while a reader holds the buffer takes effect when the last reader releases it. Rings are loaded only when all buffers of the class are free, and the first buffer given after a load is buffer 0.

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
- A start-of-picture beat or an APB access in the first cycle after reset: not accepted before the second cycle.

Not in this build
-----------------

The decision link, interlaced input, the processing pass, vector post-processing and the eroded vector field, the global motion fitter, the co-located reader, cadence and scene-cut detection. Their registers and rules above are refused or inert as stated. The rules below are settled now so that the model and the tests can be written ahead of the units.

Output delay
~~~~~~~~~~~~

In every mode an output picture *k* starts only when picture *a_k* + 1 + *L* has been captured, with *L* = 4 for interlaced input and 2 for progressive input. A 3:2 film pair is confirmed by the statistics of its last field, up to five fields after its first, so one fixed delay that covers film keeps the output running when the cadence locks or breaks. The time base stays continuous across a lock or a break, because it is kept in input pictures in every mode. At the end of a sequence, outputs whose later picture is known to start a new sequence do not wait for *L*. The minimum rings of D, P and R grow by *L* when this rule is in force.

Scene cuts
~~~~~~~~~~

An output picture whose source pair spans a cut (a cut decided between *s*-1 and *s*) repeats the nearer picture in full: P(*s*-1) for α below 32 and P(*s*) otherwise. It never blends the two shots. The repetition weight ramps up over the outputs before the cut whose decision arrived in time and ramps down over the outputs after it.

Stripe decisions
~~~~~~~~~~~~~~~~

In stripe mode the four instances must change settings at the same picture. A commit in a non-leader instance stays pending until the leader announces the picture. Software commits the three other instances first and the leader last. The leader then sends ``apply`` with ``apply_pic`` = *n* + 2 on the decision link, where *n* is the picture it is capturing, and every instance, the leader included, applies its pending set at the start of ``apply_pic``. An instance that has no pending set at that picture sets ``ERR_STATUS.LINK``.

An instance that drops or pads a picture, sees stray beats, or leaves reset in stripe mode flags its statistics record for a restart (a bit the record gains with the decision link). The leader then broadcasts ``restart`` with a picture number *r*. Every instance discards its pending decisions, ends its sequence, and captures its next picture as picture *r* of a new sequence, so all four count the same pictures again.
