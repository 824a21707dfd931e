// ============================================================================
// tb_crl_journal.sv
// Unit testbench of the reorder buffer and journal writer
// ============================================================================

module tb_crl_journal #(
    parameter int unsigned MaxInFlight = crl_pkg::CfgDefault.MaxInFlight
);

  import crl_pkg::*;

  function automatic crl_cfg_t unit_cfg();
    crl_cfg_t cfg;
    cfg             = CfgDefault;
    cfg.MaxInFlight = MaxInFlight;
    return cfg;
  endfunction

  localparam crl_cfg_t Cfg = unit_cfg();
  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned OpLatency = 8;
  localparam int unsigned ParkOps = 2;
  localparam int unsigned UnitBytes = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageUnits = PageBytes / UnitBytes;
  localparam int unsigned InputUnits = 2;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned FlushBound = 34;
  localparam int unsigned ReadsPerCycle = 4;
  localparam int unsigned ResetRounds = 2;

  // The writer may stop with up to 64 bytes free and must never fill the
  // last 16 bytes.
  localparam int unsigned FullMargin = 96;
  localparam int unsigned MinFree = 16;

  // How the chosen replayed message departs from the journal
  typedef enum {
    DivergeChanged,
    DivergeExtra,
    DivergeMissing
  } diverge_e;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_journal: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("tb_crl_journal: %s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Test settings
  // --------------------------------------------------------------------------

  string              test_name = "journal_random";
  int unsigned        seed = 1;
  int unsigned        messages = 3000;
  int unsigned        front_latency = 10;
  int unsigned        release_pct = 60;
  int unsigned        front_pct = 30;
  int unsigned        long_pct = 10;
  int unsigned        long_results = 12;
  int unsigned        short_results = 2;
  int unsigned        op_pct = 90;
  int unsigned        ready_pct = 80;
  int unsigned        read_pct = 70;
  int unsigned        aw_stall = 20;
  int unsigned        w_stall = 20;
  int unsigned        b_stall = 20;
  int unsigned        error_rate = 10;
  logic               error_force = 1'b0;
  bit                 sparse = 1'b0;
  bit                 reader_paused = 1'b0;
  bit                 reader_off = 1'b0;
  logic        [63:0] ring_base = 64'h0000_0002_FFFF_8000;
  logic        [31:0] ring_size = 32'h0001_0000;
  logic        [ 7:0] retry_limit = 8'd8;
  logic               retry_resume = 1'b0;
  logic               replay_mode = 1'b0;
  logic               replay_outputs = 1'b0;
  logic               replay_start = 1'b0;
  logic        [31:0] replay_begin = '0;
  logic        [31:0] replay_end = '0;
  int unsigned        release_limit = 0;
  int unsigned        diverge_gseq = 0;
  diverge_e           diverge_kind = DivergeChanged;
  bit                 replay_wrap = 1'b0;
  int unsigned        halt_bound = 0;
  logic               read_error = 1'b0;
  logic        [63:0] replay_first = 64'd1;
  int unsigned        page_read_delay = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("messages=%d", messages));
    void'($urandom(seed));
    unique case (test_name)
      "journal_random": ;
      "journal_error_retry": begin
        error_rate  = 150;
        retry_limit = 8'd16;
      end
      "journal_retry_limit": begin
        error_rate  = 0;
        retry_limit = 8'd3;
      end
      "journal_ring_full": begin
        ring_base = 64'h0000_0000_4000_0000;
        ring_size = 32'h0000_1000;
        ready_pct = 100;
        aw_stall  = 0;
        w_stall   = 0;
        b_stall   = 0;
      end
      "journal_partial_flush": begin
        messages   = 200;
        sparse     = 1'b1;
        aw_stall   = 0;
        w_stall    = 0;
        b_stall    = 0;
        error_rate = 0;
        ready_pct  = 100;
      end
      "journal_reset": begin
        front_latency = 1;
      end
      "journal_page_boundary": begin
        ring_base = 64'h0000_0001_FFFF_F000;
        ring_size = 32'h0000_2000;
      end
      "journal_long_message": begin
        messages     = 600;
        long_pct     = 20;
        long_results = 100;
        ready_pct    = 15;
      end
      "journal_replay": begin
        ring_size = 32'h0004_0000;
      end
      "journal_replay_read_error": begin
        ring_size      = 32'h0004_0000;
        replay_outputs = 1'b1;
      end
      "journal_replay_wrap": begin
        ring_size   = 32'h0000_4000;
        replay_wrap = 1'b1;
      end
      "journal_replay_divergence": begin
        ring_size      = 32'h0004_0000;
        replay_outputs = 1'b1;
      end
      "journal_replay_extra": begin
        ring_size    = 32'h0004_0000;
        diverge_kind = DivergeExtra;
      end
      "journal_replay_missing": begin
        ring_size    = 32'h0004_0000;
        diverge_kind = DivergeMissing;
      end
      "journal_replay_slow_read": begin
        ring_size       = 32'h0004_0000;
        front_pct       = 60;
        page_read_delay = 300;
      end
      "journal_measure": begin
        messages      = 4000;
        release_pct   = 100;
        front_pct     = 50;
        long_pct      = 0;
        short_results = 1;
        op_pct        = 100;
        ready_pct     = 100;
        read_pct      = 100;
        aw_stall      = 0;
        w_stall       = 0;
        b_stall       = 0;
        error_rate    = 0;
      end
      default:          $fatal(1, "tb_crl_journal: unknown test %s", test_name);
    endcase
    release_limit = messages;
    if (test_name == "journal_replay" || test_name == "journal_replay_divergence" ||
        test_name == "journal_replay_wrap" || test_name == "journal_replay_read_error" ||
        test_name == "journal_replay_slow_read" || test_name == "journal_replay_extra" ||
        test_name == "journal_replay_missing") begin
      release_limit = messages / 2;
      if (test_name == "journal_replay_divergence" || test_name == "journal_replay_extra") begin
        diverge_gseq = release_limit / 2;
      end
      // A result missing from the last message is found only at the end of the range
      if (test_name == "journal_replay_missing") diverge_gseq = release_limit;
    end
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  crl_settings_t              settings;
  logic                       ready;
  logic                       rob_valid;
  crl_rob_entry_t             rob_entry;
  logic                       result_valid;
  crl_rob_result_t            result;
  logic                       result_stall;
  logic            [RobW-1:0] rob_head;
  logic                       retire_msg;
  logic                       retire_valid;
  logic                       retire_ready;
  crl_retire_t                retire;
  crl_axi_req_t               axi_req;
  crl_axi_rsp_t               axi_rsp;
  logic            [    31:0] write_ptr;
  logic            [    31:0] commit_ptr;
  logic            [    31:0] commit_units;
  logic                       stopped;
  logic                       replay_valid;
  logic                       replay_ready;
  crl_seq_msg_t               replay_msg;
  logic                       suppress;
  logic                       replay_active;
  logic                       replay_divergence;
  logic            [    63:0] replay_seq;
  crl_events_t                events;
  logic            [    63:0] time_now;
  logic            [    31:0] host_read_ptr;

  assign time_now = 64'(cycle);

  always_comb begin
    settings                = '0;
    settings.ring_base      = ring_base;
    settings.ring_size      = ring_size;
    settings.host_read_ptr  = host_read_ptr;
    settings.retry_limit    = retry_limit;
    settings.retry_resume   = retry_resume;
    settings.replay_mode    = replay_mode;
    settings.replay_outputs = replay_outputs;
    settings.replay_start   = replay_start;
    settings.replay_begin   = replay_begin;
    settings.replay_end     = replay_end;
  end

  crl_journal #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .time_i             (time_now),
      .ready_i            (ready),
      .settings_i         (settings),
      .rob_valid_i        (rob_valid),
      .rob_entry_i        (rob_entry),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .result_stall_o     (result_stall),
      .rob_head_o         (rob_head),
      .retire_msg_o       (retire_msg),
      .retire_valid_o     (retire_valid),
      .retire_ready_i     (retire_ready),
      .retire_o           (retire),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .write_ptr_o        (write_ptr),
      .commit_ptr_o       (commit_ptr),
      .commit_units_o     (commit_units),
      .stopped_o          (stopped),
      .replay_valid_o     (replay_valid),
      .replay_ready_i     (replay_ready),
      .replay_msg_o       (replay_msg),
      .suppress_o         (suppress),
      .replay_active_o    (replay_active),
      .replay_divergence_o(replay_divergence),
      .replay_seq_o       (replay_seq),
      .events_o           (events)
  );

  int unsigned host_bursts;
  int unsigned host_beats;
  int unsigned host_errors;
  int unsigned host_protocol_errors;

  tb_crl_journal_host u_host (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axi_req_i        (axi_req),
      .axi_rsp_o        (axi_rsp),
      .ring_base_i      (ring_base),
      .ring_size_i      (ring_size),
      .host_read_ptr_i  (host_read_ptr),
      .aw_stall_i       (aw_stall),
      .w_stall_i        (w_stall),
      .b_stall_i        (b_stall),
      .page_read_delay_i(page_read_delay),
      .error_rate_i     (error_rate),
      .error_force_i    (error_force),
      .read_error_i     (read_error),
      .bursts_o         (host_bursts),
      .beats_o          (host_beats),
      .errors_o         (host_errors),
      .protocol_errors_o(host_protocol_errors)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  class message_c;
    logic        [    63:0] gseq;
    logic        [RobW-1:0] rob_index;
    crl_frame_t             frame;
    bit                     complete;
    int unsigned            issued;
    crl_result_t            results   [$];
  endclass

  typedef struct packed {
    logic         input_record;
    logic [63:0]  gseq;
    logic [255:0] data;
  } record_t;

  localparam crl_msg_type_e MessageTypes[8] = '{
      MsgNewOrder,
      MsgCancel,
      MsgModify,
      MsgMassCancel,
      MsgInstDefine,
      MsgTradingState,
      MsgSessionDefine,
      MsgRefPrice
  };

  message_c    retire_queue[$];
  message_c    front_queue [$];
  int unsigned front_due   [$];
  message_c    active      [$];
  record_t     ring_queue  [$];

  function automatic crl_result_t random_result(bit last);
    crl_result_t value;
    value = crl_result_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    value.kind = crl_res_kind_e'($urandom_range(int'(ResStep), int'(ResPlace)));
    value.flags.last = last;
    return value;
  endfunction

  function automatic logic [127:0] result_record(crl_result_t value);
    logic [127:0] record;
    record         = '0;
    record[7:0]    = 8'h80 | 8'(value.kind);
    record[15:8]   = value.reason;
    record[23:16]  = value.flags;
    record[63:32]  = value.order_id;
    record[95:64]  = value.price;
    record[127:96] = value.quantity;
    return record;
  endfunction

  // Message stream of the sequencer and front pipeline
  logic        [    63:0] next_gseq = 64'd1;
  logic        [RobW-1:0] next_index = '0;
  int unsigned            released = 0;
  int unsigned            in_flight = 0;
  int unsigned            retired = 0;
  int unsigned            replayed = 0;
  message_c               history                 [logic [63:0]];
  bit                     page_end_input          [logic [63:0]];
  int unsigned            split_front_rejects = 0;

  function automatic void release_message();
    message_c    message;
    int unsigned count;
    record_t     record;
    message = new();
    message.gseq = next_gseq;
    message.rob_index = next_index;
    message.frame = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    message.frame.header.msg_type = MessageTypes[$urandom_range(7)];
    message.complete = chance(front_pct);
    message.issued = 0;
    if (diverge_kind == DivergeMissing && 64'(diverge_gseq) == message.gseq) begin
      message.complete = 1'b0;
      count = 2;
    end else if (message.complete) begin
      count = 1;
    end else if (chance(long_pct)) begin
      count = (long_results > 12) ? long_results : $urandom_range(long_results, 3);
    end else begin
      count = $urandom_range(short_results, 1);
    end
    for (int k = 0; k < count; k++) begin
      message.results.push_back(random_result(k == count - 1));
    end

    record.input_record = 1'b1;
    record.gseq         = message.gseq;
    record.data         = message.frame;
    ring_queue.push_back(record);
    foreach (message.results[k]) begin
      record.input_record = 1'b0;
      record.data         = {128'b0, result_record(message.results[k])};
      ring_queue.push_back(record);
    end

    history[message.gseq] = message;
    next_gseq = next_gseq + 1;
    released++;
    issue_message(message);
  endfunction

  function automatic void issue_message(message_c message);
    retire_queue.push_back(message);
    front_queue.push_back(message);
    front_due.push_back(cycle + front_latency);
    next_index = (next_index == RobW'(Entries - 1)) ? '0 : next_index + 1'b1;
    in_flight++;
  endfunction

  // A replayed message runs again with the results it had live, except the
  // one chosen to diverge, whose first result comes out changed.
  function automatic void replay_message(crl_seq_msg_t injected);
    message_c original;
    message_c message;
    if (!history.exists(injected.gseq)) begin
      fail($sformatf("replay injected unknown gseq %0d", injected.gseq));
      return;
    end
    original = history[injected.gseq];
    if (injected.gseq != replay_first + 64'(replayed) || injected.frame != original.frame) begin
      fail($sformatf("replay message %0d does not match the journal", injected.gseq));
    end
    message           = new();
    message.gseq      = original.gseq;
    message.rob_index = next_index;
    message.frame     = original.frame;
    message.complete  = original.complete;
    message.issued    = 0;
    message.results   = original.results;
    if (page_end_input.exists(injected.gseq) && original.complete) begin
      split_front_rejects++;
    end
    if (64'(diverge_gseq) == injected.gseq) begin
      unique case (diverge_kind)
        DivergeChanged: message.results[0].price = ~message.results[0].price;
        DivergeExtra: begin
          message.results[$].flags.last = 1'b0;
          message.results.push_back(random_result(1'b1));
        end
        default: begin
          message.results.delete(message.results.size() - 1);
          message.results[$].flags.last = 1'b1;
        end
      endcase
    end
    replayed++;
    issue_message(message);
  endfunction

  // --------------------------------------------------------------------------
  // Front and book drivers
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned     due;
    crl_rob_result_t value;
  } op_t;

  op_t op_queue             [$];
  bit  stall_seen = 1'b0;
  bit  committed_all = 1'b1;

  always @(negedge clk) begin
    if (!rst_n) begin
      rob_valid    <= 1'b0;
      rob_entry    <= '0;
      replay_ready <= 1'b0;
      result_valid <= 1'b0;
      result       <= '0;
      retire_ready <= 1'b0;
    end else begin
      // Entry writes, at most one per cycle and in release order
      rob_valid <= 1'b0;
      if (front_queue.size() != 0 && front_due[0] <= cycle) begin
        message_c message;
        crl_rob_entry_t entry;
        message = front_queue.pop_front();
        void'(front_due.pop_front());
        entry           = '0;
        entry.rob_index = message.rob_index;
        entry.gseq      = message.gseq;
        entry.frame     = message.frame;
        entry.complete  = message.complete;
        if (message.complete) begin
          entry.result = message.results[0];
        end else begin
          active.push_back(message);
        end
        rob_valid <= 1'b1;
        rob_entry <= entry;
      end

      // Releases against the reorder buffer credits
      replay_ready <= replay_mode && in_flight < Entries && chance(ready_pct);
      if (ready && !replay_mode && released < release_limit && in_flight < Entries) begin
        if (sparse ? (in_flight == 0 && committed_all && cycle % 64 == 0) : chance(
                release_pct
            )) begin
          release_message();
        end
      end

      // Results leave the op pipeline in issue order
      result_valid <= 1'b0;
      if (op_queue.size() != 0 && op_queue[0].due <= cycle) begin
        op_t op;
        op = op_queue.pop_front();
        result_valid <= 1'b1;
        result       <= op.value;
      end

      // One op per slot. A message that is not the head runs two ops at
      // most, and the head stops while the pass-through asks for a stall.
      if (result_stall) begin
        stall_seen = 1'b1;
      end
      if (cycle % OpSlotCycles == 0 && chance(op_pct)) begin
        automatic int unsigned eligible[$];
        foreach (active[i]) begin
          if (active[i].rob_index == rob_head ? !result_stall : active[i].issued < ParkOps) begin
            eligible.push_back(i);
          end
        end
        if (eligible.size() != 0) begin
          int unsigned pick;
          op_t op;
          pick               = eligible[$urandom_range(eligible.size()-1)];
          op.due             = cycle + OpLatency;
          op.value.rob_index = active[pick].rob_index;
          op.value.result    = active[pick].results[active[pick].issued];
          op_queue.push_back(op);
          active[pick].issued++;
          if (active[pick].issued == active[pick].results.size()) begin
            active.delete(pick);
          end
        end
      end

      retire_ready <= chance(ready_pct);
    end
  end

  // --------------------------------------------------------------------------
  // Retire checker
  // --------------------------------------------------------------------------

  int unsigned            beat_index = 0;
  logic        [    31:0] expected_units = '0;
  logic        [RobW-1:0] expected_head = '0;
  int unsigned            retire_events = 0;
  int unsigned            retry_events = 0;
  int unsigned            mismatch_events = 0;

  typedef struct {
    logic [31:0] unit_count;
    int unsigned cycle;
  } durable_t;

  durable_t    durable_queue[$];
  int unsigned commit_latency_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (retire_valid && retire_ready) begin
        message_c message;
        if (retire_queue.size() == 0) begin
          fail("retire beat with no message expected");
        end else begin
          message = retire_queue[0];
          if (!replay_mode) begin
            expected_units += (beat_index == 0) ? 32'(InputUnits + 1) : 32'd1;
          end
          if (retire.gseq != message.gseq) begin
            fail($sformatf("retire gseq %0d, expected %0d", retire.gseq, message.gseq));
          end
          if (retire.frame != message.frame) begin
            fail($sformatf("retire frame mismatch at gseq %0d", message.gseq));
          end
          if (retire.result != message.results[beat_index]) begin
            fail($sformatf("retire result %0d mismatch at gseq %0d", beat_index, message.gseq));
          end
          if (retire.first != (beat_index == 0) ||
              retire.last != (beat_index == message.results.size() - 1)) begin
            fail($sformatf("retire first/last wrong at gseq %0d beat %0d", message.gseq, beat_index
                 ));
          end
          if (retire.journal_units != expected_units) begin
            fail($sformatf("journal_units %0d, expected %0d", retire.journal_units, expected_units
                 ));
          end
          if (retire.last) begin
            durable_t entry;
            entry.unit_count = expected_units;
            entry.cycle = cycle;
            durable_queue.push_back(entry);
            void'(retire_queue.pop_front());
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end

      if (replay_valid && replay_ready) begin
        replay_message(replay_msg);
      end
      if (suppress != (replay_mode && (!replay_outputs || replay_divergence))) begin
        fail("suppress_o does not follow the replay settings");
      end
      if (events.replay_mismatch) begin
        mismatch_events++;
      end

      if (retire_msg) begin
        in_flight--;
        retired++;
        expected_head = (expected_head == RobW'(Entries - 1)) ? '0 : expected_head + 1'b1;
        if (rob_head != expected_head) begin
          fail($sformatf("rob_head %0d, expected %0d", rob_head, expected_head));
        end
      end
      if (events.retire_msg != retire_msg) begin
        fail("retire_msg event differs from retire_msg_o");
      end
      if (events.retire_msg) begin
        retire_events++;
      end
      if (events.journal_retry) begin
        retry_events++;
      end

      while (durable_queue.size() != 0 && commit_units >= durable_queue[0].unit_count) begin
        int unsigned latency;
        latency = cycle - durable_queue[0].cycle;
        if (latency > commit_latency_max) begin
          commit_latency_max = latency;
        end
        void'(durable_queue.pop_front());
      end
      committed_all = (durable_queue.size() == 0);
    end
  end

  // --------------------------------------------------------------------------
  // Ring reader and checker
  // --------------------------------------------------------------------------

  logic [31:0] read_pos = '0;
  logic [55:0] record_count = '0;
  logic [63:0] last_input_gseq = '0;
  logic [63:0] last_header_time = '0;
  logic [31:0] units_parsed = '0;
  int unsigned headers = 0;
  int unsigned pads = 0;
  int unsigned wraps = 0;
  logic [31:0] max_used = '0;

  assign host_read_ptr = read_pos;

  function automatic logic [127:0] ring_unit(logic [31:0] offset);
    return u_host.unit_read(ring_base + 64'(offset));
  endfunction

  function automatic logic [31:0] ring_distance(logic [31:0] from, logic [31:0] to);
    return (to - from) & (ring_size - 1);
  endfunction

  function automatic void advance(int unsigned bytes);
    logic [31:0] next;
    next = (read_pos + bytes) & (ring_size - 1);
    if (next < read_pos) begin
      wraps++;
    end
    read_pos = next;
  endfunction

  // Reads one committed record at read_pos, or returns 0 when none is ready.
  function automatic bit read_record();
    logic    [ 31:0] available;
    logic    [  7:0] page_unit;
    logic    [127:0] low;
    logic    [127:0] high;
    record_t         expected;
    available = ring_distance(read_pos, commit_ptr);
    page_unit = read_pos[11:4];
    if (available == 0) begin
      return 0;
    end

    if (page_unit == 0) begin
      logic [63:0] expected_gseq;
      if (available < 2 * UnitBytes) begin
        fail("commit pointer inside a header");
        return 0;
      end
      low = ring_unit(read_pos);
      high = ring_unit(read_pos + UnitBytes);
      expected_gseq = (ring_queue.size() != 0 && ring_queue[0].input_record) ?
                      ring_queue[0].gseq : last_input_gseq + 1;
      if (low[7:0] != JrnHeaderTag || low[63:8] != record_count || low[127:64] != '0) begin
        fail($sformatf("bad header at 0x%0h: %032h", read_pos, low));
      end
      if (high[63:0] != expected_gseq) begin
        fail($sformatf("header gseq %0d, expected %0d", high[63:0], expected_gseq));
      end
      if (high[127:64] < last_header_time || high[127:64] > 64'(cycle)) begin
        fail($sformatf("header time %0d out of order", high[127:64]));
      end
      last_header_time = high[127:64];
      headers++;
      advance(2 * UnitBytes);
      return 1;
    end

    if (ring_queue.size() == 0) begin
      fail($sformatf("committed data at 0x%0h beyond the expected records", read_pos));
      return 0;
    end
    expected = ring_queue[0];

    if (page_unit == 8'(PageUnits - 1) && expected.input_record) begin
      low = ring_unit(read_pos);
      if (low[7:0] != JrnHeaderTag || low[63:8] != record_count || low[127:64] != '0) begin
        fail($sformatf("bad pad at 0x%0h: %032h", read_pos, low));
      end
      pads++;
      advance(UnitBytes);
      return 1;
    end

    if (expected.input_record) begin
      if (available < 2 * UnitBytes) begin
        fail("commit pointer inside an input record");
        return 0;
      end
      low  = ring_unit(read_pos);
      high = ring_unit(read_pos + UnitBytes);
      if ({high, low} !== expected.data) begin
        fail($sformatf("input record of gseq %0d wrong at 0x%0h", expected.gseq, read_pos));
      end
      // its results open the next page
      if (page_unit == 8'(PageUnits - InputUnits)) begin
        page_end_input[expected.gseq] = 1'b1;
      end
      last_input_gseq = expected.gseq;
      units_parsed += InputUnits;
      advance(2 * UnitBytes);
    end else begin
      low = ring_unit(read_pos);
      if (low !== expected.data[127:0]) begin
        fail($sformatf(
             "result record wrong at 0x%0h: %032h, expected %032h",
             read_pos,
             low,
             expected.data[127:0]
             ));
      end
      units_parsed += 1;
      advance(UnitBytes);
    end
    record_count++;
    void'(ring_queue.pop_front());
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !reader_off) begin
      logic [31:0] used;
      used = ring_distance(read_pos, write_ptr);
      if (used > max_used) begin
        max_used = used;
      end
      if (used > ring_size - MinFree) begin
        fail($sformatf(
             "write pointer 0x%0h too close to the read pointer 0x%0h", write_ptr, read_pos));
      end

      if (!reader_paused && chance(read_pct)) begin
        for (int i = 0; i < ReadsPerCycle; i++) begin
          if (!read_record()) begin
            break;
          end
        end
      end

      // A caught-up reader has seen every committed unit but part of one
      // input record, which may be split across bursts.
      if (read_pos == commit_ptr &&
          (commit_units < units_parsed || commit_units > units_parsed + 1)) begin
        fail($sformatf("commit_units %0d against %0d units read", commit_units, units_parsed));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  int unsigned retries_at_force;
  int unsigned lost = 0;
  bit          had_reset = 1'b0;
  int unsigned resets_seen = 0;

  // Everything in flight is gone after a reset, and the ring starts again at
  // offset 0 with gseq 1.
  function automatic void reset_models(bit keep_ring = 1'b0);
    lost += in_flight;
    in_flight = 0;
    resets_seen++;
    had_reset = 1'b1;
    retire_queue.delete();
    front_queue.delete();
    front_due.delete();
    active.delete();
    op_queue.delete();
    ring_queue.delete();
    durable_queue.delete();
    committed_all  = 1'b1;
    next_index     = '0;
    expected_head  = '0;
    beat_index     = 0;
    expected_units = '0;
    units_parsed   = '0;
    if (!keep_ring) begin
      next_gseq       = 64'd1;
      read_pos        = '0;
      record_count    = '0;
      last_input_gseq = '0;
    end
  endfunction
  int unsigned stopped_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && stopped) begin
      stopped_cycles++;
      if (axi_req.aw_valid) begin
        fail("write address issued while stopped");
      end
    end
  end

  initial begin
    ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    ready = 1'b1;

    unique case (test_name)
      "journal_replay", "journal_replay_divergence", "journal_replay_wrap",
          "journal_replay_read_error", "journal_replay_slow_read", "journal_replay_extra",
          "journal_replay_missing": begin
        // Live traffic runs half the messages. After a reset the ring is
        // replayed, and live traffic then carries on behind it.
        logic [31:0] saved_end;
        wait (released == release_limit && retired == released && ring_queue.size() == 0);
        repeat (50) @(negedge clk);
        saved_end  = commit_ptr;
        reader_off = 1'b1;
        rst_n      = 1'b0;
        ready      = 1'b0;
        reset_models(1'b1);
        resets_seen = 0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        repeat (5) @(negedge clk);
        ready = 1'b1;
        replay_mode = 1'b1;
        // A wrapped replay starts at the page after the write pointer, which
        // still holds the previous lap, and runs through the ring end.
        replay_begin = replay_wrap ? ((saved_end + PageBytes) & ~32'(PageBytes - 1)) & (ring_size - 1)
                                   : '0;
        replay_first = u_host.unit_read(ring_base + 64'(replay_begin + UnitBytes)) [63:0];
        replay_end = saved_end;
        @(negedge clk);
        replay_start = 1'b1;
        @(negedge clk);
        replay_start = 1'b0;

        if (test_name == "journal_replay_read_error") begin
          // A read error halts replay like a divergence, a few messages on.
          wait (replayed >= release_limit / 4);
          halt_bound = replayed + 16;
          read_error = 1'b1;
          wait (replay_divergence);
          read_error = 1'b0;
        end else begin
          halt_bound = diverge_gseq;
        end

        if (halt_bound != 0) begin
          int unsigned injected;
          wait (replay_divergence);
          repeat (100) @(negedge clk);
          injected = replayed;
          repeat (1000) @(negedge clk);
          if (replayed != injected || replayed > halt_bound + Entries + 2) begin
            fail($sformatf("replay went on to gseq %0d, bound %0d", replayed, halt_bound));
          end
          if (mismatch_events != 1) begin
            fail($sformatf("%0d replay_mismatch events", mismatch_events));
          end
          if (test_name != "journal_replay_read_error" && replay_seq != 64'(diverge_gseq)) begin
            fail($sformatf("replay stopped at gseq %0d, diverged at %0d", replay_seq, diverge_gseq
                 ));
          end
          if (replay_active) begin
            fail("replay still active after the divergence");
          end
          wait (retire_queue.size() == 0 && in_flight == 0);
          repeat (10) @(negedge clk);
          $display("tb_crl_journal: %s seed %0d: halted by gseq %0d, %0d replayed", test_name,
                   seed, halt_bound, replayed);
          if (errors == 0) begin
            $display("TEST PASSED");
          end
          $finish;
        end

        wait (replay_first + 64'(replayed) == 64'(release_limit + 1) && retire_queue.size() == 0 &&
              in_flight == 0 || replay_divergence);
        repeat (100) @(negedge clk);
        if (replay_divergence || mismatch_events != 0) begin
          fail("clean replay diverged");
        end
        if (replay_active || replay_seq != 64'(release_limit)) begin
          fail($sformatf(
               "replay active %0d, last gseq %0d after a clean replay to %0d",
               replay_active,
               replay_seq,
               release_limit
               ));
        end
        if (test_name == "journal_replay_slow_read" && split_front_rejects == 0) begin
          fail("no front reject had its result on the page after its input");
        end
        $display("tb_crl_journal: %0d front rejects replayed across a page end",
                 split_front_rejects);
        if (write_ptr != saved_end || commit_ptr != saved_end) begin
          fail($sformatf(
               "writer at 0x%0h, commit 0x%0h after replay to 0x%0h",
               write_ptr,
               commit_ptr,
               saved_end
               ));
        end
        replay_mode   = 1'b0;
        reader_off    = 1'b0;
        release_limit = messages;
      end
      "journal_reset": begin
        // Resets land in mid-traffic. The unit is ready again in the first
        // cycle after each one, and the first entry write follows at once.
        for (int round = 1; round <= ResetRounds; round++) begin
          wait (released >= round * messages / (ResetRounds + 1));
          repeat ($urandom_range(40)) @(negedge clk);
          rst_n = 1'b0;
          ready = 1'b0;
          reset_models();
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          ready = 1'b1;
        end
      end
      "journal_retry_limit": begin
        wait (released >= messages / 3);
        @(negedge clk);
        error_force      = 1'b1;
        retries_at_force = retry_events;
        wait (stopped);
        repeat (2) @(negedge clk);
        // Every round resends at least the failed burst, and the burst that
        // failed first is sent retry_limit times more before the stop.
        if (retry_events - retries_at_force < int'(retry_limit)) begin
          fail($sformatf(
               "%0d retries before the stop, expected at least %0d",
               retry_events - retries_at_force,
               retry_limit
               ));
        end
        repeat (500) @(negedge clk);
        if (!stopped) begin
          fail("writer left the stopped state without a resume");
        end
        error_force  = 1'b0;
        retry_resume = 1'b1;
        @(negedge clk);
        retry_resume = 1'b0;
        @(negedge clk);
        if (stopped) begin
          fail("writer still stopped after resume");
        end
      end
      "journal_ring_full": begin
        while (released < messages) begin
          reader_paused = 1'b1;
          repeat (3000) @(negedge clk);
          reader_paused = 1'b0;
          repeat (500) @(negedge clk);
        end
      end
      default: ;
    endcase

    wait (released == messages && retired + lost == messages + replayed && ring_queue.size() == 0);
    repeat (10) @(negedge clk);
    if (commit_units != units_parsed) begin
      fail($sformatf("final commit_units %0d, %0d units read", commit_units, units_parsed));
    end
    if (read_pos != commit_ptr || commit_ptr != write_ptr) begin
      fail($sformatf(
           "final pointers: read 0x%0h commit 0x%0h write 0x%0h", read_pos, commit_ptr, write_ptr));
    end
    if (retire_events != retired) begin
      fail($sformatf("%0d retire_msg events for %0d messages", retire_events, retired));
    end
    // Each error response leads to exactly one resend of its burst, unless
    // a reset dropped the burst first.
    if (!had_reset && retry_events != host_errors) begin
      fail($sformatf("%0d journal_retry events for %0d error responses", retry_events, host_errors
           ));
    end
    if (host_protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", host_protocol_errors));
    end
    if (replay_divergence || mismatch_events != 0) begin
      fail("replay divergence reported");
    end

    unique case (test_name)
      "journal_error_retry": begin
        if (host_errors == 0 || retry_events == 0 || stopped_cycles != 0) begin
          fail($sformatf(
               "errors %0d, retries %0d, stopped for %0d cycles",
               host_errors,
               retry_events,
               stopped_cycles
               ));
        end
      end
      "journal_retry_limit": begin
        if (stopped_cycles < 500) begin
          fail("writer did not hold the stop");
        end
      end
      "journal_ring_full": begin
        if (max_used < ring_size - FullMargin) begin
          fail($sformatf("ring never filled: at most %0d bytes used", max_used));
        end
      end
      "journal_partial_flush": begin
        if (commit_latency_max > FlushBound) begin
          fail($sformatf(
               "commit took %0d cycles after retire, bound %0d", commit_latency_max, FlushBound));
        end
      end
      "journal_page_boundary": begin
        if (pads == 0 || wraps < 2 || headers < 2 * (ring_size / PageBytes)) begin
          fail($sformatf("pads %0d, wraps %0d, headers %0d", pads, wraps, headers));
        end
      end
      "journal_reset": begin
        if (lost == 0 || resets_seen != ResetRounds) begin
          fail($sformatf("%0d resets with %0d messages lost", resets_seen, lost));
        end
      end
      "journal_long_message": begin
        if (!stall_seen) begin
          fail("result_stall_o never asserted");
        end
      end
      "journal_measure": begin
        $display("MEASURED journal_beats_per_msg %0.3f", real'(host_beats) / real'(messages));
      end
      default: ;
    endcase

    $display(
        "tb_crl_journal: %s seed %0d: %0d messages, %0d bursts, %0d beats, %0d errors, %0d retries, %0d headers, %0d pads, %0d wraps, commit latency max %0d",
        test_name, seed, messages, host_bursts, host_beats, host_errors, retry_events, headers,
        pads, wraps, commit_latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
