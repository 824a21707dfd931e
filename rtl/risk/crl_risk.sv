// ============================================================================
// crl_risk.sv
// Front pipeline validation, risk and slot allocation
// ============================================================================

module crl_risk #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output logic                              init_done_o,

  // Released messages
  input  logic                              in_valid_i,
  output logic                              in_ready_o,
  input  crl_pkg::crl_seq_msg_t             in_msg_i,

  // Instrument static table
  output logic                              inst_read_o,
  output logic [crl_pkg::InstW-1:0]         inst_index_o,
  input  crl_pkg::crl_inst_static_t         inst_data_i,
  input  logic                              inst_busy_i,

  // Slot allocator
  input  logic                              alloc_valid_i,
  input  logic [crl_pkg::OrderIdW-1:0]      alloc_id_i,
  output logic                              alloc_pop_o,

  // Reorder buffer head
  input  logic [crl_pkg::RobW-1:0]          rob_head_i,

  // Reorder buffer entry for every message
  output logic                              rob_valid_o,
  output crl_pkg::crl_rob_entry_t           rob_entry_o,

  // Book messages to the dispatcher
  output logic                              book_valid_o,
  input  logic                              book_ready_i,
  output crl_pkg::crl_book_msg_t            book_msg_o,

  // Retire stream
  input  logic                              retire_valid_i,
  input  crl_pkg::crl_retire_t              retire_i,

  output crl_pkg::crl_events_t              events_o
);

endmodule
