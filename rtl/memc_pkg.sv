// Shared configuration, formats and unit interfaces of the converter.
package memc_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned MaxWidth;           // pixels, including stripe guards
    int unsigned MaxHeight;          // frame lines
    int unsigned TileWidth;          // pixels per tile row
    int unsigned TileHeight;         // lines per tile
    int unsigned PixelsPerBeat;      // video stream
    int unsigned RingMax;            // buffers per class
    int unsigned CacheSets;          // tile columns held by a reference cache
    int unsigned CacheWays;          // ways of a vector-driven cache
    int unsigned CacheLookahead;     // blocks between prefetch and consumer
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned AxiMaxOutstanding;  // reads in flight
    int unsigned AxiOutputReserve;   // reads kept for the output path
    int unsigned AxiMaxBurst;        // beats per client request
    int unsigned ApbAddrWidth;
    int unsigned MaxGuard;           // stripe guard per side
  } memc_cfg_t;

  localparam memc_cfg_t MemcCfg = '{
    MaxWidth:          3840,
    MaxHeight:         4320,
    TileWidth:         32,
    TileHeight:        4,
    PixelsPerBeat:     4,
    RingMax:           8,
    CacheSets:         128,
    CacheWays:         8,
    CacheLookahead:    128,
    AxiAddrWidth:      40,
    AxiDataWidth:      512,
    AxiIdWidth:        4,
    AxiMaxOutstanding: 64,
    AxiOutputReserve:  24,
    AxiMaxBurst:       16,
    ApbAddrWidth:      12,
    MaxGuard:          128
  };

  // DERIVED WIDTHS
  localparam int unsigned SampleWidth = 10;  // video samples
  localparam int unsigned StoreWidth = 12;  // frame buffer samples, 10.2
  localparam int unsigned DecWidth = 8;  // decimated luma
  localparam int unsigned XWidth = $clog2(MemcCfg.MaxWidth + 1);  // 12
  localparam int unsigned YWidth = $clog2(MemcCfg.MaxHeight + 1);  // 13
  localparam int unsigned AddrWidth = MemcCfg.AxiAddrWidth;
  localparam int unsigned DataWidth = MemcCfg.AxiDataWidth;
  localparam int unsigned IdWidth = MemcCfg.AxiIdWidth;
  localparam int unsigned BeatBytes = DataWidth / 8;  // 64
  localparam int unsigned LenWidth = $clog2(MemcCfg.AxiMaxBurst + 1);  // beats per request
  localparam int unsigned RingIdxWidth = $clog2(MemcCfg.RingMax);
  localparam int unsigned RingCountWidth = $clog2(MemcCfg.RingMax + 1);
  localparam int unsigned PicWidth = 16;  // picture numbers wrap
  localparam int unsigned AlphaWidth = 7;  // 0 to 64 in 1/64
  localparam int unsigned RateWidth = 16;
  localparam int unsigned GuardWidth = $clog2(MemcCfg.MaxGuard + 1);
  localparam int unsigned TileCols = MemcCfg.MaxWidth / MemcCfg.TileWidth;  // 120
  localparam int unsigned TileColWidth = $clog2(TileCols + 1);
  localparam int unsigned TileRowWidth = $clog2(MemcCfg.MaxHeight / MemcCfg.TileHeight + 1);

  // PIXELS AND VIDEO BEATS
  typedef logic [SampleWidth-1:0] sample_t;
  typedef logic [StoreWidth-1:0] store_t;
  typedef logic [DecWidth-1:0] dec_t;

  // Chroma is Cb on even pixels and Cr on odd ones.
  typedef struct packed {
    sample_t c;
    sample_t y;
  } pixel_t;

  localparam int unsigned BeatPixels = MemcCfg.PixelsPerBeat;
  typedef pixel_t [BeatPixels-1:0] vid_data_t;  // pixel 0 in bits 19:0
  localparam int unsigned VidDataWidth = $bits(vid_data_t);  // 80
  localparam int unsigned VidUserWidth = 2;
  localparam int unsigned VidUserSop = 0;
  localparam int unsigned VidUserBottom = 1;

  typedef struct packed {
    vid_data_t data;
    logic      sop;     // tuser[0]
    logic      bottom;  // tuser[1]
    logic      eol;     // tlast
  } vid_beat_t;

  // DRAM TILES
  // A 32x4 tile is 128 luma samples then 128 chroma samples, each part
  // packed at 12 bits in raster order over three beats.
  localparam int unsigned TileSamples = MemcCfg.TileWidth * MemcCfg.TileHeight;
  localparam int unsigned TilePartBits = TileSamples * StoreWidth;  // 1536
  localparam int unsigned TilePartBeats = TilePartBits / DataWidth;  // 3
  localparam int unsigned TileBeats = 2 * TilePartBeats;  // 6
  localparam int unsigned TileBytes = TileBeats * BeatBytes;  // 384
  localparam int unsigned TileRowBits = MemcCfg.TileWidth * StoreWidth;  // 384
  localparam int unsigned DecTileBeats = TileSamples * DecWidth / DataWidth;  // 2
  localparam int unsigned DecTileBytes = DecTileBeats * BeatBytes;  // 128

  typedef store_t [TileSamples-1:0] tile_part_t;  // sample r*32+c at index r*32+c

  // VECTORS
  // Quarter pel of full resolution; x in [-512, 512], y in [-256, 256].
  localparam int unsigned VecXWidth = 11;
  localparam int unsigned VecYWidth = 10;
  localparam int signed VecXMax = 512;
  localparam int signed VecYMax = 256;
  localparam int unsigned ErrWidth = 11;

  typedef struct packed {
    logic signed [VecYWidth-1:0] y;
    logic signed [VecXWidth-1:0] x;
  } vec_t;

  // Limits a vector, taken one bit wider so a sum of two fits, to the range.
  function automatic vec_t clamp_vec(logic signed [VecXWidth:0] x, logic signed [VecYWidth:0] y);
    localparam logic signed [VecXWidth:0] XMax = (VecXWidth + 1)'(VecXMax);
    localparam logic signed [VecYWidth:0] YMax = (VecYWidth + 1)'(VecYMax);
    vec_t clamped;
    if (x > XMax) clamped.x = VecXWidth'(XMax);
    else if (x < -XMax) clamped.x = VecXWidth'(-XMax);
    else clamped.x = VecXWidth'(x);
    if (y > YMax) clamped.y = VecYWidth'(YMax);
    else if (y < -YMax) clamped.y = VecYWidth'(-YMax);
    else clamped.y = VecYWidth'(y);
    return clamped;
  endfunction

  // Block vector word of F and B, one per 16x16 pixels.
  typedef struct packed {
    logic [ErrWidth-1:0] err;  // match error, saturated
    vec_t                vec;
  } block_vec_t;

  // Eroded record of E, one per 4x4 pixels.
  localparam int unsigned ConsistWidth = 6;
  localparam int unsigned RecErrWidth = 8;
  typedef struct packed {
    logic [3:0]              flags;    // cut, covered, uncovered, first
    logic [RecErrWidth-1:0]  err;      // match error, saturated
    logic [ConsistWidth-1:0] consist;  // 0 consistent, 63 worst
    logic [3:0]              spare;
    vec_t                    bwd;
    vec_t                    fwd;
  } eroded_rec_t;

  localparam int unsigned FlagFirst = 0;
  localparam int unsigned FlagUncovered = 1;
  localparam int unsigned FlagCovered = 2;
  localparam int unsigned FlagCut = 3;

  // BUFFER CLASSES AND READERS
  typedef enum logic [2:0] {
    BufRaw = 3'd0,
    BufDec = 3'd1,
    BufVec = 3'd2,   // F and B pair
    BufEro = 3'd3,
    BufProc = 3'd4
  } buf_class_e;

  localparam int unsigned NumBufClasses = 5;

  typedef enum logic [3:0] {
    ReaderUpPrev = 4'd0,
    ReaderUpNext = 4'd1,
    ReaderUpVec = 4'd2,
    ReaderStatsPrev = 4'd3,
    ReaderStatsSame = 4'd4,
    ReaderMeCur = 4'd5,
    ReaderMePrev = 4'd6,
    ReaderMeVec = 4'd7,
    ReaderVpost = 4'd8,
    ReaderProcCur = 4'd9,
    ReaderProcPartner = 4'd10,
    ReaderProcPrev = 4'd11,
    ReaderProcVec = 4'd12
  } reader_e;

  localparam int unsigned NumReaders = 13;
  typedef logic [NumReaders-1:0] reader_mask_t;

  typedef struct packed {
    logic [AddrWidth-1:0]      base;    // 4 KB aligned
    logic [31:0]               stride;  // 4 KB multiple
    logic [RingCountWidth-1:0] count;
  } ring_cfg_t;

  typedef ring_cfg_t [NumBufClasses-1:0] ring_set_t;

  typedef enum logic [2:0] {
    FbmAcquireWrite = 3'd0,  // any free buffer, ring order
    FbmComplete = 3'd1,      // writer done, picture number attached
    FbmAbort = 3'd2,         // writer gives a buffer back unwritten
    FbmAcquireRead = 3'd3,   // complete buffer by index
    FbmRelease = 3'd4,       // reader drops its hold
    FbmRetire = 3'd5,        // picture no longer needed
    FbmLoadRing = 3'd6       // new geometry, class must be idle
  } fbm_op_e;

  typedef struct packed {
    fbm_op_e                 op;
    buf_class_e              cls;
    logic [RingIdxWidth-1:0] idx;
    reader_e                 reader;
    logic [PicWidth-1:0]     pic;
    ring_cfg_t               ring;  // FbmLoadRing only
  } fbm_req_t;

  typedef struct packed {
    logic                    ok;
    logic [RingIdxWidth-1:0] idx;
    logic [AddrWidth-1:0]    addr;
    logic [PicWidth-1:0]     pic;
  } fbm_rsp_t;

  // AXI CLIENTS
  typedef enum logic [IdWidth-1:0] {
    RdUpPrev = 4'd0,
    RdUpNext = 4'd1,
    RdUpVec = 4'd2,
    RdUpColoc = 4'd3,
    RdCapStats = 4'd4,
    RdMeWindow = 4'd5,
    RdMeVec = 4'd6,
    RdVpost = 4'd7,
    RdProcCur = 4'd8,
    RdProcPartner = 4'd9,
    RdProcPrev = 4'd10,
    RdProcVec = 4'd11
  } rd_client_e;

  localparam int unsigned NumRdClients = 12;
  localparam logic [NumRdClients-1:0] RdOutputPath = 12'b0000_0000_1111;

  typedef enum logic [IdWidth-1:0] {
    WrCapture = 4'd0,
    WrMeVec = 4'd1,
    WrVpost = 4'd2,
    WrProc = 4'd3
  } wr_client_e;

  localparam int unsigned NumWrClients = 4;

  // Client side of the AXI master. Read data has no ready, because a
  // client reserves landing space before it requests.
  typedef struct packed {
    logic [AddrWidth-1:0] addr;  // 64-byte aligned
    logic [LenWidth-1:0]  beats; // 1 to AxiMaxBurst
  } mem_cmd_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 last;  // last beat of the command
    logic                 err;   // SLVERR or DECERR on this beat
  } mem_rdata_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 last;
  } mem_wdata_t;

  // AXI4 CHANNELS
  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0]   data;
    logic [DataWidth/8-1:0] strb;
    logic                   last;
  } axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } axi_r_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } axi_b_t;

  typedef struct packed {
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_rd_req_t;

  typedef struct packed {
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rd_rsp_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
  } axi_wr_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
  } axi_wr_rsp_t;

  // A command of `beats` beats that starts at beat `first` of its 4 KB page
  // (address bits 11:6) runs past the page.
  localparam int unsigned PageBeatWidth = 12 - $clog2(BeatBytes);  // beats in a 4 KB page

  function automatic logic crosses_page(logic [PageBeatWidth-1:0] first,
                                        logic [LenWidth-1:0] beats);
    return ({1'b0, first} + (PageBeatWidth + 1)'(beats)) > (PageBeatWidth + 1)'(2 ** PageBeatWidth);
  endfunction

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64 = 3'd6;

  // ESTIMATION
  // Blocks are 8x8 decimated samples, 16x16 pixels, scanned as a meander.
  localparam int unsigned MeBlockSide = 8;  // decimated samples
  localparam int unsigned MeBlockPixels = 16;  // pixels and frame lines
  localparam int unsigned MeBlockCols = MemcCfg.MaxWidth / MeBlockPixels;  // 240
  localparam int unsigned MeBlockRows = (MemcCfg.MaxHeight + MeBlockPixels - 1) / MeBlockPixels;  // 270
  localparam int unsigned MeBlockColWidth = $clog2(MeBlockCols + 1);
  localparam int unsigned MeBlockRowWidth = $clog2(MeBlockRows + 1);
  localparam int unsigned VecRowWords = 16;  // block vector words per beat
  localparam int unsigned MatchSadWidth = 14;  // 64 differences of 8 bits
  localparam int unsigned PenaltyWidth = 8;
  localparam int unsigned CostWidth = MatchSadWidth + 1;  // SAD plus penalty
  localparam int unsigned UpdateSetSize = 16;
  localparam int unsigned NumProbes = 12;  // six lattice entries, both signs
  localparam int unsigned NumCands = NumProbes + 8;  // candidates per block
  localparam int unsigned NumKinds = 9;

  // Kind order decides ties between kinds, so it is not the issue order.
  // The probes share a kind and tie in issue order.
  typedef enum logic [3:0] {
    CandPrev = 4'd0,       // previous block in scan order
    CandAhead = 4'd1,      // row above, one block ahead
    CandTempCo = 4'd2,     // previous field, same block
    CandTempAhead = 4'd3,  // previous field, one block ahead
    CandTempBelow = 4'd4,  // previous field, block below
    CandZero = 4'd5,
    CandParam = 4'd6,      // global motion model
    CandPrevUpd = 4'd7,    // previous block plus update
    CandAheadUpd = 4'd8    // ahead block plus or minus a lattice probe
  } cand_e;

  typedef struct packed {
    logic [PenaltyWidth-1:0] param;
    logic [PenaltyWidth-1:0] zero;
    logic [PenaltyWidth-1:0] update;
    logic [PenaltyWidth-1:0] temporal;
    logic [PenaltyWidth-1:0] spatial;
  } me_penalty_t;

  // Global motion model D_x = p1 + p3 x, D_y = p2 + p4 y, with x and y in
  // pixels from the picture centre.
  localparam int unsigned GmfOffsetWidth = 16;  // quarter pels, 4 fraction bits
  localparam int unsigned GmfZoomWidth = 18;    // quarter pels per pixel, 16 fraction bits
  typedef struct packed {
    logic signed [GmfZoomWidth-1:0]   p4;
    logic signed [GmfZoomWidth-1:0]   p3;
    logic signed [GmfOffsetWidth-1:0] p2;
    logic signed [GmfOffsetWidth-1:0] p1;
  } gmf_params_t;

  // SETTINGS
  // Shadowed settings, snapshotted per source picture into its context.
  typedef struct packed {
    logic [XWidth-1:0]     width;       // pixels, multiple of 32
    logic [YWidth-1:0]     height;      // frame lines, multiple of 8
    logic                  interlaced;  // input is fields
    logic                  drop_mode;   // 0 stall, 1 drop
    logic                  nr_enable;
    logic [RateWidth-1:0]  rate_in;
    logic [RateWidth-1:0]  rate_out;
    logic                  out_interlaced;
    logic                  out_first_bottom;
    logic [GuardWidth-1:0] guard_left;  // multiple of 4
    logic [GuardWidth-1:0] guard_right; // multiple of 4
    logic                  vec_const;   // vectors from const_vec
    vec_t                  const_vec;
    logic                  stripe_mode;
    logic                  chain_first;
    logic                  leader;
    logic                  me_enable;   // estimate F and B of every picture with a predecessor
    me_penalty_t           me_penalty;
    ring_set_t             rings;
  } settings_t;

  // CAPTURE PASS
  typedef struct packed {
    logic bottom;  // tuser[1] of the start-of-picture beat
  } cap_sop_t;

  typedef struct packed {
    logic [PicWidth-1:0]  pic;
    logic                 drop;        // discard this picture
    logic                 interlaced;
    logic                 bottom;
    logic [XWidth-1:0]    width;
    logic [YWidth-1:0]    height;      // frame lines
    logic [AddrWidth-1:0] pic_base;    // R, or P when write_proc
    logic                 write_proc;  // progressive with the processing pass off
    logic [AddrWidth-1:0] dec_base;
    logic                 prev_valid;  // D(n-1) exists in this sequence
    logic [AddrWidth-1:0] prev_base;
    logic                 same_valid;  // D(n-2) exists in this sequence
    logic [AddrWidth-1:0] same_base;
    logic                 stripe_mode;
    logic                 chain_first;
  } cap_cmd_t;

  localparam int unsigned HistBins = 16;
  localparam int unsigned HistWidth = 24;
  localparam int unsigned SadWidth = 32;

  typedef struct packed {
    logic [PicWidth-1:0]                 pic;
    logic                                prev_valid;
    logic                                same_valid;
    logic [SadWidth-1:0]                 sad_prev;  // against n-1
    logic [SadWidth-1:0]                 sad_same;  // against n-2
    logic [HistBins-1:0][HistWidth-1:0]  hist;      // decimated luma, top four bits
  } pic_stats_t;

  typedef struct packed {
    logic short_line;
    logic long_line;
    logic early_sop;
    logic stray;
    logic axi_err;
  } cap_err_t;

  typedef struct packed {
    logic [PicWidth-1:0] pic;
    logic                dropped;
    cap_err_t            err;
    pic_stats_t          stats;  // own stripe only
  } cap_done_t;

  // ESTIMATION PASS
  // One command per pass. The forward pass F(s) has the grid of s-1 and
  // reference s, the backward pass B(s) the grid of s and reference s-1.
  typedef struct packed {
    logic                 backward;
    logic [XWidth-1:0]    width;           // pixels
    logic [YWidth-1:0]    height;          // frame lines
    logic                 interlaced;
    logic                 grid_bottom;     // parity of the grid picture
    logic                 ref_bottom;      // parity of the reference picture
    logic [AddrWidth-1:0] grid_base;       // D buffers
    logic [AddrWidth-1:0] ref_base;
    logic                 temporal_valid;  // V(s-1) holds estimated vectors
    logic [AddrWidth-1:0] temporal_base;   // V(s-1) buffer
    logic [AddrWidth-1:0] vec_base;        // V(s) buffer
    me_penalty_t          penalty;
    gmf_params_t          params;          // forward model, also for B
  } me_cmd_t;

  typedef struct packed {
    logic        axi_err;  // an error response on any estimation client
    logic [31:0] cycles;   // command accepted to done, saturating
  } me_done_t;

  // Candidate generator to match engine, in block order. Every candidate of
  // a block comes before any of the next block.
  typedef struct packed {
    logic [MeBlockColWidth-1:0] bx;
    logic [MeBlockRowWidth-1:0] by;
    vec_t                     vec;   // clamped
    cand_e                    kind;
    logic                     last;  // last candidate of the block
  } match_cand_t;

  // One result per candidate, in issue order
  typedef struct packed {
    logic [MatchSadWidth-1:0] sad;
    cand_e                    kind;
    logic                     last;
  } match_res_t;

  typedef struct packed {
    logic [XWidth-1:0]    width;
    logic [YWidth-1:0]    height;
    logic                 interlaced;
    logic signed [3:0]    phase_y;    // eighths of a decimated row: -4, 0 or 4
    logic [AddrWidth-1:0] grid_base;
    logic [AddrWidth-1:0] ref_base;
  } match_cmd_t;

  typedef struct packed {
    logic [XWidth-1:0] width;
    logic [YWidth-1:0] height;
    logic              backward;
    me_penalty_t       penalty;
    gmf_params_t       params;     // forward model, also for B
  } cand_cmd_t;

  // Vector memory: field bases are those of F or B, not of the buffer.
  typedef struct packed {
    logic [XWidth-1:0]    width;
    logic [YWidth-1:0]    height;
    logic                 temporal_valid;
    logic [AddrWidth-1:0] temporal_base;
    logic [AddrWidth-1:0] out_base;
  } vec_mem_cmd_t;

  // Neighbours of one block, in scan order
  typedef struct packed {
    vec_t ahead;         // zero on block row 0
    vec_t temp_co;       // zero without a temporal field
    vec_t temp_ahead;
    vec_t temp_below;
  } me_neigh_t;

  // UP-CONVERSION PASS
  typedef struct packed {
    logic [PicWidth-1:0]   out_pic;
    logic [AlphaWidth-1:0] alpha;      // 0 to 63
    logic [AddrWidth-1:0]  prev_base;  // P(s-1)
    logic [AddrWidth-1:0]  next_base;  // P(s), unused when alpha is 0
    logic [XWidth-1:0]     width;
    logic [YWidth-1:0]     height;
    logic [GuardWidth-1:0] guard_left;
    logic [GuardWidth-1:0] guard_right;
    logic                  interlaced;  // send one parity only
    logic                  bottom;      // parity sent
    logic                  vec_const;
    vec_t                  const_vec;
    logic [AddrWidth-1:0]  ero_base;    // E(s) when vectors are estimated
    logic [ConsistWidth-1:0] median_threshold;  // UPC_MEDIAN
    logic [AlphaWidth-1:0]   median_slope;
    logic [AlphaWidth-1:0]   ramp;              // toward the nearer picture, 0 off
  } up_cmd_t;

  typedef struct packed {
    logic [PicWidth-1:0] out_pic;
    logic                axi_err;
  } up_done_t;

  // Records of E give one block control word per 4x4 block.
  localparam int unsigned RecordsPerBeat = DataWidth / $bits(eroded_rec_t);  // 8
  localparam int unsigned UpTileWidth = $clog2(TileCols * (MemcCfg.MaxHeight / MemcCfg.TileHeight) + 1);

  typedef enum logic [1:0] {
    UpNormal = 2'd0,
    UpCovered = 2'd1,    // P(s-1) alone
    UpUncovered = 2'd2   // P(s) alone
  } up_mode_e;

  typedef struct packed {
    up_mode_e              mode;
    logic [AlphaWidth-1:0] median;      // 0 to 64
    logic [1:0]            pass;        // [picture] co-located samples from the cache
    logic                  coloc;       // reads the co-located reader's head tile
    logic                  coloc_last;  // frees that tile
  } up_ctrl_t;

  typedef struct packed {
    up_ctrl_t ctrl;
    vec_t     vec;  // clamped
  } up_block_t;

  // Per-pixel weights of the blend, all in 1/64.
  typedef struct packed {
    logic [AlphaWidth-1:0] prev;    // P(s-1) compensated
    logic [AlphaWidth-1:0] next;    // P(s) compensated
    logic [AlphaWidth-1:0] median;
    logic [AlphaWidth-1:0] ramp;
    logic                  near_next;  // ramp toward P(s)
  } up_weights_t;

  // TILE CACHE
  // Position of a 4x4 block after displacement, in 1/16 pel.
  localparam int unsigned FracBits = 4;
  localparam int unsigned PosXWidth = XWidth + FracBits + 2;
  localparam int unsigned PosYWidth = YWidth + FracBits + 2;

  typedef struct packed {
    logic signed [PosYWidth-1:0] y16;   // luma and chroma rows
    logic signed [PosXWidth-1:0] cx16;  // chroma, in chroma samples
    logic signed [PosXWidth-1:0] x16;   // luma
  } cache_blk_t;

  // Own position of a block whose co-located samples the cache reads beside
  // its window.
  typedef struct packed {
    logic                    read;
    logic [TileColWidth-1:0] col;    // tile column
    logic [TileRowWidth-1:0] row;    // tile row
    logic [2:0]              group;  // four pixels of the tile line
  } cache_own_t;

  typedef struct packed {
    logic [AddrWidth-1:0] base;
    logic [XWidth-1:0]    width;
    logic [YWidth-1:0]    height;  // lines of this picture
  } cache_cmd_t;

  // One output row of a block: luma 5x2, Cb 3x2, Cr 3x2, edge-clamped.
  localparam int unsigned WinLuma = 5;
  localparam int unsigned WinChroma = 3;
  typedef struct packed {
    store_t [1:0][WinChroma-1:0] cr;
    store_t [1:0][WinChroma-1:0] cb;
    store_t [1:0][WinLuma-1:0]   luma;
    logic [FracBits-1:0]         fy;
    logic [FracBits-1:0]         fx;
    logic [FracBits-1:0]         cfx;  // chroma phase
    logic [1:0]                  row;
    store_t [BeatPixels-1:0][1:0] own;  // co-located [pixel][luma, chroma]
  } cache_win_t;

  // OUTPUT RASTER
  typedef struct packed {
    vid_data_t data;
    logic      last_row;  // row 3 of the last block of a block row
  } raster_in_t;

  // CADENCE
  localparam int unsigned CadRatioWidth = 8;  // CAD_THRESH and CUT_THRESH fields
  localparam int unsigned CadRunWidth = 4;  // periods in a row, saturating
  localparam int unsigned CadShiftWidth = 3;
  localparam int unsigned CadPhaseWidth = 3;
  localparam int unsigned CadCountWidth = 32;

  // Committed with the picture and carried in its record.
  typedef struct packed {
    logic                     film_32;       // CAD_CTRL
    logic                     film_22;
    logic                     cut_enable;
    logic [CadRunWidth-1:0]   lock_periods;  // 0 acts as 1
    logic [CadShiftWidth-1:0] avg_shift;     // 0 acts as 1
    logic [CadRatioWidth-1:0] small_ratio;   // CAD_THRESH, 1/16
    logic [CadRatioWidth-1:0] large_ratio;   // 1/16
    logic [CadRatioWidth-1:0] floor_level;   // 1/16 per decimated sample
    logic [CadRatioWidth-1:0] pair_ratio;    // 1/16 of sad_prev before
    logic [CadRatioWidth-1:0] cut_ratio;     // CUT_THRESH, 1/16
    logic [CadRatioWidth-1:0] cut_hist;      // 1/256 of the sample count
  } cad_cfg_t;

  typedef struct packed {
    logic       flush;       // the sequence has no further picture, other fields unused
    logic       interlaced;
    logic       bottom;
    cad_cfg_t   cfg;
    pic_stats_t stats;       // chain sum in stripe mode
  } cad_in_t;

  typedef struct packed {
    logic [1:0]               cadence;       // cadence_e
    logic [CadPhaseWidth-1:0] phase;         // predicted for the next picture
    logic [CadRunWidth-1:0]   run;
    logic [PicWidth-1:0]      pic;
    logic [CadCountWidth-1:0] lock_count;
    logic [CadCountWidth-1:0] unlock_count;
    logic [CadCountWidth-1:0] cut_count;
    logic [PicWidth-1:0]      cut_pic;
  } cad_status_t;

  // STRIPE LINK
  localparam int unsigned LinkApplyLead = MemcCfg.RingMax;  // apply_pic after the first decision not sent
  localparam int unsigned LinkRestartGap = MemcCfg.RingMax;  // restart picture after the flagged one
  localparam int unsigned LinkQueueDepth = MemcCfg.RingMax;  // decisions held for the sequencer

  // Statistics record once the decision link is connected.
  typedef struct packed {
    logic       restart;  // an instance of the chain asks for a restart
    pic_stats_t stats;
  } link_stats_t;

  typedef enum logic [1:0] {
    CadVideo = 2'd0,
    Cad32 = 2'd1,
    Cad22 = 2'd2
  } cadence_e;

  typedef struct packed {
    logic [PicWidth-1:0] pic;
    cadence_e            cadence;
    logic [2:0]          phase;
    logic                weave_prev;  // weave with the previous field
    logic                repeat_pic;  // repeated field or frame
    logic                cut;
    logic                restart;     // restart record, pic is the first of the new sequence
    logic [PicWidth-1:0] apply_pic;   // settings apply at this source picture
    logic                apply;       // apply record, other fields zero
  } link_decision_t;

  // Role of a picture in the passes once decided. A first picture of a film
  // frame is shown 3/2 after its own time, or 2 for the second frame of 3:2.
  typedef enum logic [1:0] {
    RoleVideo    = 2'd0,
    RoleFirst    = 2'd1,  // frame at phase 0, may hold one follower
    RoleSecond   = 2'd2,  // 3:2 frame at phase 2, may hold two followers
    RoleFollower = 2'd3
  } film_role_e;

  // PROCESSING
  localparam int unsigned DeintDeltaWidth = 8;  // DEINT_CTRL.DELTA
  localparam int unsigned DeintGainWidth = 9;  // 0 to 256 in 1/256
  localparam int unsigned DeintRecipEntries = 128;
  localparam int unsigned DeintRecipWidth = 10;
  localparam int unsigned DeintLineLuma = BeatPixels + 2;  // one column either side
  localparam int unsigned NrGainWidth = 7;  // 0 to 64 in 1/64
  localparam int unsigned NrSlopeWidth = 8;
  localparam int unsigned NrThresholdWidth = 14;

  typedef struct packed {
    store_t c;
    store_t y;
  } proc_pixel_t;

  typedef proc_pixel_t [BeatPixels-1:0] proc_data_t;  // pixel 0 in bits 23:0

  typedef struct packed {
    store_t [DeintLineLuma-1:0] luma;    // columns x0-1 to x0+4
    store_t [BeatPixels-1:0]    chroma;  // columns x0 to x0+3
  } deint_line_t;

  // Original and woven lines travel in upper and leave unchanged.
  typedef struct packed {
    deint_line_t             upper;
    deint_line_t             lower;
    store_t [BeatPixels-1:0] pred_upper;  // luma prediction on line u
    store_t [BeatPixels-1:0] pred_lower;  // luma prediction on line l
    proc_data_t              pred;        // prediction of the beat's own line
    logic                    original;
    logic                    weave;
    logic                    first;       // no predecessor
    logic                    last;
  } deint_in_t;

  typedef struct packed {
    proc_data_t data;
    proc_data_t pred;
    logic       first;  // no predecessor, or noise reduction off
    logic       last;
  } nr_in_t;

  typedef struct packed {
    proc_data_t data;
    logic       last;
  } proc_beat_t;

  typedef struct packed {
    logic [DeintDeltaWidth-1:0] delta;
  } deint_cfg_t;

  typedef struct packed {
    logic [NrThresholdWidth-1:0] threshold;
    logic [NrSlopeWidth-1:0]     slope;
    logic [NrGainWidth-1:0]      gain;
  } nr_cfg_t;

  // PROCESSING PASS
  // One command per picture that is de-interlaced or filtered. The vector of
  // a block is bwd of E(s), or -const_vec when vec_const is set.
  typedef struct packed {
    logic [PicWidth-1:0]  pic;
    logic [XWidth-1:0]    width;         // pixels
    logic [YWidth-1:0]    height;        // frame lines
    logic                 interlaced;    // R(s) is a field
    logic                 bottom;        // parity of the field
    logic                 first;         // no predecessor, P(s-1) and E(s) unread
    logic                 weave;         // missing lines from the partner field
    logic                 nr_enable;
    logic                 vec_const;
    vec_t                 const_vec;
    deint_cfg_t           deint;
    nr_cfg_t              nr;
    logic [AddrWidth-1:0] cur_base;      // R(s)
    logic [AddrWidth-1:0] partner_base;  // R of the partner, opposite parity
    logic [AddrWidth-1:0] prev_base;     // P(s-1)
    logic [AddrWidth-1:0] ero_base;      // E(s)
    logic [AddrWidth-1:0] out_base;      // P(s)
  } proc_cmd_t;

  typedef struct packed {
    logic [PicWidth-1:0] pic;
    logic                axi_err;  // any read or write of the pass
    logic [31:0]         cycles;   // command accepted to done, saturating
  } proc_done_t;

  // POST-PROCESSING
  localparam int unsigned GmfSamples = 64;
  localparam int unsigned GmfSampleCountWidth = $clog2(GmfSamples + 1);
  localparam int unsigned GmfPosXWidth = 12;  // pixels from the centre
  localparam int unsigned GmfPosYWidth = 13;  // frame lines from the centre
  localparam int unsigned GmfBoundWidth = 10;  // quarter pels
  localparam int unsigned VpostBoundWidth = 8;  // quarter pels
  localparam int unsigned VpostStatWidth = 32;

  typedef struct packed {
    logic [PicWidth-1:0]        pic;
    logic [XWidth-1:0]          width;
    logic [YWidth-1:0]          height;      // frame lines
    logic                       first;       // no predecessor, nothing read
    logic                       cut;
    logic [VpostBoundWidth-1:0] occlusion;   // VPOST_CTRL
    logic [VpostBoundWidth-1:0] divergence;
    logic [AddrWidth-1:0]       vec_base;    // V(s), F then B
    logic [AddrWidth-1:0]       ero_base;    // E(s)
  } vpost_cmd_t;

  typedef struct packed {
    logic [PicWidth-1:0]              pic;
    logic signed [VpostStatWidth-1:0] sum_x;
    logic signed [VpostStatWidth-1:0] sum_y;
    logic [VpostStatWidth-1:0]        sq_x;          // sum of squares >> 4
    logic [VpostStatWidth-1:0]        sq_y;
    logic [VpostStatWidth-1:0]        inconsistent;  // blocks
    logic [VpostStatWidth-1:0]        err_sum;
  } vpost_stats_t;

  typedef struct packed {
    logic         axi_err;
    logic [31:0]  cycles;   // saturating
    vpost_stats_t stats;
  } vpost_done_t;

  // Block words of rows by-1, by and by+1 at index 0 to 2, edges clamped.
  typedef struct packed {
    block_vec_t [2:0] bwd;
    block_vec_t [2:0] fwd;
  } vpost_column_t;

  typedef struct packed {
    vec_t                           vec;
    logic signed [GmfPosXWidth-1:0] x;
    logic signed [GmfPosYWidth-1:0] y;
    logic                           last;
  } gmf_sample_t;

  typedef struct packed {
    logic [PicWidth-1:0]            pic;
    logic [GmfBoundWidth-1:0]       bound;        // GMF_CTRL
    logic [GmfSampleCountWidth-1:0] min_samples;
  } gmf_cmd_t;

  typedef struct packed {
    logic [PicWidth-1:0]            pic;
    gmf_params_t                    params;
    logic                           degenerate;        // params are zero
    logic                           refit_degenerate;  // first fit kept
    logic [GmfSampleCountWidth-1:0] accepted;
    logic                           loaded;            // no clear during the fit
  } gmf_done_t;

  // SEQUENCER
  // Post-processing, processing and up-conversion settings, committed with settings_t.
  typedef struct packed {
    deint_cfg_t                     deint;             // DEINT_CTRL
    nr_cfg_t                        nr;                // NR_CTRL
    logic [VpostBoundWidth-1:0]     occlusion;         // VPOST_CTRL
    logic [VpostBoundWidth-1:0]     divergence;
    logic [GmfBoundWidth-1:0]       gmf_bound;         // GMF_CTRL
    logic [GmfSampleCountWidth-1:0] gmf_min_samples;
    logic [ConsistWidth-1:0]        median_threshold;  // UPC_MEDIAN
    logic [AlphaWidth-1:0]          median_slope;
    cad_cfg_t                       cad;               // CAD_CTRL, CAD_THRESH, CUT_THRESH
    logic [AlphaWidth-1:0]          ramp_step;         // CUT_THRESH.RAMP_STEP, 0 acts as 64
  } post_set_t;

endpackage
