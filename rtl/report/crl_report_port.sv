// ============================================================================
// crl_report_port.sv
// Gateway port output queue with slow-port watchdog
// ============================================================================

module crl_report_port #(
    parameter crl_pkg::crl_cfg_t Cfg   = crl_pkg::CfgDefault,
    parameter int unsigned       Depth = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        ready_i,
    input  logic [31:0] timeout_i,
    input  logic        fail_clear_i,
    output logic        failed_o,

    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  crl_pkg::crl_report_t in_report_i,

    output logic                      tvalid_o,
    output logic [crl_pkg::BeatW-1:0] tdata_o,
    output logic                      tlast_o,
    input  logic                      tready_i,

    input  logic drain_enable_i,
    output logic drain_o
);

  import crl_pkg::*;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned HalfFull = (Depth + 1) / 2;

  logic [CountW-1:0] count;
  logic [       7:0] unused_dest;

  crl_report_serial #(
      .Cfg  (Cfg),
      .Depth(Depth)
  ) u_serial (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (ready_i),
      .failed_i      (failed_o),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready_o),
      .in_frame_i    (in_report_i),
      .in_dest_i     (8'd0),
      .tvalid_o      (tvalid_o),
      .tdata_o       (tdata_o),
      .tlast_o       (tlast_o),
      .tdest_o       (unused_dest),
      .tready_i      (tready_i),
      .count_o       (count),
      .drain_enable_i(drain_enable_i),
      .drain_o       (drain_o)
  );

  // --------------------------------------------------------------------------
  // Slow-port watchdog
  // --------------------------------------------------------------------------

  // Waiting cycles add up for as long as the queue stays at least half full,
  // even when the port takes a beat now and then. A live port that drains too
  // slowly is therefore failed as well as a dead one.
  logic [31:0] wait_q;
  logic        above_half;
  logic        waiting;

  assign above_half = (count >= CountW'(HalfFull));
  assign waiting    = above_half & tvalid_o & !tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      failed_o <= 1'b0;
    end else begin
      if (!above_half || failed_o) begin
        wait_q <= '0;
      end else if (waiting && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      if (fail_clear_i) begin
        failed_o <= 1'b0;
      end else if (wait_q > timeout_i) begin
        failed_o <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_failed_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_o && !fail_clear_i |=> failed_o);

  a_no_load_when_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      failed_o && !tvalid_o |=> !tvalid_o || !failed_o);
`endif

endmodule
