// Coverage counts of the decimator's system testbench cleared when its first reset ends.
bind tb_ctdc_sys_dec ctdc_cov_clear #(.SyncEdges(2)) u_cov_clear (
    .clk_i (clk),
    .rst_ni(rst_ni)
);
