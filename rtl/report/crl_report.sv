// ============================================================================
// crl_report.sv
// Execution reports, feed events and port output queues
// ============================================================================

module crl_report #(
  parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
  parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
  parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              ready_i,
  output logic                              init_done_o,
  input  crl_pkg::crl_settings_t            settings_i,

  // Retire stream
  input  logic                              retire_valid_i,
  output logic                              retire_ready_o,
  input  crl_pkg::crl_retire_t              retire_i,

  // Ingress rejects
  input  logic                              reject_valid_i,
  output logic                              reject_ready_o,
  input  crl_pkg::crl_port_report_t         reject_i,

  // Durable output and replay suppression
  input  logic [31:0]                       commit_units_i,
  input  logic                              suppress_i,

  // Gateway transmit and feed
  output axis_req_t [Cfg.NumPorts-1:0]      tx_req_o,
  input  axis_rsp_t [Cfg.NumPorts-1:0]      tx_rsp_i,
  output axis_req_t                         feed_req_o,
  input  axis_rsp_t                         feed_rsp_i,

  // Failed ports
  output logic [Cfg.NumPorts-1:0]           port_failed_o,
  input  logic [Cfg.NumPorts-1:0]           port_fail_clear_i,

  output crl_pkg::crl_events_t              events_o
);

endmodule
