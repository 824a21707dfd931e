// ============================================================================
// crl_control.sv
// APB registers, counters, mailbox and cancel-on-disconnect
// ============================================================================

module crl_control #(
  parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
  parameter type               apb_req_t = crl_pkg::crl_apb_req_t,
  parameter type               apb_rsp_t = crl_pkg::crl_apb_rsp_t
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [63:0]                   time_i,
  output logic                          init_done_o,
  input  logic                          ready_i,

  // APB4 slave
  input  apb_req_t                      apb_req_i,
  output apb_rsp_t                      apb_rsp_o,

  output crl_pkg::crl_settings_t        settings_o,

  // Admin frames to the sequencer control port
  output logic                          ctl_valid_o,
  input  logic                          ctl_ready_i,
  output crl_pkg::crl_frame_t           ctl_frame_o,

  // Cancel-on-disconnect
  input  logic [Cfg.NumPorts-1:0]       port_failed_i,
  input  logic [Cfg.NumPorts-1:0]       port_idle_i,
  output logic [Cfg.NumPorts-1:0]       port_fail_clear_o,
  output logic                          cod_valid_o,
  input  logic                          cod_ready_i,
  output logic [crl_pkg::SessionW-1:0]  cod_session_o,

  // Retire stream
  input  logic                          retire_valid_i,
  input  crl_pkg::crl_retire_t          retire_i,

  // Status
  input  logic [31:0]                   write_ptr_i,
  input  logic [31:0]                   commit_ptr_i,
  input  logic                          journal_stopped_i,
  input  logic                          replay_divergence_i,
  input  crl_pkg::crl_events_t          events_i,

  output logic                          irq_o
);

endmodule
