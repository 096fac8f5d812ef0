// ============================================================================
// sal_cover_bind.sv : cover point monitors bound into the design
// ============================================================================

bind sal_home_node sal_cover_points #(
    .NUM_CLUSTERS   (NUM_CLUSTERS),
    .NUM_IO_PORTS   (NUM_IO_PORTS),
    .NUM_TRACKERS   (NUM_TRACKERS),
    .NUM_RESERVED   (NUM_RESERVED),
    .WRITEBACK_LIMIT(WRITEBACK_LIMIT),
    .IO_LINE_LIMIT  (IO_LINE_LIMIT)
) u_cover_points (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cluster_ar_valid(i_cluster_ar_valid),
    .o_cluster_ar_ready(o_cluster_ar_ready),
    .i_cluster_ar      (i_cluster_ar),
    .o_cluster_r_valid (o_cluster_r_valid),
    .i_cluster_r_ready (i_cluster_r_ready),
    .o_cluster_r       (o_cluster_r),
    .i_cluster_aw_valid(i_cluster_aw_valid),
    .o_cluster_aw_ready(o_cluster_aw_ready),
    .i_cluster_aw      (i_cluster_aw),
    .i_cluster_w_valid (i_cluster_w_valid),
    .o_cluster_w_ready (o_cluster_w_ready),
    .i_cluster_w       (i_cluster_w),
    .o_cluster_b_valid (o_cluster_b_valid),
    .i_cluster_b_ready (i_cluster_b_ready),
    .o_cluster_b       (o_cluster_b),
    .o_cluster_ac_valid(o_cluster_ac_valid),
    .i_cluster_ac_ready(i_cluster_ac_ready),
    .o_cluster_ac      (o_cluster_ac),
    .i_cluster_cr_valid(i_cluster_cr_valid),
    .o_cluster_cr_ready(o_cluster_cr_ready),
    .i_cluster_cr      (i_cluster_cr),
    .i_io_ar_valid     (i_io_ar_valid),
    .o_io_ar_ready     (o_io_ar_ready),
    .i_io_ar           (i_io_ar),
    .o_io_r_valid      (o_io_r_valid),
    .i_io_r_ready      (i_io_r_ready),
    .o_io_r            (o_io_r),
    .i_io_aw_valid     (i_io_aw_valid),
    .o_io_aw_ready     (o_io_aw_ready),
    .i_io_aw           (i_io_aw),
    .i_io_w_valid      (i_io_w_valid),
    .o_io_w_ready      (o_io_w_ready),
    .i_io_w            (i_io_w),
    .o_io_b_valid      (o_io_b_valid),
    .i_io_b_ready      (i_io_b_ready),
    .o_io_b            (o_io_b),
    .o_mem_aw_valid    (o_mem_aw_valid),
    .i_mem_aw_ready    (i_mem_aw_ready),
    .o_mem_aw          (o_mem_aw),
    .i_mem_b_valid     (i_mem_b_valid),
    .o_mem_b_ready     (o_mem_b_ready),
    .i_mem_b           (i_mem_b),
    .i_apb_psel        (i_apb_psel),
    .i_apb_penable     (i_apb_penable),
    .i_apb_pwrite      (i_apb_pwrite),
    .i_apb_paddr       (i_apb_paddr),
    .i_apb_pwdata      (i_apb_pwdata),
    .o_apb_pready      (o_apb_pready)
);

bind sal_ingress sal_cover_admission #(
    .WRITEBACK_LIMIT(WRITEBACK_LIMIT)
) u_cover_admission (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_admit_valid    (o_admit_valid),
    .i_admit_ready    (i_admit_ready),
    .i_admit_line_full(i_admit_line_full),
    .i_admit          (o_admit),
    .i_writeback_count(i_writeback_count)
);

bind sal_tracker_place sal_cover_victims u_cover_victims (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_placed     (|o_placed),
    .i_placed_head(o_placed_head),
    .i_demote     (o_demote),
    .i_relink     (o_relink),
    .i_lose_tail  (o_lose_tail)
);

bind sal_regs sal_cover_errors u_cover_errors (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_error_valid(i_error_valid),
    .i_error      (i_error)
);
