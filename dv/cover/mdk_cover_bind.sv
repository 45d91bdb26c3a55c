bind mdk_top mdk_top_cover u_mdk_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rresp(m_axi_rresp),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .irq(irq)
);

bind mdk_ing mdk_ing_cover u_mdk_ing_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .csr_rs_bases(csr_rs_bases),
    .ing_rec_malformed(ing_rec_malformed)
);

bind mdk_csr mdk_csr_cover u_mdk_csr_cover (
    .clk(clk),
    .rst_n(rst_n),
    .csr_tbl_req(csr_tbl_req),
    .csr_tbl_we(csr_tbl_we),
    .csr_tbl_sel(csr_tbl_sel),
    .rbuf_err_valid(rbuf_err_valid),
    .rbuf_err_src(rbuf_err_src),
    .prs_err_valid(prs_err_valid),
    .prs_err_src(prs_err_src),
    .adp_err_valid(adp_err_valid),
    .adp_err_src(adp_err_src),
    .bcm_err_valid(bcm_err_valid),
    .bcm_err_src(bcm_err_src),
    .pair_err_valid(pair_err_valid),
    .pair_err_src(pair_err_src),
    .act_err_valid(act_err_valid),
    .act_err_src(act_err_src),
    .ctx_err_valid(ctx_err_valid),
    .ctx_err_src(ctx_err_src),
    .cnt_err_valid(cnt_err_valid),
    .cnt_err_src(cnt_err_src),
    .axw_err_valid(axw_err_valid),
    .axw_err_src(axw_err_src),
    .rng_err_valid(rng_err_valid),
    .rng_err_src(rng_err_src)
);

bind mdk_act mdk_act_cover u_mdk_act_cover (
    .clk(clk),
    .rst_n(rst_n),
    .csr_prof_mask(csr_prof_mask),
    .pair_res_valid(pair_res_valid),
    .pair_res_profile(pair_res_profile),
    .pair_res_route(pair_res_route),
    .pair_res_one_mm(pair_res_one_mm),
    .pair_res_seq(pair_res_seq),
    .act_cmt_valid(act_cmt_valid),
    .ctx_cmt_ready(ctx_cmt_ready),
    .act_cmt_ctx(act_cmt_ctx),
    .act_cmt_outcome(act_cmt_outcome),
    .act_cmt_inc_trim(act_cmt_inc_trim),
    .act_cmt_seq(act_cmt_seq),
    .decision_queue_full(u_queue.pair_full),
    .adapter_queue_full(u_queue.adp_full)
);

bind mdk_bcm mdk_bcm_cover u_mdk_bcm_cover (
    .clk(clk),
    .rst_n(rst_n),
    .prs_idx_valid(prs_idx_valid),
    .prs_idx_no_call(prs_idx_no_call),
    .prs_idx_seq(prs_idx_seq),
    .bcm_res_valid(bcm_res_valid),
    .bcm_res_match(bcm_res_match),
    .bcm_res_one_mm(bcm_res_one_mm),
    .bcm_res_seq(bcm_res_seq)
);

bind mdk_ctx mdk_ctx_cover u_mdk_ctx_cover (
    .clk(clk),
    .rst_n(rst_n),
    .csr_free_prod(csr_free_prod),
    .ctx_free_cons(ctx_free_cons),
    .act_cmt_valid(act_cmt_valid),
    .ctx_cmt_ready(ctx_cmt_ready),
    .act_cmt_ctx(act_cmt_ctx),
    .act_cmt_outcome(act_cmt_outcome),
    .prefetch_ram_count(u_prefetch.prefetch_ram_count)
);

bind mdk_axw mdk_axw_cover u_mdk_axw_cover (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .ctx_cmd_valid(ctx_cmd_valid),
    .axw_cmd_ready(axw_cmd_ready),
    .ctx_cmd_kind(ctx_cmd_kind),
    .ctx_cmd_ctx(ctx_cmd_ctx),
    .write_queue_full(u_wr.wq_full)
);

bind mdk_axw_trk mdk_axw_trk_cover u_mdk_axw_trk_cover (
    .clk(clk),
    .rst_n(rst_n),
    .ring_q_full(ring_q_full)
);

bind mdk_cnt mdk_cnt_cover u_mdk_cnt_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_evt_valid(cnt_evt_valid),
    .rng_cnt_evt_ready(rng_cnt_evt_ready),
    .cnt_drain_busy(cnt_drain_busy)
);

bind mdk_rng mdk_rng_cover u_mdk_rng_cover (
    .clk(clk),
    .rst_n(rst_n),
    .csr_cpl_log2(csr_cpl_log2),
    .csr_cpl_cons(csr_cpl_cons),
    .csr_evt_log2(csr_evt_log2),
    .csr_evt_cons(csr_evt_cons),
    .rng_cpl_prod(rng_cpl_prod),
    .rng_evt_prod(rng_evt_prod),
    .axw_cpl_valid(axw_cpl_valid)
);

bind mdk_fifo mdk_fifo_cover #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mdk_fifo_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_full(fifo_full)
);
