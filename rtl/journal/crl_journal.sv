// ============================================================================
// crl_journal.sv
// Reorder buffer, journal writer and replay reader
// ============================================================================

module crl_journal #(
  parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
  parameter type               axi_req_t = crl_pkg::crl_axi_req_t,
  parameter type               axi_rsp_t = crl_pkg::crl_axi_rsp_t
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [63:0]                   time_i,
  input  logic                          ready_i,
  input  crl_pkg::crl_settings_t        settings_i,

  // Entry writes from the front pipeline
  input  logic                          rob_valid_i,
  input  crl_pkg::crl_rob_entry_t       rob_entry_i,

  // Results from the matching core
  input  logic                          result_valid_i,
  input  crl_pkg::crl_rob_result_t      result_i,
  output logic                          result_stall_o,

  // Reorder buffer state
  output logic [crl_pkg::RobW-1:0]      rob_head_o,
  output logic                          retire_msg_o,

  // Retire stream
  output logic                          retire_valid_o,
  input  logic                          retire_ready_i,
  output crl_pkg::crl_retire_t          retire_o,

  // Journal ring on AXI4
  output axi_req_t                      axi_req_o,
  input  axi_rsp_t                      axi_rsp_i,
  output logic [31:0]                   write_ptr_o,
  output logic [31:0]                   commit_ptr_o,
  output logic [31:0]                   commit_units_o,
  output logic                          stopped_o,

  // Replay
  output logic                          replay_valid_o,
  input  logic                          replay_ready_i,
  output crl_pkg::crl_seq_msg_t         replay_msg_o,
  output logic                          suppress_o,
  output logic                          replay_divergence_o,

  output crl_pkg::crl_events_t          events_o
);

endmodule
