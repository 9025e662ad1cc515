// Binds the control output check to the top-level testbench.
bind tb_top tb_reset_known u_reset_known (
    .clk(clk),
    .rst_n(rst_n),
    .control({
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rvalid,
      s_axis_tready,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      irq
    })
);
