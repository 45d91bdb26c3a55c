+incdir+rtl/include
rtl/lib/mdk_rst_sync.v
rtl/lib/mdk_clk_gate.v
rtl/lib/mdk_greg.v
rtl/lib/mdk_fifo.v
rtl/lib/mdk_ram_sp.v
rtl/lib/mdk_ram_1r1w.v
rtl/lib/mdk_ram_1r1w_mask.v
rtl/lib/mdk_byte_restore.v
rtl/lib/mdk_reg_array.v
rtl/mdk_ing.v
rtl/mdk_rbuf.v
rtl/mdk_prs.v
rtl/mdk_prs_cfg.v
rtl/mdk_prs_ing.v
rtl/mdk_prs_rot.v
rtl/mdk_prs_rp.v
rtl/mdk_adp.v
rtl/mdk_adp_cfg.v
rtl/mdk_adp_fa.v
rtl/mdk_adp_start.v
rtl/mdk_bcm.v
rtl/mdk_bcm_table.v
rtl/mdk_pair.v
rtl/mdk_act.v
rtl/mdk_act_acc.v
rtl/mdk_act_cmt.v
rtl/mdk_act_hdr.v
rtl/mdk_act_lane.v
rtl/mdk_act_prof.v
rtl/mdk_act_queue.v
rtl/mdk_act_room.v
rtl/mdk_act_slot.v
rtl/mdk_ctx.v
rtl/mdk_ctx_sched.v
rtl/mdk_ctx_read.v
rtl/mdk_ctx_status.v
rtl/mdk_ctx_check.v
rtl/mdk_ctx_fit.v
rtl/mdk_ctx_decide.v
rtl/mdk_ctx_flush.v
rtl/mdk_ctx_prefetch.v
rtl/mdk_ctx_pf_issue.v
rtl/mdk_ctx_pf_marks.v
rtl/mdk_ctx_cmd.v
rtl/mdk_cnt.v
rtl/mdk_cnt_ss.v
rtl/mdk_axw.v
rtl/mdk_axw_iss.v
rtl/mdk_axw_rd.v
rtl/mdk_axw_flags.v
rtl/mdk_axw_trk.v
rtl/mdk_axw_wr.v
rtl/mdk_rng.v
rtl/mdk_rng_queue.v
rtl/mdk_csr.v
rtl/mdk_csr_cfg.v
rtl/mdk_csr_ctrl.v
rtl/mdk_csr_ring.v
rtl/mdk_csr_window.v
rtl/mdk_csr_errlog.v
rtl/mdk_csr_read.v
rtl/mdk_top.v
