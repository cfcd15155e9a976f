// =============================================================================
// vp_sim_bind.sv : formal properties bound into the system testbench
// =============================================================================

bind vp_planner vp_planner_props u_planner_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .state_i    (state_i),
    .locked_i   (locked_i),
    .rec_valid_i(rec_valid_i),
    .rec_i      (rec_i),
    .rpt_valid_i(rpt_valid_i),
    .rpt_i      (rpt_i),
    .off_valid_i(off_valid_o),
    .off_i      (off_o),
    .active_i   (active_o)
);

bind vp_gate_out vp_gate_out_props u_gate_out_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .coarse_i         (coarse_i),
    .push_i           (push_i),
    .push_high_count_i(push_high_count_i),
    .push_high_i      (push_high_i),
    .push_low_count_i (push_low_count_i),
    .push_low_i       (push_low_i),
    .force_i          (force_i),
    .hold_i           (hold_i),
    .gate_strobe_i    (gate_strobe_o),
    .gate_fine_i      (gate_fine_o),
    .gate_level_i     (gate_level_o),
    .events_i         (events_o)
);

bind vp_regs vp_regs_props u_regs_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .paddr_i    (paddr_i),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .prdata_i   (prdata_o),
    .pready_i   (pready_o),
    .pslverr_i  (pslverr_o),
    .cfg_i      (cfg_o),
    .fault_clr_i(fault_clr_o)
);

bind vp_planner_target vp_respread_props #(
    .G_W   (G_W),
    .WAIT_W(WAIT_W)
) u_respread_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .start_period_i(start_period_i),
    .period_i      (period_i),
    .n_next_i      (n_next_i),
    .g_index_i     (g_index_i),
    .plan_n_i      (plan_n_i),
    .off_i         (off_i),
    .wait_i        (wait_i),
    .done_i        (done_o),
    .target_i      (target_o),
    .slewed_i      (slewed_o),
    .landed_i      (landed_o)
);
