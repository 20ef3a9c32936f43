// Protocol checker binds on the top
module lgm_tb_binds;

  bind lgm_top lgm_axis_checker #(
      .DW(lgm_pkg::DescDataW),
      .UW(1)
  ) u_desc_checker (
      .clk   (clk),
      .rst_ni(rst_n),
      .tvalid(s_axis_desc_tvalid),
      .tready(s_axis_desc_tready),
      .tdata (s_axis_desc_tdata),
      .tuser (1'b0),
      .tlast (1'b0)
  );

  bind lgm_top lgm_axis_checker #(
      .DW(lgm_pkg::ChestDataW),
      .UW(lgm_pkg::ChestUserW)
  ) u_chest_checker (
      .clk   (clk),
      .rst_ni(rst_n),
      .tvalid(s_axis_chest_tvalid),
      .tready(s_axis_chest_tready),
      .tdata (s_axis_chest_tdata),
      .tuser (s_axis_chest_tuser),
      .tlast (s_axis_chest_tlast)
  );

  bind lgm_top lgm_axis_checker #(
      .DW(lgm_pkg::DataDataW),
      .UW(lgm_pkg::DataUserW)
  ) u_data_checker (
      .clk   (clk),
      .rst_ni(rst_n),
      .tvalid(s_axis_data_tvalid),
      .tready(s_axis_data_tready),
      .tdata (s_axis_data_tdata),
      .tuser (s_axis_data_tuser),
      .tlast (s_axis_data_tlast)
  );

  bind lgm_top lgm_axis_checker #(
      .DW(lgm_pkg::LlrDataW),
      .UW(lgm_pkg::LlrUserW)
  ) u_llr_checker (
      .clk   (clk),
      .rst_ni(rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tuser (m_axis_llr_tuser),
      .tlast (m_axis_llr_tlast)
  );

  bind lgm_top lgm_axis_checker #(
      .DW(lgm_pkg::SinrDataW),
      .UW(1)
  ) u_sinr_checker (
      .clk   (clk),
      .rst_ni(rst_n),
      .tvalid(m_axis_sinr_tvalid),
      .tready(m_axis_sinr_tready),
      .tdata (m_axis_sinr_tdata),
      .tuser (1'b0),
      .tlast (m_axis_sinr_tlast)
  );

  bind lgm_top lgm_apb_checker u_apb_checker (
      .clk    (clk),
      .rst_ni (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

endmodule
