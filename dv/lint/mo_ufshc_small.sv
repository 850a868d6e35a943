// Lint top for the engine built with the small configuration.
module mo_ufshc_small
  import mo_pkg::*;
#(
    localparam mo_cfg_t Cfg = MoSmallCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  axil_req_t                     axil_req_i,
    output axil_rsp_t                     axil_rsp_o,
    output axi_req_t                      axi_req_o,
    input  axi_rsp_t                      axi_rsp_i,
    output logic      [Cfg.NumQueues-1:0] irq_o,
    output logic      [LinkDataWidth-1:0] link_tx_data_o,
    output logic      [LinkKeepWidth-1:0] link_tx_keep_o,
    output logic                          link_tx_last_o,
    output logic                          link_tx_valid_o,
    input  logic                          link_tx_ready_i,
    input  logic      [LinkDataWidth-1:0] link_rx_data_i,
    input  logic      [LinkKeepWidth-1:0] link_rx_keep_i,
    input  logic                          link_rx_last_i,
    input  logic                          link_rx_valid_i,
    output logic                          link_rx_ready_o
);

  mo_ufshc #(
      .Cfg(Cfg)
  ) u_ufshc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .irq_o          (irq_o),
      .link_tx_data_o (link_tx_data_o),
      .link_tx_keep_o (link_tx_keep_o),
      .link_tx_last_o (link_tx_last_o),
      .link_tx_valid_o(link_tx_valid_o),
      .link_tx_ready_i(link_tx_ready_i),
      .link_rx_data_i (link_rx_data_i),
      .link_rx_keep_i (link_rx_keep_i),
      .link_rx_last_i (link_rx_last_i),
      .link_rx_valid_i(link_rx_valid_i),
      .link_rx_ready_o(link_rx_ready_o),
      // This build has no link layer beside it, so the link is always running.
      // verilator lint_off PINCONNECTEMPTY
      .link_run_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .link_run_i     (1'b1)
  );

endmodule
