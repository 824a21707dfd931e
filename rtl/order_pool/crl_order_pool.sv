// ============================================================================
// crl_order_pool.sv
// Order slots, allocator, level links and session lists
// ============================================================================

module crl_order_pool #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Allocator for the front pipeline
    output logic                         alloc_valid_o,
    output logic [crl_pkg::OrderIdW-1:0] alloc_id_o,
    input  logic                         alloc_pop_i,

    // Order data
    input  logic                                     order_req_i,
    input  logic                                     order_we_i,
    input  logic                [crl_pkg::SlotW-1:0] order_addr_i,
    input  crl_pkg::crl_order_t                      order_wdata_i,
    output crl_pkg::crl_order_t                      order_rdata_o,

    // Level next links
    input  logic                      next_req_i,
    input  logic                      next_we_i,
    input  logic [crl_pkg::SlotW-1:0] next_addr_i,
    input  logic [crl_pkg::SlotW-1:0] next_wdata_i,
    output logic [crl_pkg::SlotW-1:0] next_rdata_o,

    // Level prev links
    input  logic                      prev_req_i,
    input  logic                      prev_we_i,
    input  logic [crl_pkg::SlotW-1:0] prev_addr_i,
    input  logic [crl_pkg::SlotW-1:0] prev_wdata_i,
    output logic [crl_pkg::SlotW-1:0] prev_rdata_o,

    // Session list walk
    input  logic                         session_head_read_i,
    input  logic [crl_pkg::SessionW-1:0] session_head_index_i,
    output logic                         session_head_valid_o,
    output logic [   crl_pkg::SlotW-1:0] session_head_o,
    output logic [   crl_pkg::InstW-1:0] session_head_instrument_o,
    input  logic                         session_next_read_i,
    input  logic [   crl_pkg::SlotW-1:0] session_next_index_i,
    output logic                         session_next_valid_o,
    output logic [   crl_pkg::SlotW-1:0] session_next_o,
    output logic [   crl_pkg::InstW-1:0] session_next_instrument_o,

    // Retire stream: slot return and session lists
    input  logic                 retire_valid_i,
    output logic                 retire_ready_o,
    input  crl_pkg::crl_retire_t retire_i
);

  import crl_pkg::*;

  localparam int unsigned SlotBits = slot_w(Cfg);
  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned WalkRows  = (Cfg.NumOrders > Cfg.NumSessions) ?
                                      Cfg.NumOrders : Cfg.NumSessions;
  localparam int unsigned WalkBits = SlotW + 1;
  localparam int unsigned BookReadLatency = 2;

  typedef logic [SlotBits-1:0] slot_t;

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // Every order row gets in_use and generation cleared, so an ID issued
  // before reset can never match a row again.
  logic [WalkBits-1:0] walk_index_q;
  logic                walking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_index_q <= '0;
      walking_q    <= 1'b1;
      init_done_o  <= 1'b0;
    end else if (walking_q) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == WalkBits'(WalkRows - 1)) begin
        walking_q   <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Order data
  // --------------------------------------------------------------------------

  logic       order_req;
  logic       order_we;
  slot_t      order_addr;
  crl_order_t order_wdata;

  always_comb begin
    if (walking_q) begin
      order_req   = 32'(walk_index_q) < Cfg.NumOrders;
      order_we    = 1'b1;
      order_addr  = slot_t'(walk_index_q);
      order_wdata = '0;
    end else begin
      order_req   = order_req_i;
      order_we    = order_we_i;
      order_addr  = slot_t'(order_addr_i);
      order_wdata = order_wdata_i;
    end
  end

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width($bits(crl_order_t)),
      .ReadLatency(BookReadLatency)
  ) u_order_ram (
      .clk_i  (clk_i),
      .req_i  (order_req),
      .we_i   (order_we),
      .addr_i (order_addr),
      .wdata_i(order_wdata),
      .rdata_o(order_rdata_o)
  );

  // --------------------------------------------------------------------------
  // Level links
  // --------------------------------------------------------------------------

  slot_t next_rdata;
  slot_t prev_rdata;

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width(SlotBits),
      .ReadLatency(BookReadLatency)
  ) u_next_ram (
      .clk_i  (clk_i),
      .req_i  (next_req_i),
      .we_i   (next_we_i),
      .addr_i (slot_t'(next_addr_i)),
      .wdata_i(slot_t'(next_wdata_i)),
      .rdata_o(next_rdata)
  );

  crl_ram_1rw #(
      .Depth(Cfg.NumOrders),
      .Width(SlotBits),
      .ReadLatency(BookReadLatency)
  ) u_prev_ram (
      .clk_i  (clk_i),
      .req_i  (prev_req_i),
      .we_i   (prev_we_i),
      .addr_i (slot_t'(prev_addr_i)),
      .wdata_i(slot_t'(prev_wdata_i)),
      .rdata_o(prev_rdata)
  );

  logic unused_upper_bits;
  assign unused_upper_bits = ^{next_addr_i, next_wdata_i, prev_addr_i, prev_wdata_i};

  assign next_rdata_o = SlotW'(next_rdata);
  assign prev_rdata_o = SlotW'(prev_rdata);

  // --------------------------------------------------------------------------
  // Session lists and slot return
  // --------------------------------------------------------------------------

  logic                return_valid;
  logic [OrderIdW-1:0] return_id;

  crl_order_pool_session #(
      .Cfg(Cfg)
  ) u_session (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .walk_i           (walking_q),
      .walk_index_i     (walk_index_q),
      .head_read_i      (session_head_read_i),
      .head_index_i     (session_head_index_i),
      .head_valid_o     (session_head_valid_o),
      .head_o           (session_head_o),
      .head_instrument_o(session_head_instrument_o),
      .next_read_i      (session_next_read_i),
      .next_index_i     (session_next_index_i),
      .next_valid_o     (session_next_valid_o),
      .next_o           (session_next_o),
      .next_instrument_o(session_next_instrument_o),
      .retire_valid_i   (retire_valid_i),
      .retire_ready_o   (retire_ready_o),
      .retire_i         (retire_i),
      .return_valid_o   (return_valid),
      .return_id_o      (return_id)
  );

  // --------------------------------------------------------------------------
  // Allocator and free FIFO
  // --------------------------------------------------------------------------

  crl_order_pool_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (init_done_o),
      .alloc_valid_o (alloc_valid_o),
      .alloc_id_o    (alloc_id_o),
      .alloc_pop_i   (alloc_pop_i),
      .return_valid_i(return_valid),
      .return_id_i   (return_id)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_book_access_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walking_q |-> !(order_req_i || next_req_i || prev_req_i));

  a_order_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_req_i |-> 32'(order_addr_i) < Cfg.NumOrders);

  // Shadow of the in-use flags, kept from the order write port, so that no
  // slot goes back to the free FIFO while its row is still in use
  // The reset walk writes every row, so the shadow needs no reset of its own.
  logic in_use_shadow[Cfg.NumOrders];

  always_ff @(posedge clk_i) begin
    if (order_req && order_we) begin
      in_use_shadow[order_addr] <= order_wdata.in_use;
    end
  end

  // A single bit for the assertion, because Verilator samples a whole array
  // that an assertion indexes in every time step
  logic return_in_use;

  assign return_in_use = in_use_shadow[slot_t'(return_id[IdSlotBits-1:0])];

  a_return_not_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_valid && !walking_q |-> !return_in_use);
`endif

endmodule
