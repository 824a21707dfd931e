// ============================================================================
// tb_crl_dispatch.sv
// Dispatcher against a window and book pipeline model
// ============================================================================

module tb_crl_dispatch #(
    parameter int unsigned InFlight = 16
);

  import crl_pkg::*;

  function automatic crl_cfg_t build_cfg();
    crl_cfg_t cfg = CfgSmall;
    cfg.MaxInFlight = InFlight;
    return cfg;
  endfunction

  localparam crl_cfg_t Cfg = build_cfg();

  // Model timing, in cycles
  localparam int unsigned FrontLatency = 11;
  localparam int unsigned FinishLatency = 12;
  localparam int unsigned ParkLatency = 3;
  localparam int unsigned RetireDelay = 2;
  // Issue decisions lag the window state by this much
  localparam int unsigned PickLag = 4;
  localparam int unsigned WatchdogCycles = 400_000;

  typedef enum int {
    MsgQueued,
    MsgFront,
    MsgWaiting,
    MsgIssued,
    MsgParked,
    MsgFinished,
    MsgRetired
  } msg_state_e;

  typedef struct {
    int             instrument;
    bit             barrier;
    crl_book_kind_e kind;
    int             ops;
    bit             front_only;
  } spec_t;

  typedef struct {
    spec_t         spec;
    msg_state_e    state;
    int            rob_index;
    crl_book_msg_t book;
    int            front_ready;
    int            done_at;
    int            ops_done;
    int            ops_this_issue;
    int            issues;
    int            parks;
    int            eligible_since;
    int            resumable_since;
    int            present_start;
    int            issued_at;
    int            finished_at;
    crl_ctx_t      saved_ctx;
  } msg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  string test_name = "random";
  int cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_dispatch: watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                     in_valid;
  logic                     in_ready;
  crl_book_msg_t            in_msg;
  logic          [RobW-1:0] rob_head;
  logic                     book_idle;
  logic                     issue_valid;
  logic                     issue_ready;
  crl_issue_t               issue;
  logic                     finish_valid;
  crl_finish_t              finish;

  crl_dispatch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_msg_i      (in_msg),
      .rob_head_i    (rob_head),
      .book_idle_i   (book_idle),
      .issue_valid_o (issue_valid),
      .issue_ready_i (issue_ready),
      .issue_o       (issue),
      .finish_valid_i(finish_valid),
      .finish_i      (finish)
  );

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------

  msg_t msgs[$];
  int retired = 0;
  int released = 0;
  int inserted = 0;
  int ready_percent = 100;
  int gap_percent = 0;

  // Book pipeline model
  int current = -1;
  int finish_at[int];
  bit finish_park[int];
  int next_rob_index = 0;
  int issue_times[$];
  int issue_order[$];

  function automatic bit is_head(int index);
    return index == retired;
  endfunction

  function automatic bit unfinished(int index);
    return msgs[index].state inside {MsgWaiting, MsgIssued, MsgParked} ||
        (msgs[index].state == MsgFront && !msgs[index].spec.front_only);
  endfunction

  function automatic bit pipe_idle();
    return current < 0 && finish_at.size() == 0;
  endfunction

  function automatic bit any_active();
    for (int index = retired; index < released; index++) begin
      if (msgs[index].state inside {MsgIssued, MsgParked}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A waiting message may issue when nothing older on its instrument and no
  // older barrier is unfinished. A barrier also needs the head and an idle pipe.
  function automatic bit eligible(int index);
    if (msgs[index].state != MsgWaiting) return 1'b0;
    for (int older = retired; older < index; older++) begin
      if (!unfinished(older) || msgs[older].spec.front_only) continue;
      if (msgs[older].spec.barrier) return 1'b0;
      if (msgs[older].spec.instrument == msgs[index].spec.instrument) return 1'b0;
    end
    if (msgs[index].spec.barrier) begin
      return is_head(index) && pipe_idle() && !any_active();
    end
    return 1'b1;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("tb_crl_dispatch: cycle %0d: %s", cycle, text);
  endfunction

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  spec_t script[$];
  int    measure_from = -1;
  int    measure_count = 0;
  int    instruments = 8;

  function automatic spec_t book_spec(int instrument, int ops, crl_book_kind_e kind = BkNew);
    spec_t spec;
    spec.instrument = instrument;
    spec.barrier = 1'b0;
    spec.kind = kind;
    spec.ops = ops;
    spec.front_only = 1'b0;
    return spec;
  endfunction

  function automatic spec_t barrier_spec(int ops);
    spec_t spec = book_spec($urandom_range(0, Cfg.NumInstruments - 1), ops, BkMassInstrument);
    spec.barrier = 1'b1;
    return spec;
  endfunction

  function automatic spec_t front_spec();
    spec_t spec = book_spec(0, 0);
    spec.front_only = 1'b1;
    return spec;
  endfunction

  function automatic void build_script();
    script.delete();
    case (test_name)
      "halt": begin
        // A resting order, a halt and a later order on instrument 2, with
        // traffic on other instruments around them
        script.push_back(book_spec(5, 4));
        script.push_back(book_spec(2, 3));
        script.push_back(book_spec(6, 1));
        script.push_back(book_spec(2, 1, BkState));
        script.push_back(book_spec(7, 2));
        script.push_back(book_spec(2, 2));
        script.push_back(book_spec(2, 1));
      end
      "barrier_park": begin
        script.push_back(book_spec(0, 8));
        script.push_back(book_spec(1, 5));
        script.push_back(barrier_spec(2));
        script.push_back(book_spec(1, 1));
        script.push_back(book_spec(3, 1));
      end
      "rate8", "rate1": begin
        instruments = (test_name == "rate8") ? 8 : 1;
        for (int index = 0; index < 400; index++) begin
          script.push_back(book_spec(index % instruments, 1));
        end
        measure_from  = 100;
        measure_count = 200;
      end
      default: begin
        ready_percent = 70;
        gap_percent   = 30;
        for (int index = 0; index < 600; index++) begin
          int pick = $urandom_range(0, 99);
          if (pick < 8) begin
            script.push_back(barrier_spec($urandom_range(1, 4)));
          end else if (pick < 20) begin
            script.push_back(front_spec());
          end else begin
            crl_book_kind_e kind = ($urandom_range(0, 9) == 0) ? BkState : BkNew;
            script.push_back(book_spec(
                             $urandom_range(0, instruments - 1), $urandom_range(1, 5), kind));
          end
        end
      end
    endcase
  endfunction

  function automatic crl_book_msg_t make_book(int index, spec_t spec, int rob_index);
    crl_book_msg_t book;
    book            = '0;
    book.rob_index  = RobW'(rob_index);
    book.gseq       = 64'(index + 1);
    book.kind       = spec.kind;
    book.barrier    = spec.barrier;
    book.instrument = InstW'(spec.instrument);
    book.session    = SessionW'($urandom_range(0, Cfg.NumSessions - 1));
    book.price      = $urandom();
    book.quantity   = $urandom();
    book.order_id   = $urandom();
    book.timestamp  = {$urandom(), $urandom()};
    return book;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------

  int previous_present = -1;

  task automatic step();
    int handshake_index = -1;

    // Issue handshake of the cycle that just ended
    if (issue_valid && issue_ready) begin
      int index = int'(issue.msg.gseq) - 1;
      if (index < retired || index >= released) begin
        fail($sformatf("issue of unknown gseq %0d", issue.msg.gseq));
      end else begin
        handshake_index = index;
        if (issue.msg !== msgs[index].book) begin
          fail($sformatf("gseq %0d issued with altered message", index + 1));
        end
        if (issue.resume) begin
          if (msgs[index].state != MsgParked)
            fail($sformatf("gseq %0d resumed while not parked", index + 1));
          if (!is_head(index)) fail($sformatf("gseq %0d resumed away from the head", index + 1));
          if (issue.ctx !== msgs[index].saved_ctx)
            fail($sformatf("gseq %0d resumed with another context", index + 1));
        end else begin
          if (msgs[index].state != MsgWaiting) fail($sformatf("gseq %0d issued twice", index + 1));
          if (!eligible(index)) fail($sformatf("gseq %0d issued while blocked", index + 1));
          for (int older = retired; older < released; older++) begin
            if (older < index && msgs[older].state == MsgWaiting &&
                msgs[older].eligible_since >= 0 &&
                msgs[older].eligible_since + PickLag <= msgs[index].present_start) begin
              fail($sformatf(
                   "gseq %0d issued ahead of older eligible gseq %0d", index + 1, older + 1));
            end
            if (msgs[older].state == MsgParked && msgs[older].resumable_since >= 0 &&
                msgs[older].resumable_since + PickLag <= msgs[index].present_start) begin
              fail($sformatf(
                   "gseq %0d issued ahead of the parked head gseq %0d", index + 1, older + 1));
            end
          end
          issue_order.push_back(index);
          issue_times.push_back(cycle);
        end
        msgs[index].state = MsgIssued;
        msgs[index].issues++;
        msgs[index].ops_this_issue = 0;
        msgs[index].issued_at = cycle;
        if (current >= 0) fail("issue accepted while a continuation runs");
        current = index;
      end
    end

    // Finish of the cycle that just ended
    if (finish_valid) begin
      int index = int'(msgs.size());
      foreach (finish_at[key]) if (finish_at[key] == cycle - 1) index = key;
      if (index >= int'(msgs.size())) begin
        fail("finish without a model event");
      end else begin
        finish_at.delete(index);
        if (finish.park) begin
          msgs[index].state = MsgParked;
          msgs[index].parks++;
          msgs[index].resumable_since = -1;
        end else begin
          msgs[index].state = MsgFinished;
          msgs[index].done_at = cycle;
          msgs[index].finished_at = cycle;
        end
      end
    end

    // Book pipeline: one op per four-cycle slot, continuation first
    if (cycle % OpSlotCycles == 0) begin
      if (handshake_index >= 0 || current >= 0) begin
        int index = current;
        if (msgs[index].ops_this_issue >= 2 && !is_head(index)) begin
          msgs[index].saved_ctx = '0;
          msgs[index].saved_ctx.count = QtyW'(msgs[index].spec.ops - msgs[index].ops_done);
          msgs[index].saved_ctx.filled = $urandom();
          msgs[index].saved_ctx.auction.best_volume = 48'($urandom()) << 16;
          finish_at[index] = cycle + ParkLatency;
          finish_park[index] = 1'b1;
          current = -1;
        end else begin
          msgs[index].ops_done++;
          msgs[index].ops_this_issue++;
          if (msgs[index].ops_done >= msgs[index].spec.ops) begin
            finish_at[index] = cycle + FinishLatency;
            finish_park[index] = 1'b0;
            current = -1;
          end
        end
      end
    end

    // Retire one finished head per cycle
    if (retired < released) begin
      if ((msgs[retired].state == MsgFinished || msgs[retired].spec.front_only &&
           msgs[retired].state == MsgFront) && msgs[retired].done_at + RetireDelay <= cycle &&
          msgs[retired].done_at >= 0) begin
        msgs[retired].state = MsgRetired;
        retired++;
      end
    end

    // Release in sequence order within the credit limit
    if (released < script.size() && released - retired < int'(Cfg.MaxInFlight) && $urandom_range(
            0, 99
        ) >= gap_percent) begin
      msg_t entry;
      entry.ops_done = 0;
      entry.ops_this_issue = 0;
      entry.issues = 0;
      entry.parks = 0;
      entry.issued_at = -1;
      entry.saved_ctx = '0;
      entry.spec = script[released];
      entry.state = MsgFront;
      entry.rob_index = next_rob_index;
      entry.book = make_book(released, entry.spec, next_rob_index);
      entry.front_ready = cycle + FrontLatency;
      entry.done_at = entry.spec.front_only ? cycle + FrontLatency : -1;
      entry.eligible_since = -1;
      entry.resumable_since = -1;
      entry.present_start = -1;
      entry.finished_at = -1;
      msgs.push_back(entry);
      released++;
      next_rob_index = (next_rob_index + 1) % Cfg.MaxInFlight;
    end

    // Front pipeline hands book messages over in sequence order
    in_valid <= 1'b0;
    while (inserted < released && msgs[inserted].spec.front_only) inserted++;
    if (inserted < released && msgs[inserted].front_ready <= cycle) begin
      in_valid <= 1'b1;
      in_msg   <= msgs[inserted].book;
      msgs[inserted].state = MsgWaiting;
      inserted++;
    end

    // Finishes due in the coming cycle
    finish_valid <= 1'b0;
    foreach (finish_at[index]) begin
      if (finish_at[index] == cycle) begin
        finish_valid <= 1'b1;
        finish.rob_index <= RobW'(msgs[index].rob_index);
        finish.park <= finish_park[index];
        finish.ctx <= finish_park[index] ? msgs[index].saved_ctx : '0;
      end
    end

    issue_ready <= (cycle + 1) % OpSlotCycles == 0 && current < 0 && $urandom_range(
        0, 99
    ) < ready_percent;
    book_idle <= pipe_idle();
    rob_head <= RobW'((retired < released) ? msgs[retired].rob_index : next_rob_index);

    // Eligibility as seen in the coming cycle
    for (int index = retired; index < released; index++) begin
      if (eligible(index)) begin
        if (msgs[index].eligible_since < 0) msgs[index].eligible_since = cycle + 1;
      end else begin
        msgs[index].eligible_since = -1;
      end
      if (msgs[index].state == MsgParked && is_head(index)) begin
        if (msgs[index].resumable_since < 0) msgs[index].resumable_since = cycle + 1;
      end else begin
        msgs[index].resumable_since = -1;
      end
    end
  endtask

  // Offer dropped after a take, and the start of each presentation for the
  // oldest-first check
  bit taken = 1'b0;

  always @(posedge clk) begin
    int index;
    if (rst_n && taken && issue_valid) begin
      fail($sformatf("issue still offered in the cycle after a take, gseq %0d", issue.msg.gseq));
    end
    taken = rst_n && issue_valid && issue_ready;
    if (rst_n && issue_valid) begin
      index = int'(issue.msg.gseq) - 1;
      if (index != previous_present && index >= 0 && index < int'(msgs.size())) begin
        msgs[index].present_start = cycle;
      end
      previous_present = (issue_ready) ? -1 : index;
    end else begin
      previous_present = -1;
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    build_script();

    in_valid = 1'b0;
    in_msg = '0;
    issue_ready = 1'b0;
    finish_valid = 1'b0;
    finish = '0;
    book_idle = 1'b1;
    rob_head = '0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    while (retired < script.size()) begin
      @(posedge clk);
      #0;
      step();
    end

    // Window and scoreboard drain
    for (int index = 0; index < int'(msgs.size()); index++) begin
      if (!msgs[index].spec.front_only && msgs[index].issues == 0) begin
        fail($sformatf("gseq %0d never issued", index + 1));
      end
    end

    case (test_name)
      "halt": begin
        int expected[4];
        int position[int];
        expected = '{1, 3, 5, 6};
        foreach (issue_order[slot]) position[issue_order[slot]] = slot;
        for (int index = 0; index + 1 < $size(expected); index++) begin
          if (position[expected[index]] > position[expected[index+1]] ||
              msgs[expected[index+1]].issued_at <= msgs[expected[index]].finished_at - 1) begin
            fail($sformatf("instrument 2 order broken at gseq %0d", expected[index+1] + 1));
          end
        end
      end
      "barrier_park": begin
        if (Cfg.MaxInFlight > 1 && msgs[1].parks == 0) fail("gseq 2 never parked");
        if (msgs[2].issued_at < msgs[1].finished_at)
          fail("barrier issued before the parked message finished");
        if (msgs[3].issued_at < msgs[2].finished_at) fail("message after the barrier issued early");
      end
      "rate8", "rate1": begin
        real interval;
        interval = real'(issue_times[measure_from+measure_count] - issue_times[measure_from]) /
            real'(measure_count);
        $display("MEASURED dispatch_issue_interval_%0d %0.2f", instruments, interval);
      end
      default: begin
      end
    endcase

    if (errors == 0) begin
      $display("tb_crl_dispatch: %s, %0d messages, window %0d", test_name, script.size(),
               Cfg.MaxInFlight);
      $display("TEST PASSED");
    end else begin
      $error("tb_crl_dispatch: %0d errors", errors);
    end
    $finish;
  end

endmodule
