// Puku-DEMOD large build file list
+incdir+rtl/include
-GLANES=4
rtl/common/pkd_rst_sync.v
rtl/common/pkd_ram_1p.v
rtl/common/pkd_ram_1r1w.v
rtl/common/pkd_recip.v
rtl/common/pkd_reg_slice.v
rtl/regs/pkd_regs.v
rtl/regs/pkd_regs_axi.v
rtl/regs/pkd_regs_bank.v
rtl/regs/pkd_regs_cnt.v
rtl/regs/pkd_regs_commit.v
rtl/regs/pkd_regs_decode.v
rtl/regs/pkd_regs_evt.v
rtl/regs/pkd_regs_fifo.v
rtl/regs/pkd_regs_global.v
rtl/regs/pkd_regs_irq.v
rtl/regs/pkd_regs_rem.v
rtl/regs/pkd_regs_rules.v
rtl/regs/pkd_regs_units.v
rtl/fe/pkd_fe.v
rtl/fe/pkd_fe_guard.v
rtl/fe/pkd_fe_loop.v
rtl/fe/pkd_fe_agc.v
rtl/fe/pkd_fe_ref.v
rtl/dec/pkd_dec.v
rtl/dec/pkd_dec_hb.v
rtl/mf/pkd_mf.v
rtl/mf/pkd_mf_bfly.v
rtl/mf/pkd_mf_ccm.v
rtl/mf/pkd_mf_cmul3.v
rtl/mf/pkd_mf_coef.v
rtl/mf/pkd_mf_fft.v
rtl/mf/pkd_mf_ifft.v
rtl/mf/pkd_mf_in.v
rtl/mf/pkd_mf_out.v
rtl/mf/pkd_mf_rot4.v
rtl/mf/pkd_mf_rotc.v
rtl/mf/pkd_mf_sdf.v
rtl/mf/pkd_mf_tw256.v
rtl/mf/pkd_mf_twid.v
rtl/str/pkd_str.v
rtl/str/pkd_str_farrow.v
rtl/str/pkd_str_lock.v
rtl/str/pkd_str_loop.v
rtl/str/pkd_str_nco.v
rtl/fsc/pkd_fsc.v
rtl/fsc/pkd_fsc_acc.v
rtl/fsc/pkd_fsc_car.v
rtl/fsc/pkd_fsc_corr.v
rtl/fsc/pkd_fsc_desc.v
rtl/fsc/pkd_fsc_det.v
rtl/fsc/pkd_fsc_pil.v
rtl/fsc/pkd_fsc_shd.v
rtl/fsc/pkd_fsc_shd_rot.v
rtl/fsc/pkd_fsc_fine.v
rtl/fsc/pkd_fsc_out.v
rtl/fsc/pkd_fsc_pos.v
rtl/fsc/pkd_fsc_ref.v
rtl/fsc/pkd_fsc_rot.v
rtl/fsc/pkd_fsc_snr.v
rtl/fsc/pkd_fsc_sync.v
rtl/fsc/pkd_fsc_tree.v
rtl/fsc/pkd_fsc_vec.v
rtl/seq/pkd_seq.v
rtl/seq/pkd_seq_geo.v
rtl/seq/pkd_seq_front.v
rtl/seq/pkd_seq_sched.v
rtl/seq/pkd_seq_batq.v
rtl/seq/pkd_seq_issue.v
rtl/seq/pkd_seq_cap.v
rtl/seq/pkd_seq_era.v
rtl/seq/pkd_seq_fb.v
rtl/seq/pkd_seq_rlq.v
rtl/seq/pkd_seq_room.v
rtl/seq/pkd_seq_in.v
rtl/seq/pkd_seq_pair.v
rtl/seq/pkd_seq_pwr.v
rtl/seq/pkd_seq_src.v
rtl/seq/pkd_seq_store.v
rtl/seq/pkd_seq_tag.v
rtl/seq/pkd_seq_tile.v
rtl/seq/pkd_seq_wr.v
rtl/spad/pkd_spad.v
rtl/spad/pkd_spad_arb.v
rtl/spad/pkd_spad_bank.v
rtl/spad/pkd_spad_chkimg.v
rtl/spad/pkd_spad_load.v
rtl/spad/pkd_spad_rd.v
rtl/spad/pkd_spad_run.v
rtl/spad/pkd_spad_src.v
rtl/spad/pkd_spad_stream.v
rtl/spad/pkd_spad_cap.v
rtl/spad/pkd_spad_cap_pack.v
rtl/spad/pkd_spad_cap_write.v
rtl/spad/pkd_spad_store.v
rtl/mxe/pkd_mxe.v
rtl/mxe/pkd_mxe_ctl.v
rtl/mxe/pkd_mxe_pe.v
rtl/pp/pkd_pp.v
rtl/pp/pkd_pp_hbuf.v
rtl/pp/pkd_pp_obuf.v
rtl/pp/pkd_pp_rq.v
rtl/dmap/pkd_dmap.v
rtl/dmap/pkd_dmap_build.v
rtl/dmap/pkd_dmap_dist.v
rtl/dmap/pkd_dmap_lane.v
rtl/dmap/pkd_dmap_nvar.v
rtl/dmap/pkd_dmap_pack.v
rtl/dmap/pkd_dmap_pipe.v
rtl/dmap/pkd_dmap_seg.v
rtl/dmap/pkd_dmap_segbuf.v
rtl/top/pkd_top.v
