// ============================================================================
// crl_order_pool.sv
// Order slots, allocator, level links and session lists
// ============================================================================

module crl_order_pool #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  output logic                              init_done_o,

  // Allocator for the front pipeline
  output logic                              alloc_valid_o,
  output logic [crl_pkg::OrderIdW-1:0]      alloc_id_o,
  input  logic                              alloc_pop_i,

  // Order data
  input  logic                              order_req_i,
  input  logic                              order_we_i,
  input  logic [crl_pkg::SlotW-1:0]         order_addr_i,
  input  crl_pkg::crl_order_t               order_wdata_i,
  output crl_pkg::crl_order_t               order_rdata_o,

  // Level next links
  input  logic                              next_req_i,
  input  logic                              next_we_i,
  input  logic [crl_pkg::SlotW-1:0]         next_addr_i,
  input  logic [crl_pkg::SlotW-1:0]         next_wdata_i,
  output logic [crl_pkg::SlotW-1:0]         next_rdata_o,

  // Level prev links
  input  logic                              prev_req_i,
  input  logic                              prev_we_i,
  input  logic [crl_pkg::SlotW-1:0]         prev_addr_i,
  input  logic [crl_pkg::SlotW-1:0]         prev_wdata_i,
  output logic [crl_pkg::SlotW-1:0]         prev_rdata_o,

  // Session list walk
  input  logic                              session_head_read_i,
  input  logic [crl_pkg::SessionW-1:0]      session_head_index_i,
  output logic                              session_head_valid_o,
  output logic [crl_pkg::SlotW-1:0]         session_head_o,
  input  logic                              session_next_read_i,
  input  logic [crl_pkg::SlotW-1:0]         session_next_index_i,
  output logic                              session_next_valid_o,
  output logic [crl_pkg::SlotW-1:0]         session_next_o,

  // Retire stream: slot return and session lists
  input  logic                              retire_valid_i,
  output logic                              retire_ready_o,
  input  crl_pkg::crl_retire_t              retire_i
);

endmodule
