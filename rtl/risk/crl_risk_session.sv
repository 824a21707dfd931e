// ============================================================================
// crl_risk_session.sv
// Session risk settings table
// ============================================================================

module crl_risk_session #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization walk, as wide as the widest table of the unit
    input logic                         walk_i,
    input logic [crl_pkg::SessionW-1:0] walk_row_i,

    input  logic                          read_i,
    input  logic [ crl_pkg::SessionW-1:0] index_i,
    output logic [                   7:0] permissions_o,
    output logic [   crl_pkg::GroupW-1:0] stp_group_o,
    output logic [crl_pkg::NotionalW-1:0] notional_limit_o,

    input logic                 retire_valid_i,
    input crl_pkg::crl_retire_t retire_i
);

  import crl_pkg::*;

  localparam int unsigned Rows = Cfg.NumSessions;
  localparam int unsigned AddrBits = $clog2(Rows);

  typedef logic [AddrBits-1:0] addr_t;

  typedef struct packed {
    logic [7:0]           permissions;
    logic [GroupW-1:0]    stp_group;
    logic [NotionalW-1:0] notional_limit;
  } row_t;

  // --------------------------------------------------------------------------
  // Definitions from the retire stream
  // --------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL  // throttle and port fields belong to ingress
  crl_body_session_t definition;
  // verilator lint_on UNUSEDSIGNAL
  logic              define;
  row_t              defined_row;

  assign definition = crl_body_session_t'(retire_i.frame.body);
  assign define = retire_valid_i & retire_i.last &
      (retire_i.frame.header.msg_type == MsgSessionDefine) &
      (retire_i.result.kind == ResAdminAck);

  assign defined_row.permissions = definition.permissions;
  assign defined_row.stp_group = definition.stp_group;
  assign defined_row.notional_limit = definition.notional_limit;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  row_t read_row;
  logic walk_write;

  assign walk_write = walk_i & (32'(walk_row_i) < Rows);

  crl_ram_1r1w #(
      .Depth(Rows),
      .Width($bits(row_t))
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(addr_t'(index_i)),
      .rdata_o(read_row),
      .we_i   (walk_write | define),
      .waddr_i(walk_i ? addr_t'(walk_row_i) : addr_t'(definition.session)),
      .wdata_i(walk_i ? '0 : defined_row)
  );

  assign permissions_o    = read_row.permissions;
  assign stp_group_o      = read_row.stp_group;
  assign notional_limit_o = read_row.notional_limit;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;  // only session definitions are read from the retire stream
  assign unused_fields = ^retire_i;
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_read_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> 32'(index_i) < Rows);

  a_define_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      define |-> 32'(definition.session) < Rows);

  a_no_define_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_i |-> !define);

  int walk_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_rows_q <= 0;
    end else if (walk_write) begin
      walk_rows_q <= walk_rows_q + 1;
    end
  end

  a_walk_covers_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(walk_i) |-> walk_rows_q >= Rows);
`endif

endmodule
