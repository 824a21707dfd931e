// ============================================================================
// tb_crl_sequencer.sv
// Fair sequencer testbench with release rule model
// ============================================================================

module tb_crl_sequencer #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
);

  import crl_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumInputs = NumPorts + 1;
  localparam int unsigned ControlPort = NumPorts;
  localparam int unsigned TimeStep = 2;
  localparam int unsigned LagCycles = 8;
  localparam int unsigned StallLimit = 120;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned QueueDepth = 8;

  // --------------------------------------------------------------------------
  // Clock, reset and time
  // --------------------------------------------------------------------------

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic        [63:0] now_ns = 64'd100_000;
  logic        [63:0] time_target = '0;
  int unsigned        cycle = 0;
  int unsigned        errors = 0;
  int unsigned        seed = 1;
  string              test_name = "random";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_sequencer: watchdog expired at cycle %0d", cycle);
    end
  end

  // Time seen LagCycles cycles ago, the oldest time a watermark can lag to
  logic [63:0] time_history[LagCycles];

  always @(posedge clk) time_history[cycle%LagCycles] <= now_ns;

  // A test moves time forward by raising time_target
  always @(negedge clk) begin
    now_ns <= (time_target > now_ns + 64'(TimeStep)) ? time_target : now_ns + 64'(TimeStep);
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  crl_settings_t                  settings;
  logic            [NumPorts-1:0] port_valid;
  logic            [NumPorts-1:0] port_ready;
  crl_port_entry_t [NumPorts-1:0] port_entry;
  logic                           ctl_valid;
  logic                           ctl_ready;
  crl_frame_t                     ctl_frame;
  logic                           replay_valid;
  logic                           replay_ready;
  crl_seq_msg_t                   replay_msg;
  logic                           retire_msg;
  logic                           stop;
  logic                           release_valid;
  logic                           release_ready;
  crl_seq_msg_t                   release_msg;
  crl_events_t                    events;

  crl_sequencer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (now_ns),
      .settings_i     (settings),
      .port_valid_i   (port_valid),
      .port_ready_o   (port_ready),
      .port_entry_i   (port_entry),
      .ctl_valid_i    (ctl_valid),
      .ctl_ready_o    (ctl_ready),
      .ctl_frame_i    (ctl_frame),
      .replay_valid_i (replay_valid),
      .replay_ready_o (replay_ready),
      .replay_msg_i   (replay_msg),
      .retire_msg_i   (retire_msg),
      .stop_i         (stop),
      .release_valid_o(release_valid),
      .release_ready_i(release_ready),
      .release_o      (release_msg),
      .events_o       (events)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // One accepted entry. The effective timestamp depends on the watermark at
  // queue entry, which the model brackets between a low and a high value.
  typedef struct {
    crl_frame_t  frame;
    logic [63:0] low;
    logic [63:0] high;
    int unsigned accepted;
  } expect_t;

  expect_t            expected        [NumInputs] [$];
  logic        [63:0] latest_low      [NumInputs];
  logic        [63:0] latest_high     [NumInputs];
  logic        [63:0] last_effective  [NumInputs];
  logic        [63:0] last_raw        [NumInputs];
  logic        [63:0] skew_ns;
  logic        [63:0] last_key_stamp;
  int unsigned        last_key_rank;
  int unsigned        last_key_port;
  logic               any_release;
  logic        [63:0] next_gseq;
  int unsigned        next_rob;
  int unsigned        in_flight;
  int unsigned        released_total;
  int unsigned        released_from   [NumInputs];
  int unsigned        accepted_from   [NumInputs];
  int unsigned        late_seen;
  int unsigned        late_events;
  int unsigned        stall_cycles;
  logic               replay_expected;

  function automatic int unsigned rank_of(logic [63:0] stamp, int unsigned port);
    int unsigned base;
    base = 32'(stamp[5:0]) % NumInputs;
    return (port + NumInputs - base) % NumInputs;
  endfunction

  function automatic logic [63:0] max64(logic [63:0] a, logic [63:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [63:0] idle_at(logic [63:0] stamp);
    return (stamp > skew_ns) ? stamp - skew_ns : '0;
  endfunction

  task automatic model_reset();
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      expected[input_index].delete();
      latest_low[input_index]     = '0;
      latest_high[input_index]    = '0;
      last_effective[input_index] = '0;
      released_from[input_index]  = 0;
      accepted_from[input_index]  = 0;
    end
    any_release  = 1'b0;
    next_gseq    = 64'd1;
    next_rob     = 0;
    in_flight    = 0;
    stall_cycles = 0;
  endtask

  // Entry accepted by the sequencer
  task automatic model_accept(int unsigned input_index, crl_port_entry_t entry);
    expect_t        record;
    logic    [63:0] time_low;
    logic    [63:0] time_high;
    time_low  = time_history[(cycle + 1) % LagCycles];
    time_high = max64(now_ns + 64'(LagCycles * TimeStep), time_target);
    record.frame    = entry.frame;
    record.accepted = cycle;
    if (input_index == ControlPort) begin
      record.low  = now_ns - 64'(3 * TimeStep);
      record.high = now_ns;
    end else begin
      record.low = max64(entry.frame.timestamp, max64(latest_low[input_index], idle_at(time_low)));
      record.high =
          max64(entry.frame.timestamp, max64(latest_high[input_index], idle_at(time_high)));
      latest_low[input_index] = record.low;
      latest_high[input_index] = record.high;
    end
    if (!entry.heartbeat) begin
      expected[input_index].push_back(record);
      accepted_from[input_index]++;
    end
  endtask

  // Released message
  task automatic model_release(crl_seq_msg_t message);
    crl_seq_flags_t        flags;
    int unsigned           port;
    int unsigned           rank;
    expect_t               record;
    logic           [63:0] stamp;
    crl_frame_t            seen;

    flags = crl_seq_flags_t'(message.frame.header.flags);
    port  = 32'(flags.port);
    stamp = message.frame.timestamp;

    if (message.gseq != next_gseq) begin
      $error("release gseq %0d, expected %0d", message.gseq, next_gseq);
      errors++;
    end
    next_gseq = message.gseq + 1;
    if (32'(message.rob_index) != next_rob) begin
      $error("release rob index %0d, expected %0d", message.rob_index, next_rob);
      errors++;
    end
    next_rob = (next_rob + 1) % Cfg.MaxInFlight;
    in_flight++;
    if (in_flight > Cfg.MaxInFlight) begin
      $error("%0d messages in flight, at most %0d allowed", in_flight, Cfg.MaxInFlight);
      errors++;
    end

    if (flags.replayed != replay_expected) begin
      $error("release replayed flag %b, expected %b", flags.replayed, replay_expected);
      errors++;
    end
    if (replay_expected) begin
      return;
    end

    if (port >= NumInputs || expected[port].size() == 0) begin
      $error("release from port %0d, which has nothing pending", port);
      errors++;
      return;
    end
    record = expected[port].pop_front();
    released_from[port]++;
    released_total++;

    // Frame content, effective timestamp and late flag
    seen = message.frame;
    seen.header.flags = record.frame.header.flags;
    seen.timestamp = record.frame.timestamp;
    if (seen != record.frame) begin
      $error("port %0d: released frame %h, expected %h", port, seen, record.frame);
      errors++;
    end
    if (port == ControlPort) begin
      if (stamp < record.low || stamp > record.high || flags.late) begin
        $error("control frame stamped %0d late %b, expected %0d..%0d", stamp, flags.late,
               record.low, record.high);
        errors++;
      end
    end else begin
      if (stamp < record.low || stamp > record.high) begin
        $error("port %0d: effective timestamp %0d outside %0d..%0d (raw %0d, taken at %0d)", port,
               stamp, record.low, record.high, record.frame.timestamp, record.accepted);
        errors++;
      end
      if (flags.late != (stamp > record.frame.timestamp)) begin
        $error("port %0d: late flag %b with raw %0d and effective %0d", port, flags.late,
               record.frame.timestamp, stamp);
        errors++;
      end
      if (flags.late) late_seen++;
    end
    if (stamp < last_effective[port]) begin
      $error("port %0d: effective timestamp %0d below the previous %0d", port, stamp,
             last_effective[port]);
      errors++;
    end
    last_effective[port] = stamp;
    latest_low[port] = max64(latest_low[port], stamp);

    // Release order by (timestamp, rank)
    rank = rank_of(stamp, port);
    if (any_release) begin
      if (stamp < last_key_stamp || stamp == last_key_stamp && rank < last_key_rank ||
          stamp == last_key_stamp && rank == last_key_rank && port != last_key_port) begin
        $error("release (%0d, rank %0d, port %0d) after (%0d, rank %0d, port %0d)", stamp, rank,
               port, last_key_stamp, last_key_rank, last_key_port);
        errors++;
      end
    end
    any_release    = 1'b1;
    last_key_stamp = stamp;
    last_key_rank  = rank;
    last_key_port  = port;

    // Every input with nothing pending must have passed the timestamp
    for (int unsigned other = 0; other < NumInputs; other++) begin
      logic [63:0] mark_high;
      if (other == port || expected[other].size() != 0) continue;
      mark_high = (other == ControlPort) ? now_ns : max64(latest_high[other], idle_at(now_ns));
      if (mark_high <= stamp) begin
        $error("released %0d from port %0d while empty input %0d has watermark %0d at most", stamp,
               port, other, mark_high);
        errors++;
      end
    end
  endtask

  // A release must follow once the smallest message is surely due
  function automatic logic surely_due();
    logic [63:0] smallest;
    logic        found;
    found    = 1'b0;
    smallest = '1;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      if (expected[input_index].size() != 0) begin
        found = 1'b1;
        if (expected[input_index][0].high < smallest) smallest = expected[input_index][0].high;
      end
    end
    if (!found) return 1'b0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      logic [63:0] mark_low;
      if (expected[input_index].size() != 0) continue;
      mark_low = (input_index == ControlPort) ? time_history[(cycle+1)%LagCycles] :
          max64(latest_low[input_index], idle_at(time_history[(cycle+1)%LagCycles]));
      if (mark_low <= smallest) return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  crl_port_entry_t                 send_queue       [NumInputs] [$];
  crl_seq_msg_t                    replay_queue     [        $];
  int unsigned                     retire_due       [        $];
  logic                            retire_enable;
  int unsigned                     retire_delay_min;
  int unsigned                     retire_delay_max;
  int unsigned                     send_gap;
  int unsigned                     ready_percent;
  logic            [NumInputs-1:0] input_valid;
  logic            [NumInputs-1:0] input_ready;
  logic            [NumInputs-1:0] input_taken;
  logic                            replay_taken;
  crl_port_entry_t                 input_entry      [NumInputs];

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_wires
    assign port_valid[port]  = input_valid[port];
    assign port_entry[port]  = input_entry[port];
    assign input_ready[port] = port_ready[port];
  end
  assign ctl_valid                = input_valid[ControlPort];
  assign ctl_frame                = input_entry[ControlPort].frame;
  assign input_ready[ControlPort] = ctl_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      input_valid   <= '0;
      replay_valid  <= 1'b0;
      retire_msg    <= 1'b0;
      release_ready <= 1'b0;
    end else begin
      for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
        if (!input_valid[input_index] || input_taken[input_index]) begin
          if (send_queue[input_index].size() != 0 && (send_gap == 0 || $urandom_range(
                  send_gap
              ) == 0)) begin
            input_valid[input_index] <= 1'b1;
            input_entry[input_index] <= send_queue[input_index].pop_front();
          end else begin
            input_valid[input_index] <= 1'b0;
          end
        end
      end
      if (!replay_valid || replay_taken) begin
        replay_valid <= (replay_queue.size() != 0);
        if (replay_queue.size() != 0) replay_msg <= replay_queue.pop_front();
      end
      retire_msg <= retire_enable && retire_due.size() != 0 && retire_due[0] <= cycle;
      if (retire_enable && retire_due.size() != 0 && retire_due[0] <= cycle) begin
        void'(retire_due.pop_front());
      end
      release_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    input_taken  <= input_valid & input_ready & {NumInputs{rst_n}};
    replay_taken <= replay_valid & replay_ready & rst_n;
    if (rst_n) begin
      for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
        if (input_valid[input_index] && input_ready[input_index]) begin
          model_accept(input_index, input_entry[input_index]);
        end
      end
      if (retire_msg) begin
        if (in_flight == 0) begin
          $error("retire with nothing in flight");
          errors++;
        end else begin
          in_flight--;
        end
      end
      if (events.late_frame) late_events++;
      if (release_valid && release_ready) begin
        model_release(release_msg);
        retire_due.push_back(cycle + $urandom_range(retire_delay_max, retire_delay_min));
        stall_cycles = 0;
      end else if (!surely_due()) begin
        stall_cycles = 0;
      end else if (release_ready && !stop && in_flight < Cfg.MaxInFlight && !replay_expected) begin
        stall_cycles++;
        if (stall_cycles > StallLimit) begin
          $error("no release for %0d cycles while a message is due", stall_cycles);
          errors++;
          stall_cycles = 0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  function automatic crl_frame_t random_frame(int unsigned port, logic [63:0] stamp);
    crl_frame_t frame;
    frame.header.msg_type    = (port == ControlPort) ? 8'(MsgInstDefine) : 8'(MsgNewOrder);
    frame.header.flags       = '0;
    frame.header.session     = 16'($urandom);
    frame.header.session_seq = $urandom;
    frame.timestamp          = stamp;
    frame.body               = {$urandom, $urandom, $urandom, $urandom};
    return frame;
  endfunction

  // Queue a message or heartbeat; raw timestamps never fall on one port
  task automatic send(int unsigned port, logic [63:0] stamp, logic heartbeat = 1'b0);
    crl_port_entry_t entry;
    if (port != ControlPort && stamp < last_raw[port]) stamp = last_raw[port];
    last_raw[port]  = stamp;
    entry.heartbeat = heartbeat;
    entry.frame     = random_frame(port, stamp);
    send_queue[port].push_back(entry);
  endtask

  function automatic int unsigned pending_total();
    int unsigned total;
    total = 0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      total += expected[input_index].size() + send_queue[input_index].size();
      total += input_valid[input_index];
    end
    return total;
  endfunction

  // Move time past every queued stamp and wait for the sequencer to drain
  task automatic drain(int unsigned limit = 20000);
    int unsigned waited;
    logic [63:0] highest;
    waited = 0;
    while (pending_total() != 0 && waited < limit) begin
      highest = '0;
      for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
        if (last_raw[input_index] > highest) highest = last_raw[input_index];
      end
      if (now_ns < highest + skew_ns + 64'd64 && waited > 200) begin
        time_target = highest + skew_ns + 64'd64;
      end
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (pending_total() != 0) begin
      $error("%0d messages still pending after %0d cycles", pending_total(), limit);
      errors++;
    end
  endtask

  // Reset rises just after a clock edge, so the next edge is the first one
  // out of reset and sees whatever the drivers put up in the cycle before.
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      send_queue[input_index].delete();
    end
    replay_queue.delete();
    retire_due.delete();
    repeat (3) @(negedge clk);
    model_reset();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned percent, int unsigned ahead,
                                int unsigned behind);
    repeat (cycles) begin
      @(negedge clk);
      for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
        // port 1 sends rarely, so its stamps can fall behind the idle bound
        int unsigned chance;
        chance = (input_index == 1) ? percent / 40 : percent;
        if ($urandom_range(999) < chance && send_queue[input_index].size() < 4) begin
          logic [63:0] stamp;
          stamp = now_ns + 64'($urandom_range(ahead)) - 64'($urandom_range(behind));
          // half of port 1 stamps are behind time_i - skew and must come out late
          if (input_index == 1 && $urandom_range(1) == 0) begin
            stamp = idle_at(now_ns) - 64'($urandom_range(300));
          end
          send(input_index, stamp, (input_index != ControlPort) && ($urandom_range(7) == 0));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_random();
    random_traffic(3000, 40, 400, 200);

    // reset in mid-traffic, with an entry on every input in the first cycle;
    // the sequencer takes nothing in that cycle and every entry after it
    send_gap = 0;
    apply_reset();
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      send(input_index, now_ns);
    end
    @(negedge clk);
    if (port_ready != '0 || ctl_ready) begin
      $error("first cycle after reset: inputs ready");
      errors++;
    end
    repeat (4) @(posedge clk);
    if (accepted_from[0] != 1 || accepted_from[ControlPort] != 1) begin
      $error("after reset: entries not taken");
      errors++;
    end
    send_gap = 1;
    random_traffic(3000, 40, 400, 200);
    drain();
  endtask

  task automatic test_equal_stamps();
    logic [63:0] stamp;
    for (int unsigned round = 0; round < 40; round++) begin
      stamp = now_ns + 64'd300 + 64'(round);
      for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
        if ($urandom_range(2) != 0) send(input_index, stamp);
      end
      repeat (6) @(negedge clk);
    end
    drain();
  endtask

  task automatic test_idle_release();
    logic [63:0] stamp;
    int unsigned released_before;
    stamp = now_ns + 64'd2000;
    released_before = released_total;
    send(0, stamp);
    while (now_ns < stamp + skew_ns - 64'd4) begin
      @(posedge clk);
      if (released_total != released_before) begin
        $error("silent ports: release at time %0d released_before the idle bound passed %0d",
               now_ns, stamp);
        errors++;
        break;
      end
    end
    repeat (StallLimit) @(posedge clk);
    if (released_total != released_before + 1) begin
      $error("silent ports: message at %0d not released by time %0d", stamp, now_ns);
      errors++;
    end
    drain();
  endtask

  task automatic test_late_frame();
    // Port 0 sends below time_i - skew, the others on time
    for (int unsigned round = 0; round < 30; round++) begin
      send(0, idle_at(now_ns) - 64'd500);
      send(1 + round % (NumPorts - 1), now_ns + 64'd50);
      repeat (10) @(negedge clk);
    end
    drain();
    if (late_seen == 0 || late_events != late_seen) begin
      $error("late frames: %0d released late, %0d late events", late_seen, late_events);
      errors++;
    end
  endtask

  task automatic test_full_queue();
    int unsigned accepted;
    ready_percent = 0;
    for (int unsigned count = 0; count < 40; count++) send(0, now_ns + 64'(count));
    repeat (400) @(posedge clk);
    accepted = accepted_from[0];
    if (port_ready[0] || accepted < QueueDepth || accepted > QueueDepth + 12) begin
      $error("full queue: ready %b after %0d accepted", port_ready[0], accepted);
      errors++;
    end
    ready_percent = 100;
    drain();
  endtask

  task automatic test_full_reorder_buffer();
    retire_enable = 1'b0;
    for (int unsigned count = 0; count < 3 * Cfg.MaxInFlight; count++) begin
      send(count % NumPorts, now_ns - 64'd100 + 64'(count));
    end
    repeat (1500) @(posedge clk);
    if (released_total != Cfg.MaxInFlight) begin
      $error("reorder buffer full: %0d released without retire, expected %0d", released_total,
             Cfg.MaxInFlight);
      errors++;
    end
    retire_enable = 1'b1;
    drain();
  endtask

  task automatic test_far_future();
    int unsigned released_before;
    int unsigned sent;
    logic [63:0] far;
    far = now_ns + 64'd1_000_000;
    send(0, far);
    released_before = released_total;
    sent = 0;
    for (int unsigned round = 0; round < 200; round++) begin
      for (int unsigned input_index = 1; input_index < NumPorts; input_index++) begin
        if ($urandom_range(2 * NumPorts) == 0) begin
          send(input_index, now_ns + 64'($urandom_range(200)));
          sent++;
        end
      end
      repeat (4) @(negedge clk);
    end
    repeat (1500) @(posedge clk);
    if (released_from[0] != 0 || released_total - released_before != sent) begin
      $error("far future: %0d released from port 0, %0d of %0d from the others", released_from[0],
             released_total - released_before, sent);
      errors++;
    end
    drain();
    if (released_from[0] != 1) begin
      $error("far future frame not released after time passed it");
      errors++;
    end
  endtask

  task automatic test_stop();
    int unsigned released_before;
    stop = 1'b1;
    repeat (10) @(posedge clk);
    released_before = released_total;
    random_traffic(300, 50, 100, 100);
    if (released_total != released_before) begin
      $error("stop: %0d released while stopped", released_total - released_before);
      errors++;
    end
    stop = 1'b0;
    drain();
  endtask

  task automatic test_replay();
    crl_seq_msg_t message;
    logic [63:0] base;
    settings.replay_mode = 1'b1;
    replay_expected = 1'b1;
    base = 64'h0000_0001_FFFF_FFF0;
    for (int unsigned count = 0; count < 40; count++) begin
      message.gseq      = base + 64'(count);
      message.rob_index = '0;
      message.frame     = random_frame(0, now_ns);
      replay_queue.push_back(message);
    end
    next_gseq = base;
    repeat (400) @(posedge clk);
    settings.replay_mode = 1'b0;
    replay_expected = 1'b0;
    random_traffic(500, 30, 300, 100);
    drain();
    if (next_gseq < base + 64'd41) begin
      $error("replay: gseq did not continue from the replayed stream");
      errors++;
    end
  endtask

  task automatic test_release_rate();
    int unsigned start_count;
    int unsigned start_cycle;
    int unsigned releases;
    real         interval;
    retire_delay_min = 12;
    retire_delay_max = 12;
    // Stamps sit inside the skew window, so every gateway queue stays busy
    for (int unsigned round = 0; round < 600; round++) begin
      @(negedge clk);
      for (int unsigned input_index = 0; input_index < NumPorts; input_index++) begin
        if (send_queue[input_index].size() < 3) begin
          send(input_index, now_ns - 64'd5000 + 64'($urandom_range(20)));
        end
      end
      if (round == 200) begin
        start_count = released_total;
        start_cycle = cycle;
      end
    end
    releases = released_total - start_count;
    interval = real'(cycle - start_cycle) / real'(releases);
    $display("MEASURED seq_release_interval_%0d %0.2f", NumInputs, interval);
    if (interval > 4.0) begin
      $error("release interval %0.2f cycles, target 4", interval);
      errors++;
    end
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));

    settings = '0;
    skew_ns  = 64'd1000;
    void'($value$plusargs("skew=%d", skew_ns));
    settings.skew_ns = 14'(skew_ns);
    stop             = 1'b0;
    retire_enable    = 1'b1;
    retire_delay_min = 4;
    retire_delay_max = 40;
    send_gap         = 1;
    ready_percent    = 80;
    replay_expected  = 1'b0;
    late_seen        = 0;
    late_events      = 0;
    released_total   = 0;
    for (int unsigned input_index = 0; input_index < NumInputs; input_index++) begin
      last_raw[input_index] = '0;
    end
    model_reset();
    if (test_name == "release_rate") begin
      send_gap         = 0;
      ready_percent    = 100;
      skew_ns          = 64'd10000;
      settings.skew_ns = 14'(skew_ns);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (test_name)
      "random":       test_random();
      "equal_stamps": test_equal_stamps();
      "idle_release": test_idle_release();
      "late_frame":   test_late_frame();
      "full_queue":   test_full_queue();
      "full_rob":     test_full_reorder_buffer();
      "far_future":   test_far_future();
      "stop":         test_stop();
      "replay":       test_replay();
      "release_rate": test_release_rate();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    if (released_total == 0 && test_name != "replay") begin
      $error("nothing was released");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_sequencer: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
