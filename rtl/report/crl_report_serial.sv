// ============================================================================
// crl_report_serial.sv
// Output queue and 4-beat stream serializer
// ============================================================================

module crl_report_serial #(
    /* verilator lint_off UNUSEDPARAM */  // kept for the common parameter list, nothing here depends on it
    parameter  crl_pkg::crl_cfg_t Cfg    = crl_pkg::CfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter  int unsigned       Depth  = 4,
    localparam int unsigned       CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic failed_i,

    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [crl_pkg::FrameW-1:0] in_frame_i,
    input  logic [                7:0] in_dest_i,

    output logic                      tvalid_o,
    output logic [crl_pkg::BeatW-1:0] tdata_o,
    output logic                      tlast_o,
    output logic [               7:0] tdest_o,
    input  logic                      tready_i,

    output logic [CountW-1:0] count_o,
    input  logic              drain_enable_i,
    output logic              drain_o
);

  import crl_pkg::*;

  localparam int unsigned BeatIndexW = $clog2(BeatsPerFrame);
  localparam logic [BeatIndexW-1:0] LastBeat = BeatIndexW'(BeatsPerFrame - 1);

  typedef struct packed {
    logic [7:0]        dest;
    logic [FrameW-1:0] frame;
  } entry_t;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  entry_t queue_in;
  entry_t queue_out;
  logic   queue_valid;
  logic   queue_pop;

  assign queue_in = '{dest: in_dest_i, frame: in_frame_i};

  crl_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_out),
      .count_o    (count_o)
  );

  // --------------------------------------------------------------------------
  // Serializer
  // --------------------------------------------------------------------------

  // The entry on the wire stays until its last beat even when the port
  // fails, because a stream source may not withdraw tvalid. Entries still
  // queued behind it are drained one per cycle.
  entry_t                  hold_q;
  logic                    hold_valid_q;
  logic   [BeatIndexW-1:0] beat_q;
  logic                    beat_done;
  logic                    frame_done;
  logic                    load;

  assign beat_done  = tvalid_o & tready_i;
  assign frame_done = beat_done & (beat_q == LastBeat);
  assign load       = queue_valid & !failed_i & (!hold_valid_q | frame_done);
  assign drain_o    = queue_valid & failed_i & drain_enable_i;
  assign queue_pop  = load | drain_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      if (load) begin
        hold_valid_q <= 1'b1;
      end else if (frame_done) begin
        hold_valid_q <= 1'b0;
      end
      if (beat_done) begin
        beat_q <= (beat_q == LastBeat) ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      hold_q <= queue_out;
    end
  end

  assign tvalid_o = hold_valid_q & ready_i;
  assign tdata_o  = hold_q.frame[beat_q*BeatW+:BeatW];
  assign tlast_o  = (beat_q == LastBeat);
  assign tdest_o  = hold_q.dest;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> tvalid_o);

  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> $stable(
      tdata_o
  ) && $stable(
      tlast_o
  ) && $stable(
      tdest_o
  ));

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o);

  a_beat_zero_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_valid_q |-> beat_q == '0);
`endif

endmodule
