// ============================================================================
// tb_top.sv
// Top-level testbench of the matching engine
// ============================================================================

`timescale 1ns / 1ps

module tb_top;

  import crl_pkg::*;
  import crl_tb_pkg::*;
  import tb_top_pkg::*;

`ifdef CRL_BUILD_SMALL
  `define CRL_TB_BUILD crl_small
  localparam crl_cfg_t Cfg = CfgSmall;
`elsif CRL_BUILD_LARGE
  `define CRL_TB_BUILD crl_large
  localparam crl_cfg_t Cfg = CfgLarge;
`elsif CRL_BUILD_MIN
  `define CRL_TB_BUILD crl_min
  localparam crl_cfg_t Cfg = CfgMin;
`elsif CRL_BUILD_MIN2
  `define CRL_TB_BUILD crl_min2
  localparam crl_cfg_t Cfg = CfgMin2;
`elsif CRL_BUILD_LEAN
  `define CRL_TB_BUILD crl_lean
  localparam crl_cfg_t Cfg = CfgLean;
`else
  `define CRL_TB_BUILD crl_default
  localparam crl_cfg_t Cfg = CfgDefault;
`endif

  localparam int unsigned NumPorts = Cfg.NumPorts;

  // --------------------------------------------------------------------------
  // Clock, reset and time
  // --------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic early;
  logic [63:0] time_ns;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    ->tick;
  end

  // Reset asserts on a falling edge and releases on a rising edge
  always @(clk) begin
    if (!clk && reset_request) rst_n <= 1'b0;
    if (clk && !reset_request && !rst_n) begin
      rst_n <= 1'b1;
      reset_release_cycle = cycle;
    end
  end

  assign early = early_access;

  crl_tb_time u_time (
      .clk_i (clk),
      .time_o(time_ns)
  );

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------

  crl_axis_req_t [NumPorts-1:0] rx_req;
  crl_axis_rsp_t [NumPorts-1:0] rx_rsp;
  crl_axis_req_t [NumPorts-1:0] tx_req;
  crl_axis_rsp_t [NumPorts-1:0] tx_rsp;
  crl_axis_req_t                feed_req;
  crl_axis_rsp_t                feed_rsp;
  crl_axi_req_t                 axi_req;
  crl_axi_rsp_t                 axi_rsp;
  crl_apb_req_t                 apb_req;
  crl_apb_rsp_t                 apb_rsp;
  logic                         irq;

  `CRL_TB_BUILD u_dut (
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

  // Release probe
  // The latency target counts from the sequencer release, which no port
  // shows, so this probe reads it from inside the engine. The link probe's
  // placement times are the only other signals read inside.
  always @(posedge clk) begin
    if (u_dut.u_engine.release_valid && u_dut.u_engine.release_ready) release_cycle = cycle;
  end

  // --------------------------------------------------------------------------
  // Models of the outside
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < NumPorts; port++) begin : g_gateway
    crl_tb_gateway #(
        .Port(port)
    ) u_gateway (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .time_i  (time_ns),
        .early_i (early),
        .rx_req_o(rx_req[port]),
        .rx_rsp_i(rx_rsp[port]),
        .tx_req_i(tx_req[port]),
        .tx_rsp_o(tx_rsp[port])
    );
  end

  crl_tb_feed_sink u_feed (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .feed_req_i(feed_req),
      .feed_rsp_o(feed_rsp)
  );

  crl_tb_host_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  crl_tb_apb u_apb (
      .clk_i    (clk),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // Host memory settings
  // The shared memory model does not import this package, so its read
  // settings and the test's ring edits are handed over here, on the edge
  // on which the model does not run.
  always @(negedge clk) begin
    u_mem.ar_ready_percent  = host_ar_ready_percent;
    u_mem.r_valid_percent   = host_r_valid_percent;
    u_mem.r_delay_max       = host_r_delay_max;
    u_mem.read_error_bursts = host_read_error_bursts;
    u_mem.read_error_always = host_read_error_always;
    u_mem.reads_allowed     = host_reads_allowed;
    host_read_bursts        = u_mem.read_bursts;
    host_read_errors_sent   = u_mem.read_errors_sent;
    host_irq                = irq;
    while (host_pokes.size() != 0) begin
      tb_poke_t poke;
      poke = host_pokes.pop_front();
      u_mem.poke(poke.address, poke.data);
    end
  end

  // Nothing is written to the ring in replay mode
  always @(posedge clk) begin
    if (rst_n && host_reads_allowed && axi_req.aw_valid)
      tb_error("journal AXI: write address offered in replay mode");
  end

  // --------------------------------------------------------------------------
  // Watchdog and reset checks
  // --------------------------------------------------------------------------

  longint unsigned max_cycles = 3_000_000;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fflush();
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  end

  // Nothing moves during reset or the initialization walk
  always @(posedge clk) begin
    if (cycle > 2 && (!rst_n || cycle <= reset_release_cycle + init_walk_cycles(Cfg))) begin
      for (int port = 0; port < int'(NumPorts); port++) begin
        if (rx_req[port].tvalid && rx_rsp[port].tready)
          tb_error(
              $sformatf(
              "port %0d accepted a beat %0d cycles after reset", port, cycle - reset_release_cycle
              ));
        if (tx_req[port].tvalid)
          tb_error(
              $sformatf(
              "port %0d sent a report %0d cycles after reset", port, cycle - reset_release_cycle));
      end
      if (feed_req.tvalid || axi_req.aw_valid || axi_req.w_valid || axi_req.ar_valid)
        tb_error($sformatf(
                 "feed or journal active %0d cycles after reset", cycle - reset_release_cycle));
    end
  end

  `include "tb_top_cover.svh"
  `include "tb_top_soak.svh"
  `include "tb_top_sess.svh"

  // The probes and the execute-stage edge tests run at the small and default
  // builds only, and are left out of the other builds because they double
  // the C++ compile time.
`ifdef CRL_TB_PROBES
  `include "tb_top_exec.svh"
  `include "tb_top_probe_book.svh"
  `include "tb_top_probe_link.svh"
`endif

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    crl_tb_env   env;
    string       test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    scoreboard = new(Cfg);
    scoreboard.keep_journal = 1'b1;
    env = new(Cfg);
    $display("tb_top: test %s seed %0d, %0d ports, %0d instruments, %0d orders", test_name, seed,
             NumPorts, Cfg.NumInstruments, Cfg.NumOrders);
    if (cover_test(test_name)) cover_run(env, test_name, seed);
    else if (soak_test(test_name)) soak_run(env, test_name, seed);
    else if (sess_test(test_name)) sess_run(env, test_name, seed);
`ifdef CRL_TB_PROBES
    else if (exec_test(test_name)) exec_run(env, test_name, seed);
    else if (probe_book_test(test_name)) probe_book_run(env, test_name, seed);
    else if (probe_link_test(test_name)) probe_link_run(env, test_name, seed);
`endif
    else env.run(test_name, seed);
    if (error_count == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", error_count);
    $finish;
  end

endmodule
