// ============================================================================
// crl_sequencer.sv
// Fair sequencer with per-port queues and merge tree
// ============================================================================

module crl_sequencer #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic [63:0]                                 time_i,
  input  crl_pkg::crl_settings_t                      settings_i,

  // Port queues from ingress
  input  logic [Cfg.NumPorts-1:0]                     port_valid_i,
  output logic [Cfg.NumPorts-1:0]                     port_ready_o,
  input  crl_pkg::crl_port_entry_t [Cfg.NumPorts-1:0] port_entry_i,

  // Control port (admin frames)
  input  logic                                        ctl_valid_i,
  output logic                                        ctl_ready_o,
  input  crl_pkg::crl_frame_t                         ctl_frame_i,

  // Replay injection
  input  logic                                        replay_valid_i,
  output logic                                        replay_ready_o,
  input  crl_pkg::crl_seq_msg_t                       replay_msg_i,

  // Reorder buffer credit and journal stop
  input  logic                                        retire_msg_i,
  input  logic                                        stop_i,

  // Release to the front pipeline
  output logic                                        release_valid_o,
  input  logic                                        release_ready_i,
  output crl_pkg::crl_seq_msg_t                       release_o,

  output crl_pkg::crl_events_t                        events_o
);

endmodule
