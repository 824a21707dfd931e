// ============================================================================
// tb_crl_book.sv
// Book pipeline testbench against the transaction-level model
// ============================================================================

module tb_crl_book #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgSmall
);

  import crl_pkg::*;
  import crl_book_model_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned WindowSize = Cfg.MaxInFlight;
  localparam int unsigned SettleCycles = 12;
  localparam int unsigned WatchdogIdle = 20_000;
  localparam int unsigned PriceBase = 1000;
  localparam int unsigned PriceStep = 5;
  localparam int unsigned MaxResultsPark = 2;
  localparam int unsigned RetireDepth = 8;
  localparam int unsigned HeadRoom = MaxResultsPark + RetireDepth;
  localparam int unsigned HeadMargin = 4;
  localparam int unsigned InitCycles = init_walk_cycles(Cfg);

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned messages = 2000;
  string       test_name = "random";
  longint      cycle = 0;
  longint      last_progress = 0;
  int unsigned errors = 0;
  int unsigned checked_results = 0;
  int unsigned stall_percent = 10;
  int unsigned retire_delay_percent = 30;
  int unsigned tick_span = 12;

  always #1 clk = ~clk;

  // Advance to the next falling edge. Waiting on the rising edge first keeps
  // two back-to-back calls in one process from resuming in the same step.
  task automatic step();
    @(posedge clk);
    @(negedge clk);
  endtask

  // No write and no result may leave the book units while they are in reset.
  // The first edge is skipped, because reset is low from time zero and the
  // flops only take it at that edge in simulation.
  always @(posedge clk) begin
    if (!rst_n && cycle != 0 && (dyn_write || result_valid || finish_valid || (order_req && order_we) ||
                   (level_req && level_we) || bitmap_write || (next_req && next_we) ||
                   (prev_req && prev_we))) begin
      $error("write or result from the book units during reset at cycle %0d", cycle);
      errors++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(WatchdogIdle + (pool_init_done ? 0 : InitCycles))) begin
      $fatal(1, "tb_crl_book: watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------

  logic                                           issue_valid;
  logic                                           issue_ready;
  crl_issue_t                                     issue;
  logic                                           finish_valid;
  crl_finish_t                                    finish;
  logic                                           book_idle;
  logic             [        RobW-1:0]            rob_head;
  logic                                           result_valid;
  crl_rob_result_t                                result;
  logic                                           result_stall;

  logic                                           dyn_read;
  logic             [       InstW-1:0]            dyn_read_index;
  crl_inst_dyn_t                                  dyn_read_data;
  logic                                           dyn_write;
  logic             [       InstW-1:0]            dyn_write_index;
  crl_inst_dyn_t                                  dyn_write_data;

  logic                                           order_req;
  logic                                           order_we;
  logic             [       SlotW-1:0]            order_addr;
  crl_order_t                                     order_wdata;
  crl_order_t                                     order_rdata;
  logic                                           next_req;
  logic                                           next_we;
  logic             [       SlotW-1:0]            next_addr;
  logic             [       SlotW-1:0]            next_wdata;
  logic             [       SlotW-1:0]            next_rdata;
  logic                                           prev_req;
  logic                                           prev_we;
  logic             [       SlotW-1:0]            prev_addr;
  logic             [       SlotW-1:0]            prev_wdata;
  logic             [       SlotW-1:0]            prev_rdata;
  logic                                           session_head_read;
  logic             [    SessionW-1:0]            session_head_index;
  logic                                           session_head_valid;
  logic             [       SlotW-1:0]            session_head;
  logic             [       InstW-1:0]            session_head_instrument;
  logic                                           session_next_read;
  logic             [       SlotW-1:0]            session_next_index;
  logic                                           session_next_valid;
  logic             [       SlotW-1:0]            session_next;
  logic             [       InstW-1:0]            session_next_instrument;

  logic                                           level_req;
  logic                                           level_we;
  logic             [         InstW:0]            level_row;
  logic             [       TickW-1:0]            level_tick;
  crl_level_t                                     level_wdata;
  crl_level_t                                     level_rdata;
  logic                                           bitmap_read;
  logic             [         InstW:0]            bitmap_read_row;
  logic             [Cfg.NumTicks-1:0]            bitmap_read_data;
  logic                                           bitmap_write;
  logic             [         InstW:0]            bitmap_write_row;
  logic             [Cfg.NumTicks-1:0]            bitmap_write_data;
  logic                                           ffs_low_request;
  logic             [Cfg.NumTicks-1:0]            ffs_low_bits;
  logic                                           ffs_low_valid;
  logic                                           ffs_low_found;
  logic             [       TickW-1:0]            ffs_low_index;
  logic                                           ffs_high_request;
  logic             [Cfg.NumTicks-1:0]            ffs_high_bits;
  logic                                           ffs_high_valid;
  logic                                           ffs_high_found;
  logic             [       TickW-1:0]            ffs_high_index;

  logic                                           auction_request;
  logic                                           auction_totals;
  logic             [       TickW-1:0]            auction_low_tick;
  logic             [       TickW-1:0]            auction_high_tick;
  logic                                           auction_ref_valid;
  logic             [       TickW-1:0]            auction_ref_tick;
  logic             [      PriceW-1:0]            auction_base_price;
  logic             [            15:0]            auction_tick_size;
  logic                                           auction_entry_valid;
  crl_side_e                                      auction_entry_side;
  logic                                           auction_entry_occupied;
  logic             [    QtyW+SlotW:0]            auction_entry_quantity;
  crl_auction_ctx_t                               auction_ctx_out;
  logic             [       TickW-1:0]            auction_next_low;
  logic             [       TickW-1:0]            auction_next_high;
  logic                                           auction_valid;
  crl_auction_ctx_t                               auction_ctx_in;
  crl_events_t                                    match_events;

  logic                                           pool_init_done;
  logic                                           ladder_init_done;
  logic                                           alloc_valid;
  logic             [    OrderIdW-1:0]            alloc_id;
  logic                                           alloc_pop;
  logic                                           retire_valid;
  logic                                           retire_ready;
  crl_retire_t                                    retire;

  crl_match #(
      .Cfg(Cfg)
  ) u_match (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .issue_valid_i            (issue_valid),
      .issue_ready_o            (issue_ready),
      .issue_i                  (issue),
      .finish_valid_o           (finish_valid),
      .finish_o                 (finish),
      .book_idle_o              (book_idle),
      .rob_head_i               (rob_head),
      .result_valid_o           (result_valid),
      .result_o                 (result),
      .result_stall_i           (result_stall),
      .dyn_read_o               (dyn_read),
      .dyn_read_index_o         (dyn_read_index),
      .dyn_read_data_i          (dyn_read_data),
      .dyn_write_o              (dyn_write),
      .dyn_write_index_o        (dyn_write_index),
      .dyn_write_data_o         (dyn_write_data),
      .order_req_o              (order_req),
      .order_we_o               (order_we),
      .order_addr_o             (order_addr),
      .order_wdata_o            (order_wdata),
      .order_rdata_i            (order_rdata),
      .next_req_o               (next_req),
      .next_we_o                (next_we),
      .next_addr_o              (next_addr),
      .next_wdata_o             (next_wdata),
      .next_rdata_i             (next_rdata),
      .prev_req_o               (prev_req),
      .prev_we_o                (prev_we),
      .prev_addr_o              (prev_addr),
      .prev_wdata_o             (prev_wdata),
      .prev_rdata_i             (prev_rdata),
      .session_head_read_o      (session_head_read),
      .session_head_index_o     (session_head_index),
      .session_head_valid_i     (session_head_valid),
      .session_head_i           (session_head),
      .session_head_instrument_i(session_head_instrument),
      .session_next_read_o      (session_next_read),
      .session_next_index_o     (session_next_index),
      .session_next_valid_i     (session_next_valid),
      .session_next_i           (session_next),
      .session_next_instrument_i(session_next_instrument),
      .level_req_o              (level_req),
      .level_we_o               (level_we),
      .level_row_o              (level_row),
      .level_tick_o             (level_tick),
      .level_wdata_o            (level_wdata),
      .level_rdata_i            (level_rdata),
      .bitmap_read_o            (bitmap_read),
      .bitmap_read_row_o        (bitmap_read_row),
      .bitmap_read_data_i       (bitmap_read_data),
      .bitmap_write_o           (bitmap_write),
      .bitmap_write_row_o       (bitmap_write_row),
      .bitmap_write_data_o      (bitmap_write_data),
      .ffs_low_valid_o          (ffs_low_request),
      .ffs_low_bits_o           (ffs_low_bits),
      .ffs_low_valid_i          (ffs_low_valid),
      .ffs_low_found_i          (ffs_low_found),
      .ffs_low_index_i          (ffs_low_index),
      .ffs_high_valid_o         (ffs_high_request),
      .ffs_high_bits_o          (ffs_high_bits),
      .ffs_high_valid_i         (ffs_high_valid),
      .ffs_high_found_i         (ffs_high_found),
      .ffs_high_index_i         (ffs_high_index),
      .auction_step_valid_o     (auction_request),
      .auction_totals_o         (auction_totals),
      .auction_low_tick_o       (auction_low_tick),
      .auction_high_tick_o      (auction_high_tick),
      .auction_ref_valid_o      (auction_ref_valid),
      .auction_ref_tick_o       (auction_ref_tick),
      .auction_base_price_o     (auction_base_price),
      .auction_tick_size_o      (auction_tick_size),
      .auction_entry_valid_o    (auction_entry_valid),
      .auction_entry_side_o     (auction_entry_side),
      .auction_entry_occupied_o (auction_entry_occupied),
      .auction_entry_quantity_o (auction_entry_quantity),
      .auction_ctx_o            (auction_ctx_out),
      .auction_next_low_o       (auction_next_low),
      .auction_next_high_o      (auction_next_high),
      .auction_step_valid_i     (auction_valid),
      .auction_ctx_i            (auction_ctx_in),
      .events_o                 (match_events)
  );

  crl_order_pool #(
      .Cfg(Cfg)
  ) u_order_pool (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .init_done_o              (pool_init_done),
      .alloc_valid_o            (alloc_valid),
      .alloc_id_o               (alloc_id),
      .alloc_pop_i              (alloc_pop),
      .order_req_i              (order_req),
      .order_we_i               (order_we),
      .order_addr_i             (order_addr),
      .order_wdata_i            (order_wdata),
      .order_rdata_o            (order_rdata),
      .next_req_i               (next_req),
      .next_we_i                (next_we),
      .next_addr_i              (next_addr),
      .next_wdata_i             (next_wdata),
      .next_rdata_o             (next_rdata),
      .prev_req_i               (prev_req),
      .prev_we_i                (prev_we),
      .prev_addr_i              (prev_addr),
      .prev_wdata_i             (prev_wdata),
      .prev_rdata_o             (prev_rdata),
      .session_head_read_i      (session_head_read),
      .session_head_index_i     (session_head_index),
      .session_head_valid_o     (session_head_valid),
      .session_head_o           (session_head),
      .session_head_instrument_o(session_head_instrument),
      .session_next_read_i      (session_next_read),
      .session_next_index_i     (session_next_index),
      .session_next_valid_o     (session_next_valid),
      .session_next_o           (session_next),
      .session_next_instrument_o(session_next_instrument),
      .retire_valid_i           (retire_valid),
      .retire_ready_o           (retire_ready),
      .retire_i                 (retire)
  );

  crl_ladder #(
      .Cfg(Cfg)
  ) u_ladder (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_o        (ladder_init_done),
      .level_req_i        (level_req),
      .level_we_i         (level_we),
      .level_row_i        (level_row),
      .level_tick_i       (level_tick),
      .level_wdata_i      (level_wdata),
      .level_rdata_o      (level_rdata),
      .bitmap_read_i      (bitmap_read),
      .bitmap_read_row_i  (bitmap_read_row),
      .bitmap_read_data_o (bitmap_read_data),
      .bitmap_write_i     (bitmap_write),
      .bitmap_write_row_i (bitmap_write_row),
      .bitmap_write_data_i(bitmap_write_data),
      .ffs_low_valid_i    (ffs_low_request),
      .ffs_low_bits_i     (ffs_low_bits),
      .ffs_low_valid_o    (ffs_low_valid),
      .ffs_low_found_o    (ffs_low_found),
      .ffs_low_index_o    (ffs_low_index),
      .ffs_high_valid_i   (ffs_high_request),
      .ffs_high_bits_i    (ffs_high_bits),
      .ffs_high_valid_o   (ffs_high_valid),
      .ffs_high_found_o   (ffs_high_found),
      .ffs_high_index_o   (ffs_high_index)
  );

  crl_auction #(
      .Cfg(Cfg)
  ) u_auction (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .step_valid_i    (auction_request),
      .totals_i        (auction_totals),
      .low_tick_i      (auction_low_tick),
      .high_tick_i     (auction_high_tick),
      .ref_valid_i     (auction_ref_valid),
      .ref_tick_i      (auction_ref_tick),
      .base_price_i    (auction_base_price),
      .tick_size_i     (auction_tick_size),
      .entry_valid_i   (auction_entry_valid),
      .entry_side_i    (auction_entry_side),
      .entry_occupied_i(auction_entry_occupied),
      .entry_quantity_i(auction_entry_quantity),
      .ctx_i           (auction_ctx_out),
      .next_low_i      (auction_next_low),
      .next_high_i     (auction_next_high),
      .step_valid_o    (auction_valid),
      .ctx_o           (auction_ctx_in)
  );

  // --------------------------------------------------------------------------
  // Instrument dynamic table (one-cycle read, old data on a same-cycle write)
  // --------------------------------------------------------------------------

  crl_inst_dyn_t dyn_table[Cfg.NumInstruments];

  always @(posedge clk) begin
    if (dyn_read) dyn_read_data <= dyn_table[dyn_read_index];
    if (rst_n && dyn_write) dyn_table[dyn_write_index] <= dyn_write_data;
  end

  // --------------------------------------------------------------------------
  // Reorder window, dispatcher and retire path
  // --------------------------------------------------------------------------

  typedef struct {
    crl_book_msg_t msg;
    bit            front_done;
    bit            issued;
    bit            ever_issued;
    bit            issued_as_head;
    bit            finished;
    bit            parked;
    int unsigned   drained;
    int unsigned   late_wait;
    bit            scan_open;
    int unsigned   scan_floor;
    int unsigned   scan_seen;
    crl_ctx_t      ctx;
    crl_result_t   got[$];
    crl_result_t   expected[$];
  } entry_t;

  entry_t                     window               [$];
  crl_book_model              model;
  crl_result_t                last_expected        [$];
  logic            [RobW-1:0] next_rob = '0;
  int unsigned                last_id = 0;
  longint unsigned            next_gseq = 1;
  int unsigned                released = 0;
  int unsigned                retired = 0;
  longint                     result_cycles        [$];
  int unsigned                fills_seen = 0;
  int unsigned                parks_seen = 0;
  int unsigned                resumes_seen = 0;
  int unsigned                auction_parks = 0;
  int unsigned                refills_seen = 0;
  int unsigned                reasons_seen         [int unsigned];
  int unsigned                max_in_flight = 0;
  int unsigned                max_head_backlog = 0;
  bit                         retire_hold = 1'b0;

  function automatic int find_entry(logic [RobW-1:0] rob);
    foreach (window[index]) begin
      if (window[index].msg.rob_index == rob) return index;
    end
    return -1;
  endfunction

  // Records of the head not yet taken by the retire path
  function automatic int unsigned head_backlog();
    if (window.size() == 0) return 0;
    return window[0].got.size() - window[0].drained;
  endfunction

  function automatic int unsigned issued_count();
    int unsigned count;
    count = 0;
    foreach (window[index]) if (window[index].issued) count++;
    return count;
  endfunction

  assign rob_head = (window.size() != 0) ? window[0].msg.rob_index : next_rob;

  always @(posedge clk)
    if ($test$plusargs("trace") && alloc_pop)
      $display("[%0d] pop %0h hw %0d", cycle, alloc_id, u_order_pool.u_free.high_water_q);

  // Results and finishes
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      int index;
      index = find_entry(result.rob_index);
      if (index < 0) begin
        $error("result for rob %0d with no entry", result.rob_index);
        errors++;
      end else if (!window[index].ever_issued) begin
        $error("result for rob %0d before its message issued", result.rob_index);
        errors++;
      end else begin
        window[index].got.push_back(result.result);
        if (index != 0 && window[index].got.size() > MaxResultsPark) begin
          $error("rob %0d holds %0d results while not the head", result.rob_index,
                 window[index].got.size());
          errors++;
        end
        if (index == 0 && head_backlog() > HeadRoom) begin
          $error("rob %0d: head record %0d has no place on the retire path", result.rob_index,
                 window[index].got.size());
          errors++;
        end
        if ($test$plusargs("trace")) begin
          $display("[%0d] rob %0d got %s", cycle, result.rob_index, show(result.result));
        end
      end
      if (head_backlog() > max_head_backlog) max_head_backlog = head_backlog();
      result_cycles.push_back(cycle);
      if (result.result.kind == ResFill) fills_seen++;
      if (result.result.flags.refill) refills_seen++;
      if (result.result.reason != 0) begin
        if (!reasons_seen.exists(result.result.reason)) reasons_seen[result.result.reason] = 0;
        reasons_seen[result.result.reason]++;
      end
      last_progress = cycle;
    end
    if (rst_n && finish_valid) begin
      int index;
      index = find_entry(finish.rob_index);
      if (index < 0) begin
        $error("finish for rob %0d with no entry", finish.rob_index);
        errors++;
      end else if (!window[index].issued) begin
        $error("finish for rob %0d, which is not issued", finish.rob_index);
        errors++;
      end else if (finish.park) begin
        if (window[index].issued_as_head) begin
          $error("rob %0d parks, but it was issued as the head", finish.rob_index);
          errors++;
        end
        parks_seen++;
        if (window[index].msg.kind inside {BkState, BkIndicative}) auction_parks++;
        window[index].parked = 1'b1;
        window[index].issued = 1'b0;
        window[index].ctx    = finish.ctx;
      end else begin
        window[index].finished = 1'b1;
        window[index].issued   = 1'b0;
      end
    end
    if (issued_count() > max_in_flight) max_in_flight = issued_count();
  end

  // Issue: a parked head first, then the oldest eligible message. A barrier
  // waits to be the head with the book idle and holds everything younger.
  function automatic int pick_issue();
    if (window.size() == 0) return -1;
    if (window[0].parked) return 0;
    foreach (window[index]) begin
      bit blocked;
      if (window[index].issued || window[index].finished || window[index].front_done ||
          window[index].parked) begin
        if (window[index].msg.barrier && !window[index].finished && !window[index].front_done)
          return -1;
        continue;
      end
      if (window[index].msg.barrier) begin
        return (index == 0 && book_idle) ? 0 : -1;
      end
      blocked = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (!window[older].finished && !window[older].front_done &&
            window[older].msg.instrument == window[index].msg.instrument)
          blocked = 1'b1;
      end
      if (!blocked) return index;
    end
    return -1;
  endfunction

  initial begin
    issue_valid  = 1'b0;
    issue        = '0;
    result_stall = 1'b0;
    retire_valid = 1'b0;
    retire       = '0;
    alloc_pop    = 1'b0;
  end

  // Issue driver
  always @(negedge clk) begin
    if (rst_n && pool_init_done && ladder_init_done) begin
      // The head may issue only while four places are free for its ops in flight
      result_stall <= ($urandom_range(
          99
      ) < stall_percent) || head_backlog() + HeadMargin > HeadRoom;
      if (!issue_valid) begin
        int index;
        index = pick_issue();
        if (index >= 0) begin
          issue.msg    <= window[index].msg;
          issue.resume <= window[index].parked;
          issue.ctx    <= window[index].ctx;
          issue_valid  <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && issue_valid && issue_ready) begin
      int index;
      index = find_entry(issue.msg.rob_index);
      if (window[index].parked) resumes_seen++;
      window[index].issued_as_head = index == 0;
      window[index].issued         = 1'b1;
      window[index].ever_issued    = 1'b1;
      window[index].parked         = 1'b0;
      issue_valid <= 1'b0;
    end
  end

  // The specification gives no display field for the auction summaries
  function automatic crl_result_t masked(crl_result_t value);
    crl_result_t out;
    out = value;
    if (out.kind != ResState) out.state = StateClosed;
    if (out.kind inside {ResIndicative, ResUncross}) out.display = '0;
    out.flags.reserved = '0;
    return out;
  endfunction

  function automatic string show(crl_result_t value);
    return $sformatf(
        {
          "kind %0d reason %0h inst %0d id %0h sess %0d contra %0h/%0d price %0d ",
          "qty %0d leaves %0d contra_leaves %0d display %0d flags %b pool %0d free %0d"
        },
        int'(value.kind),
        value.reason,
        value.instrument,
        value.order_id,
        value.order_session,
        value.contra_id,
        value.contra_session,
        value.price,
        value.quantity,
        value.leaves,
        value.contra_leaves,
        value.display,
        value.flags,
        int'(value.pool_op),
        int'(value.free_contra)
    );
  endfunction

  // Record of the head against the model. An auction scan may take any
  // number of step records from the model's floor up, so the leading steps
  // are counted and the rest compared one to one.
  function automatic void compare_one(int unsigned index);
    crl_result_t got;
    crl_result_t want;
    crl_result_t step;
    got             = (index < window[0].got.size()) ? masked(window[0].got[index]) : '0;
    step            = '0;
    step.kind       = ResStep;
    step.instrument = window[0].msg.instrument;
    if (window[0].scan_open && index < window[0].got.size() && got.kind == ResStep) begin
      window[0].scan_seen++;
      want = step;
    end else begin
      window[0].scan_open = 1'b0;
      want = (index - window[0].scan_seen < window[0].expected.size()) ?
          masked(window[0].expected[index-window[0].scan_seen]) : '0;
    end
    if (got !== want) begin
      $error("gseq %0d kind %0d result %0d differs\n  got  %s\n  want %s", window[0].msg.gseq,
             window[0].msg.kind, index, show(got), show(want));
      errors++;
    end
    checked_results++;
  endfunction

  function automatic void check_scan_length();
    if (window[0].scan_seen < window[0].scan_floor) begin
      $error("gseq %0d: auction scan of %0d steps, at least %0d expected", window[0].msg.gseq,
             window[0].scan_seen, window[0].scan_floor);
      errors++;
    end
  endfunction

  // Retire path. Each record of the head is checked as it retires. Valid is
  // held until the order pool takes the beat.
  always @(negedge clk) begin
    if (rst_n && !retire_valid && window.size() != 0) begin
      if (window[0].drained < window[0].got.size()) begin
        if (!retire_hold && $urandom_range(99) >= retire_delay_percent) begin
          retire_valid  = 1'b1;
          retire.result = window[0].got[window[0].drained];
          retire.first  = window[0].drained == 0;
          retire.last   = window[0].got[window[0].drained].flags.last;
          retire.gseq   = window[0].msg.gseq;
        end
      end else if (window[0].finished || window[0].front_done) begin
        // A record can trail the finish by a few cycles
        if (window[0].got.size() < window[0].expected.size() + window[0].scan_seen &&
            window[0].late_wait < SettleCycles) begin
          window[0].late_wait++;
        end else begin
          for (
              int unsigned index = window[0].drained;
              index < window[0].expected.size() + window[0].scan_seen;
              index++
          ) begin
            compare_one(index);
          end
          check_scan_length();
          void'(window.pop_front());
          retired++;
          last_progress = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && retire_valid && retire_ready) begin
      compare_one(window[0].drained);
      window[0].drained++;
      retire_valid <= 1'b0;
      last_progress = cycle;
    end
  end

  // --------------------------------------------------------------------------
  // Front pipeline model: release in sequence order with slot allocation
  // --------------------------------------------------------------------------

  // Tests hand messages to one front process. Verilator inlines a timed task
  // at every call site, so the long release task is called from one place
  // only, which keeps the generated code small.
  crl_book_msg_t release_queue[$];
  int unsigned release_asked = 0;
  int unsigned release_done = 0;

  task automatic release_message(crl_book_msg_t msg);
    int unsigned ticket;
    release_queue.push_back(msg);
    release_asked++;
    ticket = release_asked;
    wait (release_done >= ticket);
  endtask

  initial begin
    forever begin
      wait (release_queue.size() != 0);
      release_one(release_queue.pop_front());
      release_done++;
    end
  end

  task automatic release_one(crl_book_msg_t msg);
    entry_t      entry;
    int unsigned expected_id;
    bit          model_has;

    while (window.size() >= WindowSize) step();

    msg.rob_index = next_rob;
    msg.gseq      = next_gseq;
    msg.timestamp = next_gseq * 10;
    msg.base_price = PriceBase;
    msg.tick_size  = 16'(PriceStep);
    next_rob      = RobW'((next_rob + 1) % Cfg.MaxInFlight);
    next_gseq++;
    entry.front_done     = 1'b0;
    entry.issued         = 1'b0;
    entry.ever_issued    = 1'b0;
    entry.issued_as_head = 1'b0;
    entry.finished       = 1'b0;
    entry.parked         = 1'b0;
    entry.drained        = 0;
    entry.late_wait      = 0;
    entry.scan_open      = 1'b0;
    entry.scan_floor     = 0;
    entry.scan_seen      = 0;
    entry.ctx            = '0;

    if (msg.kind == BkNew) begin
      // Wait for a slot; with none, drain every older message and let the
      // pool settle before deciding that the pool is empty.
      if (!alloc_valid) begin
        while (window.size() != 0) step();
        repeat (SettleCycles) step();
      end
      model_has = model.alloc(expected_id);
      if (alloc_valid) begin
        if (!model_has) begin
          $error("pool offers ID %0h where the model has none", alloc_id);
          errors++;
        end else if (alloc_id != expected_id) begin
          $error("pool offers ID %0h, model expects %0h", alloc_id, expected_id);
          errors++;
        end
        msg.order_id = alloc_id;
        if ($test$plusargs("trace"))
          $display("[%0d] alloc %0h for gseq %0d", cycle, alloc_id, msg.gseq);
        alloc_pop = 1'b1;
        step();
        alloc_pop = 1'b0;
      end else begin
        crl_result_t reject;
        if (model_has) begin
          $error("pool empty where the model allocates %0h", expected_id);
          errors++;
        end
        reject               = '0;
        reject.kind          = ResReject;
        reject.reason        = RsnPoolEmpty;
        reject.instrument    = msg.instrument;
        reject.order_session = msg.session;
        reject.flags.last    = 1'b1;
        entry.front_done     = 1'b1;
        entry.got.push_back(reject);
        entry.expected.push_back(reject);
        last_expected = entry.expected;
        entry.msg = msg;
        window.push_back(entry);
        released++;
        return;
      end
    end

    entry.msg = msg;
    model.process(msg, entry.expected);
    entry.scan_open  = msg.kind inside {BkIndicative, BkState};
    entry.scan_floor = model.scan_floor;
    last_expected    = entry.expected;
    last_id          = msg.order_id;
    if ($test$plusargs("trace")) begin
      $display("[%0d] gseq %0d kind %0d inst %0d sess %0d id %0h tick %0d qty %0d", cycle, msg.gseq,
               msg.kind, msg.instrument, msg.session, msg.order_id, msg.tick, msg.quantity);
      foreach (entry.expected[index]) $display("    expect %s", show(entry.expected[index]));
    end
    window.push_back(entry);
    released++;
  endtask


  task automatic expect_first(crl_res_kind_e kind, crl_reason_e reason, string what);
    if (last_expected.size() == 0 || last_expected[0].kind != kind ||
        last_expected[0].reason != reason) begin
      $error("%s: model expects kind %0d reason %0h first", what,
             (last_expected.size() != 0) ? int'(last_expected[0].kind) : -1,
             (last_expected.size() != 0) ? last_expected[0].reason : 8'h0);
      errors++;
    end
  endtask

  task automatic wait_idle();
    while (window.size() != 0) step();
    repeat (SettleCycles) step();
  endtask

  // --------------------------------------------------------------------------
  // Message builders
  // --------------------------------------------------------------------------

  // The builders live in a class, so that their calls are not inlined
  crl_book_messages builder = new(PriceBase, PriceStep);

  function automatic int unsigned price_of(int unsigned tick);
    return PriceBase + tick * PriceStep;
  endfunction

  function automatic crl_book_msg_t new_order(
      int unsigned inst, int unsigned session, bit side, int unsigned tick, int unsigned quantity,
      crl_ord_type_e ord_type = OrdLimit, crl_tif_e tif = TifDay, bit post_only = 1'b0,
      int unsigned aux = 0);
    return builder.new_order(inst, session, side, tick, quantity, ord_type, tif, post_only, aux);
  endfunction

  function automatic crl_book_msg_t named(crl_book_kind_e kind, int unsigned inst,
                                          int unsigned session, int unsigned id,
                                          int unsigned tick = 0, int unsigned quantity = 0);
    return builder.named(kind, inst, session, id, tick, quantity);
  endfunction

  function automatic crl_book_msg_t state_msg(int unsigned inst, crl_trade_state_e state);
    return builder.state_msg(inst, state);
  endfunction

  function automatic crl_book_msg_t indicative_msg(int unsigned inst);
    return builder.indicative_msg(inst);
  endfunction

  function automatic crl_book_msg_t ref_msg(int unsigned inst, int unsigned tick);
    return builder.ref_msg(inst, tick);
  endfunction

  function automatic crl_book_msg_t mass_msg(int unsigned session, bit disconnect = 1'b0);
    return builder.mass_msg(session, disconnect);
  endfunction

  function automatic crl_book_msg_t mass_inst_msg(int unsigned inst, int unsigned session,
                                                  bit all_sessions);
    return builder.mass_inst_msg(inst, session, all_sessions);
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  localparam int unsigned NumTestInstruments = (Cfg.NumInstruments < 3) ? Cfg.NumInstruments : 3;
  localparam int unsigned NumTestSessions = 4;
  localparam int unsigned NeighbourSession = 5;
  localparam int unsigned NumRateInstruments = (Cfg.NumInstruments < 8) ? Cfg.NumInstruments : 8;
  localparam int unsigned MidTick = Cfg.NumTicks / 2;

  task automatic open_instruments(int unsigned first = 0, int unsigned count = NumTestInstruments);
    for (int unsigned inst = first; inst < count; inst++) begin
      release_message(state_msg(inst, StateContinuous));
    end
  endtask

  task automatic random_traffic(int unsigned count, int unsigned instruments = NumTestInstruments);
    for (int unsigned number = 0; number < count; number++) begin
      int unsigned inst;
      int unsigned session;
      int unsigned choice;
      bit          side;
      int unsigned tick;
      int unsigned quantity;
      order_s      target;
      int unsigned other;

      if (number % 250 == 249) begin
        wait_idle();
        check_books(instruments);
      end

      inst     = $urandom_range(instruments - 1);
      session  = $urandom_range(NumTestSessions - 1);
      side     = $urandom_range(1);
      tick     = MidTick - tick_span / 2 + $urandom_range(tick_span) + (side ? 1 : -1);
      quantity = 1 + $urandom_range(30);
      choice   = $urandom_range(99);

      if (choice < 45) begin
        release_message(new_order(inst, session, side, tick, quantity));
      end else if (choice < 52) begin
        release_message(new_order(inst, session, side, tick, quantity, OrdLimit, TifIoc));
      end else if (choice < 55) begin
        release_message(new_order(inst, session, side, 0, quantity, OrdMarket, TifIoc));
      end else if (choice < 60) begin
        release_message(new_order(inst, session, side, tick, quantity, OrdLimit, TifDay, 1'b1));
      end else if (choice < 63) begin
        if ($urandom_range(1)) begin
          release_message(new_order(inst, session, side, tick, quantity, OrdLimit, TifFok));
        end else begin
          release_message(new_order(
                          inst,
                          session,
                          side,
                          tick,
                          quantity,
                          OrdMinQty,
                          $urandom_range(
                              1
                          ) ? TifDay : TifIoc,
                          1'b0,
                          1 + $urandom_range(
                              quantity - 1)
                          ));
        end
      end else if (choice < 66 && Cfg.EnIceberg) begin
        release_message(new_order(
                        inst,
                        session,
                        side,
                        tick,
                        quantity + 10,
                        OrdIceberg,
                        TifDay,
                        1'b0,
                        1 + $urandom_range(
                            5)
                        ));
      end else if (choice < 80) begin
        if (model.live_count(
                inst
            ) != 0 && model.pick_live(
                inst, $urandom_range(model.live_count(inst) - 1), target
            )) begin
          release_message(named(BkCancel, inst, target.session, target.id));
        end
      end else if (choice < 93) begin
        if (model.live_count(
                inst
            ) != 0 && model.pick_live(
                inst, $urandom_range(model.live_count(inst) - 1), target
            )) begin
          int unsigned new_tick;
          int unsigned new_quantity;
          new_tick     = ($urandom_range(1)) ? target.tick : tick;
          new_quantity = 1 + $urandom_range(target.visible + target.hidden + 5);
          release_message(named(BkModify, inst, target.session, target.id, new_tick, new_quantity));
        end
      end else if (choice < 95) begin
        // A slot field beyond the pool, a live order of this instrument under
        // another generation, or a live order of another instrument
        if (instruments > 1 && $urandom_range(2) == 0) begin
          other = (inst + 1 + $urandom_range(instruments - 2)) % instruments;
          if (model.live_count(
                  other
              ) != 0 && model.pick_live(
                  other, $urandom_range(model.live_count(other) - 1), target
              )) begin
            if ($urandom_range(1)) begin
              release_message(named(BkCancel, inst, target.session, target.id));
            end else begin
              release_message(named(BkModify, inst, target.session, target.id, tick, quantity));
            end
          end
        end else if ($urandom_range(1) && Cfg.NumOrders < (1 << IdSlotBits)) begin
          release_message(named(
                          BkCancel,
                          inst,
                          session,
                          Cfg.NumOrders + $urandom_range(
                              (1 << IdSlotBits) - 1 - Cfg.NumOrders)
                          ));
        end else if (model.live_count(
                inst
            ) != 0 && model.pick_live(
                inst, $urandom_range(model.live_count(inst) - 1), target
            )) begin
          release_message(
              named(
              BkCancel, inst, target.session, target.id + ((1 + $urandom_range(2)) << IdSlotBits)));
        end
      end else if (choice < 97) begin
        release_message(state_msg(inst, $urandom_range(1) ? StateHalted : StateContinuous));
        release_message(state_msg(inst, StateContinuous));
      end else if (choice < 98) begin
        // Half of the barriers meet older messages still in flight
        if ($urandom_range(1)) wait_idle();
        unique case ($urandom_range(
            3
        ))
          0: release_message(mass_msg(session));
          1: release_message(mass_msg(session, 1'b1));
          2: release_message(mass_inst_msg(inst, session, 1'b0));
          default: release_message(mass_inst_msg(inst, session, 1'b1));
        endcase
      end else begin
        crl_book_msg_t msg;
        msg            = '0;
        msg.kind       = BkRefPrice;
        msg.instrument = InstW'(inst);
        msg.tick       = TickW'(MidTick);
        msg.price      = price_of(MidTick);
        release_message(msg);
      end
    end
  endtask


  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------

  // Rest enough asks from the middle out to the ladder edge for 100 fills,
  // then sweep them with one buy and time the fills.
  task automatic test_sweep();
    int unsigned placed;
    int unsigned first_fill;
    int unsigned fills_before;
    longint      start_cycle;
    longint      end_cycle;
    int unsigned sweep_fills;
    int unsigned tick;

    stall_percent        = 0;
    retire_delay_percent = 0;
    placed               = 0;
    tick                 = MidTick;
    while (placed < 100) begin
      release_message(new_order(0, 1 + placed % 3, SideSell, tick, 1 + placed % 4));
      placed++;
      if (placed % 3 == 0) tick = (tick == Cfg.NumTicks - 1) ? MidTick : tick + 1;
    end
    // One order sits at the window edge itself
    release_message(new_order(0, 1, SideSell, Cfg.NumTicks - 1, 2));
    wait_idle();

    fills_before = fills_seen;
    first_fill   = result_cycles.size();
    release_message(new_order(0, 0, SideBuy, 0, 100_000, OrdMarket, TifIoc));
    wait_idle();
    sweep_fills = fills_seen - fills_before;
    if (sweep_fills != 101) begin
      $error("sweep made %0d fills, expected 101", sweep_fills);
      errors++;
    end
    start_cycle = result_cycles[first_fill];
    end_cycle   = result_cycles[first_fill+sweep_fills-1];
    check_rate("book_sweep cycles_per_fill",
               real'(end_cycle - start_cycle) / real'(sweep_fills - 1), 4.0);
    expect_empty(0, SideSell);
  endtask

  task automatic expect_empty(int unsigned inst, bit side);
    int unsigned tick;
    if (model.best(inst, side, tick)) begin
      $error("model still holds side %0d of instrument %0d at tick %0d", side, inst, tick);
      errors++;
    end
    if (u_ladder.u_bitmap_ram.gen_array.memory_q[inst*2+side] != '0) begin
      $error("bitmap row of instrument %0d side %0d is not empty", inst, side);
      errors++;
    end
  endtask

  // Single-op messages on one instrument back to back
  task automatic test_interval();
    int unsigned first;
    int unsigned count;
    stall_percent        = 0;
    retire_delay_percent = 0;
    count                = 200;
    first                = result_cycles.size();
    for (int unsigned number = 0; number < count; number++) begin
      release_message(new_order(
                      1, number % 4, number % 2, (number % 2) ? MidTick + 4 : MidTick - 4, 5));
    end
    wait_idle();
    check_rate("book_interval_1inst cycles_per_message", cycles_per_result(first, count), 16.0);
  endtask

  task automatic test_named();
    order_s      target;
    int unsigned id;

    // Never-used slot, and a slot field beyond the pool
    release_message(named(BkCancel, 0, 0, Cfg.NumOrders - 1));
    expect_first(ResReject, RsnUnknownOrder, "cancel of a never-used slot");
    release_message(named(BkCancel, 0, 0, (1 << IdSlotBits) - 1));
    expect_first(ResReject, RsnUnknownOrder, "cancel beyond the pool");

    // Wrong instrument, foreign session, wrong generation, then the real cancel
    release_message(new_order(0, 2, SideBuy, MidTick - 3, 10));
    wait_idle();
    void'(model.pick_live(0, 0, target));
    id = target.id;
    release_message(named(BkCancel, 1, 2, id));
    expect_first(ResReject, RsnUnknownOrder, "cancel naming the wrong instrument");
    release_message(named(BkModify, 1, 2, id + (1 << IdSlotBits), MidTick - 3, 5));
    expect_first(ResReject, RsnUnknownOrder, "stale modify naming the wrong instrument");
    release_message(named(BkCancel, 0, 3, id));
    expect_first(ResReject, RsnUnknownOrder, "cancel of another session's order");
    release_message(named(BkCancel, 0, 2, id + (1 << IdSlotBits)));
    expect_first(ResReject, RsnUnknownOrder, "cancel with a newer generation");
    release_message(named(BkCancel, 0, 2, id));
    expect_first(ResCancel, RsnRequested, "cancel");
    release_message(named(BkCancel, 0, 2, id));
    expect_first(ResReject, RsnUnknownOrder, "second cancel");
    wait_idle();
  endtask

  // An order ID stays stale after its slot is handed out again
  task automatic test_stale();
    int unsigned old_id;
    order_s      target;
    release_message(new_order(0, 1, SideBuy, MidTick - 5, 10));
    wait_idle();
    void'(model.pick_live(0, 0, target));
    old_id = target.id;
    release_message(named(BkCancel, 0, 1, old_id));
    // Burn through the fresh slots with orders that never rest
    while (model.high_water < Cfg.NumOrders) begin
      release_message(new_order(1, 0, SideSell, MidTick + 5, 1, OrdLimit, TifIoc));
    end
    release_message(new_order(0, 1, SideBuy, MidTick - 5, 7));
    wait_idle();
    release_message(named(BkCancel, 0, 1, old_id));
    expect_first(ResReject, RsnUnknownOrder, "cancel with an old generation");
    wait_idle();
  endtask

  // Modify: across the book, and a post-only modify that must keep priority
  task automatic test_modify();
    order_s bid;
    order_s first;
    release_message(new_order(2, 1, SideBuy, MidTick - 1, 10));
    release_message(new_order(2, 2, SideSell, MidTick, 10));
    wait_idle();
    void'(model.pick_live(2, 0, bid));
    if (bid.side != SideBuy) void'(model.pick_live(2, 1, bid));
    release_message(named(BkModify, 2, 1, bid.id, MidTick + 1, 10));
    expect_first(ResUnlink, RsnNone, "modify across the book");
    if (last_expected.size() < 2 || last_expected[1].kind != ResFill) begin
      $error("modify across the book does not trade");
      errors++;
    end
    wait_idle();

    release_message(new_order(2, 1, SideBuy, MidTick - 2, 10, OrdLimit, TifDay, 1'b1));
    release_message(new_order(2, 3, SideBuy, MidTick - 2, 10));
    release_message(new_order(2, 2, SideSell, MidTick, 10));
    wait_idle();
    void'(model.pick_live(2, 0, first));
    for (int unsigned pick = 0; pick < model.live_count(2); pick++) begin
      void'(model.pick_live(2, pick, first));
      if (first.post_only) break;
    end
    release_message(named(BkModify, 2, 1, first.id, MidTick, 10));
    expect_first(ResReject, RsnPostOnlyCross, "post-only modify across the book");
    release_message(new_order(2, 2, SideSell, MidTick - 2, 10));
    wait_idle();
  endtask

  // Fill the pool with resting orders; the next order is rejected, not hung
  task automatic test_exhaust();
    int unsigned number;
    number = 0;
    while (model.high_water < Cfg.NumOrders || model.free_ids.size() != 0) begin
      release_message(
          new_order(number % NumTestInstruments, number % 4, SideBuy, MidTick - 1 - number % 8, 1));
      number++;
    end
    release_message(new_order(0, 0, SideBuy, MidTick - 2, 1));
    expect_first(ResReject, RsnPoolEmpty, "order with the pool exhausted");
    wait_idle();
    // A session mass cancel returns slots, after which orders are accepted
    release_message(mass_msg(1));
    wait_idle();
    release_message(new_order(0, 0, SideBuy, MidTick - 2, 1));
    expect_first(ResPlace, RsnNone, "order after slots are returned");
    wait_idle();
  endtask


  // FOK that exactly equals the reachable quantity, iceberg reserve included
  task automatic test_fok_exact();
    crl_book_msg_t msg;
    release_message(new_order(0, 2, SideSell, MidTick, 40, OrdIceberg, TifDay, 1'b0, 10));
    release_message(new_order(0, 4, SideSell, MidTick + 1, 20));
    release_message(new_order(0, 6, SideSell, MidTick + 2, 50));
    wait_idle();
    release_message(new_order(0, 0, SideBuy, MidTick + 1, 61, OrdLimit, TifFok));
    expect_first(ResStep, RsnNone, "FOK one short of the reachable quantity");
    if (last_expected[last_expected.size()-1].reason != RsnFokUnfilled) begin
      $error("FOK one short is not rejected");
      errors++;
    end
    release_message(new_order(0, 0, SideBuy, MidTick + 1, 60, OrdLimit, TifFok));
    if (!last_expected[last_expected.size()-1].flags.aggressor_done) begin
      $error("FOK equal to the reachable quantity does not fill");
      errors++;
    end
    wait_idle();
  endtask

  // Self-trade against an iceberg in the middle of a sweep, in each mode
  task automatic test_stp_sweep();
    for (int mode = StpCancelResting; mode <= StpDecrement; mode++) begin
      crl_book_msg_t msg;
      release_message(new_order(1, 2, SideSell, MidTick, 10));
      release_message(new_order(1, 1, SideSell, MidTick + 1, 25, OrdIceberg, TifDay, 1'b0, 5));
      release_message(new_order(1, 3, SideSell, MidTick + 2, 10));
      wait_idle();
      msg          = new_order(1, 0, SideBuy, MidTick + 2, 30);
      msg.stp_mode = crl_stp_e'(mode);
      release_message(msg);
      wait_idle();
      release_message(mass_inst_msg(1, 0, 1'b1));
      wait_idle();
    end
  endtask

  // An iceberg of another firm ahead of an own-group order: only its
  // visible part is reachable, so the FOK is killed without a fill
  task automatic test_fok_own_group();
    crl_book_msg_t msg;
    for (int mode = StpCancelResting; mode <= StpDecrement; mode++) begin
      release_message(new_order(2, 2, SideSell, MidTick, 100, OrdIceberg, TifDay, 1'b0, 10));
      release_message(new_order(2, 1, SideSell, MidTick, 20));
      wait_idle();
      msg          = new_order(2, 0, SideBuy, MidTick, 50, OrdLimit, TifFok);
      msg.stp_mode = crl_stp_e'(mode);
      release_message(msg);
      foreach (last_expected[index]) begin
        if (mode != StpCancelResting && last_expected[index].kind == ResFill) begin
          $error("FOK in self-trade mode %0d fills behind an own-group order", mode);
          errors++;
        end
      end
      wait_idle();
      release_message(mass_inst_msg(2, 0, 1'b1));
      wait_idle();
    end
  endtask

  // Other firms only, three orders deep at the first level. A slow sweep on
  // instrument 0 keeps the FOK away from the head, so the FOK parks after
  // its second order and must resume inside the same level queue.
  task automatic test_fok_queue();
    crl_book_msg_t msg;
    int unsigned   parks_before;
    for (int mode = StpCancelResting; mode <= StpDecrement; mode++) begin
      for (int unsigned order = 0; order < 8; order++) begin
        release_message(new_order(0, 2, SideSell, MidTick + order % 4, 5));
      end
      release_message(new_order(1, 2, SideSell, MidTick, 20));
      release_message(new_order(1, 4, SideSell, MidTick, 20));
      release_message(new_order(1, 6, SideSell, MidTick, 20));
      release_message(new_order(1, 2, SideSell, MidTick + 1, 20));
      wait_idle();

      // Sweep first, then the FOK behind it
      parks_before         = parks_seen;
      retire_delay_percent = 98;
      release_message(new_order(0, 0, SideBuy, MidTick + 3, 40));
      msg          = new_order(1, 0, SideBuy, MidTick + 1, 70, OrdLimit, TifFok);
      msg.stp_mode = crl_stp_e'(mode);
      release_message(msg);
      if (!last_expected[last_expected.size()-1].flags.aggressor_done) begin
        $error("FOK in self-trade mode %0d does not fill across a queue of other firms", mode);
        errors++;
      end
      while (window.size() > 1 && parks_seen == parks_before) step();
      retire_delay_percent = 0;
      if (parks_seen == parks_before) begin
        $error("FOK in self-trade mode %0d never parked", mode);
        errors++;
      end
      wait_idle();

      release_message(mass_inst_msg(1, 0, 1'b1));
      wait_idle();
    end
  endtask

  // Decrement against a resting order of 10 in the same group. Each reduction
  // is one record with both sides, and nothing follows it when the aggressor
  // is used up. A larger aggressor rests its remainder.
  task automatic test_stp_decrement();
    crl_book_msg_t msg;
    order_s        resting;
    int unsigned   sizes        [3] = '{4, 10, 15};
    int unsigned   price_before;

    foreach (sizes[index]) begin
      int unsigned reduction;
      bit          used_up;
      release_message(new_order(0, 0, SideSell, MidTick, 10));
      wait_idle();
      void'(model.pick_live(0, 0, resting));
      price_before = model.last_price[0];
      msg          = new_order(0, 1, SideBuy, MidTick + 1, sizes[index]);
      msg.stp_mode = StpDecrement;
      release_message(msg);
      reduction = (sizes[index] < 10) ? sizes[index] : 10;
      used_up   = sizes[index] <= 10;
      if (last_expected.size() != (used_up ? 1 : 2) ||
          last_expected[0].kind != ((sizes[index] < 10) ? ResReduce : ResCancel) ||
          last_expected[0].reason != RsnSelfTrade || !last_expected[0].flags.stp_contra ||
          last_expected[0].order_id != resting.id || last_expected[0].order_session != 0 ||
          last_expected[0].leaves != 10 - reduction || last_expected[0].contra_id != last_id ||
          last_expected[0].contra_session != 1 || last_expected[0].quantity != reduction ||
          last_expected[0].contra_leaves != sizes[index] - reduction ||
          last_expected[0].flags.last != used_up || last_expected[0].free_contra != used_up ||
          (!used_up && last_expected[1].kind != ResPlace)) begin
        $error("decrement of %0d: model does not give one record for both sides", sizes[index]);
        errors++;
      end
      wait_idle();
      if (model.last_price[0] != price_before) begin
        $error("decrement of %0d: model moves the last trade price", sizes[index]);
        errors++;
      end
      expect_dyn(0, 1'b0);
      release_message(mass_inst_msg(0, 0, 1'b1));
      wait_idle();
    end
  endtask

  // A halt sequenced between two messages on one instrument
  task automatic test_halt();
    order_s resting;
    release_message(new_order(0, 1, SideSell, MidTick + 2, 10));
    release_message(new_order(0, 2, SideBuy, MidTick + 2, 4));
    release_message(state_msg(0, StateHalted));
    release_message(new_order(0, 2, SideBuy, MidTick + 2, 4));
    expect_first(ResReject, RsnStateForbids, "order after the halt");
    void'(model.pick_live(0, 0, resting));
    release_message(named(BkModify, 0, resting.session, resting.id, resting.tick, 1));
    expect_first(ResReject, RsnStateForbids, "modify while halted");
    release_message(named(BkCancel, 0, resting.session, resting.id));
    expect_first(ResCancel, RsnRequested, "cancel while halted");
    release_message(state_msg(0, StateContinuous));
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Reset and the first ops
  // --------------------------------------------------------------------------

  // Every instrument is opened and takes one order while the pipeline still
  // holds whatever its unreset registers powered up with
  task automatic test_after_reset();
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned inst = 0; inst < NumRateInstruments; inst++) begin
      release_message(new_order(
                      inst, inst % 4, inst % 2, (inst % 2) ? MidTick + 1 : MidTick - 1, 1 + inst));
    end
    wait_idle();
    for (int unsigned inst = 0; inst < NumRateInstruments; inst++) expect_dyn(inst, 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Op pipeline tests
  // --------------------------------------------------------------------------

  // Level entries, queue links and order rows of one instrument against the
  // model, read by backdoor while the book is idle. The tail's next link and
  // the head's prev link are never used, so they are not compared.
  task automatic check_book(int unsigned inst);
    for (int side = 0; side < 2; side++) begin
      for (int unsigned tick = 0; tick < Cfg.NumTicks; tick++) begin
        int unsigned     key;
        int unsigned     queue   [$];
        int unsigned     row;
        crl_level_t      level;
        longint unsigned visible;
        longint unsigned hidden;
        int unsigned     slot;
        key = model.level_key(inst, side, tick);
        if (model.level_empty(key)) continue;
        queue   = model.levels[key];
        row     = inst * 2 + side;
        level   = crl_level_t'(u_ladder.u_level_ram.gen_array.memory_q[row*Cfg.NumTicks+tick]);
        visible = 0;
        hidden  = 0;
        foreach (queue[index]) begin
          visible += model.orders[queue[index]].visible;
          hidden += model.orders[queue[index]].hidden;
        end
        if (level.count != queue.size() || level.head != queue[0] ||
            level.tail != queue[queue.size()-1] || level.visible != visible ||
            level.hidden != hidden) begin
          $error(
              "inst %0d side %0d tick %0d: level %0h..%0h x%0d %0d/%0d, model %0h..%0h x%0d %0d/%0d",
              inst, side, tick, level.head, level.tail, level.count, level.visible, level.hidden,
              queue[0], queue[queue.size()-1], queue.size(), visible, hidden);
          errors++;
          continue;
        end
        slot = level.head;
        foreach (queue[index]) begin
          crl_order_t order;
          order_s     want;
          want  = model.orders[queue[index]];
          order = crl_order_t'(u_order_pool.u_order_ram.gen_array.memory_q[queue[index]]);
          if (slot != queue[index]) begin
            $error("instrument %0d side %0d tick %0d: queue place %0d holds slot %0h, model %0h",
                   inst, side, tick, index, slot, queue[index]);
            errors++;
            break;
          end
          if (!order.in_use || order.instrument != inst || order.side != side ||
              order.tick != tick || order.visible != want.visible ||
              order.hidden != want.hidden || order.session != want.session ||
              order.generation[id_gen_w(
                  Cfg
              )-1:0] != want.id >> IdSlotBits) begin
            $error("slot %0h: order row differs from the model (in use %0d, %0d/%0d)",
                   queue[index], order.in_use, order.visible, order.hidden);
            errors++;
          end
          slot = int'(u_order_pool.u_next_ram.gen_array.memory_q[slot]);
        end
      end
    end
  endtask

  task automatic check_books(int unsigned instruments);
    for (int unsigned inst = 0; inst < instruments; inst++) check_book(inst);
    check_dead_rows();
  endtask

  // Rows of orders that the model does not hold must not be in use
  task automatic check_dead_rows();
    for (int unsigned slot = 0; slot < Cfg.NumOrders; slot++) begin
      crl_order_t order;
      order = crl_order_t'(u_order_pool.u_order_ram.gen_array.memory_q[slot]);
      if (order.in_use && !model.orders.exists(slot)) begin
        $error("slot %0h: row in use, but the model holds no order there", slot);
        errors++;
      end
    end
  endtask

  // Last trade price, and the changed bit where the test asks for it
  task automatic expect_dyn(int unsigned inst, bit check_changed);
    if (dyn_table[inst].last_price != PriceW'(model.last_price[inst])) begin
      $error("instrument %0d: last trade price %0d, model %0d", inst, dyn_table[inst].last_price,
             model.last_price[inst]);
      errors++;
    end
    if (check_changed && dyn_table[inst].book_changed != model.book_changed[inst]) begin
      $error("instrument %0d: book_changed %0d, model %0d", inst, dyn_table[inst].book_changed,
             model.book_changed[inst]);
      errors++;
    end
  endtask

  function automatic real cycles_per_result(int unsigned first, int unsigned count);
    if (count < 2 || result_cycles.size() < first + count) return 1.0e9;
    return real'(result_cycles[first+count-1] - result_cycles[first]) / real'(count - 1);
  endfunction

  task automatic check_rate(string name, real measured, real target);
    $display("MEASURED %s %0.2f (target %0.2f)", name, measured, target);
    if (measured > target) begin
      $error("%s: %0.2f cycles, target %0.2f", name, measured, target);
      errors++;
    end
  endtask

  // Every level of both sides must hold what the model holds: a market order
  // of each side sweeps the book and the model checks every fill
  task automatic sweep_clean(int unsigned inst);
    wait_idle();
    check_book(inst);
    release_message(new_order(inst, 9, SideBuy, 0, 1_000_000, OrdMarket, TifIoc));
    release_message(new_order(inst, 9, SideSell, 0, 1_000_000, OrdMarket, TifIoc));
    wait_idle();
    expect_empty(inst, SideBuy);
    expect_empty(inst, SideSell);
  endtask

  // Resting adds spread over some instruments, fed without gaps. One
  // instrument takes a message per 16 cycles, so fewer than four cannot
  // reach 4 cycles per message.
  task automatic test_rate(int unsigned instruments, int unsigned count);
    int unsigned first;
    real         target;
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, instruments);
    wait_idle();
    target = (instruments >= 4) ? 4.0 : 16.0 / real'(instruments);
    first  = result_cycles.size();
    for (int unsigned number = 0; number < count; number++) begin
      int unsigned inst;
      int unsigned round;
      bit          side;
      inst  = number % instruments;
      round = number / instruments;
      side  = round % 2;
      release_message(
          new_order(
          inst, round % 4, side, side ? MidTick + 2 + round % 5 : MidTick - 2 - round % 5, 5));
    end
    wait_idle();
    check_rate($sformatf("book_rate_%0dinst cycles_per_message", instruments), cycles_per_result(
               first, count), target);
  endtask

  // Every aggressor fills exactly one resting order, so each
  // message is one op and must cost one slot
  task automatic test_fill_one(int unsigned instruments, int unsigned count);
    int unsigned first;
    int unsigned fills_before;
    open_instruments(NumTestInstruments, instruments);
    for (int unsigned number = 0; number < count; number++) begin
      release_message(new_order(
                      number % instruments,
                      2 + number % 2,
                      SideSell,
                      MidTick + 1 + (number / instruments) % 3,
                      3
                      ));
    end
    wait_idle();
    stall_percent        = 0;
    retire_delay_percent = 0;
    first                = result_cycles.size();
    fills_before         = fills_seen;
    for (int unsigned number = 0; number < count; number++) begin
      release_message(new_order(number % instruments, 0, SideBuy, MidTick + 3, 3));
      if (last_expected.size() != 1 || last_expected[0].kind != ResFill ||
          !last_expected[0].flags.last) begin
        $error("aggressor %0d is not one fill in the model", number);
        errors++;
      end
    end
    wait_idle();
    if (fills_seen - fills_before != count) begin
      $error("%0d fills for %0d aggressors", fills_seen - fills_before, count);
      errors++;
    end
    check_rate($sformatf("book_fill_one_%0dinst cycles_per_message", instruments),
               cycles_per_result(first, count), 4.0);
    for (int unsigned inst = 0; inst < instruments; inst++) expect_dyn(inst, 1'b0);
  endtask

  // Neighbours in one queue cancelled back to back, in either order, with
  // other instruments busy in between. Every third round the run belongs to
  // one session and a session mass cancel takes it in consecutive slots.
  task automatic test_cancel_neighbours(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned ids        [6];
      int unsigned sessions   [6];
      int unsigned start;
      int unsigned length;
      int unsigned tick;
      bit          side;
      bit          backward;
      bit          by_session;
      side       = round % 2;
      tick       = side ? MidTick + 1 + round % 3 : MidTick - 1 - round % 3;
      start      = $urandom_range(4);
      length     = (start < 4 && $urandom_range(1)) ? 3 : 2;
      backward   = $urandom_range(1);
      by_session = round % 3 == 2;
      for (int unsigned index = 0; index < 6; index++) begin
        sessions[index] = (by_session && index >= start && index < start + length) ?
            NeighbourSession : $urandom_range(NumTestSessions - 1);
        release_message(new_order(0, sessions[index], side, tick, 1 + $urandom_range(9)));
        ids[index] = last_id;
      end
      wait_idle();
      if (by_session) begin
        release_message(mass_msg(NeighbourSession));
      end else begin
        for (int unsigned number = 0; number < length; number++) begin
          int unsigned index;
          index = backward ? start + length - 1 - number : start + number;
          release_message(new_order(1 + number % 2, 3, SideBuy, MidTick - 6, 1));
          if ($urandom_range(3) == 0) begin
            release_message(named(BkModify, 0, sessions[index], ids[index], tick, 1));
          end else begin
            release_message(named(BkCancel, 0, sessions[index], ids[index]));
          end
        end
      end
      wait_idle();
      check_book(0);
      sweep_clean(0);
    end
    release_message(mass_inst_msg(1, 0, 1'b1));
    release_message(mass_inst_msg(2, 0, 1'b1));
    wait_idle();
  endtask

  // A session's orders side by side in one level, with other sessions'
  // orders at both ends of the run
  task automatic test_mass_session_level(int unsigned count);
    int unsigned first;
    release_message(new_order(0, 2, SideBuy, MidTick - 2, 7));
    for (int unsigned number = 0; number < count; number++) begin
      release_message(new_order(0, 1, SideBuy, MidTick - 2, 1 + number % 5));
    end
    release_message(new_order(0, 3, SideBuy, MidTick - 2, 9));
    release_message(new_order(0, 1, SideBuy, MidTick - 3, 4));
    wait_idle();
    stall_percent        = 0;
    retire_delay_percent = 0;
    first                = result_cycles.size();
    release_message(mass_msg(1));
    if (last_expected.size() != count + 2) begin
      $error("model cancels %0d orders, expected %0d", last_expected.size() - 1, count + 1);
      errors++;
    end
    wait_idle();
    check_rate("book_mass_session cycles_per_order", cycles_per_result(first, count + 1), 4.0);
    sweep_clean(0);
  endtask

  task automatic test_mass_instrument_rate(int unsigned count);
    int unsigned first;
    for (int unsigned number = 0; number < count; number++) begin
      bit side;
      side = number % 2;
      release_message(new_order(
                      0,
                      number % NumTestSessions,
                      side,
                      side ? MidTick + 1 + number % 11 : MidTick - 1 - number % 11,
                      1 + number % 6
                      ));
    end
    wait_idle();
    stall_percent        = 0;
    retire_delay_percent = 0;
    first                = result_cycles.size();
    release_message(mass_inst_msg(0, 0, 1'b1));
    if (last_expected.size() != count + 1) begin
      $error("model cancels %0d orders, expected %0d", last_expected.size() - 1, count);
      errors++;
    end
    wait_idle();
    check_rate("book_mass_instrument cycles_per_order", cycles_per_result(first, count), 4.0);
    expect_empty(0, SideBuy);
    expect_empty(0, SideSell);
  endtask

  // Icebergs at consecutive levels, two per level, each refilling several
  // times before the sweep moves on
  task automatic test_iceberg_sweep();
    int unsigned first;
    int unsigned fills_before;
    int unsigned fills;
    for (int unsigned level = 0; level < 8; level++) begin
      release_message(new_order(0, 1, SideSell, MidTick + level, 12, OrdIceberg, TifDay, 1'b0, 3));
      release_message(new_order(0, 2, SideSell, MidTick + level, 8, OrdIceberg, TifDay, 1'b0, 2));
      release_message(new_order(0, 3, SideSell, MidTick + level, 2));
    end
    wait_idle();
    stall_percent        = 0;
    retire_delay_percent = 0;
    fills_before         = fills_seen;
    first                = result_cycles.size();
    release_message(new_order(0, 0, SideBuy, MidTick + 7, 8 * 22));
    wait_idle();
    fills = fills_seen - fills_before;
    if (fills != 8 * 9) begin
      $error("iceberg sweep made %0d fills, expected %0d", fills, 8 * 9);
      errors++;
    end
    check_rate("book_iceberg_sweep cycles_per_fill", cycles_per_result(first, fills), 4.0);
    expect_empty(0, SideSell);
    expect_dyn(0, 1'b0);
  endtask

  // With one instrument alone a continuation may issue speculatively. Each
  // case ends the message at its first fill: aggressor used up, limit
  // reached, or book empty.
  task automatic test_dropped_continuation(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned quantity;
      quantity = 1 + $urandom_range(5);
      unique case (round % 4)
        0: begin
          release_message(new_order(0, 2, SideSell, MidTick, quantity));
          release_message(new_order(0, 2, SideSell, MidTick + 1, 4));
          wait_idle();
          release_message(new_order(0, 0, SideBuy, MidTick + 1, quantity));
        end
        1: begin
          release_message(new_order(0, 2, SideSell, MidTick, quantity));
          release_message(new_order(0, 2, SideSell, MidTick + 1, 4));
          wait_idle();
          release_message(new_order(0, 0, SideBuy, MidTick, quantity + 3));
        end
        2: begin
          release_message(new_order(0, 2, SideSell, MidTick, quantity));
          wait_idle();
          release_message(new_order(0, 0, SideBuy, MidTick + 4, quantity + 2, OrdLimit, TifIoc));
        end
        default: begin
          release_message(new_order(0, 2, SideBuy, MidTick - 1, quantity));
          release_message(new_order(0, 3, SideBuy, MidTick - 1, 2));
          wait_idle();
          release_message(new_order(0, 0, SideSell, 0, quantity, OrdMarket, TifIoc));
        end
      endcase
      wait_idle();
      // The next message on the instrument must see the book the ended one left
      release_message(new_order(0, 1, SideBuy, MidTick - 3, 1));
      release_message(new_order(0, 1, SideSell, MidTick + 3, 1));
      wait_idle();
      expect_rows(0);
      sweep_clean(0);
    end
  endtask

  // Sweeps behind a slow head park after two ops and resume as the head,
  // while single-op messages of other instruments fill the slots between
  task automatic test_park_resume(int unsigned rounds);
    int unsigned parks_before;
    int unsigned resumes_before;
    open_instruments(NumTestInstruments, NumRateInstruments);
    parks_before   = parks_seen;
    resumes_before = resumes_seen;
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned inst = 0; inst < 3; inst++) begin
        for (int unsigned number = 0; number < 6 + 4 * inst; number++) begin
          release_message(new_order(inst, 2 + number % 2, SideSell, MidTick + number % 4, 2));
        end
      end
      wait_idle();
      retire_delay_percent = 30;
      retire_hold          = 1'b1;
      release_message(new_order(0, 0, SideBuy, MidTick + 3, 12 * 2));
      release_message(new_order(1, 0, SideBuy, MidTick + 3, 14 * 2 - 3));
      for (int unsigned number = 0; number < 6; number++) begin
        release_message(new_order(
                        3 + number % (NumRateInstruments - 3),
                        number % 4,
                        number % 2,
                        (number % 2) ? MidTick + 5 : MidTick - 5,
                        1
                        ));
      end
      release_message(new_order(2, 1, SideBuy, MidTick + 3, 18 * 2, OrdLimit, TifIoc));
      for (int unsigned number = 0; number < 6; number++) begin
        release_message(new_order(
                        3 + number % (NumRateInstruments - 3),
                        number % 4,
                        number % 2,
                        (number % 2) ? MidTick + 6 : MidTick - 6,
                        1
                        ));
      end
      repeat (100 + 50 * round) step();
      retire_hold = 1'b0;
      wait_idle();
      retire_delay_percent = 0;
      for (int unsigned inst = 0; inst < 3; inst++) begin
        expect_rows(inst);
        sweep_clean(inst);
      end
    end
    $display("parks %0d, resumes %0d", parks_seen - parks_before, resumes_seen - resumes_before);
    if (parks_seen == parks_before || resumes_seen == resumes_before) begin
      $error("no message parked and resumed");
      errors++;
    end
  endtask

  // Use up the fresh slots with orders that never rest, so that every later
  // slot comes from the free list and the model checks its ID
  task automatic burn_fresh_slots();
    while (model.high_water < Cfg.NumOrders) begin
      release_message(new_order(2, 0, SideSell, MidTick + 5, 1, OrdLimit, TifIoc));
    end
    wait_idle();
  endtask

  // A stale ID whose slot now holds a live order of another instrument, named
  // while that instrument's ops are writing the row
  task automatic test_stale_busy(int unsigned rounds);
    int unsigned old_id;
    int unsigned new_id;
    release_message(new_order(0, 1, SideBuy, MidTick - 5, 10));
    wait_idle();
    old_id = last_id;
    release_message(named(BkCancel, 0, 1, old_id));
    burn_fresh_slots();
    release_message(new_order(1, 2, SideSell, MidTick + 1, 10 * rounds));
    new_id = last_id;
    if ((new_id & ((1 << IdSlotBits) - 1)) != (old_id & ((1 << IdSlotBits) - 1))) begin
      $error("stale test: slot %0h was not handed out again", old_id);
      errors++;
    end
    release_message(new_order(1, 3, SideSell, MidTick + 2, 10 * rounds));
    wait_idle();
    for (int unsigned round = 0; round < rounds; round++) begin
      release_message(new_order(1, 0, SideBuy, MidTick + 2, 7 + round % 5));
      unique case (round % 5)
        0: release_message(named(BkCancel, 0, 1, old_id));
        1: release_message(named(BkModify, 0, 1, old_id, MidTick - 4, 3));
        2: release_message(named(BkCancel, 0, 2, new_id));
        3: release_message(named(BkModify, 2, 2, new_id, MidTick + 1, 2));
        default: release_message(named(BkCancel, 2, 1, old_id));
      endcase
      expect_first(ResReject, RsnUnknownOrder, "stale ID into a busy book");
      release_message(new_order(1, 1, SideBuy, MidTick - 1, 1));
    end
    wait_idle();
    sweep_clean(1);
    sweep_clean(0);
  endtask

  // A session mass cancel comes back to an instrument whose
  // best level it emptied one or two ops earlier
  task automatic test_mass_return(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned between;
      bit          side;
      int unsigned step_sign;
      between = 1 + round % 3;
      side    = (round / 3) % 2;
      release_message(new_order(0, 1, side, side ? MidTick + 1 : MidTick - 1, 5));
      for (int unsigned number = 0; number < between; number++) begin
        release_message(new_order(1 + number % 2, 1, SideBuy, MidTick - 4, 3));
      end
      release_message(new_order(0, 1, side, side ? MidTick + 2 : MidTick - 2, 5));
      release_message(new_order(0, 2, side, side ? MidTick + 3 : MidTick - 3, 5));
      wait_idle();
      release_message(mass_msg(1));
      release_message(new_order(0, 3, !side, 0, 1, OrdMarket, TifIoc));
      if (last_expected.size() != 1 || last_expected[0].kind != ResFill ||
          last_expected[0].price != price_of(
              side ? MidTick + 3 : MidTick - 3
          )) begin
        $error("model probe after the mass cancel is not a fill at the third level");
        errors++;
      end
      wait_idle();
      expect_rows(0);
      sweep_clean(0);
      sweep_clean(1);
      sweep_clean(2);
    end
  endtask

  // A parked sweep resumes while its own last op may still
  // be in flight. The head is let go at each offset from the sweep's first
  // record.
  task automatic test_resume_own(int unsigned offsets);
    for (int unsigned offset = 0; offset < offsets; offset++) begin
      for (int unsigned level = 0; level < 5; level++) begin
        release_message(new_order(1, 2, SideSell, MidTick + level, 2));
      end
      release_message(new_order(0, 2, SideSell, MidTick, 2));
      release_message(new_order(0, 2, SideSell, MidTick + 1, 2));
      wait_idle();
      retire_hold = 1'b1;
      release_message(new_order(0, 0, SideBuy, MidTick + 1, 4));
      release_message(new_order(1, 0, SideBuy, MidTick + 4, 9));
      while (window.size() < 2 || window[1].got.size() == 0) step();
      repeat (offset) step();
      retire_hold = 1'b0;
      wait_idle();
      expect_rows(1);
      sweep_clean(1);
      sweep_clean(0);
    end
  endtask

  // A modify that crosses and fills completely, then a cancel
  // and a modify of its ID, one sent at once and one after the fill. Every
  // later slot comes from the free list, so a slot freed twice shows as a
  // wrong ID.
  task automatic test_modify_fill_cancel(int unsigned rounds);
    int unsigned number;
    burn_fresh_slots();

    // Keep the free list short, so a slot returned twice is handed out soon
    number = 0;
    while (model.free_ids.size() > 6) begin
      release_message(new_order(2, 3, SideBuy, MidTick - 8 - number % 4, 1));
      number++;
    end
    wait_idle();

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned bid;
      release_message(new_order(0, 1, SideBuy, MidTick - 1, 10));
      bid = last_id;
      release_message(new_order(0, 2, SideSell, MidTick, 6));
      release_message(new_order(0, 3, SideSell, MidTick + 1, 4 + round % 2));
      wait_idle();
      release_message(named(BkModify, 0, 1, bid, MidTick + 1, 10));
      release_message(named(BkCancel, 0, 1, bid));
      expect_first(ResReject, RsnUnknownOrder, "cancel of a modified order that filled");
      wait_idle();
      release_message(named(BkModify, 0, 1, bid, MidTick - 2, 3));
      expect_first(ResReject, RsnUnknownOrder, "modify of a modified order that filled");
      for (int unsigned other = 0; other < 4; other++) begin
        release_message(new_order(1, 0, SideBuy, MidTick - 6, 1, OrdLimit, TifIoc));
      end
      wait_idle();
      sweep_clean(0);
    end
    sweep_clean(1);
    sweep_clean(2);
  endtask

  // A mass cancel of hundreds of orders as the head while
  // the retire path stops for long spells
  task automatic test_mass_stalled(int unsigned count);
    int unsigned retired_before;
    for (int unsigned number = 0; number < count; number++) begin
      bit side;
      side = number % 2;
      release_message(new_order(
                      number % NumTestInstruments,
                      1,
                      side,
                      side ? MidTick + 1 + number % 7 : MidTick - 1 - number % 7,
                      2
                      ));
      if (number % 50 == 0) release_message(new_order(0, 2, SideBuy, MidTick - 3, 3));
    end
    wait_idle();
    retired_before = retired;
    release_message(mass_msg(1));
    if (last_expected.size() != count + 1) begin
      $error("model cancels %0d orders, expected %0d", last_expected.size() - 1, count);
      errors++;
    end
    release_message(new_order(1, 2, SideBuy, MidTick - 2, 1));
    release_message(new_order(2, 2, SideSell, MidTick + 2, 1));
    retire_hold = 1'b1;
    repeat (3000) step();
    last_progress = cycle;
    for (int unsigned spell = 0; spell < 20; spell++) begin
      retire_hold = 1'b0;
      repeat ($urandom_range(40)) step();
      retire_hold = 1'b1;
      repeat (100 + $urandom_range(400)) step();
      last_progress = cycle;
    end
    retire_hold = 1'b0;
    wait_idle();
    $display("largest head backlog %0d records", max_head_backlog);
    if (retired - retired_before != 3) begin
      $error("%0d messages retired, expected 3", retired - retired_before);
      errors++;
    end
    for (int unsigned inst = 0; inst < NumTestInstruments; inst++) sweep_clean(inst);
  endtask

  // A modified order keeps its self-trade mode and group, and an iceberg
  // keeps its peak
  task automatic test_stp_modify();
    for (int mode = StpCancelResting; mode <= StpDecrement; mode++) begin
      crl_book_msg_t msg;
      int unsigned   bid;
      int unsigned   own;
      int unsigned   price_before;
      bit            own_filled;
      msg          = new_order(1, 2, SideBuy, MidTick - 2, 10);
      msg.stp_mode = crl_stp_e'(mode);
      release_message(msg);
      bid = last_id;
      release_message(new_order(1, 3, SideSell, MidTick, 4));
      own = last_id;
      release_message(new_order(1, 4, SideSell, MidTick + 1, 4));
      wait_idle();
      price_before = model.last_price[1];
      release_message(named(BkModify, 1, 2, bid, MidTick + 1, 10));
      own_filled = 1'b0;
      foreach (last_expected[index]) begin
        if (last_expected[index].kind == ResFill && last_expected[index].order_id == own) begin
          own_filled = 1'b1;
        end
      end
      if (own_filled || last_expected.size() < 2 || last_expected[1].reason != RsnSelfTrade) begin
        $error("modify in self-trade mode %0d trades with its own group in the model", mode);
        errors++;
      end
      wait_idle();
      if (mode == StpCancelAggressor && model.last_price[1] != price_before) begin
        $error("model moves the last trade price without a trade");
        errors++;
      end
      expect_dyn(1, 1'b0);
      sweep_clean(1);
    end

    // A moved iceberg shows its own peak again
    if (Cfg.EnIceberg) begin
      release_message(new_order(1, 2, SideBuy, MidTick - 2, 30, OrdIceberg, TifDay, 1'b0, 4));
      wait_idle();
      release_message(named(BkModify, 1, 2, last_id, MidTick - 1, 20));
      if (last_expected.size() != 2 || last_expected[1].kind != ResPlace ||
          last_expected[1].display != 4) begin
        $error("model does not keep the iceberg peak through a modify");
        errors++;
      end
      wait_idle();
      sweep_clean(1);
    end
  endtask

  // A session mass cancel marks only the instruments whose book it changed.
  // The bits are cleared by backdoor, as the indicative publisher would.
  task automatic test_mass_changed();
    release_message(new_order(1, 1, SideBuy, MidTick - 2, 5));
    release_message(new_order(1, 2, SideBuy, MidTick - 3, 5));
    release_message(new_order(2, 2, SideSell, MidTick + 2, 5));
    wait_idle();
    for (int unsigned inst = 0; inst < NumTestInstruments; inst++) begin
      dyn_table[inst].book_changed = 1'b0;
      model.book_changed[inst]     = 1'b0;
    end
    release_message(mass_msg(1));
    wait_idle();
    if (!model.book_changed[1] || model.book_changed[2]) begin
      $error("model marks the wrong instruments after a session mass cancel");
      errors++;
    end
    for (int unsigned inst = 0; inst < NumTestInstruments; inst++) expect_dyn(inst, 1'b1);
    sweep_clean(1);
    sweep_clean(2);
  endtask

  // Uncross in which the first buy of a level is used up and the next fill
  // takes the next buy of that level
  task automatic test_uncross_next();
    release_message(state_msg(1, StateCall));
    release_message(new_order(1, 0, SideBuy, MidTick, 10));
    release_message(new_order(1, 1, SideBuy, MidTick, 10));
    release_message(new_order(1, 2, SideSell, MidTick - 1, 15));
    release_message(state_msg(1, StateContinuous));
    if (count_kind(ResAuctionFill) != 3) begin
      $error("model uncross is not three fills");
      errors++;
    end
    wait_idle();
    expect_rows(1);
    expect_dyn(1, 1'b0);
    sweep_clean(1);

    // The standing buy is alone at its level, so the bid side moves down a tick
    release_message(state_msg(1, StateCall));
    release_message(new_order(1, 0, SideBuy, MidTick + 1, 5));
    release_message(new_order(1, 1, SideBuy, MidTick, 5));
    release_message(new_order(1, 2, SideSell, MidTick - 1, 20));
    release_message(state_msg(1, StateContinuous));
    if (count_kind(ResAuctionFill) != 3) begin
      $error("model uncross across two bid levels is not three fills");
      errors++;
    end
    wait_idle();
    expect_rows(1);
    expect_dyn(1, 1'b0);
    sweep_clean(1);
  endtask

  // A lone iceberg refills to the tail of its own level and fills again
  task automatic test_iceberg_lone();
    release_message(new_order(0, 2, SideSell, MidTick, 11, OrdIceberg, TifDay, 1'b0, 3));
    wait_idle();
    release_message(new_order(0, 0, SideBuy, MidTick, 3));
    if (!last_expected[0].flags.refill) begin
      $error("model does not refill the lone iceberg");
      errors++;
    end
    release_message(new_order(0, 0, SideBuy, MidTick, 2));
    release_message(new_order(0, 1, SideBuy, MidTick, 4));
    release_message(new_order(0, 0, SideBuy, MidTick + 1, 5));
    wait_idle();
    expect_empty(0, SideSell);
    sweep_clean(0);
  endtask

  // Decrement takes the hidden part of an iceberg first and never refills
  task automatic test_stp_decrement_iceberg();
    crl_book_msg_t msg;
    release_message(new_order(0, 0, SideSell, MidTick, 20, OrdIceberg, TifDay, 1'b0, 5));
    release_message(new_order(0, 2, SideSell, MidTick, 6));
    wait_idle();
    msg          = new_order(0, 1, SideBuy, MidTick, 8);
    msg.stp_mode = StpDecrement;
    release_message(msg);
    if (last_expected.size() != 1 || last_expected[0].kind != ResReduce ||
        last_expected[0].display != 5 || last_expected[0].leaves != 12) begin
      $error("model decrement does not take the hidden part first");
      errors++;
    end
    msg          = new_order(0, 1, SideBuy, MidTick, 10);
    msg.stp_mode = StpDecrement;
    release_message(msg);
    msg          = new_order(0, 1, SideBuy, MidTick, 9);
    msg.stp_mode = StpDecrement;
    release_message(msg);
    release_message(new_order(0, 3, SideBuy, MidTick, 4));
    wait_idle();
    expect_dyn(0, 1'b0);
    sweep_clean(0);
  endtask

  // One session's orders scattered among other sessions' orders on two
  // instruments. The rate is checked with the session on one instrument
  // only. The walker may spend time on the session's orders elsewhere, so
  // the second pass is only printed.
  task automatic test_mass_session_one(int unsigned count);
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned first;
      int unsigned cancels;
      for (int unsigned number = 0; number < 3 * count; number++) begin
        bit          side;
        int unsigned inst;
        side = (number / 3) % 2;
        inst = (number % 7 == 6 && (pass == 1 || number % 3 != 1)) ? 1 : 0;
        release_message(
            new_order(
            inst, number % 3, side, side ? MidTick + 1 + number % 9 : MidTick - 1 - number % 9, 2));
      end
      wait_idle();
      stall_percent        = 0;
      retire_delay_percent = 0;
      first                = result_cycles.size();
      release_message(mass_inst_msg(0, 1, 1'b0));
      cancels = last_expected.size() - 1;
      wait_idle();
      if (pass == 0) begin
        check_rate("book_mass_session_one cycles_per_order", cycles_per_result(first, cancels),
                   4.0);
      end else begin
        $display("MEASURED book_mass_session_one_skipping cycles_per_order %0.2f",
                 cycles_per_result(first, cancels));
      end
      sweep_clean(0);
      sweep_clean(1);
    end
  endtask

  // One session alternates between an order on instrument 0 and a run of
  // orders on instrument 1, so every cancelled order has gap entries of
  // the other instrument ahead of it in the session list
  task automatic test_mass_session_gap(int unsigned count);
    int unsigned gap = 1;
    int unsigned first;
    int unsigned cancels;
    void'($value$plusargs("gap=%d", gap));

    for (int unsigned number = 0; number < count; number++) begin
      bit          side;
      int unsigned tick;
      side = number % 2;
      tick = side ? MidTick + 1 + number % 9 : MidTick - 1 - number % 9;
      release_message(new_order(0, 1, side, tick, 2));
      for (int unsigned other = 0; other < gap; other++) begin
        side = other % 2;
        tick = side ? MidTick + 1 + other % 9 : MidTick - 1 - other % 9;
        release_message(new_order(1, 1, side, tick, 3));
      end
    end
    wait_idle();

    stall_percent        = 0;
    retire_delay_percent = 0;
    first                = result_cycles.size();
    release_message(mass_inst_msg(0, 1, 1'b0));
    cancels = last_expected.size() - 1;
    if (cancels != count) begin
      $error("model cancels %0d orders, expected %0d", cancels, count);
      errors++;
    end
    wait_idle();
    check_rate($sformatf("book_mass_session_gap%0d cycles_per_cancelled_order", gap),
               cycles_per_result(first, cancels), 4.0);

    expect_empty(0, SideBuy);
    expect_empty(0, SideSell);
    sweep_clean(1);
  endtask

  // FOK in cancel-resting mode that needs another firm's hidden quantity
  // queued behind an own-group order
  task automatic test_fok_hidden_behind_own();
    crl_book_msg_t msg;
    release_message(new_order(0, 1, SideSell, MidTick, 5));
    release_message(new_order(0, 2, SideSell, MidTick, 20, OrdIceberg, TifDay, 1'b0, 5));
    wait_idle();
    msg          = new_order(0, 0, SideBuy, MidTick, 20, OrdLimit, TifFok);
    msg.stp_mode = StpCancelResting;
    release_message(msg);
    if (!last_expected[last_expected.size()-1].flags.aggressor_done) begin
      $error("model does not fill the FOK from the hidden quantity");
      errors++;
    end
    wait_idle();
    expect_empty(0, SideSell);
    sweep_clean(0);
  endtask

  // --------------------------------------------------------------------------
  // Auction tests
  // --------------------------------------------------------------------------

  // Occupancy of both bitmap rows against the model's levels
  task automatic expect_rows(int unsigned inst);
    for (int side = 0; side < 2; side++) begin
      logic [Cfg.NumTicks-1:0] row;
      row = u_ladder.u_bitmap_ram.gen_array.memory_q[inst*2+side];
      for (int unsigned tick = 0; tick < Cfg.NumTicks; tick++) begin
        if (row[tick] != !model.level_empty(model.level_key(inst, side, tick))) begin
          $error("instrument %0d side %0d tick %0d: bitmap %0d against the model", inst, side,
                 tick, row[tick]);
          errors++;
        end
      end
    end
  endtask

  function automatic int unsigned count_kind(crl_res_kind_e kind);
    int unsigned count;
    count = 0;
    foreach (last_expected[index]) if (last_expected[index].kind == kind) count++;
    return count;
  endfunction

  // Buys 100 at base+10 and 50 at base+5, sells 100 at base and 50 at
  // base+8. Ticks base+6 and base+7 both execute 100 with no imbalance, so
  // the reference picks between them and the lower one wins without one.
  task automatic test_auction();
    int unsigned base;
    int unsigned references    [5];
    int unsigned expected      [5];
    bit          with_reference[5];
    crl_result_t published;
    crl_result_t fill;
    int unsigned resting;
    int unsigned fills;
    int unsigned price;

    base           = MidTick - 5;
    references     = '{0, base + 6, base + 7, base - 20, base + 30};
    expected       = '{base + 6, base + 6, base + 7, base + 6, base + 7};
    with_reference = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1};

    // Outside call an indicative publishes nothing
    release_message(indicative_msg(1));
    expect_first(ResNone, RsnNone, "indicative outside call");

    foreach (references[round]) begin
      release_message(state_msg(1, StateCall));
      if (with_reference[round]) release_message(ref_msg(1, references[round]));
      release_message(indicative_msg(1));
      if (last_expected.size() != 1 || last_expected[0].kind != ResIndicative ||
          last_expected[0].quantity != 0) begin
        $error("indicative of an empty book is not a zero volume");
        errors++;
      end
      release_message(new_order(1, 0, SideBuy, base + 10, 100));
      release_message(new_order(1, 1, SideBuy, base + 5, 50));
      release_message(new_order(1, 2, SideSell, base, 100));
      release_message(new_order(1, 3, SideSell, base + 8, 50));
      release_message(indicative_msg(1));
      published = last_expected[last_expected.size()-1];
      price     = price_of(expected[round]);
      if (published.kind != ResIndicative || published.price != price ||
          published.quantity != 100 || published.leaves != 0) begin
        $error("round %0d: model publishes price %0d volume %0d, expected %0d and 100", round,
               published.price, published.quantity, price);
        errors++;
      end
      wait_idle();
      expect_rows(1);

      release_message(state_msg(1, StateContinuous));
      fill  = last_expected[last_expected.size()-2];
      fills = count_kind(ResAuctionFill);
      if (fills != 2 || fill.quantity != 100 || fill.price != price ||
          last_expected[last_expected.size()-1].kind != ResState) begin
        $error("round %0d: model uncross is not a fill of 100 per side at tick %0d", round,
               expected[round]);
        errors++;
      end
      wait_idle();
      expect_rows(1);
      resting = model.live_count(1);
      if (resting != 2) begin
        $error("round %0d: %0d orders rest after the uncross, expected 2", round, resting);
        errors++;
      end
      release_message(mass_inst_msg(1, 0, 1'b1));
      wait_idle();
    end

    // Several orders per level, an iceberg and a partial fill of the last pair
    release_message(state_msg(1, StateCall));
    release_message(new_order(1, 0, SideBuy, base + 4, 30));
    release_message(new_order(1, 1, SideBuy, base + 4, 25));
    if (Cfg.EnIceberg) begin
      release_message(new_order(1, 2, SideBuy, base + 3, 40, OrdIceberg, TifDay, 1'b0, 10));
    end
    release_message(new_order(1, 3, SideSell, base + 1, 20));
    release_message(new_order(1, 0, SideSell, base + 2, 45));
    release_message(new_order(1, 1, SideSell, base + 3, 15));
    release_message(new_order(1, 2, SideSell, base + 6, 15));
    release_message(indicative_msg(1));
    release_message(state_msg(1, StateContinuous));
    fills = count_kind(ResAuctionFill);
    if (fills < 3) begin
      $error("uncross of several orders per level makes %0d fills", fills);
      errors++;
    end
    wait_idle();
    expect_rows(1);
    release_message(mass_inst_msg(1, 0, 1'b1));
    wait_idle();
  endtask

  // Random books in call on one instrument, with traffic on the others, then
  // indicatives and the uncross
  task automatic test_auction_random(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned inst;
      int unsigned count;
      inst  = $urandom_range(NumTestInstruments - 1);
      count = 5 + $urandom_range(40);
      release_message(state_msg(inst, StateCall));
      if ($urandom_range(1)) release_message(ref_msg(inst, MidTick - 10 + $urandom_range(20)));
      for (int unsigned number = 0; number < count; number++) begin
        int unsigned choice;
        int unsigned other;
        int unsigned session;
        int unsigned quantity;
        int unsigned peak;
        int unsigned live;
        bit          side;
        int unsigned tick;
        order_s      target;
        choice   = $urandom_range(99);
        session  = $urandom_range(NumTestSessions - 1);
        side     = $urandom_range(1);
        tick     = MidTick - 8 + $urandom_range(16);
        quantity = 1 + $urandom_range(40);
        peak     = 1 + $urandom_range(9);
        live     = model.live_count(inst);
        other    = (inst + 1 + $urandom_range(NumTestInstruments - 2)) % NumTestInstruments;
        if (choice < 60) begin
          release_message(new_order(inst, session, side, tick, quantity));
        end else if (choice < 68 && Cfg.EnIceberg) begin
          release_message(
              new_order(inst, session, side, tick, quantity + 20, OrdIceberg, TifDay, 1'b0, peak));
        end else if (choice < 76) begin
          if (live != 0 && model.pick_live(inst, $urandom_range(live - 1), target)) begin
            release_message(named(BkCancel, inst, target.session, target.id));
          end
        end else if (choice < 84) begin
          if (live != 0 && model.pick_live(inst, $urandom_range(live - 1), target)) begin
            release_message(named(BkModify, inst, target.session, target.id, tick, quantity));
          end
        end else if (choice < 92) begin
          release_message(indicative_msg(inst));
        end else begin
          release_message(new_order(other, session, side, tick, quantity / 2 + 1));
        end
      end
      // Older traffic on the other instruments is still retiring when the
      // auction messages issue, so they park after two ops
      for (int unsigned number = 0; number < 4; number++) begin
        int unsigned other;
        int unsigned session;
        bit          side;
        int unsigned tick;
        other   = (inst + 1 + $urandom_range(NumTestInstruments - 2)) % NumTestInstruments;
        session = $urandom_range(NumTestSessions - 1);
        side    = $urandom_range(1);
        tick    = MidTick - 4 + $urandom_range(8);
        release_message(new_order(other, session, side, tick, 1 + number * 5));
      end
      release_message(indicative_msg(inst));
      release_message(state_msg(inst, StateContinuous));
      wait_idle();
      expect_rows(inst);
      release_message(mass_inst_msg(inst, 0, 1'b1));
      wait_idle();
    end
    $display("auction parks %0d", auction_parks);
    if (auction_parks == 0) begin
      $error("no auction message parked");
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Bypass tests
  // --------------------------------------------------------------------------

  // Rows that the reset walk leaves alone must power up with random contents,
  // so that a read that misses a pending write returns garbage
  task automatic check_random_start();
    int unsigned next_rows;
    int unsigned prev_rows;
    int unsigned level_rows;
    next_rows  = 0;
    prev_rows  = 0;
    level_rows = 0;
    for (int unsigned slot = 0; slot < Cfg.NumOrders; slot++) begin
      if (u_order_pool.u_next_ram.gen_array.memory_q[slot] != '0) next_rows++;
      if (u_order_pool.u_prev_ram.gen_array.memory_q[slot] != '0) prev_rows++;
    end
    for (int unsigned row = 0; row < 2 * Cfg.NumInstruments * Cfg.NumTicks; row++) begin
      if (u_ladder.u_level_ram.gen_array.memory_q[row] != '0) level_rows++;
    end
    $display("random start: %0d next, %0d prev and %0d level rows nonzero", next_rows, prev_rows,
             level_rows);
    if (next_rows == 0 || prev_rows == 0 || level_rows == 0) begin
      $error("RAM contents start at zero; run with +verilator+rand+reset+2");
      errors++;
    end
  endtask

  // One resting order on each filler instrument, so that filler messages
  // between the ops under test are single-op cancels and adds
  task automatic filler(int unsigned count);
    for (int unsigned number = 0; number < count; number++) begin
      release_message(new_order(3 + number % (NumRateInstruments - 3), number % 4, SideBuy,
                                MidTick - 6 - number % 3, 1));
    end
  endtask

  // Two neighbours of one queue cancelled in consecutive slots of their
  // instrument, with 0 to 3 single-op messages of other instruments between
  task automatic test_bypass_neighbours(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned ids     [6];
      int unsigned sessions[6];
      int unsigned first;
      int unsigned second;
      int unsigned between;
      bit          side;
      int unsigned tick;
      side    = round % 2;
      tick    = side ? MidTick + 1 : MidTick - 1;
      first   = round % 5;
      second  = first + 1;
      between = (round / 2) % 4;
      for (int unsigned index = 0; index < 6; index++) begin
        sessions[index] = $urandom_range(NumTestSessions - 1);
        release_message(new_order(0, sessions[index], side, tick, 1 + $urandom_range(9)));
        ids[index] = last_id;
      end
      wait_idle();
      if ((round / 5) % 2) begin
        first  = second;
        second = first - 1;
      end
      release_message(named(BkCancel, 0, sessions[first], ids[first]));
      filler(between);
      release_message(named(BkCancel, 0, sessions[second], ids[second]));
      filler(3 - between);
      wait_idle();
      check_book(0);
      sweep_clean(0);
    end
  endtask

  // A sweep of one level, each continuation reading the level entry and the
  // head order that the op before it still writes, with and without other
  // instruments taking the slots between
  task automatic test_bypass_sweep(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned total;
      int unsigned count;
      total = 0;
      count = 4 + round % 4;
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned quantity;
        quantity = 1 + $urandom_range(3);
        if (Cfg.EnIceberg && index == 1) begin
          release_message(new_order(0, 1, SideSell, MidTick, 3 * quantity, OrdIceberg, TifDay,
                                    1'b0, quantity));
          total += 3 * quantity;
        end else begin
          release_message(new_order(0, 2 + index % 2, SideSell, MidTick, quantity));
          total += quantity;
        end
      end
      wait_idle();
      release_message(new_order(0, 0, SideBuy, MidTick, total - round % 2));
      filler(round % 3 == 0 ? 0 : 2 + round % 5);
      release_message(new_order(0, 0, SideBuy, MidTick, 2, OrdLimit, TifIoc));
      wait_idle();
      check_book(0);
      sweep_clean(0);
    end
  endtask

  // A sweep that empties a level with one op while its next op moves to the
  // next occupied tick, over adjacent ticks and over gaps
  task automatic test_bypass_level_move(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned gap;
      int unsigned levels;
      int unsigned total;
      bit          side;
      side   = round % 2;
      gap    = 1 + (round / 2) % 3;
      levels = 3 + round % 3;
      total  = 0;
      for (int unsigned level = 0; level < levels; level++) begin
        int unsigned tick;
        tick = side ? MidTick + level * gap : MidTick - level * gap;
        release_message(new_order(0, 1 + level % 3, side, tick, 1 + level));
        total += 1 + level;
        if (level == levels - 1) begin
          release_message(new_order(0, 2, side, tick, 4));
          total += 4;
        end
      end
      wait_idle();
      release_message(new_order(0, 0, !side, 0, total - 2, OrdMarket, TifIoc));
      filler(round % 4);
      release_message(new_order(0, 3, !side, 0, 1, OrdMarket, TifIoc));
      wait_idle();
      check_book(0);
      expect_rows(0);
      sweep_clean(0);
    end
  endtask

  // A session mass cancel whose walk comes back to an instrument one or two
  // orders later, in one queue and in neighbouring levels
  task automatic test_bypass_mass_return(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned count;
      count = 6 + $urandom_range(6);
      for (int unsigned number = 0; number < count; number++) begin
        int unsigned inst;
        int unsigned tick;
        bit          side;
        inst = ($urandom_range(2) == 0) ? 1 + $urandom_range(1) : 0;
        side = $urandom_range(1);
        tick = side ? MidTick + 1 + $urandom_range(1) : MidTick - 1 - $urandom_range(1);
        if ($urandom_range(2) == 0) begin
          release_message(new_order(inst, 2 + $urandom_range(1), side, tick, 1 + $urandom_range(5)));
        end
        release_message(new_order(inst, 1, side, tick, 1 + $urandom_range(5)));
      end
      wait_idle();
      release_message(mass_msg(1));
      release_message(new_order(0, 3, SideBuy, MidTick + 2, 1));
      release_message(new_order(0, 3, SideSell, MidTick - 2, 1));
      wait_idle();
      for (int unsigned inst = 0; inst < NumTestInstruments; inst++) begin
        check_book(inst);
        expect_rows(inst);
        sweep_clean(inst);
      end
    end
  endtask

  // Icebergs at the uncross level refill to its tail while the buy sweep is
  // still taking that level, and once alone at a sell level
  task automatic test_uncross_refill();
    int unsigned refills;
    int unsigned uncross;
    release_message(state_msg(1, StateCall));
    release_message(new_order(1, 0, SideBuy, MidTick, 30, OrdIceberg, TifDay, 1'b0, 5));
    release_message(new_order(1, 1, SideBuy, MidTick, 7));
    release_message(new_order(1, 2, SideBuy, MidTick, 20, OrdIceberg, TifDay, 1'b0, 4));
    release_message(new_order(1, 3, SideBuy, MidTick + 1, 3));
    release_message(new_order(1, 1, SideSell, MidTick - 1, 25, OrdIceberg, TifDay, 1'b0, 6));
    release_message(new_order(1, 3, SideSell, MidTick, 19));
    release_message(indicative_msg(1));
    release_message(state_msg(1, StateContinuous));
    refills = 0;
    uncross = 0;
    foreach (last_expected[index]) begin
      if (last_expected[index].kind == ResAuctionFill && last_expected[index].flags.refill)
        refills++;
      if (last_expected[index].kind == ResUncross) uncross++;
    end
    if (uncross != 1 || refills < 4) begin
      $error("model uncross gives %0d uncross records and %0d refills", uncross, refills);
      errors++;
    end
    wait_idle();
    check_book(1);
    expect_rows(1);
    expect_dyn(1, 1'b0);
    sweep_clean(1);
  endtask

  // One level holds more than 2^32 units. It is swept in continuous
  // trading, then built again on both sides in call and uncrossed.
  task automatic test_wide_level();
    int unsigned big;
    crl_result_t summary;
    big = 32'h7000_0000;
    for (int unsigned index = 0; index < 3; index++) begin
      release_message(new_order(0, 1 + index, SideSell, MidTick, big));
    end
    wait_idle();
    check_book(0);
    release_message(new_order(0, 0, SideBuy, MidTick, 32'hFFFF_FFF0, OrdLimit, TifIoc));
    wait_idle();
    check_book(0);
    release_message(new_order(0, 0, SideBuy, MidTick, 32'hFFFF_FFF0, OrdLimit, TifIoc));
    wait_idle();
    expect_empty(0, SideSell);

    release_message(state_msg(1, StateCall));
    for (int unsigned index = 0; index < 3; index++) begin
      release_message(new_order(1, index, SideBuy, MidTick, big));
      release_message(new_order(1, 1 + index, SideSell, MidTick - 1, big + index));
    end
    release_message(new_order(1, 3, SideSell, MidTick - 2, 5));
    release_message(indicative_msg(1));
    summary = last_expected[last_expected.size()-1];
    if (summary.kind != ResIndicative || summary.order_id != 1) begin
      $error("model indicative volume does not pass 2^32");
      errors++;
    end
    wait_idle();
    check_book(1);
    release_message(state_msg(1, StateContinuous));
    wait_idle();
    check_book(1);
    expect_rows(1);
    expect_dyn(1, 1'b0);
    release_message(mass_inst_msg(1, 0, 1'b1));
    wait_idle();
    expect_empty(1, SideBuy);
    expect_empty(1, SideSell);
  endtask

`include "dv/unit/book/tb_crl_book_session.svh"
`include "dv/unit/book/tb_crl_book_sched.svh"
`include "dv/unit/book/tb_crl_book_core.svh"
`include "dv/unit/book/tb_crl_book_state.svh"

  // Sweeps whose every fill takes the remaining quantity that the fill before
  // it left in the context, with the next fill issued 4, 8 or 12 cycles later
  // as 0, 1 or more messages of other instruments take the slots between
  task automatic test_progress_sweep(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned total;
      bit          side;
      side  = round % 2;
      total = 0;
      for (int unsigned level = 0; level < 2 + round % 3; level++) begin
        int unsigned tick;
        tick = side ? MidTick + level : MidTick - level;
        for (int unsigned index = 0; index < 1 + (round + level) % 3; index++) begin
          int unsigned quantity;
          quantity = 1 + $urandom_range(4);
          if (Cfg.EnIceberg && (round + level + index) % 4 == 0) begin
            release_message(new_order(0, 1 + index % 3, side, tick, 3 * quantity, OrdIceberg,
                                      TifDay, 1'b0, quantity));
            total += 3 * quantity;
          end else begin
            release_message(new_order(0, 1 + index % 3, side, tick, quantity));
            total += quantity;
          end
        end
      end
      wait_idle();
      release_message(new_order(0, 0, !side, 0, total - round % 3, OrdMarket, TifIoc));
      filler(round % 4);
      wait_idle();
      check_book(0);
      sweep_clean(0);
    end
  endtask

  // A session mass cancel whose walk comes back to instrument 0 after 4 and
  // after 8 cycles, each cancel there taking away the best level
  task automatic test_walk_row(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned depth;
      bit          side;
      side  = round % 2;
      depth = 1;
      for (int unsigned inst = 0; inst < NumTestInstruments; inst++) begin
        release_message(new_order(inst, 2, side, side ? MidTick + 12 : MidTick - 12, 3));
      end
      for (int unsigned number = 0; number < 8; number++) begin
        int unsigned inst;
        inst = (number % 3 == 2 && NumTestInstruments > 1) ? 1 + round % (NumTestInstruments - 1) :
                                                             0;
        if (inst == 0) begin
          release_message(new_order(0, 1, side, side ? MidTick + depth : MidTick - depth,
                                    1 + $urandom_range(3)));
          depth++;
        end else begin
          release_message(new_order(inst, 1, side, side ? MidTick + 8 : MidTick - 8, 2));
        end
      end
      wait_idle();
      release_message(mass_msg(1));
      release_message(new_order(0, 3, !side, side ? MidTick - 2 : MidTick + 2, 1));
      wait_idle();
      for (int unsigned inst = 0; inst < NumTestInstruments; inst++) begin
        check_book(inst);
        expect_rows(inst);
        sweep_clean(inst);
      end
    end
  endtask

  // Followers that keep their tick (two orders, or a lone iceberg that
  // refills), move to the next occupied tick (a lone order), or switch from
  // the bids to the asks in an admin sweep of the instrument
  task automatic test_follow_tick(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned total;
      int unsigned gap;
      bit          side;
      side  = round % 2;
      gap   = 1 + round % 3;
      total = 0;
      for (int unsigned level = 0; level < 4; level++) begin
        int unsigned tick;
        int unsigned quantity;
        tick     = side ? MidTick + level * gap : MidTick - level * gap;
        quantity = 1 + $urandom_range(3);
        unique case ((round + level) % 3)
          0: begin
            release_message(new_order(0, 1, side, tick, quantity));
            total += quantity;
          end
          1: begin
            if (Cfg.EnIceberg) begin
              release_message(new_order(0, 2, side, tick, 3 * quantity, OrdIceberg, TifDay,
                                        1'b0, quantity));
              total += 3 * quantity;
            end else begin
              release_message(new_order(0, 2, side, tick, quantity));
              total += quantity;
            end
          end
          default: begin
            release_message(new_order(0, 3, side, tick, quantity));
            release_message(new_order(0, 1, side, tick, 2));
            total += quantity + 2;
          end
        endcase
      end
      if (round % 3 == 2) begin
        for (int unsigned level = 0; level < 3; level++) begin
          release_message(new_order(0, 2, !side,
                                    side ? MidTick - 1 - level * gap : MidTick + 1 + level * gap,
                                    1 + level));
        end
        wait_idle();
        release_message(mass_inst_msg(0, 0, 1'b1));
      end else begin
        wait_idle();
        release_message(new_order(0, 0, !side, 0, total - round % 2, OrdMarket, TifIoc));
      end
      filler(round % 2);
      wait_idle();
      check_book(0);
      expect_rows(0);
      sweep_clean(0);
    end
  endtask

  // An uncross at the reorder buffer head with single-op messages of other
  // instruments behind it, so that scan step records and op records leave in
  // neighbouring slots
  task automatic test_record_scan_mix(int unsigned rounds);
    stall_percent        = 0;
    retire_delay_percent = 0;
    open_instruments(NumTestInstruments, NumRateInstruments);
    for (int unsigned round = 0; round < rounds; round++) begin
      release_message(state_msg(1, StateCall));
      for (int unsigned level = 0; level < 3 + round % 4; level++) begin
        release_message(new_order(1, level % 4, SideBuy, MidTick + level, 2 + level));
        release_message(new_order(1, (level + 1) % 4, SideSell, MidTick - level, 3 + round % 2));
      end
      wait_idle();
      release_message(state_msg(1, StateContinuous));
      filler(4 + round % 5);
      wait_idle();
      check_book(1);
      expect_rows(1);
      sweep_clean(1);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("retire_delay=%d", retire_delay_percent));
    void'($value$plusargs("ticks=%d", tick_span));
    void'($urandom(seed));

    model = new(
        Cfg.NumOrders,
        Cfg.NumTicks,
        Cfg.NumInstruments,
        IdSlotBits,
        Cfg.EnIceberg,
        Cfg.EnPriceBand,
        Cfg.EnStp,
        Cfg.EnAuction,
        PriceBase,
        PriceStep
    );
    for (int unsigned inst = 0; inst < Cfg.NumInstruments; inst++) begin
      dyn_table[inst] = '0;
    end

    check_random_start();
    repeat (5) step();
    rst_n = 1'b1;
    while (!(pool_init_done && ladder_init_done)) step();
    last_progress = cycle;

    builder.stp_random = test_name == "random";
    open_instruments();
    unique case (test_name)
      "random": begin
        random_traffic(messages);
        wait_idle();
        check_books(NumTestInstruments);
        for (int unsigned inst = 0; inst < NumTestInstruments; inst++) expect_dyn(inst, 1'b0);
      end
      "random_8inst": begin
        open_instruments(NumTestInstruments, NumRateInstruments);
        random_traffic(messages, NumRateInstruments);
        wait_idle();
        check_books(NumRateInstruments);
        for (int unsigned inst = 0; inst < NumRateInstruments; inst++) expect_dyn(inst, 1'b0);
      end
      "sweep":         test_sweep();
      "interval":      test_interval();
      "named":         test_named();
      "stale":         test_stale();
      "modify":        test_modify();
      "exhaust":       test_exhaust();
      "halt":          test_halt();
      "fok":           test_fok_exact();
      "stp":           test_stp_sweep();
      "fok_own":       test_fok_own_group();
      "fok_queue":     test_fok_queue();
      "stp_decrement": test_stp_decrement();
      "auction":       test_auction();
      "call_random":   test_auction_random(messages);
      "rate_3inst":    test_rate(3, messages);
      "rate_8inst":    test_rate(NumRateInstruments, messages);
      "fill_one":      test_fill_one(NumRateInstruments, messages);
      "neighbours":    test_cancel_neighbours(messages);
      "mass_level":    test_mass_session_level(messages);
      "mass_inst":     test_mass_instrument_rate(messages);
      "iceberg_sweep": test_iceberg_sweep();
      "dropped":       test_dropped_continuation(messages);
      "park_resume":   test_park_resume(messages);
      "stale_busy":    test_stale_busy(messages);
      "mass_return":   test_mass_return(messages);
      "resume_own":    test_resume_own(messages);
      "modify_filled": test_modify_fill_cancel(messages);
      "mass_stalled":  test_mass_stalled(messages);
      "stp_modify":    test_stp_modify();
      "mass_changed":  test_mass_changed();
      "uncross_next":  test_uncross_next();
      "iceberg_lone":  test_iceberg_lone();
      "stp_dec_ice":   test_stp_decrement_iceberg();
      "mass_one_inst": test_mass_session_one(messages);
      "mass_gap":      test_mass_session_gap($test$plusargs("messages=") ? messages : 100);
      "fok_hidden":    test_fok_hidden_behind_own();
      "after_reset":   test_after_reset();
      "bypass_cancel": test_bypass_neighbours(messages);
      "bypass_sweep":  test_bypass_sweep(messages);
      "bypass_level":  test_bypass_level_move(messages);
      "bypass_mass":   test_bypass_mass_return(messages);
      "uncross_ice":   test_uncross_refill();
      "wide_level":    test_wide_level();
      "session_fill":  test_session_fill_neighbours(messages);
      "session_walk":  test_session_walk_unlinked();
      "session_modify": test_session_modify_contra();
      "session_edges": test_session_head_tail();
      "session_pairs": test_session_cancel_pairs(messages);
      "session_backlog": test_session_walk_backlog(messages);
      "session_place_cancel": test_session_place_cancel(messages);
      "session_next":  test_session_next_bypass(messages);
      "progress_sweep": test_progress_sweep(messages);
      "walk_row":      test_walk_row(messages);
      "follow_tick":   test_follow_tick(messages);
      "record_scan":   test_record_scan_mix(messages);
      "sched_cases":   test_sched_cases(messages);
      "core_fok":      test_core_fok_levels();
      "core_follow":   test_core_slack_follow(messages);
      "core_stp":      test_core_stp_sweep();
      "core_band":     test_core_band();
      "core_named_wide": test_core_named_wide();
      "state_cross":   test_state_cross();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    wait_idle();
    check_books(NumRateInstruments);

    $display("released %0d messages, retired %0d, checked %0d results, %0d fills", released,
             retired, checked_results, fills_seen);
    $display("parks %0d, resumes %0d, refills %0d", parks_seen, resumes_seen, refills_seen);
    $display("most messages in flight %0d, largest head backlog %0d", max_in_flight,
             max_head_backlog);
    foreach (reasons_seen[reason]) begin
      $display("reason %02h seen %0d times", reason, reasons_seen[reason]);
    end
    if (errors == 0 && retired == released) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_book: %0d errors", errors);
    end
    $finish;
  end

endmodule
