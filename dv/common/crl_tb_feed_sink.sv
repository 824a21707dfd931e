// ============================================================================
// crl_tb_feed_sink.sv
// Market data feed receiver
// ============================================================================

module crl_tb_feed_sink
  import crl_pkg::*;
  import crl_tb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  crl_axis_req_t feed_req_i,
    output crl_axis_rsp_t feed_rsp_o
);


  logic            [255:0] event_bits;
  int                      beat;
  logic            [  7:0] event_tdest;
  crl_axis_req_t           held_req;
  bit                      held;
  longint unsigned         first_cycle;
  longint unsigned         stall_start;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      feed_rsp_o.tready <= 1'b0;
      beat = 0;
      held = 1'b0;
      stall_start = 0;
      if (cycle > 2 && feed_req_i.tvalid) tb_error("feed: tvalid during reset");
    end else begin
      if (held && (!feed_req_i.tvalid || feed_req_i.tdata != held_req.tdata ||
                   feed_req_i.tlast != held_req.tlast || feed_req_i.tdest != held_req.tdest))
        tb_error("feed: beat changed or dropped while stalled");
      held     = feed_req_i.tvalid && !feed_rsp_o.tready;
      held_req = feed_req_i;

      if (feed_req_i.tvalid && feed_rsp_o.tready) begin
        if (beat == 0) begin
          first_cycle = (stall_start != 0) ? stall_start : cycle;
          event_tdest = feed_req_i.tdest;
        end
        if (feed_req_i.tkeep != '1) tb_error($sformatf("feed: tkeep %0h", feed_req_i.tkeep));
        if (feed_req_i.tdest != event_tdest) tb_error("feed: tdest changed inside an event");
        if (feed_req_i.tlast != (beat == BeatsPerFrame - 1))
          tb_error($sformatf("feed: tlast on beat %0d", beat));
        event_bits[BeatW*beat+:BeatW] = feed_req_i.tdata;
        if (beat == BeatsPerFrame - 1 || feed_req_i.tlast) begin
          beat = 0;
          feed_event_cycle.push_back(first_cycle);
          if (scoreboard != null)
            scoreboard.observe_feed(crl_feed_t'(event_bits), event_tdest, first_cycle);
        end else begin
          beat++;
        end
      end
      stall_start = (feed_req_i.tvalid && !feed_rsp_o.tready && beat == 0) ?
                    ((stall_start == 0) ? cycle : stall_start) : 0;
      feed_rsp_o.tready <= ($urandom_range(99) < feed_ready_percent);
    end
  end

endmodule
