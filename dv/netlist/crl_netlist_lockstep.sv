// ============================================================================
// crl_netlist_lockstep.sv
// Synthesized netlist beside the RTL engine, outputs compared
// ============================================================================

// The module takes the name of the build under test (CRL_NETLIST_TOP), so
// the top-level testbench instantiates it unchanged and drives and checks the
// netlist. The netlist is the whole build, or with CRL_NETLIST_UNIT one unit
// inside a copy of crl_engine whose other units are RTL. The testbench reads
// the engine's books through a backdoor into the RAM wrappers, which a
// netlist no longer has, so an RTL engine named u_engine runs beside it on
// the same inputs. Every output of the two is compared on every cycle once
// reset has been asserted, payload only while it is qualified, so the
// backdoor reads the state of an engine whose outputs equal the netlist's.

module `CRL_NETLIST_TOP
  import crl_pkg::*;
  import crl_tb_pkg::*;
#(
  parameter crl_cfg_t Cfg = `CRL_NETLIST_CFG
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic          [63:0]             time_i,
  input  crl_axis_req_t [Cfg.NumPorts-1:0] gw_rx_req_i,
  output crl_axis_rsp_t [Cfg.NumPorts-1:0] gw_rx_rsp_o,
  output crl_axis_req_t [Cfg.NumPorts-1:0] gw_tx_req_o,
  input  crl_axis_rsp_t [Cfg.NumPorts-1:0] gw_tx_rsp_i,
  output crl_axis_req_t                    feed_req_o,
  input  crl_axis_rsp_t                    feed_rsp_i,
  output crl_axi_req_t                     axi_req_o,
  input  crl_axi_rsp_t                     axi_rsp_i,
  input  crl_apb_req_t                     apb_req_i,
  output crl_apb_rsp_t                     apb_rsp_o,
  output logic                             irq_o
);

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

`ifdef CRL_NETLIST_UNIT
  crl_netlist_engine #(
    .Cfg       (Cfg),
    .axis_req_t(crl_axis_req_t),
    .axis_rsp_t(crl_axis_rsp_t),
    .axi_req_t (crl_axi_req_t),
    .axi_rsp_t (crl_axi_rsp_t),
    .apb_req_t (crl_apb_req_t),
    .apb_rsp_t (crl_apb_rsp_t)
  ) u_netlist (
`else
  crl_netlist u_netlist (
`endif
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .time_i     (time_i),
    .gw_rx_req_i(gw_rx_req_i),
    .gw_rx_rsp_o(gw_rx_rsp_o),
    .gw_tx_req_o(gw_tx_req_o),
    .gw_tx_rsp_i(gw_tx_rsp_i),
    .feed_req_o (feed_req_o),
    .feed_rsp_i (feed_rsp_i),
    .axi_req_o  (axi_req_o),
    .axi_rsp_i  (axi_rsp_i),
    .apb_req_i  (apb_req_i),
    .apb_rsp_o  (apb_rsp_o),
    .irq_o      (irq_o)
  );

  // --------------------------------------------------------------------------
  // RTL engine
  // --------------------------------------------------------------------------

  crl_axis_rsp_t [Cfg.NumPorts-1:0] rtl_rx_rsp;
  crl_axis_req_t [Cfg.NumPorts-1:0] rtl_tx_req;
  crl_axis_req_t                    rtl_feed_req;
  crl_axi_req_t                     rtl_axi_req;
  crl_apb_rsp_t                     rtl_apb_rsp;
  logic                             rtl_irq;

  crl_engine #(
    .Cfg       (Cfg),
    .axis_req_t(crl_axis_req_t),
    .axis_rsp_t(crl_axis_rsp_t),
    .axi_req_t (crl_axi_req_t),
    .axi_rsp_t (crl_axi_rsp_t),
    .apb_req_t (crl_apb_req_t),
    .apb_rsp_t (crl_apb_rsp_t)
  ) u_engine (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .time_i     (time_i),
    .gw_rx_req_i(gw_rx_req_i),
    .gw_rx_rsp_o(rtl_rx_rsp),
    .gw_tx_req_o(rtl_tx_req),
    .gw_tx_rsp_i(gw_tx_rsp_i),
    .feed_req_o (rtl_feed_req),
    .feed_rsp_i (feed_rsp_i),
    .axi_req_o  (rtl_axi_req),
    .axi_rsp_i  (axi_rsp_i),
    .apb_req_i  (apb_req_i),
    .apb_rsp_o  (rtl_apb_rsp),
    .irq_o      (rtl_irq)
  );

  // --------------------------------------------------------------------------
  // Output comparison
  // --------------------------------------------------------------------------

  bit          reset_seen;
  int unsigned mismatches;

  function automatic void mismatch(string name, string values);
    mismatches++;
    if (mismatches <= 8) tb_error($sformatf("netlist %s differs from the RTL engine: %s", name, values));
  endfunction

  // Outputs are compared on the falling edge, after both have settled.
  // Values are printed as netlist, then RTL.
  always @(negedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
    if (reset_seen) begin
      for (int port = 0; port < int'(Cfg.NumPorts); port++) begin
        if (gw_rx_rsp_o[port] != rtl_rx_rsp[port])
          mismatch($sformatf("port %0d tready", port),
                   $sformatf("%0h %0h", gw_rx_rsp_o[port], rtl_rx_rsp[port]));
        if (gw_tx_req_o[port].tvalid != rtl_tx_req[port].tvalid ||
            (rtl_tx_req[port].tvalid && gw_tx_req_o[port] != rtl_tx_req[port]))
          mismatch($sformatf("port %0d report beat", port),
                   $sformatf("%0h %0h", gw_tx_req_o[port], rtl_tx_req[port]));
      end

      if (feed_req_o.tvalid != rtl_feed_req.tvalid ||
          (rtl_feed_req.tvalid && feed_req_o != rtl_feed_req))
        mismatch("feed beat", $sformatf("%0h %0h", feed_req_o, rtl_feed_req));

      if (axi_req_o.aw_valid != rtl_axi_req.aw_valid ||
          (rtl_axi_req.aw_valid && axi_req_o.aw != rtl_axi_req.aw))
        mismatch("journal write address", $sformatf("%0h %0h", axi_req_o.aw, rtl_axi_req.aw));
      if (axi_req_o.w_valid != rtl_axi_req.w_valid ||
          (rtl_axi_req.w_valid && {axi_req_o.w_data, axi_req_o.w_strb, axi_req_o.w_last} !=
           {rtl_axi_req.w_data, rtl_axi_req.w_strb, rtl_axi_req.w_last}))
        mismatch("journal write data", $sformatf("%0h %0h", axi_req_o.w_data, rtl_axi_req.w_data));
      if (axi_req_o.ar_valid != rtl_axi_req.ar_valid ||
          (rtl_axi_req.ar_valid && axi_req_o.ar != rtl_axi_req.ar))
        mismatch("journal read address", $sformatf("%0h %0h", axi_req_o.ar, rtl_axi_req.ar));
      if (axi_req_o.b_ready != rtl_axi_req.b_ready || axi_req_o.r_ready != rtl_axi_req.r_ready)
        mismatch("journal b_ready or r_ready",
                 $sformatf("%b%b %b%b", axi_req_o.b_ready, axi_req_o.r_ready,
                           rtl_axi_req.b_ready, rtl_axi_req.r_ready));

      if (apb_rsp_o.pready != rtl_apb_rsp.pready ||
          (apb_req_i.psel && apb_req_i.penable && rtl_apb_rsp.pready && apb_rsp_o != rtl_apb_rsp))
        mismatch("APB response", $sformatf("%0h %0h", apb_rsp_o, rtl_apb_rsp));

      if (irq_o != rtl_irq) mismatch("irq_o", $sformatf("%b %b", irq_o, rtl_irq));
    end
  end

  final begin
    if (mismatches != 0) $display("netlist: %0d output mismatches with the RTL engine", mismatches);
  end

endmodule
