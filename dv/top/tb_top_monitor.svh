// ============================================================================
// tb_top_monitor.svh
// Scoreboard monitor and report-drop counter check
// ============================================================================

// The disconnect checks compare receipt times with the idle bound, the skew
// window, cancel-on-disconnect requests and port-failed reads, so the
// scoreboard sees the time input and every completed APB access
always @(posedge clk) begin
  if (scoreboard != null) begin
    scoreboard.now_time = time_ns;
    if (!rst_n) scoreboard.engine_reset();
    else if (apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_rsp.pslverr)
      scoreboard.register_access(apb_req.pwrite, apb_req.paddr,
                                 apb_req.pwrite ? apb_req.pwdata : apb_rsp.prdata);
  end
end

// Reports discarded for failed ports against the scoreboard's count, once
// the outputs have drained
task automatic check_report_drop(crl_tb_env env, string who);
  longint unsigned value;
  env.drain(100_000, "outputs before the report-drop counter");
  env.read_counter("REPORT_DROP", value);
  $display("%s: counter REPORT_DROP %0d, expected %0d", who, value,
           scoreboard.expected_report_drop());
  if (value != scoreboard.expected_report_drop())
    tb_error($sformatf(
             "counter REPORT_DROP reads %0d, expected %0d", value, scoreboard.expected_report_drop()
             ));
endtask
