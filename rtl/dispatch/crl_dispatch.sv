// ============================================================================
// crl_dispatch.sv
// In-flight window and per-instrument hazard scoreboard
// ============================================================================

module crl_dispatch #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Book messages from the front pipeline
  input  logic                          in_valid_i,
  output logic                          in_ready_o,
  input  crl_pkg::crl_book_msg_t        in_msg_i,

  // Reorder buffer head and book pipeline state
  input  logic [crl_pkg::RobW-1:0]      rob_head_i,
  input  logic                          book_idle_i,

  // Issue to the matching core
  output logic                          issue_valid_o,
  input  logic                          issue_ready_i,
  output crl_pkg::crl_issue_t           issue_o,

  // Completion or park
  input  logic                          finish_valid_i,
  input  crl_pkg::crl_finish_t          finish_i
);

endmodule
