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
) u_cover_points (.*);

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
