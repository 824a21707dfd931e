// ============================================================================
// crl_report_feed.sv
// Feed queue and variable-length event serializer
// ============================================================================

module crl_report_feed #(
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  crl_pkg::crl_feed_entry_t in_entry_i,

    output logic                      tvalid_o,
    output logic [crl_pkg::BeatW-1:0] tdata_o,
    output logic                      tlast_o,
    output logic [               7:0] tdest_o,
    input  logic                      tready_i,

    output logic sent_o
);

  import crl_pkg::*;

  // Beat positions 0 and 1 carry the FeedTime event, the event itself
  // starts at position 2
  localparam int unsigned PositionW = 3;
  localparam logic [PositionW-1:0] TimeFirst = 3'd0;
  localparam logic [PositionW-1:0] TimeLast = 3'd1;
  localparam logic [PositionW-1:0] EventFirst = 3'd2;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  crl_feed_entry_t              queue_out;
  logic                         queue_valid;
  logic                         queue_pop;
  logic            [CountW-1:0] unused_count;

  crl_fifo #(
      .T    (crl_feed_entry_t),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_entry_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_out),
      .count_o    (unused_count)
  );

  // --------------------------------------------------------------------------
  // Serializer
  // --------------------------------------------------------------------------

  crl_feed_t                 hold_feed_q;
  logic      [         31:0] hold_time_seq_q;
  logic      [         31:0] hold_time_high_q;
  logic      [ ChannelW-1:0] hold_channel_q;
  logic                      hold_valid_q;
  logic      [PositionW-1:0] position_q;
  logic      [PositionW-1:0] last_position_q;
  logic                      beat_done;
  logic                      entry_done;
  logic                      load;

  assign beat_done  = tvalid_o & tready_i;
  assign entry_done = beat_done & (position_q == last_position_q);
  assign load       = queue_valid & (!hold_valid_q | entry_done);
  assign queue_pop  = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q    <= 1'b0;
      position_q      <= EventFirst;
      last_position_q <= EventFirst;
    end else if (load) begin
      hold_valid_q    <= 1'b1;
      position_q      <= queue_out.time_event ? TimeFirst : EventFirst;
      last_position_q <= EventFirst + PositionW'(queue_out.last_beat);
    end else begin
      if (entry_done) begin
        hold_valid_q <= 1'b0;
      end
      if (beat_done) begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      hold_feed_q      <= queue_out.feed;
      hold_time_seq_q  <= queue_out.time_seq;
      hold_time_high_q <= queue_out.time_high;
      hold_channel_q   <= queue_out.channel;
    end
  end

  // --------------------------------------------------------------------------
  // Beat select
  // --------------------------------------------------------------------------

  logic [BeatsPerFrame-1:0][BeatW-1:0] event_beats;

  assign event_beats = hold_feed_q;

  always_comb begin
    unique case (position_q)
      TimeFirst: tdata_o = {hold_time_seq_q, hold_feed_q.instrument, 8'h00, 8'(FeedTime)};
      TimeLast:  tdata_o = {32'd0, hold_time_high_q};
      3'd2:      tdata_o = event_beats[0];
      3'd3:      tdata_o = event_beats[1];
      3'd4:      tdata_o = event_beats[2];
      default:   tdata_o = event_beats[3];
    endcase
  end

  assign tvalid_o = hold_valid_q & ready_i;
  assign tlast_o  = (position_q == TimeLast) | (position_q == last_position_q);
  assign tdest_o  = 8'(hold_channel_q);
  assign sent_o   = beat_done & tlast_o;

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

  a_entry_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_entry_i.last_beat != '0);

  a_time_before_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_entry_i.time_event |-> in_entry_i.feed.channel_seq == in_entry_i.time_seq + 1);

  a_position_in_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q |-> position_q <= last_position_q);
`endif

endmodule
