// ============================================================================
// crl_tb_gateway.sv
// Gateway link model for one engine port
// ============================================================================

module crl_tb_gateway
  import crl_pkg::*;
  import crl_tb_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic          [63:0] time_i,
    input  logic                 early_i,
    output crl_axis_req_t        rx_req_o,
    input  crl_axis_rsp_t        rx_rsp_i,
    input  crl_axis_req_t        tx_req_i,
    output crl_axis_rsp_t        tx_rsp_o
);

  tb_item_t           current;
  bit                 busy;
  int                 beat;
  int                 wait_cycles;
  int unsigned        idle_cycles;
  logic        [63:0] last_stamp;

  // --------------------------------------------------------------------------
  // Receive side of the engine port
  // --------------------------------------------------------------------------

  // A frame is stamped when it starts, never below the port's previous
  // stamp, because the gateway serializes its sessions onto one link
  bit                 valid;

  always @(posedge clk_i) begin
    if (!rst_ni && !early_i) begin
      rx_req_o <= '0;
      valid           = 1'b0;
      busy            = 1'b0;
      port_busy[Port] = 1'b0;
      idle_cycles     = 0;
      last_stamp      = '0;
    end else begin
      if (valid && rx_rsp_i.tready) begin
        valid = 1'b0;
        if (beat == current.beats - 1) begin
          tb_sent_t sent;
          busy = 1'b0;
          port_rx_transfers[Port]++;
          port_accept_cycle[Port] = cycle;
          if (current.frame.header.msg_type != MsgHeartbeat) accept_log.push_back(cycle);
          sent.frame        = current.frame;
          sent.port         = Port;
          sent.expectation  = current.expectation;
          sent.reason       = current.reason;
          sent.accept_cycle = cycle;
          if (scoreboard != null) scoreboard.frame_sent(sent);
        end else begin
          beat++;
        end
      end

      if (!busy && port_queue[Port].size() != 0) begin
        current = port_queue[Port].pop_front();
        if (current.stamp) begin
          current.frame.timestamp = time_i + 64'(longint'(current.offset));
          if (current.frame.timestamp < last_stamp) current.frame.timestamp = last_stamp;
        end
        if (current.frame.timestamp > last_stamp &&
            (current.stamp || current.expectation == ExpSequenced))
          last_stamp = current.frame.timestamp;
        busy        = 1'b1;
        beat        = 0;
        idle_cycles = 0;
        wait_cycles = current.delay;
      end else if (!busy && port_heartbeat_interval[Port] != 0) begin
        idle_cycles++;
        if (idle_cycles >= port_heartbeat_interval[Port]) begin
          port_queue[Port].push_back(
              make_item(
              make_header(MsgHeartbeat, 0, 0), ExpSilent, RsnNone, port_heartbeat_offset[Port], 0));
          idle_cycles = 0;
        end
      end

      if (busy && !valid) begin
        if (wait_cycles > 0) wait_cycles--;
        else if ($urandom_range(99) >= port_gap_percent[Port]) valid = 1'b1;
      end
      rx_req_o <= valid ? beat_request(beat) : '0;
      port_busy[Port] = busy && current.frame.header.msg_type != MsgHeartbeat;
    end
  end

  // Beats past the frame carry filler; tlast goes on tlast_beat alone
  function automatic crl_axis_req_t beat_request(int index);
    crl_axis_req_t request;
    request = '0;
    request.tvalid = 1'b1;
    request.tkeep = '1;
    request.tdata  = (index < BeatsPerFrame) ? current.frame[BeatW*index+:BeatW] :
                     64'hDEAD_0000_0000_0000 | 64'(index);
    request.tlast = (index == current.tlast_beat);
    return request;
  endfunction

  // --------------------------------------------------------------------------
  // Transmit side: report monitor
  // --------------------------------------------------------------------------

  logic            [255:0] report_bits;
  int                      report_beat;
  longint unsigned         report_first_cycle;
  crl_axis_req_t           held_req;
  bit                      held;
  int unsigned             slow_count;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_rsp_o.tready <= 1'b0;
      report_beat = 0;
      held        = 1'b0;
      slow_count  = 0;
      if (cycle > 2 && tx_req_i.tvalid)
        tb_error($sformatf("port %0d: report tvalid during reset", Port));
    end else begin
      // Stability of a stalled beat
      if (held && (!tx_req_i.tvalid || tx_req_i.tdata != held_req.tdata ||
                   tx_req_i.tlast != held_req.tlast))
        tb_error($sformatf("port %0d: report beat changed or dropped while stalled", Port));
      held     = tx_req_i.tvalid && !tx_rsp_o.tready;
      held_req = tx_req_i;

      if (tx_req_i.tvalid && tx_rsp_o.tready) begin
        if (report_beat == 0) report_first_cycle = first_seen(tx_req_i.tvalid);
        if (tx_req_i.tkeep != '1)
          tb_error($sformatf("port %0d: report tkeep %0h", Port, tx_req_i.tkeep));
        if (tx_req_i.tlast != (report_beat == BeatsPerFrame - 1))
          tb_error($sformatf("port %0d: report tlast on beat %0d", Port, report_beat));
        report_bits[BeatW*report_beat+:BeatW] = tx_req_i.tdata;
        if (report_beat == BeatsPerFrame - 1 || tx_req_i.tlast) begin
          report_beat = 0;
          port_reports[Port]++;
          port_report_cycle[Port] = report_first_cycle;
          if (scoreboard != null)
            scoreboard.observe_report(Port, crl_report_t'(report_bits), report_first_cycle);
        end else begin
          report_beat++;
        end
      end
      stall_start = (tx_req_i.tvalid && !tx_rsp_o.tready && report_beat == 0) ?
                    ((stall_start == 0) ? cycle : stall_start) : 0;

      // Backpressure
      if (port_slow_interval[Port] != 0) begin
        slow_count = (slow_count >= port_slow_interval[Port]) ? 0 : slow_count + 1;
        tx_rsp_o.tready <= (slow_count == 0);
      end else begin
        tx_rsp_o.tready <= ($urandom_range(99) < port_ready_percent[Port]);
      end
    end
  end

  // Cycle at which the first beat of a report was first offered
  longint unsigned stall_start;

  function automatic longint unsigned first_seen(logic offered);
    return (stall_start != 0) ? stall_start : cycle;
  endfunction

endmodule
