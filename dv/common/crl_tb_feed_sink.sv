// ============================================================================
// crl_tb_feed_sink.sv
// Market data feed receiver and engine book backdoor
// ============================================================================

`ifndef CRL_TB_ENGINE
`define CRL_TB_ENGINE tb_top.u_dut.u_engine
`endif

module crl_tb_feed_sink
  import crl_pkg::*;
  import crl_tb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  crl_axis_req_t feed_req_i,
    output crl_axis_rsp_t feed_rsp_o
);


  // --------------------------------------------------------------------------
  // Engine book backdoor
  // --------------------------------------------------------------------------

  // The feed-rebuilt books are compared with the engine's own RAM contents,
  // which only a module can name
  class crl_tb_engine_rams extends crl_tb_engine_view;
    virtual function crl_order_t order_row(int slot);
      return crl_order_t'(`CRL_TB_ENGINE.u_order_pool.u_order_ram.gen_array.memory_q[slot]);
    endfunction

    virtual function int unsigned level_next(int slot);
      return int'(`CRL_TB_ENGINE.u_order_pool.u_next_ram.gen_array.memory_q[slot]);
    endfunction

    virtual function crl_level_t level_entry(int address);
      return crl_level_t'(`CRL_TB_ENGINE.u_ladder.u_level_ram.gen_array.memory_q[address]);
    endfunction

    virtual function logic [MaxTicks-1:0] bitmap_row(int row);
      return MaxTicks'(`CRL_TB_ENGINE.u_ladder.u_bitmap_ram.gen_array.memory_q[row]);
    endfunction

    virtual function crl_inst_dyn_t instrument_state(int instrument);
      return crl_inst_dyn_t'(`CRL_TB_ENGINE.u_instrument.u_dyn_ram.gen_array.memory_q[instrument]);
    endfunction
  endclass

  // A start time just below a multiple of 2^32 ns makes the feed cross a
  // change of the upper half of the time in mid-run
  initial begin
    crl_tb_engine_rams rams;
    rams        = new;
    engine_view = rams;
    void'($value$plusargs("time_start=%d", time_start_ns));
  end

  // --------------------------------------------------------------------------
  // Feed receiver
  // --------------------------------------------------------------------------

  logic            [255:0] event_bits;
  int                      beat;
  int unsigned             event_length;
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
                   feed_req_i.tlast != held_req.tlast || feed_req_i.tdest != held_req.tdest ||
                   feed_req_i.tkeep != held_req.tkeep))
        tb_error("feed: beat changed or dropped while stalled");
      held     = feed_req_i.tvalid && !feed_rsp_o.tready;
      held_req = feed_req_i;

      if (feed_req_i.tvalid && feed_rsp_o.tready) begin
        feed_beat_cycle.push_back(cycle);

        // Length from the type in beat 0
        if (beat == 0) begin
          first_cycle  = (stall_start != 0) ? stall_start : cycle;
          event_tdest  = feed_req_i.tdest;
          event_bits   = '0;
          event_length = feed_event_beats(feed_req_i.tdata[7:0]);
          if (event_length == 0)
            tb_error($sformatf("feed: unknown event type %0h", feed_req_i.tdata[7:0]));
        end
        if (feed_req_i.tkeep != '1) tb_error($sformatf("feed: tkeep %0h", feed_req_i.tkeep));
        if (feed_req_i.tdest != event_tdest) tb_error("feed: tdest changed inside an event");
        if (event_length != 0 && feed_req_i.tlast != (beat == int'(event_length) - 1))
          tb_error($sformatf(
                   "feed: tlast %0b on beat %0d of a type %0h event, which has %0d beats",
                   feed_req_i.tlast,
                   beat,
                   event_bits[7:0],
                   event_length
                   ));
        if (beat < BeatsPerFrame) event_bits[BeatW*beat+:BeatW] = feed_req_i.tdata;

        // An unknown type ends at tlast, a known one at its length
        if (feed_req_i.tlast || (event_length != 0 && beat == int'(event_length) - 1)) begin
          feed_event_cycle.push_back(first_cycle);
          if (scoreboard != null)
            scoreboard.observe_feed(tb_feed_t'(event_bits), beat + 1, event_tdest, first_cycle);
          beat = 0;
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
