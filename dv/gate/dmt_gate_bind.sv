bind tb dmt_gate_known u_gate_known (
    .clk              (clk),
    .rst_n            (tb_if.rst_n),
    .result_valid     (tb_if.result_valid),
    .s_axil_awready   (tb_if.s_axil_awready),
    .s_axil_wready    (tb_if.s_axil_wready),
    .s_axil_bvalid    (tb_if.s_axil_bvalid),
    .s_axil_arready   (tb_if.s_axil_arready),
    .s_axil_rvalid    (tb_if.s_axil_rvalid),
    .s_axis_cmd_tready(tb_if.s_axis_cmd_tready),
    .m_axis_cpl_tvalid(tb_if.m_axis_cpl_tvalid),
    .irq              (tb_if.irq)
);
