// ============================================================================
// tb_netlist_reset.sv
// Netlist reset from unknown state, for Icarus
// ============================================================================

// Icarus cannot read crl_pkg, so the bit positions below follow the bus
// structs of crl_pkg by hand. A width that no longer matches the netlist's
// port shows up as an Icarus port width warning, which fails the run.

`timescale 1ps / 1ps

module tb_netlist_reset;

  localparam integer NumPorts   = `CRL_NETLIST_PORTS;
  localparam integer WalkCycles = `CRL_NETLIST_WALK;
  localparam integer Period     = 1876;
  localparam integer Controls   = 2 * NumPorts + 9;

  // Bus widths and control bits
  localparam integer AxisReqW     = 82;
  localparam integer AxisValidBit = 81;
  localparam integer AxiReqW      = 326;
  localparam integer AxiRspW      = 146;
  localparam integer AwValidBit   = 325;
  localparam integer WValidBit    = 236;
  localparam integer BReadyBit    = 90;
  localparam integer ArValidBit   = 89;
  localparam integer RReadyBit    = 0;
  localparam integer ApbReqW      = 58;
  localparam integer ApbRspW      = 34;
  localparam integer PreadyBit    = 33;
  localparam integer PslverrBit   = 0;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  reg                          clk;
  reg                          rst_n;
  reg  [                 63:0] time_ns;
  wire [NumPorts*AxisReqW-1:0] rx_req;
  wire [         NumPorts-1:0] rx_rsp;
  wire [NumPorts*AxisReqW-1:0] tx_req;
  wire [         NumPorts-1:0] tx_rsp;
  wire [         AxisReqW-1:0] feed_req;
  wire                         feed_rsp;
  wire [          AxiReqW-1:0] axi_req;
  wire [          AxiRspW-1:0] axi_rsp;
  wire [          ApbReqW-1:0] apb_req;
  wire [          ApbRspW-1:0] apb_rsp;
  wire                         irq;

  // Idle inputs, sinks always ready
  assign rx_req   = {NumPorts * AxisReqW{1'b0}};
  assign tx_rsp   = {NumPorts{1'b1}};
  assign feed_rsp = 1'b1;
  assign axi_rsp  = {AxiRspW{1'b0}};
  assign apb_req  = {ApbReqW{1'b0}};

  `CRL_NETLIST_TOP u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .time_i     (time_ns),
    .gw_rx_req_i(rx_req),
    .gw_rx_rsp_o(rx_rsp),
    .gw_tx_req_o(tx_req),
    .gw_tx_rsp_i(tx_rsp),
    .feed_req_o (feed_req),
    .feed_rsp_i (feed_rsp),
    .axi_req_o  (axi_req),
    .axi_rsp_i  (axi_rsp),
    .apb_req_i  (apb_req),
    .apb_rsp_o  (apb_rsp),
    .irq_o      (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  wire [Controls-1:0] control;

  genvar port;
  for (port = 0; port < NumPorts; port = port + 1) begin : g_port
    assign control[2*port]   = rx_rsp[port];
    assign control[2*port+1] = tx_req[port*AxisReqW+AxisValidBit];
  end

  assign control[2*NumPorts+0] = feed_req[AxisValidBit];
  assign control[2*NumPorts+1] = axi_req[AwValidBit];
  assign control[2*NumPorts+2] = axi_req[WValidBit];
  assign control[2*NumPorts+3] = axi_req[BReadyBit];
  assign control[2*NumPorts+4] = axi_req[ArValidBit];
  assign control[2*NumPorts+5] = axi_req[RReadyBit];
  assign control[2*NumPorts+6] = apb_rsp[PreadyBit];
  assign control[2*NumPorts+7] = apb_rsp[PslverrBit];
  assign control[2*NumPorts+8] = irq;

  function [8*24-1:0] control_name;
    input integer index;
    begin
      if (index < 2 * NumPorts && index % 2 == 0) control_name = "gw_rx_rsp_o tready";
      else if (index < 2 * NumPorts) control_name = "gw_tx_req_o tvalid";
      else
        case (index - 2 * NumPorts)
          0:       control_name = "feed_req_o tvalid";
          1:       control_name = "axi_req_o aw_valid";
          2:       control_name = "axi_req_o w_valid";
          3:       control_name = "axi_req_o b_ready";
          4:       control_name = "axi_req_o ar_valid";
          5:       control_name = "axi_req_o r_ready";
          6:       control_name = "apb_rsp_o pready";
          7:       control_name = "apb_rsp_o pslverr";
          default: control_name = "irq_o";
        endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  integer cycle;
  integer unknown;
  integer index;

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  always @(posedge clk) time_ns <= time_ns + 64'd2;

  // Every flop and macro starts unknown. Reset asserts at time zero and
  // releases a quarter period after a rising edge.
  initial begin
    time_ns = 64'd1000;
    rst_n   = 1'b0;
    unknown = 0;
    repeat (8) @(posedge clk);
    #(Period / 4) rst_n = 1'b1;

    for (cycle = 0; cycle < WalkCycles + 64; cycle = cycle + 1) begin
      @(negedge clk);
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          unknown = unknown + 1;
          if (unknown <= 16)
            $display("ERROR: %0s of port %0d is %b %0d cycles after reset",
                     control_name(index), index < 2 * NumPorts ? index / 2 : 0,
                     control[index], cycle);
        end
      end
    end

    if (unknown == 0)
      $display("NETLIST RESET PASSED: %0d control outputs known for %0d cycles after reset",
               Controls, WalkCycles + 64);
    else $display("ERROR: %0d unknown control output samples after reset", unknown);
    $finish;
  end

endmodule
