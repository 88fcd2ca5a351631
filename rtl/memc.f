rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_ram_sp.sv
rtl/memc_ram_1r1w.sv
rtl/memc_regs_check.sv
rtl/memc_regs.sv
rtl/memc_seq_rate.sv
rtl/memc_seq_context.sv
rtl/memc_seq_arbiter.sv
rtl/memc_seq_capture.sv
rtl/memc_seq_output.sv
rtl/memc_seq_take.sv
rtl/memc_seq_estimate.sv
rtl/memc_seq_process.sv
rtl/memc_seq_decide.sv
rtl/memc_seq.sv
rtl/memc_in_protocol.sv
rtl/memc_in_decimate.sv
rtl/memc_in_tiler.sv
rtl/memc_in_stats.sv
rtl/memc_stats_link.sv
rtl/memc_cadence.sv
rtl/memc_dec_link.sv
rtl/memc_in_writer.sv
rtl/memc_fbm.sv
rtl/memc_axi_arb.sv
rtl/memc_axi_split.sv
rtl/memc_axi_rd.sv
rtl/memc_axi_wr.sv
rtl/memc_tile_cache_reach.sv
rtl/memc_tile_cache_tags.sv
rtl/memc_tile_cache_issue.sv
rtl/memc_tile_cache_fill.sv
rtl/memc_tile_cache_data.sv
rtl/memc_tile_cache.sv
rtl/memc_upconv_blocks.sv
rtl/memc_upconv_bilinear.sv
rtl/memc_upconv_blend.sv
rtl/memc_out_raster.sv
rtl/memc_eroded_read.sv
rtl/memc_upconv_records.sv
rtl/memc_upconv_coloc.sv
rtl/memc_upconv.sv
rtl/memc_deint_recip.sv
rtl/memc_deint.sv
rtl/memc_nr.sv
rtl/memc_proc_bilinear.sv
rtl/memc_proc_blocks.sv
rtl/memc_proc_gather.sv
rtl/memc_proc_writer.sv
rtl/memc_proc.sv
rtl/memc_match_sad.sv
rtl/memc_match_window.sv
rtl/memc_match_grid.sv
rtl/memc_match_fetch.sv
rtl/memc_match.sv
rtl/memc_me_cand_param.sv
rtl/memc_me_cand_select.sv
rtl/memc_me_cand.sv
rtl/memc_vec_mem_fetch.sv
rtl/memc_vec_mem_write.sv
rtl/memc_vec_mem.sv
rtl/memc_me.sv
rtl/memc_vpost_fetch.sv
rtl/memc_vpost_erode.sv
rtl/memc_vpost_write.sv
rtl/memc_vpost.sv
rtl/memc_gmf_resid.sv
rtl/memc_gmf_div.sv
rtl/memc_gmf.sv
rtl/memc_reset_sync.sv
rtl/memc_top.sv
