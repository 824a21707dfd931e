// ============================================================================
// crl_min2.sv
// Minimum-range build, two messages in flight
// ============================================================================

module crl_min2
  import crl_pkg::*;
#(
  parameter crl_cfg_t Cfg = CfgMin2
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic          [63:0]             time_i,
  input  crl_axis_req_t [Cfg.NumPorts-1:0] gw_rx_req_i,
  output crl_axis_rsp_t [Cfg.NumPorts-1:0] gw_rx_rsp_o,
  output crl_axis_req_t [Cfg.NumPorts-1:0] gw_tx_req_o,
  input  crl_axis_rsp_t [Cfg.NumPorts-1:0] gw_tx_rsp_i,
  output crl_axis_req_t                    feed_req_o,
  input  crl_axis_rsp_t                    feed_rsp_i,
  output crl_axi_req_t                     axi_req_o,
  input  crl_axi_rsp_t                     axi_rsp_i,
  input  crl_apb_req_t                     apb_req_i,
  output crl_apb_rsp_t                     apb_rsp_o,
  output logic                             irq_o
);

  crl_engine #(
    .Cfg       (Cfg),
    .axis_req_t(crl_axis_req_t),
    .axis_rsp_t(crl_axis_rsp_t),
    .axi_req_t (crl_axi_req_t),
    .axi_rsp_t (crl_axi_rsp_t),
    .apb_req_t (crl_apb_req_t),
    .apb_rsp_t (crl_apb_rsp_t)
  ) u_engine (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .time_i     (time_i),
    .gw_rx_req_i(gw_rx_req_i),
    .gw_rx_rsp_o(gw_rx_rsp_o),
    .gw_tx_req_o(gw_tx_req_o),
    .gw_tx_rsp_i(gw_tx_rsp_i),
    .feed_req_o (feed_req_o),
    .feed_rsp_i (feed_rsp_i),
    .axi_req_o  (axi_req_o),
    .axi_rsp_i  (axi_rsp_i),
    .apb_req_i  (apb_req_i),
    .apb_rsp_o  (apb_rsp_o),
    .irq_o      (irq_o)
  );

endmodule
