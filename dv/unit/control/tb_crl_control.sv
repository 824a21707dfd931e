// ============================================================================
// tb_crl_control.sv
// Register, counter, mailbox and walk tests of crl_control
// ============================================================================

module tb_crl_control;

  import crl_pkg::*;

  // Register header lookups
  import "DPI-C" function int crl_reg_offset(input string name);
  import "DPI-C" function int crl_reg_reset(input string name);
  import "DPI-C" function int crl_reg_access(input string name);
  import "DPI-C" function int crl_reg_writable(input string name);
  import "DPI-C" function int crl_reg_count();
  import "DPI-C" function string crl_reg_name(input int index);
  import "DPI-C" function int crl_counter_index(input string name);
  import "DPI-C" function int crl_counter_count();

  localparam int AccessRo = 0;
  localparam int AccessRw = 1;
  localparam int AccessRw1c = 2;
  localparam int AccessWo = 3;

  function automatic crl_cfg_t test_cfg();
    crl_cfg_t cfg;
    cfg = CfgSmall;
    cfg.NumPorts = 4;
    cfg.NumSessions = 32;
    cfg.NumInstruments = 16;
    return cfg;
  endfunction

`ifdef TB_CFG_LEAN
  localparam crl_cfg_t Cfg = CfgLean;
`else
  localparam crl_cfg_t Cfg = test_cfg();
`endif
  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSessions = Cfg.NumSessions;
  localparam int unsigned NumGlobal = 14;
  localparam int unsigned NumReasons = 8;
  localparam int unsigned NumCounters = NumGlobal + NumReasons + 2 * NumPorts;
  localparam int unsigned WatchdogCycles = 1_000_000;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_control: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                         init_done;
  logic                         ready;
  crl_apb_req_t                 apb_req;
  crl_apb_rsp_t                 apb_rsp;
  crl_settings_t                settings;
  logic                         ctl_valid;
  logic                         ctl_ready;
  crl_frame_t                   ctl_frame;
  logic          [NumPorts-1:0] port_failed;
  logic          [NumPorts-1:0] port_idle;
  logic          [NumPorts-1:0] port_fail_clear;
  logic                         cod_valid;
  logic                         cod_ready;
  logic          [SessionW-1:0] cod_session;
  logic          [   PortW-1:0] cod_port;
  logic                         retire_valid;
  crl_retire_t                  retire;
  logic          [        31:0] write_ptr;
  logic          [        31:0] commit_ptr;
  logic                         journal_stopped;
  logic                         replay_active;
  logic                         replay_divergence;
  logic          [        63:0] replay_seq;
  crl_events_t                  events;
  logic                         irq;

  crl_control #(
      .Cfg      (Cfg),
      .apb_req_t(crl_apb_req_t),
      .apb_rsp_t(crl_apb_rsp_t)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .time_i             (64'(cycle)),
      .init_done_o        (init_done),
      .ready_i            (ready),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .settings_o         (settings),
      .ctl_valid_o        (ctl_valid),
      .ctl_ready_i        (ctl_ready),
      .ctl_frame_o        (ctl_frame),
      .port_failed_i      (port_failed),
      .port_idle_i        (port_idle),
      .port_fail_clear_o  (port_fail_clear),
      .cod_valid_o        (cod_valid),
      .cod_ready_i        (cod_ready),
      .cod_session_o      (cod_session),
      .cod_port_o         (cod_port),
      .retire_valid_i     (retire_valid),
      .retire_i           (retire),
      .write_ptr_i        (write_ptr),
      .commit_ptr_i       (commit_ptr),
      .journal_stopped_i  (journal_stopped),
      .replay_active_i    (replay_active),
      .replay_divergence_i(replay_divergence),
      .replay_seq_i       (replay_seq),
      .events_i           (events),
      .irq_o              (irq)
  );

  // ----------------------------------------------------------------------------
  // APB driver
  // ----------------------------------------------------------------------------

  // Transfers start just after a falling edge. Response signals are sampled
  // once settled, before the rising edge that ends the access phase.
  task automatic apb_transfer(input logic write, input logic [15:0] address,
                              input logic [31:0] data, input logic [3:0] strobe,
                              output logic [31:0] rdata, output logic error);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = address;
    apb_req.pwdata  = data;
    apb_req.pstrb   = strobe;
    apb_req.pprot   = '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    while (!apb_rsp.pready) begin
      @(negedge clk);
      #1;
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] rdata,
                          input logic expect_error = 1'b0);
    logic error;
    apb_transfer(1'b0, address, '0, '0, rdata, error);
    if (error != expect_error) begin
      $error("read %h: pslverr %0d, expected %0d", address, error, expect_error);
      errors++;
    end
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_rdata;
    logic        error;
    apb_transfer(1'b1, address, data, strobe, unused_rdata, error);
    if (error != expect_error) begin
      $error("write %h <= %h: pslverr %0d, expected %0d", address, data, error, expect_error);
      errors++;
    end
  endtask

  task automatic check_read(input logic [15:0] address, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    apb_read(address, value);
    if (value !== expected) begin
      $error("%s at %h: read %h, expected %h", what, address, value, expected);
      errors++;
    end
  endtask

  function automatic logic [15:0] reg_address(string name);
    int offset;
    offset = crl_reg_offset(name);
    if (offset < 0) $fatal(1, "register %s missing from the header", name);
    return 16'(offset);
  endfunction

  // ----------------------------------------------------------------------------
  // Retire beats
  // ----------------------------------------------------------------------------

  task automatic send_retire(crl_retire_t beat);
    retire_valid = 1'b1;
    retire = beat;
    @(negedge clk);
    retire_valid = 1'b0;
    retire = '0;
  endtask

  function automatic crl_retire_t session_beat(int unsigned session, int unsigned port,
                                               logic enable, logic cancel);
    crl_retire_t       beat;
    crl_body_session_t body;
    beat = '0;
    body = '0;
    body.session = 16'(session);
    body.port = 6'(port);
    body.enable = enable;
    body.cancel_on_disconnect = cancel;
    beat.frame.header.msg_type = MsgSessionDefine;
    beat.frame.body = body;
    beat.result.kind = ResAdminAck;
    beat.first = 1'b1;
    beat.last = 1'b1;
    return beat;
  endfunction

  function automatic crl_retire_t result_beat(crl_res_kind_e kind, int unsigned instrument,
                                              crl_trade_state_e state);
    crl_retire_t beat;
    beat = '0;
    beat.frame.header.msg_type = MsgNewOrder;
    beat.result.kind = kind;
    beat.result.instrument = 10'(instrument);
    beat.result.state = state;
    beat.first = 1'b1;
    beat.last = 1'b1;
    return beat;
  endfunction

  // ----------------------------------------------------------------------------
  // Monitors
  // ----------------------------------------------------------------------------

  int unsigned cod_seen[$];
  int unsigned cod_port_seen[$];
  crl_frame_t ctl_seen[$];
  logic [NumPorts-1:0] clear_seen = '0;
  int unsigned cod_ready_percent = 100;
  int unsigned model_count[NumCounters];
  int unsigned event_percent = 0;

  always @(negedge clk) begin
    cod_ready <= ($urandom_range(0, 99) < cod_ready_percent);
  end

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      if (cod_valid && cod_ready) begin
        cod_seen.push_back(cod_session);
        cod_port_seen.push_back(cod_port);
      end
      if (ctl_valid && ctl_ready) ctl_seen.push_back(ctl_frame);
      clear_seen |= port_fail_clear;
    end
  end

  // Event pulses and the reference count of each counter. Counter k of the
  // global block is the k-th one-bit field of crl_events_t. Reason counter r
  // follows the global ones and the accepted and rejected pair of port p
  // follows the reasons.
  crl_events_t random_events = '0;
  crl_events_t manual_events = '0;

  assign events = random_events | manual_events;

  function automatic logic [NumGlobal-1:0] global_bits(crl_events_t value);
    return {
      value.replay_mismatch,
      value.journal_retry,
      value.feed_event,
      value.report_drop,
      value.retire_msg,
      value.fill,
      value.front_reject,
      value.release_msg,
      value.late_frame,
      value.heartbeat,
      value.ingress_throttled,
      value.ingress_duplicate,
      value.ingress_reject,
      value.ingress_accept
    };
  endfunction

  always @(negedge clk) begin
    crl_events_t value;
    value = '0;
    if (rst_n && event_percent != 0) begin
      value.ingress_accept    = ($urandom_range(0, 99) < event_percent);
      value.ingress_reject    = ($urandom_range(0, 99) < event_percent);
      value.ingress_duplicate = ($urandom_range(0, 99) < event_percent);
      value.ingress_throttled = ($urandom_range(0, 99) < event_percent);
      value.heartbeat         = ($urandom_range(0, 99) < event_percent);
      value.late_frame        = ($urandom_range(0, 99) < event_percent);
      value.release_msg       = ($urandom_range(0, 99) < event_percent);
      value.front_reject      = ($urandom_range(0, 99) < event_percent);
      value.fill              = ($urandom_range(0, 99) < event_percent);
      value.retire_msg        = ($urandom_range(0, 99) < event_percent);
      value.report_drop       = ($urandom_range(0, 99) < event_percent);
      value.feed_event        = ($urandom_range(0, 99) < event_percent);
      value.journal_retry     = ($urandom_range(0, 99) < event_percent);
      value.replay_mismatch   = ($urandom_range(0, 99) < event_percent);
      value.ingress_port      = PortW'($urandom_range(0, NumPorts));
      value.ingress_reason    = 8'($urandom_range(0, NumReasons + 1));
    end
    random_events <= value;
  end

  always @(posedge clk) begin
    logic [NumGlobal-1:0] bits;
    bits = global_bits(events);
    if (rst_n) begin
      for (int counter = 0; counter < NumGlobal; counter++) begin
        if (bits[counter]) model_count[counter]++;
      end
      if (events.ingress_reject && events.ingress_reason >= 1 &&
          events.ingress_reason <= NumReasons) begin
        model_count[NumGlobal+events.ingress_reason-1]++;
      end
      if (events.ingress_port < NumPorts) begin
        if (events.ingress_accept) begin
          model_count[NumGlobal+NumReasons+2*events.ingress_port]++;
        end
        if (events.ingress_reject) begin
          model_count[NumGlobal+NumReasons+2*events.ingress_port+1]++;
        end
      end
    end
  end

  function automatic logic [15:0] counter_address(int counter);
    if (counter < NumGlobal) return 16'(crl_reg_offset("COUNTER_BASE") + 8 * counter);
    if (counter < NumGlobal + NumReasons) begin
      return 16'(crl_reg_offset("REASON_BASE") + 8 * (counter - NumGlobal));
    end
    return 16'(crl_reg_offset("PORT_COUNT_BASE") + 8 * (counter - NumGlobal - NumReasons));
  endfunction

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------

  task automatic reset_inputs();
    apb_req           = '0;
    ready             = 1'b0;
    ctl_ready         = 1'b0;
    port_failed       = '0;
    port_idle         = '0;
    retire_valid      = 1'b0;
    retire            = '0;
    write_ptr         = '0;
    commit_ptr        = '0;
    journal_stopped   = 1'b0;
    replay_active     = 1'b0;
    replay_divergence = 1'b0;
    replay_seq        = '0;
  endtask

  // Releases reset with an APB setup phase in the same cycle, so the first
  // transfer after reset reads the device ID
  task automatic release_reset_with_access();
    logic [31:0] value;
    logic        error;
    @(negedge clk);
    rst_n = 1'b1;
    apb_transfer(1'b0, reg_address("ID"), '0, '0, value, error);
    if (value != DeviceId || error) begin
      $error("first access after reset: ID %h, pslverr %0d", value, error);
      errors++;
    end
  endtask

  task automatic finish_init();
    wait (init_done);
    @(negedge clk);
    ready = 1'b1;
    @(negedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // Register map
  // ----------------------------------------------------------------------------

  // Header names against the package addresses
  task automatic check_package_addresses();
    string names[$] = '{
        "ID",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "SKEW",
        "FUTURE_BOUND",
        "IDLE_BOUND",
        "PORT_TIMEOUT",
        "RING_BASE_LOW",
        "RING_BASE_HIGH",
        "RING_SIZE",
        "HOST_READ_PTR",
        "WRITE_PTR",
        "COMMIT_PTR",
        "JOURNAL_CTRL",
        "REPLAY_CTRL",
        "REPLAY_BEGIN",
        "REPLAY_END",
        "INDICATIVE",
        "PORT_FAILED",
        "COD_REQUEST",
        "REPLAY_SEQ_LOW",
        "REPLAY_SEQ_HIGH",
        "MAILBOX_CTRL",
        "MAILBOX_DATA0",
        "COUNTER_BASE",
        "REASON_BASE",
        "PORT_COUNT_BASE"
    };
    logic [15:0] addresses[$] = '{
        RegId,
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegSkew,
        RegFutureBound,
        RegIdleBound,
        RegPortTimeout,
        RegRingBaseLow,
        RegRingBaseHigh,
        RegRingSize,
        RegHostReadPtr,
        RegWritePtr,
        RegCommitPtr,
        RegJournalCtrl,
        RegReplayCtrl,
        RegReplayBegin,
        RegReplayEnd,
        RegIndicative,
        RegPortFailed,
        RegCodRequest,
        RegReplaySeqLow,
        RegReplaySeqHigh,
        RegMailboxCtrl,
        RegMailboxData,
        RegCounterBase,
        RegReasonBase,
        RegPortCountBase
    };
    foreach (names[index]) begin
      if (reg_address(names[index]) != addresses[index]) begin
        $error("header %s at %h, package at %h", names[index], reg_address(names[index]),
               addresses[index]);
        errors++;
      end
    end
    if (crl_counter_count() != NumGlobal) begin
      $error("header lists %0d counters, events carry %0d", crl_counter_count(), NumGlobal);
      errors++;
    end
    if (crl_counter_index(
            "INGRESS_ACCEPT"
        ) != 0 || crl_counter_index(
            "REPLAY_MISMATCH"
        ) != 13) begin
      $error("counter indices in the header do not follow crl_events_t");
      errors++;
    end
  endtask

  task automatic check_reset_values();
    for (int index = 0; index < crl_reg_count(); index++) begin
      string name;
      name = crl_reg_name(index);
      check_read(reg_address(name), (crl_reg_access(name) == AccessWo) ? 32'd0 : crl_reg_reset(name
                 ), name);
    end
  endtask

  // Settings field driven by a register, for the registers that have one
  function automatic logic [31:0] settings_field(string name);
    case (name)
      "SKEW":           return 32'(settings.skew_ns);
      "FUTURE_BOUND":   return settings.future_bound_ns;
      "IDLE_BOUND":     return settings.idle_bound_ns;
      "PORT_TIMEOUT":   return settings.port_timeout;
      "RING_BASE_LOW":  return settings.ring_base[31:0];
      "RING_BASE_HIGH": return settings.ring_base[63:32];
      "RING_SIZE":      return settings.ring_size;
      "HOST_READ_PTR":  return settings.host_read_ptr;
      "JOURNAL_CTRL":   return {23'd0, settings.durable, settings.retry_limit};
      "REPLAY_CTRL":    return {30'd0, settings.replay_outputs, settings.replay_mode};
      "REPLAY_BEGIN":   return settings.replay_begin;
      "REPLAY_END":     return settings.replay_end;
      "INDICATIVE":     return settings.indicative_interval;
      default:          return 32'hDEAD_BEEF;
    endcase
  endfunction

  task automatic check_access_types();
    for (int index = 0; index < crl_reg_count(); index++) begin
      string        name;
      logic  [15:0] address;
      logic  [31:0] reset_value;
      logic  [31:0] writable;
      logic  [31:0] value;
      name        = crl_reg_name(index);
      address     = reg_address(name);
      reset_value = crl_reg_reset(name);
      writable    = crl_reg_writable(name);
      case (crl_reg_access(
          name
      ))
        AccessRo: begin
          apb_read(address, value);
          apb_write(address, ~value, 1'b1);
          check_read(address, value, {name, " after refused write"});
        end
        AccessRw: begin
          value = $urandom & writable;
          if (name == "SKEW") value = $urandom_range(0, 10000);
          if (name == "MAILBOX_CTRL") value = '0;
          apb_write(address, value);
          if (!Cfg.EnAuction && name == "INDICATIVE") begin
            // A register of a feature left out of the build reads zero
            check_read(address, '0, name);
            if (settings.indicative_interval != '0) begin
              $error("INDICATIVE drives %h in a build without auctions",
                     settings.indicative_interval);
              errors++;
            end
            continue;
          end
          check_read(address, value, name);
          if (settings_field(name) != 32'hDEAD_BEEF && settings_field(name) != value) begin
            $error("%s: settings field %h, register %h", name, settings_field(name), value);
            errors++;
          end
          // Byte strobes: only the low byte of the reset value comes back
          apb_write(address, reset_value, 1'b0, 4'b0001);
          check_read(address, (value & 32'hFFFF_FF00) | (reset_value & 32'h0000_00FF), {
                     name, " after byte write"});
          apb_write(address, reset_value);
          check_read(address, reset_value, {name, " restored"});
        end
        AccessRw1c: begin
          apb_write(address, '1);
          check_read(address, '0, {name, " after clear"});
        end
        AccessWo: begin
          check_read(address, '0, name);
        end
        default: begin
          $error("%s: unknown access type", name);
          errors++;
        end
      endcase
    end

    // Skew is held to its range
    apb_write(reg_address("SKEW"), 32'd20000);
    check_read(reg_address("SKEW"), 32'd10000, "SKEW clamp");
    apb_write(reg_address("SKEW"), 32'd0);
  endtask

  task automatic check_unmapped();
    logic [15:0] holes[$] = '{
        16'h0002,
        16'h0056,
        16'h005C,
        16'h0064,
        16'h007C,
        16'h00A0,
        16'h00FC,
        16'h0170,
        16'h01FC,
        16'h0240,
        16'h03FC,
        16'(16'h0400 + 16 * NumPorts),
        16'h8000,
        16'hFFFC
    };
    logic [31:0] value;
    foreach (holes[index]) begin
      apb_read(holes[index], value, 1'b1);
      apb_write(holes[index], $urandom, 1'b1);
    end
  endtask

  // Every write lands in its own register, and writes to other registers,
  // refused writes and clear-on-one writes leave it alone
  task automatic check_isolation();
    string        names   [$];
    logic  [31:0] expected[string];
    for (int index = 0; index < crl_reg_count(); index++) begin
      string name;
      name = crl_reg_name(index);
      if (crl_reg_access(name) == AccessRw && crl_reg_writable(name) != 0) begin
        names.push_back(name);
        expected[name] = crl_reg_reset(name);
      end
    end

    repeat (4 * names.size()) begin
      string        name;
      logic  [31:0] value;
      name  = names[$urandom_range(0, names.size()-1)];
      value = $urandom & crl_reg_writable(name);
      if (name == "SKEW") value = $urandom_range(0, 10000);
      apb_write(reg_address(name), value);
      if (Cfg.EnAuction || name != "INDICATIVE") expected[name] = value;
      check_registers(names, expected, {"after a write to ", name});

      apb_write(reg_address("ID"), $urandom, 1'b1);
      apb_write(reg_address("IRQ_STATUS"), $urandom);
      apb_write(reg_address("PORT_FAILED"), $urandom);
      check_registers(names, expected, "after writes to ID, IRQ_STATUS and PORT_FAILED");
    end
  endtask

  task automatic check_registers(string names[$], logic [31:0] expected[string], string when);
    foreach (names[index]) begin
      string        what;
      logic  [31:0] field;
      what  = {names[index], " ", when};
      field = settings_field(names[index]);
      check_read(reg_address(names[index]), expected[names[index]], what);
      if (field != 32'hDEAD_BEEF && field != expected[names[index]]) begin
        $error("%s: settings field %h, expected %h", what, field, expected[names[index]]);
        errors++;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------

  task automatic read_counter(int counter, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(counter_address(counter), low);
    apb_read(counter_address(counter) + 16'd4, high);
    value = {high, low};
  endtask

  // Events run, stop and settle before every round of reads. A high word read
  // after the low word of another counter returns that counter's live value.
  task automatic test_counters();
    logic [63:0] value;
    logic [31:0] high;
    for (int counter = 0; counter < NumCounters; counter++) model_count[counter] = 0;
    for (int round = 0; round < 4; round++) begin
      event_percent = 30;
      repeat (500) @(negedge clk);
      event_percent = 0;
      repeat (4) @(negedge clk);
      for (int counter = 0; counter < NumCounters; counter++) begin
        read_counter(counter, value);
        if (value != 64'(model_count[counter])) begin
          $error("counter %0d at %h: read %0d, expected %0d", counter, counter_address(counter),
                 value, model_count[counter]);
          errors++;
        end
      end
    end
    for (int counter = NumGlobal; counter < NumCounters; counter++) begin
      if (model_count[counter] == 0) begin
        $error("counter %0d at %h never counted", counter, counter_address(counter));
        errors++;
      end
    end

    // Carry into the high word and the snapshot of the high word
    force u_dut.u_regs.count_low_q[2] = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.u_regs.count_low_q[2];
    check_read(16'(crl_reg_offset("COUNTER_BASE") + 16), 32'hFFFF_FFFE, "counter 2 low");
    manual_events.ingress_duplicate = 1'b1;
    repeat (3) @(negedge clk);
    manual_events = '0;
    repeat (3) @(negedge clk);
    check_read(16'(crl_reg_offset("COUNTER_BASE") + 20), 32'd0, "counter 2 snapshot high");
    check_read(16'(crl_reg_offset("COUNTER_BASE") + 16), 32'd1, "counter 2 low after wrap");
    check_read(16'(crl_reg_offset("COUNTER_BASE") + 20), 32'd1, "counter 2 high after wrap");

    // The carry seen in the very cycle of the read is part of the high word
    force u_dut.u_regs.count_low_q[2] = 32'hFFFF_FFFF;
    @(negedge clk);
    release u_dut.u_regs.count_low_q[2];
    manual_events.ingress_duplicate = 1'b1;
    @(negedge clk);
    manual_events = '0;
    @(negedge clk);
    apb_read(16'(crl_reg_offset("COUNTER_BASE") + 8), high);
    apb_read(16'(crl_reg_offset("COUNTER_BASE") + 20), high);
    if (high != 32'd2) begin
      $error("counter 2 high %0d after the second wrap, expected 2", high);
      errors++;
    end

    // Replay position and status
    replay_seq    = 64'h0123_4567_89AB_CDEF;
    replay_active = 1'b1;
    check_read(reg_address("REPLAY_SEQ_LOW"), 32'h89AB_CDEF, "REPLAY_SEQ_LOW");
    check_read(reg_address("REPLAY_SEQ_HIGH"), 32'h0123_4567, "REPLAY_SEQ_HIGH");
    check_read(reg_address("STATUS"), 32'h21, "STATUS with replay running");
    replay_active = 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Interrupts
  // ----------------------------------------------------------------------------

  task automatic test_irq();
    logic [15:0] status_address;
    logic [15:0] enable_address;
    status_address = reg_address("IRQ_STATUS");
    enable_address = reg_address("IRQ_ENABLE");

    // Init done was raised at the end of the walk
    check_read(status_address, 32'h1, "IRQ_STATUS after init");
    if (irq) begin
      $error("irq asserted while disabled");
      errors++;
    end
    apb_write(enable_address, 32'hF);
    #1;
    if (!irq) begin
      $error("irq low with init done pending and enabled");
      errors++;
    end
    apb_write(status_address, 32'h1);
    #1;
    if (irq) begin
      $error("irq still high after clear");
      errors++;
    end

    // Every source
    port_failed[2] = 1'b1;
    @(negedge clk);
    journal_stopped = 1'b1;
    @(negedge clk);
    replay_divergence = 1'b1;
    @(negedge clk);
    replay_divergence = 1'b0;
    @(negedge clk);
    check_read(status_address, 32'hE, "IRQ_STATUS after sources");
    check_read(reg_address("STATUS"), 32'h0B, "STATUS with stopped and diverged");
    check_read(reg_address("PORT_FAILED"), 32'h4, "PORT_FAILED");
    apb_write(status_address, 32'hE);
    check_read(status_address, 32'h0, "IRQ_STATUS cleared");
    journal_stopped = 1'b0;
    port_failed = '0;

    // A set and a clear of one bit in the same cycle leave it set
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = status_address;
    apb_req.pwdata  = 32'h2;
    apb_req.pstrb   = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    journal_stopped = 1'b1;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    check_read(status_address, 32'h2, "IRQ_STATUS set against clear");
    apb_write(status_address, 32'h2);
    check_read(status_address, 32'h0, "IRQ_STATUS clear after the race");

    // Enable masks each source
    apb_write(enable_address, 32'h4);
    port_failed[1] = 1'b1;
    @(negedge clk);
    #1;
    if (!irq) begin
      $error("port failed interrupt not raised");
      errors++;
    end
    apb_write(enable_address, 32'h0);
    #1;
    if (irq) begin
      $error("irq not masked");
      errors++;
    end

    // Writing one to a port-failed bit clears that port
    clear_seen = '0;
    apb_write(reg_address("PORT_FAILED"), 32'h2);
    @(negedge clk);
    if (clear_seen != 4'h2) begin
      $error("port_fail_clear %b, expected 0010", clear_seen);
      errors++;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Mailbox
  // ----------------------------------------------------------------------------

  task automatic load_mailbox(output crl_frame_t frame);
    frame = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    frame.header.msg_type[7] = 1'b0;
    for (int word = 0; word < 8; word++) begin
      apb_write(16'(crl_reg_offset("MAILBOX_DATA0") + 4 * word), frame[32*word+:32]);
    end
  endtask

  localparam logic [7:0] RecordTypes[5] = '{8'h80, 8'h8D, 8'h8E, 8'hFE, 8'hFF};

  task automatic test_mailbox();
    crl_frame_t frames[3];
    logic [15:0] ctrl;
    ctrl = reg_address("MAILBOX_CTRL");
    ctl_ready = 1'b0;
    ctl_seen.delete();

    // The first frame moves to the control port, the second waits in the mailbox
    load_mailbox(frames[0]);
    apb_write(ctrl, 32'h1);
    load_mailbox(frames[1]);
    apb_write(ctrl, 32'h1);
    check_read(ctrl, 32'h2, "MAILBOX_CTRL full");
    check_read(reg_address("STATUS"), 32'h11, "STATUS mailbox full");
    load_mailbox(frames[2]);
    apb_write(ctrl, 32'h1, 1'b1);
    if (!ctl_valid || ctl_frame != frames[0]) begin
      $error("control port: valid %0d frame %h", ctl_valid, ctl_frame);
      errors++;
    end

    ctl_ready = 1'b1;
    repeat (4) @(negedge clk);
    ctl_ready = 1'b0;
    check_read(ctrl, 32'h0, "MAILBOX_CTRL drained");
    apb_write(ctrl, 32'h1);
    ctl_ready = 1'b1;
    repeat (4) @(negedge clk);
    if (ctl_seen.size() != 3 || ctl_seen[0] != frames[0] || ctl_seen[1] != frames[1] ||
        ctl_seen[2] != frames[2]) begin
      $error("control port carried %0d frames, not the three in order", ctl_seen.size());
      errors++;
    end

    // Type bytes of the journal's record tags are refused and never queued
    foreach (RecordTypes[index]) begin
      load_mailbox(frames[0]);
      apb_write(16'(crl_reg_offset("MAILBOX_DATA0")), {frames[0][31:8], RecordTypes[index]});
      apb_write(ctrl, 32'h1, 1'b1);
      check_read(ctrl, 32'h0, "MAILBOX_CTRL after a refused type");
    end
    repeat (4) @(negedge clk);
    if (ctl_seen.size() != 3) begin
      $error("control port carried a frame of a refused type");
      errors++;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Cancel-on-disconnect
  // ----------------------------------------------------------------------------

  // Reference lists: sessions of each port in order of definition
  int unsigned list[NumPorts][$];

  function automatic void model_define(int unsigned session, int unsigned port, logic enable);
    int where[$];
    int unsigned old_port;
    logic was_linked;
    was_linked = 1'b0;
    old_port   = 0;
    for (int candidate = 0; candidate < NumPorts; candidate++) begin
      where = list[candidate].find_first_index(item) with (item == session);
      if (where.size() != 0) begin
        was_linked = 1'b1;
        old_port   = candidate;
      end
    end
    if (was_linked && enable && port < NumPorts && old_port == port) return;
    if (was_linked) begin
      where = list[old_port].find_first_index(item) with (item == session);
      list[old_port].delete(where[0]);
    end
    if (enable && port < NumPorts) list[port].push_back(session);
  endfunction

  task automatic define(int unsigned session, int unsigned port, logic enable, logic cancel);
    model_define(session, port, enable);
    send_retire(session_beat(session, port, enable, cancel));
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_cod_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      quiet = cod_valid ? 0 : quiet + 1;
    end
  endtask

  int unsigned walked_sessions = 0;

  // Every session bound to the port is sent, whatever its cancel flag, because
  // ingress must sequence a session-down message for each of them
  task automatic check_walk(int unsigned port, string trigger);
    int unsigned expected[$];
    foreach (list[port][index]) expected.push_back(list[port][index]);
    if (cod_seen != expected) begin
      $error("%s walk of port %0d sent %p, expected %p", trigger, port, cod_seen, expected);
      errors++;
    end
    foreach (cod_port_seen[index]) begin
      if (cod_port_seen[index] != port) begin
        $error("%s walk of port %0d offered port %0d", trigger, port, cod_port_seen[index]);
        errors++;
      end
    end
    walked_sessions += cod_seen.size();
    cod_seen.delete();
    cod_port_seen.delete();
  endtask

  task automatic test_cod_walk();
    cod_ready_percent = 60;

    for (int round = 0; round < 6; round++) begin
      // Define, move and disable sessions
      repeat (40) begin
        define($urandom_range(0, NumSessions - 1), $urandom_range(0, NumPorts), 1'($urandom_range(
               0, 5) != 0), 1'($urandom_range(0, 3) != 0));
      end
      wait_cod_quiet();
      cod_seen.delete();
      cod_port_seen.delete();

      // A failing port and an idle port
      for (int port = 0; port < NumPorts; port++) begin
        port_failed[port] = 1'b1;
        @(negedge clk);
        wait_cod_quiet();
        check_walk(port, "failed");
        port_failed[port] = 1'b0;
        port_idle[port]   = 1'b1;
        @(negedge clk);
        port_idle[port] = 1'b0;
        wait_cod_quiet();
        check_walk(port, "idle");
      end
    end

    $display("walks sent %0d sessions", walked_sessions);
    if (walked_sessions == 0) begin
      $error("no walk sent anything");
      errors++;
    end

    // Direct requests for a bound session, which carries its port, and for
    // an unbound one, which is dropped
    define(17, 2 % NumPorts, 1'b1, 1'b1);
    define(18, 0, 1'b0, 1'b1);
    wait_cod_quiet();
    cod_seen.delete();
    cod_port_seen.delete();
    apb_write(reg_address("COD_REQUEST"), 32'd17);
    wait_cod_quiet();
    apb_write(reg_address("COD_REQUEST"), 32'd18);
    wait_cod_quiet();
    if (cod_seen.size() != 1 || cod_seen[0] != 17 || cod_port_seen[0] != 2 % NumPorts) begin
      $error("direct requests sent sessions %p on ports %p, expected session 17 on port %0d",
             cod_seen, cod_port_seen, 2 % NumPorts);
      errors++;
    end
    cod_seen.delete();
    cod_port_seen.delete();
  endtask

  // Definitions arriving during a stalled walk. Every session left on the port
  // must be sent; a session that moved away and back can be sent twice. A
  // session defined again while its offer waits is dropped, so a redefined
  // session may be missing.
  task automatic test_cod_concurrent();
    int unsigned remaining[$];
    bit          redefined[int unsigned];
    for (int session = 0; session < NumSessions; session++) define(session, 0, 1'b0, 1'b0);
    for (int session = 0; session < 16; session++) define(session, 0, 1'b1, 1'b1);
    cod_ready_percent = 5;
    port_failed[0] = 1'b1;
    @(negedge clk);
    for (int index = 0; index < 8; index++) begin
      int unsigned session;
      session = $urandom_range(0, 15);
      redefined[session] = 1'b1;
      define(session, $urandom_range(0, 1), 1'b1, 1'b1);
      repeat ($urandom_range(5, 40)) @(negedge clk);
    end
    cod_ready_percent = 100;
    wait_cod_quiet();
    port_failed[0] = 1'b0;
    foreach (list[0][index]) remaining.push_back(list[0][index]);
    foreach (cod_seen[index]) begin
      if (cod_seen[index] >= 16) begin
        $error("concurrent walk sent session %0d, never on the port", cod_seen[index]);
        errors++;
      end
    end
    foreach (remaining[index]) begin
      int where[$];
      where = cod_seen.find_first_index(item) with (item == remaining[index]);
      if (where.size() == 0 && !redefined.exists(remaining[index])) begin
        $error("concurrent walk missed session %0d", remaining[index]);
        errors++;
      end
    end
    cod_seen.delete();
    cod_port_seen.delete();
  endtask

  // ----------------------------------------------------------------------------
  // Indicative requests
  // ----------------------------------------------------------------------------

  task automatic expect_indicatives(int unsigned expected[$], string what);
    int unsigned seen[$];
    foreach (ctl_seen[index]) begin
      crl_body_mass_t body;
      body = crl_body_mass_t'(ctl_seen[index].body);
      if (ctl_seen[index].header.msg_type != MsgIndicative) begin
        $error("%s: frame type %h on the control port", what, ctl_seen[index].header.msg_type);
        errors++;
      end
      seen.push_back(body.instrument);
    end
    if (seen != expected) begin
      $error("%s: indicative for %p, expected %p", what, seen, expected);
      errors++;
    end
    ctl_seen.delete();
    foreach (seen[index]) send_retire(indicative_beat(seen[index]));
  endtask

  // The retire beat that ends an indicative message
  function automatic crl_retire_t indicative_beat(int unsigned instrument);
    crl_retire_t    beat;
    crl_body_mass_t body;
    body                       = '0;
    body.instrument            = 16'(instrument);
    beat                       = '0;
    beat.frame.header.msg_type = MsgIndicative;
    beat.frame.body            = body;
    beat.result.kind           = ResIndicative;
    beat.result.instrument     = 10'(instrument);
    beat.first                 = 1'b1;
    beat.last                  = 1'b1;
    return beat;
  endfunction

  task automatic test_indicative();
    crl_frame_t frame;
    ctl_ready = 1'b1;
    ctl_seen.delete();
    send_retire(result_beat(ResState, 1, StateCall));
    send_retire(result_beat(ResState, 3, StateCall));
    send_retire(result_beat(ResState, 5, StateCall));
    send_retire(result_beat(ResState, 7, StateContinuous));
    send_retire(result_beat(ResPlace, 3, StateClosed));
    send_retire(result_beat(ResFill, 1, StateClosed));
    send_retire(result_beat(ResPlace, 7, StateClosed));
    send_retire(result_beat(ResCancel, 9, StateClosed));
    apb_write(reg_address("INDICATIVE"), 32'd300);
    repeat (320) @(negedge clk);
    expect_indicatives('{1, 3}, "first interval");
    repeat (300) @(negedge clk);
    expect_indicatives('{}, "quiet interval");

    send_retire(result_beat(ResReduce, 5, StateClosed));
    send_retire(result_beat(ResUnlink, 1, StateClosed));
    send_retire(result_beat(ResState, 3, StateContinuous));
    send_retire(result_beat(ResPlace, 3, StateClosed));
    repeat (300) @(negedge clk);
    expect_indicatives('{1, 5}, "second interval");

    // Mailbox frames go first
    ctl_ready = 1'b0;
    send_retire(result_beat(ResPlace, 1, StateClosed));
    send_retire(result_beat(ResPlace, 5, StateClosed));
    repeat (300) @(negedge clk);
    load_mailbox(frame);
    apb_write(reg_address("MAILBOX_CTRL"), 32'h1);
    ctl_ready = 1'b1;
    repeat (10) @(negedge clk);
    apb_write(reg_address("INDICATIVE"), 32'd0);
    if (ctl_seen.size() != 3 || ctl_seen[1] != frame) begin
      $error("mailbox frame not ahead of waiting indicative requests");
      errors++;
    end
    if (ctl_seen.size() == 3) ctl_seen.delete(1);
    expect_indicatives('{1, 5}, "third interval");

    // A change sequenced ahead of a queued indicative that retires after it
    // was queued is part of that indicative, so it asks for no second one
    apb_write(reg_address("INDICATIVE"), 32'd300);
    send_retire(result_beat(ResPlace, 3, StateClosed));
    send_retire(result_beat(ResState, 3, StateCall));
    repeat (320) @(negedge clk);
    if (ctl_seen.size() != 1) begin
      $error("late retire: %0d indicative frames, expected 1", ctl_seen.size());
      errors++;
    end
    ctl_seen.delete();
    send_retire(result_beat(ResPlace, 3, StateClosed));
    repeat (300) @(negedge clk);
    expect_indicatives('{}, "interval with the indicative still in flight");
    send_retire(indicative_beat(3));
    repeat (300) @(negedge clk);
    expect_indicatives('{}, "interval after the indicative retired");
    send_retire(result_beat(ResFill, 3, StateClosed));
    repeat (300) @(negedge clk);
    expect_indicatives('{3}, "interval after a newer change");
    apb_write(reg_address("INDICATIVE"), 32'd0);
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string       test;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test)) test = "control_registers";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    reset_inputs();
    repeat (4) @(negedge clk);
    release_reset_with_access();

    case (test)
      "control_first_cycle": begin
        // Registers are served during the walk; the mailbox and requests wait for ready
        check_reset_values();
        apb_write(reg_address("FUTURE_BOUND"), 32'd1234);
        check_read(reg_address("FUTURE_BOUND"), 32'd1234, "FUTURE_BOUND");
        apb_write(reg_address("MAILBOX_CTRL"), 32'h1, 1'b1);
        apb_write(reg_address("COD_REQUEST"), 32'd3, 1'b1);
        finish_init();
        check_read(reg_address("STATUS"), 32'h1, "STATUS after init");

        // Reset in the middle of traffic, then an access in the first cycle after it
        fork
          begin
            apb_write(reg_address("PORT_TIMEOUT"), 32'd77);
            apb_write(reg_address("IRQ_ENABLE"), 32'h3);
            apb_write(reg_address("RING_SIZE"), 32'd4096);
          end
          begin
            repeat (3) @(negedge clk);
            #3;
            rst_n = 1'b0;
          end
        join_any
        disable fork;
        reset_inputs();
        repeat (2) @(negedge clk);
        release_reset_with_access();
        check_reset_values();
        finish_init();
      end
      "control_registers": begin
        check_package_addresses();
        check_reset_values();
        finish_init();
        check_access_types();
      end
      "control_write_isolation": begin
        finish_init();
        check_isolation();
      end
      "control_pslverr": begin
        finish_init();
        check_unmapped();
      end
      "control_counters": begin
        finish_init();
        test_counters();
      end
      "control_irq": begin
        finish_init();
        test_irq();
      end
      "control_mailbox": begin
        finish_init();
        test_mailbox();
      end
      "control_cod_walk": begin
        finish_init();
        test_cod_walk();
        test_cod_concurrent();
      end
      "control_indicative": begin
        finish_init();
        test_indicative();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    repeat (10) @(negedge clk);
    $display("%s: done at cycle %0d", test, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
