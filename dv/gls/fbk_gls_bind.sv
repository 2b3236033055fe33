// Known-output check on the top-level testbench's engine ports
bind tb_top fbk_gls_known_check u_known_check (
  .clk_i           (clk_i),
  .rst_ni          (sys.rst_ni),
  .s_axis_tready_o (axis_in.tready),
  .m_axis_tvalid_o (axis_out.tvalid),
  .m_axis_tlast_o  (axis_out.tlast),
  .pready_o        (apb.pready),
  .pslverr_o       (apb.pslverr),
  .s_axi_awready_o (axi.awready),
  .s_axi_wready_o  (axi.wready),
  .s_axi_bvalid_o  (axi.bvalid),
  .irq_o           (sys.irq)
);
