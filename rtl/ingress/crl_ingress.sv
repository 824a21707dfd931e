// ============================================================================
// crl_ingress.sv
// Gateway frame checks, session stage and throttles
// ============================================================================

module crl_ingress #(
  parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
  parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
  parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic [63:0]                               time_i,
  input  logic                                      ready_i,
  output logic                                      init_done_o,
  input  crl_pkg::crl_settings_t                    settings_i,

  // Gateway receive
  input  axis_req_t [Cfg.NumPorts-1:0]              rx_req_i,
  output axis_rsp_t [Cfg.NumPorts-1:0]              rx_rsp_o,

  // Port queues in the sequencer
  output logic [Cfg.NumPorts-1:0]                   port_valid_o,
  input  logic [Cfg.NumPorts-1:0]                   port_ready_i,
  output crl_pkg::crl_port_entry_t [Cfg.NumPorts-1:0] port_entry_o,

  // Reject reports to the formatter
  output logic                                      reject_valid_o,
  input  logic                                      reject_ready_i,
  output crl_pkg::crl_port_report_t                 reject_o,

  // Cancel-on-disconnect requests
  input  logic                                      cod_valid_i,
  output logic                                      cod_ready_o,
  input  logic [crl_pkg::SessionW-1:0]              cod_session_i,
  output logic [Cfg.NumPorts-1:0]                   port_idle_o,

  // Retire stream
  input  logic                                      retire_valid_i,
  input  crl_pkg::crl_retire_t                      retire_i,

  output crl_pkg::crl_events_t                      events_o
);

endmodule
