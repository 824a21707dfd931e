// ============================================================================
// crl_m022_client.sv
// Order pool as the matching core drives its links
// ============================================================================

module crl_m022_client (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    output logic                                       init_done_o,
    output logic                 [crl_pkg::OrderIdW-1:0] alloc_id_o,
    output logic                                       alloc_valid_o,
    input  logic                                       alloc_pop_i,
    input  logic                                       order_req_i,
    input  logic                                       order_we_i,
    input  logic                 [   crl_pkg::SlotW-1:0] order_addr_i,
    input  crl_pkg::crl_order_t                        order_wdata_i,
    output crl_pkg::crl_order_t                        order_rdata_o,
    input  logic                                       next_read_i,
    input  logic                                       next_we_i,
    input  logic                 [   crl_pkg::SlotW-1:0] next_addr_i,
    input  logic                 [   crl_pkg::SlotW-1:0] next_wdata_i,
    output logic                 [   crl_pkg::SlotW-1:0] next_rdata_o,
    input  logic                                       prev_req_i,
    input  logic                                       prev_we_i,
    input  logic                 [   crl_pkg::SlotW-1:0] prev_addr_i,
    input  logic                 [   crl_pkg::SlotW-1:0] prev_wdata_i,
    output logic                 [   crl_pkg::SlotW-1:0] prev_rdata_o,
    input  logic                                       session_head_read_i,
    input  logic                 [crl_pkg::SessionW-1:0] session_head_index_i,
    output logic                                       session_head_valid_o,
    output logic                 [   crl_pkg::SlotW-1:0] session_head_o,
    output logic                 [   crl_pkg::InstW-1:0] session_head_instrument_o,
    input  logic                                       session_next_read_i,
    input  logic                 [   crl_pkg::SlotW-1:0] session_next_index_i,
    output logic                                       session_next_valid_o,
    output logic                 [   crl_pkg::SlotW-1:0] session_next_o,
    output logic                 [   crl_pkg::InstW-1:0] session_next_instrument_o,
    input  logic                                       retire_valid_i,
    output logic                                       retire_ready_o,
    input  crl_pkg::crl_retire_t                       retire_i
);

  // Every order RAM stays under the macro threshold at 16 orders, so the
  // proof sees the behavioral arrays
  localparam crl_pkg::crl_cfg_t Cfg = '{
    NumPorts:       2,
    NumSessions:    16,
    NumInstruments: 1,
    NumTicks:       64,
    NumOrders:      16,
    MaxInFlight:    1,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  logic                      next_req;
  logic [1:0]                read_delay_q;
  logic [crl_pkg::SlotW-1:0] pool_next_rdata;

  // The matching core raises next_req_o with every link write and takes link
  // read data only two cycles after its own read. The harness applies both
  // rules, so read data in any other cycle is left out of the comparison.
  assign next_req = next_read_i | next_we_i;

  always_ff @(posedge clk_i) begin
    read_delay_q <= {read_delay_q[0], next_req & ~next_we_i};
  end

  assign next_rdata_o = read_delay_q[1] ? pool_next_rdata : '0;

  crl_order_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .init_done_o              (init_done_o),
      .alloc_valid_o            (alloc_valid_o),
      .alloc_id_o               (alloc_id_o),
      .alloc_pop_i              (alloc_pop_i),
      .order_req_i              (order_req_i),
      .order_we_i               (order_we_i),
      .order_addr_i             (order_addr_i),
      .order_wdata_i            (order_wdata_i),
      .order_rdata_o            (order_rdata_o),
      .next_req_i               (next_req),
      .next_we_i                (next_we_i),
      .next_addr_i              (next_addr_i),
      .next_wdata_i             (next_wdata_i),
      .next_rdata_o             (pool_next_rdata),
      .prev_req_i               (prev_req_i),
      .prev_we_i                (prev_we_i),
      .prev_addr_i              (prev_addr_i),
      .prev_wdata_i             (prev_wdata_i),
      .prev_rdata_o             (prev_rdata_o),
      .session_head_read_i      (session_head_read_i),
      .session_head_index_i     (session_head_index_i),
      .session_head_valid_o     (session_head_valid_o),
      .session_head_o           (session_head_o),
      .session_head_instrument_o(session_head_instrument_o),
      .session_next_read_i      (session_next_read_i),
      .session_next_index_i     (session_next_index_i),
      .session_next_valid_o     (session_next_valid_o),
      .session_next_o           (session_next_o),
      .session_next_instrument_o(session_next_instrument_o),
      .retire_valid_i           (retire_valid_i),
      .retire_ready_o           (retire_ready_o),
      .retire_i                 (retire_i)
  );

endmodule
