// ============================================================================
// crl_instrument.sv
// Instrument definitions and trading state
// ============================================================================

module crl_instrument #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic                          init_done_o,

  // Static read for the front pipeline
  input  logic                          static_read_i,
  input  logic [crl_pkg::InstW-1:0]     static_index_i,
  output crl_pkg::crl_inst_static_t     static_data_o,
  output logic                          busy_o,

  // Dynamic state for the book pipeline
  input  logic                          dyn_read_i,
  input  logic [crl_pkg::InstW-1:0]     dyn_read_index_i,
  output crl_pkg::crl_inst_dyn_t        dyn_read_data_o,
  input  logic                          dyn_write_i,
  input  logic [crl_pkg::InstW-1:0]     dyn_write_index_i,
  input  crl_pkg::crl_inst_dyn_t        dyn_write_data_i,

  // Retire stream
  input  logic                          retire_valid_i,
  input  crl_pkg::crl_retire_t          retire_i
);

endmodule
