// ============================================================================
// crl_instrument.sv
// Instrument definitions and trading state
// ============================================================================

module crl_instrument #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Static read for the front pipeline
    input  logic                                           static_read_i,
    input  logic                      [crl_pkg::InstW-1:0] static_index_i,
    output crl_pkg::crl_inst_static_t                      static_data_o,
    output logic                                           busy_o,

    // Dynamic state for the book pipeline
    input  logic                                        dyn_read_i,
    input  logic                   [crl_pkg::InstW-1:0] dyn_read_index_i,
    output crl_pkg::crl_inst_dyn_t                      dyn_read_data_o,
    input  logic                                        dyn_write_i,
    input  logic                   [crl_pkg::InstW-1:0] dyn_write_index_i,
    input  crl_pkg::crl_inst_dyn_t                      dyn_write_data_i,

    // Retire stream
    input logic                 retire_valid_i,
    input crl_pkg::crl_retire_t retire_i
);

  import crl_pkg::*;

  localparam int unsigned Rows = Cfg.NumInstruments;
  localparam int unsigned RamDepth = (Rows < 2) ? 2 : Rows;
  localparam int unsigned AddrBits = $clog2(RamDepth);

  typedef logic [AddrBits-1:0] addr_t;

  localparam addr_t LastRow = addr_t'(Rows - 1);

  localparam crl_inst_dyn_t DynReset = '{
      state: StateClosed,
      ref_valid: 1'b0,
      ref_tick: '0,
      ref_price: '0,
      last_price: '0,
      book_changed: 1'b0
  };

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  logic  walking_q;
  addr_t walk_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b1;
      walk_row_q <= '0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == LastRow) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign init_done_o = ~walking_q;

  // --------------------------------------------------------------------------
  // Definitions from the retire stream
  // --------------------------------------------------------------------------

  crl_body_inst_t        definition_q;
  crl_body_inst_t        retired_body;
  logic                  define;
  logic                  dividing_q;
  logic                  dyn_pending_q;
  logic                  tick_busy;
  logic                  tick_done;
  logic                  lot_busy;
  logic                  lot_done;
  logic           [31:0] tick_recip;
  logic           [31:0] lot_recip;
  logic                  static_write;
  logic                  dyn_reset_write;

  assign retired_body = crl_body_inst_t'(retire_i.frame.body);
  assign define = retire_valid_i & retire_i.last &
      (retire_i.frame.header.msg_type == MsgInstDefine) &
      (retire_i.result.kind == ResAdminAck);

  crl_instrument_divider #(
      .Cfg(Cfg)
  ) u_tick_divider (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (define),
      .divisor_i   (retired_body.tick_size),
      .busy_o      (tick_busy),
      .done_o      (tick_done),
      .reciprocal_o(tick_recip)
  );

  crl_instrument_divider #(
      .Cfg(Cfg)
  ) u_lot_divider (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (define),
      .divisor_i   (retired_body.lot_size),
      .busy_o      (lot_busy),
      .done_o      (lot_done),
      .reciprocal_o(lot_recip)
  );

  // The dynamic row is reset when the book leaves the write port free. The
  // definition is a barrier, so the book has nothing to write on this
  // instrument meanwhile and the reset still lands last.
  assign static_write    = tick_done;
  assign dyn_reset_write = dyn_pending_q & ~dyn_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividing_q    <= 1'b0;
      dyn_pending_q <= 1'b0;
    end else begin
      if (define) begin
        dividing_q    <= 1'b1;
        dyn_pending_q <= 1'b1;
      end else begin
        if (static_write) begin
          dividing_q <= 1'b0;
        end
        if (dyn_reset_write) begin
          dyn_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (define) begin
      definition_q <= retired_body;
    end
  end

  assign busy_o = dividing_q | dyn_pending_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;  // only the input record and result kind are read here
  assign unused_fields = ^{retire_i, definition_q.reserved};
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Static table
  // --------------------------------------------------------------------------

  crl_inst_static_t static_row;
  crl_inst_static_t static_wdata;
  crl_inst_static_t static_rdata;
  addr_t            definition_row;

  assign definition_row = addr_t'(definition_q.instrument);

  always_comb begin
    static_row.valid      = definition_q.enable;
    static_row.channel    = definition_q.channel;
    static_row.base_price = definition_q.base_price;
    static_row.tick_size  = definition_q.tick_size;
    static_row.lot_size   = definition_q.lot_size;
    static_row.band_ticks = definition_q.band_ticks;
    static_row.max_lots   = definition_q.max_lots;
    static_row.tick_recip = tick_recip;
    static_row.lot_recip  = lot_recip;
  end

  assign static_wdata = walking_q ? '0 : static_row;

  crl_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(crl_inst_static_t))
  ) u_static_ram (
      .clk_i  (clk_i),
      .re_i   (static_read_i),
      .raddr_i(addr_t'(static_index_i)),
      .rdata_o(static_rdata),
      .we_i   (walking_q | static_write),
      .waddr_i(walking_q ? walk_row_q : definition_row),
      .wdata_i(static_wdata)
  );

  always_ff @(posedge clk_i) begin
    static_data_o <= static_rdata;
  end

  // --------------------------------------------------------------------------
  // Dynamic table
  // --------------------------------------------------------------------------

  logic          dyn_we;
  addr_t         dyn_waddr;
  crl_inst_dyn_t dyn_wdata;

  always_comb begin
    dyn_we    = 1'b1;
    dyn_waddr = walk_row_q;
    dyn_wdata = DynReset;
    if (walking_q) begin
      dyn_waddr = walk_row_q;
    end else if (dyn_write_i) begin
      dyn_waddr = addr_t'(dyn_write_index_i);
      dyn_wdata = dyn_write_data_i;
    end else if (dyn_reset_write) begin
      dyn_waddr = definition_row;
    end else begin
      dyn_we = 1'b0;
    end
  end

  crl_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(crl_inst_dyn_t))
  ) u_dyn_ram (
      .clk_i  (clk_i),
      .re_i   (dyn_read_i),
      .raddr_i(addr_t'(dyn_read_index_i)),
      .rdata_o(dyn_read_data_o),
      .we_i   (dyn_we),
      .waddr_i(dyn_waddr),
      .wdata_i(dyn_wdata)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_static_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      static_read_i |-> 32'(static_index_i) < Rows);

  a_dyn_read_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dyn_read_i |-> 32'(dyn_read_index_i) < Rows);

  a_dyn_write_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dyn_write_i |-> 32'(dyn_write_index_i) < Rows);

  a_no_book_write_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q |-> !dyn_write_i);

  a_no_define_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q |-> !define);

  a_define_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      define |-> 32'(retired_body.instrument) < Rows);

  a_define_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) define |-> !busy_o);

  a_dividers_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_busy == lot_busy && tick_done == lot_done);

  // The definition is a barrier, so the book never writes the row being
  // defined while the reset is pending
  a_book_not_on_definition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dyn_pending_q && dyn_write_i |-> addr_t'(dyn_write_index_i) != definition_row);
`endif

endmodule
