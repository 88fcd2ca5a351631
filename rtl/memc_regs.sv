// APB4 register file, commit checking and interrupt.
module memc_regs
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned GenWidth = 8
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                        apb_psel,
    input  logic                        apb_penable,
    input  logic                        apb_pwrite,
    input  logic [Cfg.ApbAddrWidth-1:0] apb_paddr,
    input  logic [                31:0] apb_pwdata,
    input  logic [                 3:0] apb_pstrb,
    input  logic [                 2:0] apb_pprot,
    output logic                        apb_pready,
    output logic [                31:0] apb_prdata,
    output logic                        apb_pslverr,
    output logic                        irq,

    // sequencer
    output logic                         ctrl_enable,
    output logic                         pend_valid,
    output settings_t                    pend_set,
    output post_set_t                    pend_post,
    output logic        [  GenWidth-1:0] pend_gen,
    input  logic                         apply_valid,
    input  logic        [  GenWidth-1:0] apply_gen,
    input  logic                         in_done_valid,
    input  logic        [  PicWidth-1:0] in_done_pic,
    input  logic        [  SadWidth-1:0] in_done_sad_prev,
    input  logic        [  SadWidth-1:0] in_done_sad_same,
    input  logic                         drop_valid,
    input  logic                         out_start_valid,
    input  logic        [AlphaWidth-1:0] out_start_alpha,
    input  logic                         in_busy,
    input  logic                         out_busy,
    input  logic                         draining,
    input  logic                         me_busy,
    input  logic                         vpost_busy,
    input  logic                         proc_busy,
    input  logic                         me_done_valid,
    input  logic        [          31:0] me_done_cycles,
    input  logic                         vpost_done_valid,
    input  vpost_done_t                  vpost_done,
    input  logic                         gmf_done_valid,
    input  gmf_done_t                    gmf_done,
    input  logic                         proc_done_valid,
    input  logic        [          31:0] proc_done_cycles,

    // events of other units
    input cap_err_t                    cap_err_pulse,
    input logic     [NumRdClients-1:0] axi_rd_err_pulse,
    input logic     [NumWrClients-1:0] axi_wr_err_pulse,
    input logic                        link_err_pulse,
    input logic                        out_sent_valid,

    // cadence detector
    input cad_status_t cad_status,
    input logic        cad_lock_pulse,
    input logic        cad_unlock_pulse,
    input logic        cad_cut_pulse
);

  localparam int unsigned NumRules = 10;
  localparam int unsigned WordWidth = 10;  // word address
  localparam int unsigned IrqBits = 8;
  localparam int unsigned ErrBits = 8;
  localparam int unsigned RingTableClasses = 8;

  localparam logic [WordWidth-1:0] AddrId = 10'h000;
  localparam logic [WordWidth-1:0] AddrVersion = 10'h001;
  localparam logic [WordWidth-1:0] AddrCtrl = 10'h002;
  localparam logic [WordWidth-1:0] AddrStatus = 10'h003;
  localparam logic [WordWidth-1:0] AddrIrqStatus = 10'h004;
  localparam logic [WordWidth-1:0] AddrIrqEnable = 10'h005;
  localparam logic [WordWidth-1:0] AddrErrStatus = 10'h006;
  localparam logic [WordWidth-1:0] AddrAxiErrClient = 10'h007;
  localparam logic [WordWidth-1:0] AddrRefuseCause = 10'h008;
  localparam logic [WordWidth-1:0] AddrSize = 10'h009;
  localparam logic [WordWidth-1:0] AddrFormat = 10'h00A;
  localparam logic [WordWidth-1:0] AddrRate = 10'h00B;
  localparam logic [WordWidth-1:0] AddrGuard = 10'h00C;
  localparam logic [WordWidth-1:0] AddrConstVec = 10'h00D;
  localparam logic [WordWidth-1:0] AddrLink = 10'h00E;
  localparam logic [WordWidth-1:0] AddrRingFirst = 10'h010;
  localparam logic [WordWidth-1:0] AddrRingLast = 10'h023;
  localparam logic [WordWidth-1:0] AddrInCount = 10'h028;
  localparam logic [WordWidth-1:0] AddrOutCount = 10'h029;
  localparam logic [WordWidth-1:0] AddrDropCount = 10'h02A;
  localparam logic [WordWidth-1:0] AddrSeqPos = 10'h02B;
  localparam logic [WordWidth-1:0] AddrSadPrev = 10'h02C;
  localparam logic [WordWidth-1:0] AddrSadSame = 10'h02D;
  localparam logic [WordWidth-1:0] AddrMePenalty = 10'h030;
  localparam logic [WordWidth-1:0] AddrMePenaltyParam = 10'h031;
  localparam logic [WordWidth-1:0] AddrMeCycles = 10'h032;
  localparam logic [WordWidth-1:0] AddrVpostCtrl = 10'h034;
  localparam logic [WordWidth-1:0] AddrGmfCtrl = 10'h035;
  localparam logic [WordWidth-1:0] AddrGmfP1 = 10'h036;
  localparam logic [WordWidth-1:0] AddrGmfP2 = 10'h037;
  localparam logic [WordWidth-1:0] AddrGmfP3 = 10'h038;
  localparam logic [WordWidth-1:0] AddrGmfP4 = 10'h039;
  localparam logic [WordWidth-1:0] AddrGmfStatus = 10'h03A;
  localparam logic [WordWidth-1:0] AddrVecPic = 10'h03B;
  localparam logic [WordWidth-1:0] AddrVecSumX = 10'h03C;
  localparam logic [WordWidth-1:0] AddrVecSumY = 10'h03D;
  localparam logic [WordWidth-1:0] AddrVecSqX = 10'h03E;
  localparam logic [WordWidth-1:0] AddrVecSqY = 10'h03F;
  localparam logic [WordWidth-1:0] AddrVecInconsistent = 10'h040;
  localparam logic [WordWidth-1:0] AddrVecErrSum = 10'h041;
  localparam logic [WordWidth-1:0] AddrVpostCycles = 10'h042;
  localparam logic [WordWidth-1:0] AddrDeintCtrl = 10'h044;
  localparam logic [WordWidth-1:0] AddrNrCtrl = 10'h045;
  localparam logic [WordWidth-1:0] AddrProcCycles = 10'h046;
  localparam logic [WordWidth-1:0] AddrUpcMedian = 10'h048;
  localparam logic [WordWidth-1:0] AddrCadCtrl = 10'h050;
  localparam logic [WordWidth-1:0] AddrCadThresh = 10'h051;
  localparam logic [WordWidth-1:0] AddrCutThresh = 10'h052;
  localparam logic [WordWidth-1:0] AddrCadStatus = 10'h053;
  localparam logic [WordWidth-1:0] AddrCadLockCount = 10'h054;
  localparam logic [WordWidth-1:0] AddrCadUnlockCount = 10'h055;
  localparam logic [WordWidth-1:0] AddrCutCount = 10'h056;
  localparam logic [WordWidth-1:0] AddrCutPic = 10'h057;

  localparam logic [31:0] IdValue = 32'h4D45_4D43;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  localparam int unsigned IrqInDone = 0;
  localparam int unsigned IrqOutDone = 1;
  localparam int unsigned IrqApplied = 2;
  localparam int unsigned IrqRefused = 3;
  localparam int unsigned IrqError = 4;
  localparam int unsigned IrqCadLock = 5;
  localparam int unsigned IrqCadUnlock = 6;
  localparam int unsigned IrqCut = 7;

  localparam int unsigned MaxRampStep = 64;

  localparam int unsigned ErrShortLine = 0;
  localparam int unsigned ErrLongLine = 1;
  localparam int unsigned ErrEarlySop = 2;
  localparam int unsigned ErrStray = 3;
  localparam int unsigned ErrAxiRead = 4;
  localparam int unsigned ErrAxiWrite = 5;
  localparam int unsigned ErrDropped = 6;
  localparam int unsigned ErrLink = 7;

  // The protection attribute carries no meaning for this block.
  logic unused_prot;
  assign unused_prot = ^apb_pprot;

  // READY AFTER RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign apb_pready = live_q;

  // DECODE
  logic [WordWidth-1:0] word;
  logic                 aligned;
  logic                 mapped;
  logic                 access;
  logic                 write;
  logic [         31:0] byte_mask;
  // Only the bits of the W1C fields are used from the cleared word.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         31:0] set_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 ring_hit;
  logic [          2:0] ring_class;
  logic [          1:0] ring_reg;
  logic [          4:0] ring_offset;

  assign word        = apb_paddr[Cfg.ApbAddrWidth-1:2];
  assign aligned     = apb_paddr[1:0] == 2'b00;
  assign ring_offset = 5'(word - AddrRingFirst);
  assign ring_hit    = word >= AddrRingFirst && word <= AddrRingLast;
  assign ring_class  = ring_offset[4:2];
  assign ring_reg    = ring_offset[1:0];

  always_comb begin
    mapped = 1'b0;
    if (aligned) begin
      mapped = word <= AddrLink || ring_hit || (word >= AddrInCount && word <= AddrSadSame)
               || (word >= AddrMePenalty && word <= AddrMeCycles)
               || (word >= AddrVpostCtrl && word <= AddrVpostCycles)
               || (word >= AddrDeintCtrl && word <= AddrProcCycles) || word == AddrUpcMedian
               || (word >= AddrCadCtrl && word <= AddrCutPic);
    end
  end

  assign access = apb_psel && apb_penable && live_q;
  assign write  = access && apb_pwrite && mapped;

  always_comb begin
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{apb_pstrb[b]}};
  end

  assign set_bits = apb_pwdata & byte_mask;

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] wdata,
                                        input logic [31:0] mask);
    return (current & ~mask) | (wdata & mask);
  endfunction

  // WORKING REGISTERS
  logic                                       enable_q;
  logic [                   12:0]             width_q;
  logic [                   12:0]             height_q;
  logic                                       interlaced_q;
  logic                                       drop_mode_q;
  logic                                       nr_enable_q;
  logic                                       out_interlaced_q;
  logic                                       out_first_bottom_q;
  logic                                       vec_const_q;
  logic                                       me_enable_q;
  logic [       PenaltyWidth-1:0]             penalty_spatial_q;
  logic [       PenaltyWidth-1:0]             penalty_temporal_q;
  logic [       PenaltyWidth-1:0]             penalty_update_q;
  logic [       PenaltyWidth-1:0]             penalty_zero_q;
  logic [       PenaltyWidth-1:0]             penalty_param_q;
  logic [    VpostBoundWidth-1:0]             occlusion_q;
  logic [    VpostBoundWidth-1:0]             divergence_q;
  logic [      GmfBoundWidth-1:0]             gmf_bound_q;
  logic [GmfSampleCountWidth-1:0]             gmf_min_samples_q;
  logic [    DeintDeltaWidth-1:0]             deint_delta_q;
  logic [        NrGainWidth-1:0]             nr_gain_q;
  logic [       NrSlopeWidth-1:0]             nr_slope_q;
  logic [   NrThresholdWidth-1:0]             nr_threshold_q;
  logic [       ConsistWidth-1:0]             median_threshold_q;
  logic [         AlphaWidth-1:0]             median_slope_q;
  logic                                       film_32_q;
  logic                                       film_22_q;
  logic                                       cut_enable_q;
  logic [        CadRunWidth-1:0]             lock_periods_q;
  logic [      CadShiftWidth-1:0]             avg_shift_q;
  logic [      CadRatioWidth-1:0]             small_ratio_q;
  logic [      CadRatioWidth-1:0]             large_ratio_q;
  logic [      CadRatioWidth-1:0]             floor_level_q;
  logic [      CadRatioWidth-1:0]             pair_ratio_q;
  logic [      CadRatioWidth-1:0]             cut_ratio_q;
  logic [      CadRatioWidth-1:0]             cut_hist_q;
  logic [                    7:0]             ramp_step_q;
  logic [          RateWidth-1:0]             rate_in_q;
  logic [          RateWidth-1:0]             rate_out_q;
  logic [                    7:0]             guard_left_q;
  logic [                    7:0]             guard_right_q;
  logic [          VecXWidth-1:0]             vec_x_q;
  logic [          VecYWidth-1:0]             vec_y_q;
  logic                                       stripe_mode_q;
  logic                                       chain_first_q;
  logic                                       leader_q;
  logic [      NumBufClasses-1:0][19:0]       ring_base_lo_q;
  logic [      NumBufClasses-1:0][ 7:0]       ring_base_hi_q;
  logic [      NumBufClasses-1:0][19:0]       ring_stride_q;
  logic [      NumBufClasses-1:0][ 3:0]       ring_count_q;

  logic [                   31:0]             size_word;
  logic [                   31:0]             format_word;
  logic [                   31:0]             rate_word;
  logic [                   31:0]             guard_word;
  logic [                   31:0]             vec_word;
  logic [                   31:0]             link_word;
  logic [                   31:0]             penalty_word;
  logic [                   31:0]             penalty_param_word;
  logic [                   31:0]             vpost_ctrl_word;
  logic [                   31:0]             gmf_ctrl_word;
  logic [                   31:0]             deint_ctrl_word;
  logic [                   31:0]             nr_ctrl_word;
  logic [                   31:0]             median_word;
  logic [                   31:0]             cad_ctrl_word;
  logic [                   31:0]             cad_thresh_word;
  logic [                   31:0]             cut_thresh_word;
  // Read table padded to every value of the 3-bit class index.
  logic [   RingTableClasses-1:0][ 3:0][31:0] ring_word;

  assign size_word = {3'b000, height_q, 3'b000, width_q};
  assign format_word = {
    22'd0,
    me_enable_q,
    vec_const_q,
    2'b00,
    out_first_bottom_q,
    out_interlaced_q,
    1'b0,
    nr_enable_q,
    drop_mode_q,
    interlaced_q
  };
  assign rate_word = {rate_out_q, rate_in_q};
  assign guard_word = {8'd0, guard_right_q, 8'd0, guard_left_q};
  assign vec_word = {6'd0, vec_y_q, 5'd0, vec_x_q};
  assign link_word = {29'd0, leader_q, chain_first_q, stripe_mode_q};
  assign penalty_word = {penalty_zero_q, penalty_update_q, penalty_temporal_q, penalty_spatial_q};
  assign penalty_param_word = {24'd0, penalty_param_q};
  assign vpost_ctrl_word = {16'd0, divergence_q, occlusion_q};
  assign gmf_ctrl_word = {9'd0, gmf_min_samples_q, 6'd0, gmf_bound_q};
  assign deint_ctrl_word = {24'd0, deint_delta_q};
  assign nr_ctrl_word = {2'b00, nr_threshold_q, nr_slope_q, 1'b0, nr_gain_q};
  assign median_word = {17'd0, median_slope_q, 2'b00, median_threshold_q};
  assign cad_ctrl_word = {
    17'd0, avg_shift_q, lock_periods_q, 5'd0, cut_enable_q, film_22_q, film_32_q
  };
  assign cad_thresh_word = {pair_ratio_q, floor_level_q, large_ratio_q, small_ratio_q};
  assign cut_thresh_word = {8'd0, ramp_step_q, cut_hist_q, cut_ratio_q};

  always_comb begin
    ring_word = '0;
    for (int c = 0; c < NumBufClasses; c++) begin
      ring_word[c][0] = {ring_base_lo_q[c], 12'h000};
      ring_word[c][1] = {24'd0, ring_base_hi_q[c]};
      ring_word[c][2] = {ring_stride_q[c], 12'h000};
      ring_word[c][3] = {28'd0, ring_count_q[c]};
    end
  end

  logic [31:0] current_word;
  logic [31:0] write_word;

  always_comb begin
    current_word = '0;
    if (ring_hit) begin
      current_word = ring_word[ring_class][ring_reg];
    end else begin
      case (word)
        AddrSize: current_word = size_word;
        AddrFormat: current_word = format_word;
        AddrRate: current_word = rate_word;
        AddrGuard: current_word = guard_word;
        AddrConstVec: current_word = vec_word;
        AddrLink: current_word = link_word;
        AddrMePenalty: current_word = penalty_word;
        AddrMePenaltyParam: current_word = penalty_param_word;
        AddrVpostCtrl: current_word = vpost_ctrl_word;
        AddrGmfCtrl: current_word = gmf_ctrl_word;
        AddrDeintCtrl: current_word = deint_ctrl_word;
        AddrNrCtrl: current_word = nr_ctrl_word;
        AddrUpcMedian: current_word = median_word;
        AddrCadCtrl: current_word = cad_ctrl_word;
        AddrCadThresh: current_word = cad_thresh_word;
        AddrCutThresh: current_word = cut_thresh_word;
        default: current_word = '0;
      endcase
    end
  end

  assign write_word = merge(current_word, apb_pwdata, byte_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q           <= 1'b0;
      width_q            <= 13'd1920;
      height_q           <= 13'd1080;
      interlaced_q       <= 1'b0;
      drop_mode_q        <= 1'b0;
      nr_enable_q        <= 1'b0;
      out_interlaced_q   <= 1'b0;
      out_first_bottom_q <= 1'b0;
      vec_const_q        <= 1'b1;
      me_enable_q        <= 1'b0;
      penalty_spatial_q  <= 8'd0;
      penalty_temporal_q <= 8'd8;
      penalty_update_q   <= 8'd32;
      penalty_zero_q     <= 8'd16;
      penalty_param_q    <= 8'd0;
      occlusion_q        <= 8'd8;
      divergence_q       <= 8'd4;
      gmf_bound_q        <= 10'd16;
      gmf_min_samples_q  <= 7'd16;
      deint_delta_q      <= 8'd16;
      nr_gain_q          <= 7'd16;
      nr_slope_q         <= 8'd8;
      nr_threshold_q     <= 14'd96;
      median_threshold_q <= 6'd4;
      median_slope_q     <= 7'd8;
      film_32_q          <= 1'b1;
      film_22_q          <= 1'b1;
      cut_enable_q       <= 1'b1;
      lock_periods_q     <= 4'd3;
      avg_shift_q        <= 3'd3;
      small_ratio_q      <= 8'd4;
      large_ratio_q      <= 8'd12;
      floor_level_q      <= 8'd8;
      pair_ratio_q       <= 8'd12;
      cut_ratio_q        <= 8'd64;
      cut_hist_q         <= 8'd32;
      ramp_step_q        <= 8'd16;
      rate_in_q          <= 16'd60;
      rate_out_q         <= 16'd120;
      guard_left_q       <= '0;
      guard_right_q      <= '0;
      vec_x_q            <= '0;
      vec_y_q            <= '0;
      stripe_mode_q      <= 1'b0;
      chain_first_q      <= 1'b0;
      leader_q           <= 1'b0;
      ring_base_lo_q     <= '0;
      ring_base_hi_q     <= '0;
      ring_stride_q      <= '0;
      ring_count_q       <= '0;
    end else if (write) begin
      unique case (1'b1)
        ring_hit: begin
          unique case (ring_reg)
            2'd0: ring_base_lo_q[ring_class] <= write_word[31:12];
            2'd1: ring_base_hi_q[ring_class] <= write_word[7:0];
            2'd2: ring_stride_q[ring_class] <= write_word[31:12];
            default: ring_count_q[ring_class] <= write_word[3:0];
          endcase
        end
        word == AddrCtrl: begin
          if (apb_pstrb[0]) enable_q <= apb_pwdata[0];
        end
        word == AddrSize: begin
          width_q  <= write_word[12:0];
          height_q <= write_word[28:16];
        end
        word == AddrFormat: begin
          interlaced_q       <= write_word[0];
          drop_mode_q        <= write_word[1];
          nr_enable_q        <= write_word[2];
          out_interlaced_q   <= write_word[4];
          out_first_bottom_q <= write_word[5];
          vec_const_q        <= write_word[8];
          me_enable_q        <= write_word[9];
        end
        word == AddrRate: begin
          rate_in_q  <= write_word[15:0];
          rate_out_q <= write_word[31:16];
        end
        word == AddrGuard: begin
          guard_left_q  <= write_word[7:0];
          guard_right_q <= write_word[23:16];
        end
        word == AddrConstVec: begin
          vec_x_q <= write_word[10:0];
          vec_y_q <= write_word[25:16];
        end
        word == AddrLink: begin
          stripe_mode_q <= write_word[0];
          chain_first_q <= write_word[1];
          leader_q      <= write_word[2];
        end
        word == AddrMePenalty: begin
          penalty_spatial_q  <= write_word[7:0];
          penalty_temporal_q <= write_word[15:8];
          penalty_update_q   <= write_word[23:16];
          penalty_zero_q     <= write_word[31:24];
        end
        word == AddrMePenaltyParam: begin
          penalty_param_q <= write_word[7:0];
        end
        word == AddrVpostCtrl: begin
          occlusion_q  <= write_word[7:0];
          divergence_q <= write_word[15:8];
        end
        word == AddrGmfCtrl: begin
          gmf_bound_q       <= write_word[9:0];
          gmf_min_samples_q <= write_word[22:16];
        end
        word == AddrDeintCtrl: begin
          deint_delta_q <= write_word[7:0];
        end
        word == AddrNrCtrl: begin
          nr_gain_q      <= write_word[6:0];
          nr_slope_q     <= write_word[15:8];
          nr_threshold_q <= write_word[29:16];
        end
        word == AddrUpcMedian: begin
          median_threshold_q <= write_word[5:0];
          median_slope_q     <= write_word[14:8];
        end
        word == AddrCadCtrl: begin
          film_32_q      <= write_word[0];
          film_22_q      <= write_word[1];
          cut_enable_q   <= write_word[2];
          lock_periods_q <= write_word[11:8];
          avg_shift_q    <= write_word[14:12];
        end
        word == AddrCadThresh: begin
          small_ratio_q <= write_word[7:0];
          large_ratio_q <= write_word[15:8];
          floor_level_q <= write_word[23:16];
          pair_ratio_q  <= write_word[31:24];
        end
        word == AddrCutThresh: begin
          cut_ratio_q <= write_word[7:0];
          cut_hist_q  <= write_word[15:8];
          ramp_step_q <= write_word[23:16];
        end
        default: ;
      endcase
    end
  end

  assign ctrl_enable = enable_q;

  // COMMIT CHECK
  // The working set is checked in the cycle after the commit write.
  logic                     commit_write;
  logic                     check_q;
  logic      [NumRules-1:0] check_cause;
  settings_t                working;
  post_set_t                working_post;

  assign commit_write = write && word == AddrCtrl && apb_pstrb[0] && apb_pwdata[1];

  always_comb begin
    working                       = '0;
    working.width                 = XWidth'(width_q);
    working.height                = height_q;
    working.interlaced            = interlaced_q;
    working.drop_mode             = drop_mode_q;
    working.nr_enable             = nr_enable_q;
    working.rate_in               = rate_in_q;
    working.rate_out              = rate_out_q;
    working.out_interlaced        = out_interlaced_q;
    working.out_first_bottom      = out_first_bottom_q;
    working.guard_left            = guard_left_q;
    working.guard_right           = guard_right_q;
    working.vec_const             = vec_const_q;
    working.const_vec.x           = vec_x_q;
    working.const_vec.y           = vec_y_q;
    working.stripe_mode           = stripe_mode_q;
    working.chain_first           = chain_first_q;
    working.leader                = leader_q;
    working.me_enable             = me_enable_q;
    working.me_penalty.spatial    = penalty_spatial_q;
    working.me_penalty.temporal   = penalty_temporal_q;
    working.me_penalty.update     = penalty_update_q;
    working.me_penalty.zero       = penalty_zero_q;
    working.me_penalty.param      = penalty_param_q;
    working_post                  = '0;
    working_post.occlusion        = occlusion_q;
    working_post.divergence       = divergence_q;
    working_post.gmf_bound        = gmf_bound_q;
    working_post.gmf_min_samples  = gmf_min_samples_q;
    working_post.deint.delta      = deint_delta_q;
    working_post.nr.gain          = nr_gain_q;
    working_post.nr.slope         = nr_slope_q;
    working_post.nr.threshold     = nr_threshold_q;
    working_post.median_threshold = median_threshold_q;
    working_post.median_slope     = median_slope_q;
    working_post.cad.film_32      = film_32_q;
    working_post.cad.film_22      = film_22_q;
    working_post.cad.cut_enable   = cut_enable_q;
    working_post.cad.lock_periods = lock_periods_q;
    working_post.cad.avg_shift    = avg_shift_q;
    working_post.cad.small_ratio  = small_ratio_q;
    working_post.cad.large_ratio  = large_ratio_q;
    working_post.cad.floor_level  = floor_level_q;
    working_post.cad.pair_ratio   = pair_ratio_q;
    working_post.cad.cut_ratio    = cut_ratio_q;
    working_post.cad.cut_hist     = cut_hist_q;
    // A step of 64 or more loses the whole weight at once.
    working_post.ramp_step        = 32'(ramp_step_q) > MaxRampStep ? AlphaWidth'(MaxRampStep)
                                                                   : AlphaWidth'(ramp_step_q);
    for (int c = 0; c < NumBufClasses; c++) begin
      working.rings[c].base   = {ring_base_hi_q[c], ring_base_lo_q[c], 12'h000};
      working.rings[c].stride = {ring_stride_q[c], 12'h000};
      working.rings[c].count  = RingCountWidth'(ring_count_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= commit_write;
    end
  end

  memc_regs_check #(
      .Cfg     (Cfg),
      .NumRules(NumRules)
  ) u_check (
      .clk        (clk),
      .width      (width_q),
      .height     (height_q),
      .interlaced (interlaced_q),
      .drop_mode  (drop_mode_q),
      .nr_enable  (nr_enable_q),
      .vec_const  (vec_const_q),
      .me_enable  (me_enable_q),
      .rate_in    (rate_in_q),
      .rate_out   (rate_out_q),
      .guard_left (guard_left_q),
      .guard_right(guard_right_q),
      .stripe_mode(stripe_mode_q),
      .chain_first(chain_first_q),
      .leader     (leader_q),
      .film_32    (film_32_q),
      .film_22    (film_22_q),
      .ring_count (ring_count_q),
      .ring_stride(ring_stride_q),
      .cause      (check_cause)
  );

  // PENDING SET
  logic                     accept_commit;
  logic                     refuse_commit;
  logic                     pend_valid_q;
  logic                     configured_q;
  logic      [GenWidth-1:0] pend_gen_q;
  settings_t                pend_set_q;
  post_set_t                pend_post_q;
  logic      [NumRules-1:0] refuse_cause_q;

  assign accept_commit = check_q && check_cause == '0;
  assign refuse_commit = check_q && check_cause != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q   <= 1'b0;
      pend_gen_q     <= '0;
      configured_q   <= 1'b0;
      refuse_cause_q <= '0;
    end else begin
      if (accept_commit) begin
        pend_valid_q <= 1'b1;
        pend_gen_q   <= pend_gen_q + 1'b1;
      end else if (apply_valid && apply_gen == pend_gen_q) begin
        pend_valid_q <= 1'b0;
      end
      if (apply_valid) configured_q <= 1'b1;
      if (refuse_commit) refuse_cause_q <= check_cause;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_commit) begin
      pend_set_q  <= working;
      pend_post_q <= working_post;
    end
  end

  assign pend_valid = pend_valid_q;
  assign pend_set   = pend_set_q;
  assign pend_post  = pend_post_q;
  assign pend_gen   = pend_gen_q;

  // INTERRUPTS AND ERRORS
  logic [     IrqBits-1:0] irq_status_q;
  logic [     IrqBits-1:0] irq_enable_q;
  logic [     IrqBits-1:0] irq_set;
  logic [     ErrBits-1:0] err_status_q;
  logic [     ErrBits-1:0] err_set;
  logic [NumRdClients-1:0] axi_rd_client_q;
  logic [NumWrClients-1:0] axi_wr_client_q;
  logic                    irq_q;

  always_comb begin
    err_set               = '0;
    err_set[ErrShortLine] = cap_err_pulse.short_line;
    err_set[ErrLongLine]  = cap_err_pulse.long_line;
    err_set[ErrEarlySop]  = cap_err_pulse.early_sop;
    err_set[ErrStray]     = cap_err_pulse.stray;
    err_set[ErrAxiRead]   = axi_rd_err_pulse != '0;
    err_set[ErrAxiWrite]  = axi_wr_err_pulse != '0;
    err_set[ErrDropped]   = drop_valid;
    err_set[ErrLink]      = link_err_pulse;
  end

  always_comb begin
    irq_set             = '0;
    irq_set[IrqInDone]    = in_done_valid || drop_valid;
    irq_set[IrqOutDone]   = out_sent_valid;
    irq_set[IrqApplied]   = apply_valid;
    irq_set[IrqRefused]   = refuse_commit;
    irq_set[IrqError]     = err_set != '0;
    irq_set[IrqCadLock]   = cad_lock_pulse;
    irq_set[IrqCadUnlock] = cad_unlock_pulse;
    irq_set[IrqCut]       = cad_cut_pulse;
  end

  // The capture's own AXI flag repeats what the AXI master reports per client.
  logic unused_cap_axi_err;
  assign unused_cap_axi_err = cap_err_pulse.axi_err;

  logic clear_irq;
  logic clear_err;
  logic clear_client;

  assign clear_irq    = write && word == AddrIrqStatus;
  assign clear_err    = write && word == AddrErrStatus;
  assign clear_client = write && word == AddrAxiErrClient;

  // A bit set by the design in the cycle of its clear stays set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      err_status_q    <= '0;
      axi_rd_client_q <= '0;
      axi_wr_client_q <= '0;
      irq_q           <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(clear_irq ? set_bits[IrqBits-1:0] : '0)) | irq_set;
      err_status_q <= (err_status_q & ~(clear_err ? set_bits[ErrBits-1:0] : '0)) | err_set;
      axi_rd_client_q <= (axi_rd_client_q & ~(clear_client ? set_bits[NumRdClients-1:0] : '0))
                         | axi_rd_err_pulse;
      axi_wr_client_q <= (axi_wr_client_q & ~(clear_client ? set_bits[16+:NumWrClients] : '0))
                         | axi_wr_err_pulse;
      if (write && word == AddrIrqEnable && apb_pstrb[0]) begin
        irq_enable_q <= apb_pwdata[IrqBits-1:0];
      end
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq = irq_q;

  // COUNTERS AND POSITION
  logic [          31:0] in_count_q;
  logic [          31:0] out_count_q;
  logic [          31:0] drop_count_q;
  logic [  PicWidth-1:0] seq_pic_q;
  logic [AlphaWidth-1:0] seq_alpha_q;
  logic [  SadWidth-1:0] sad_prev_q;
  logic [  SadWidth-1:0] sad_same_q;
  logic [          31:0] me_cycles_q;
  logic [          31:0] proc_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q    <= '0;
      out_count_q   <= '0;
      drop_count_q  <= '0;
      seq_pic_q     <= '0;
      seq_alpha_q   <= '0;
      sad_prev_q    <= '0;
      sad_same_q    <= '0;
      me_cycles_q   <= '0;
      proc_cycles_q <= '0;
    end else begin
      if (in_done_valid) begin
        in_count_q <= in_count_q + 1'b1;
        seq_pic_q  <= in_done_pic;
        sad_prev_q <= in_done_sad_prev;
        sad_same_q <= in_done_sad_same;
      end
      if (out_sent_valid) out_count_q <= out_count_q + 1'b1;
      if (drop_valid) drop_count_q <= drop_count_q + 1'b1;
      if (out_start_valid) seq_alpha_q <= out_start_alpha;
      if (me_done_valid) me_cycles_q <= me_done_cycles;
      if (proc_done_valid) proc_cycles_q <= proc_done_cycles;
    end
  end

  // POST-PROCESSING RESULTS
  // A fit cut short by a clear leaves the fitter's registers as they were.
  vpost_done_t vpost_q;
  gmf_done_t   gmf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpost_q <= '0;
      gmf_q   <= '0;
    end else begin
      if (vpost_done_valid) vpost_q <= vpost_done;
      if (gmf_done_valid && gmf_done.loaded) gmf_q <= gmf_done;
    end
  end

  // The AXI error flag repeats the per-client report, and only loaded fits are kept.
  logic unused_post;
  assign unused_post = ^{vpost_q.axi_err, gmf_q.loaded};

  // READ
  // The address is decoded in the setup cycle and the data is taken from the
  // registers in the access cycle, so a read sees every earlier write.
  logic                 commit_busy;
  logic [WordWidth-1:0] read_addr_q;
  logic                 read_mapped_q;
  logic [          4:0] read_ring_q;
  logic                 read_ring_hit_q;
  logic [         31:0] read_word;

  assign commit_busy = check_q || pend_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q     <= '0;
      read_mapped_q   <= 1'b0;
      read_ring_q     <= '0;
      read_ring_hit_q <= 1'b0;
    end else if (apb_psel) begin
      read_addr_q     <= word;
      read_mapped_q   <= mapped;
      read_ring_q     <= ring_offset;
      read_ring_hit_q <= ring_hit;
    end
  end

  always_comb begin
    read_word = '0;
    if (read_ring_hit_q) begin
      read_word = ring_word[read_ring_q[4:2]][read_ring_q[1:0]];
    end else begin
      case (read_addr_q)
        AddrId: read_word = IdValue;
        AddrVersion: read_word = VersionValue;
        AddrCtrl: read_word = {30'd0, commit_busy, enable_q};
        AddrStatus:
        read_word = {
          24'd0,
          vpost_busy,
          proc_busy,
          me_busy,
          draining,
          out_busy,
          in_busy,
          configured_q,
          pend_valid_q
        };
        AddrIrqStatus: read_word = 32'(irq_status_q);
        AddrIrqEnable: read_word = 32'(irq_enable_q);
        AddrErrStatus: read_word = 32'(err_status_q);
        AddrAxiErrClient: read_word = {12'd0, axi_wr_client_q, 4'd0, axi_rd_client_q};
        AddrRefuseCause: read_word = 32'(refuse_cause_q);
        AddrSize: read_word = size_word;
        AddrFormat: read_word = format_word;
        AddrRate: read_word = rate_word;
        AddrGuard: read_word = guard_word;
        AddrConstVec: read_word = vec_word;
        AddrLink: read_word = link_word;
        AddrInCount: read_word = in_count_q;
        AddrOutCount: read_word = out_count_q;
        AddrDropCount: read_word = drop_count_q;
        AddrSeqPos: read_word = {9'd0, seq_alpha_q, seq_pic_q};
        AddrSadPrev: read_word = sad_prev_q;
        AddrSadSame: read_word = sad_same_q;
        AddrMePenalty: read_word = penalty_word;
        AddrMePenaltyParam: read_word = penalty_param_word;
        AddrMeCycles: read_word = me_cycles_q;
        AddrVpostCtrl: read_word = vpost_ctrl_word;
        AddrGmfCtrl: read_word = gmf_ctrl_word;
        AddrGmfP1: read_word = {16'd0, gmf_q.params.p1};
        AddrGmfP2: read_word = {16'd0, gmf_q.params.p2};
        AddrGmfP3: read_word = {14'd0, gmf_q.params.p3};
        AddrGmfP4: read_word = {14'd0, gmf_q.params.p4};
        AddrGmfStatus:
        read_word = {
          6'd0, gmf_q.refit_degenerate, gmf_q.degenerate, 1'b0, gmf_q.accepted, gmf_q.pic
        };
        AddrVecPic: read_word = {16'd0, vpost_q.stats.pic};
        AddrVecSumX: read_word = vpost_q.stats.sum_x;
        AddrVecSumY: read_word = vpost_q.stats.sum_y;
        AddrVecSqX: read_word = vpost_q.stats.sq_x;
        AddrVecSqY: read_word = vpost_q.stats.sq_y;
        AddrVecInconsistent: read_word = vpost_q.stats.inconsistent;
        AddrVecErrSum: read_word = vpost_q.stats.err_sum;
        AddrVpostCycles: read_word = vpost_q.cycles;
        AddrDeintCtrl: read_word = deint_ctrl_word;
        AddrNrCtrl: read_word = nr_ctrl_word;
        AddrProcCycles: read_word = proc_cycles_q;
        AddrUpcMedian: read_word = median_word;
        AddrCadCtrl: read_word = cad_ctrl_word;
        AddrCadThresh: read_word = cad_thresh_word;
        AddrCutThresh: read_word = cut_thresh_word;
        AddrCadStatus:
        read_word = {
          cad_status.pic, 4'd0, cad_status.run, 1'b0, cad_status.phase, 2'd0, cad_status.cadence
        };
        AddrCadLockCount: read_word = cad_status.lock_count;
        AddrCadUnlockCount: read_word = cad_status.unlock_count;
        AddrCutCount: read_word = cad_status.cut_count;
        AddrCutPic: read_word = {16'd0, cad_status.cut_pic};
        default: read_word = '0;
      endcase
    end
    if (!read_mapped_q) read_word = '0;
  end

  assign apb_prdata  = (apb_psel && apb_penable) ? read_word : '0;
  assign apb_pslverr = apb_psel && apb_penable && !read_mapped_q;

  // CHECKS
  pready_low_after_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !apb_pready);

  apb_writes_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) write |=> !write);

  apb_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  apb_addr_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  accept_refuse_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_commit && refuse_commit));

  apply_needs_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> pend_valid_q);

  irq_follows_status_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      (irq_status_q & irq_enable_q) != '0
  ));

  set_wins_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  pending_checked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid_q |-> 32'(pend_set_q.width) <= Cfg.MaxWidth
      && 32'(pend_set_q.height) <= Cfg.MaxHeight && pend_set_q.rate_in <= pend_set_q.rate_out
      && pend_set_q.rate_in != '0);

endmodule
