// ============================================================================
// tb_crl_auction.sv
// Uncross evaluator against a brute-force price search
// ============================================================================

module tb_crl_auction;

  import crl_pkg::*;

  localparam crl_cfg_t Cfg = CfgDefault;
  localparam int unsigned Lanes = AuctionLatency;
  localparam int unsigned MaxSpan = 48;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef logic [QtyW+SlotW:0] qty_t;
  typedef logic [TickW-1:0] tick_t;

  typedef struct {
    bit totals;
    bit [1:0] valid;
    int tick[2];
    qty_t buy[2];
    qty_t sell[2];
  } step_t;

  typedef struct {
    bit   found;
    int   tick;
    qty_t volume;
    qty_t imbalance;
  } answer_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned iterations = 3000;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_auction: watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                              step_valid;
  logic                              totals;
  crl_auction_ctx_t                  ctx_in;
  tick_t                             ref_tick;
  logic             [1:0]            tick_valid;
  logic             [1:0][TickW-1:0] tick;
  logic             [1:0][     47:0] buy_qty;
  logic             [1:0][     47:0] sell_qty;
  logic                              out_valid;
  crl_auction_ctx_t                  ctx_out;

  crl_auction #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .step_valid_i(step_valid),
      .totals_i    (totals),
      .ctx_i       (ctx_in),
      .ref_tick_i  (ref_tick),
      .tick_valid_i(tick_valid),
      .tick_i      (tick),
      .buy_qty_i   (buy_qty),
      .sell_qty_i  (sell_qty),
      .step_valid_o(out_valid),
      .ctx_o       (ctx_out)
  );

  // --------------------------------------------------------------------------
  // Books and the brute-force answer
  // --------------------------------------------------------------------------

  class book_c;
    int      reference;
    qty_t    buy[int];
    qty_t    sell[int];
    step_t   steps     [$];
    answer_t answer;
    int      low;
    int      high;

    function automatic qty_t volume_at(int price, output qty_t imbalance);
      qty_t bids = 0;
      qty_t asks = 0;
      foreach (buy[level]) if (level >= price) bids += buy[level];
      foreach (sell[level]) if (level <= price) asks += sell[level];
      imbalance = (bids > asks) ? bids - asks : asks - bids;
      return (bids < asks) ? bids : asks;
    endfunction

    // Every tick of the book is tried on its own
    function automatic void find_answer();
      int first = Cfg.NumTicks;
      int last = -1;
      answer = '{found: 0, tick: 0, volume: 0, imbalance: 0};
      foreach (buy[level]) begin
        if (level < first) first = level;
        if (level > last) last = level;
      end
      foreach (sell[level]) begin
        if (level < first) first = level;
        if (level > last) last = level;
      end
      for (int price = first; price <= last; price++) begin
        qty_t imbalance;
        qty_t volume;
        int   distance;
        int   best_distance;
        volume = volume_at(price, imbalance);
        distance = (price > reference) ? price - reference : reference - price;
        best_distance = (answer.tick > reference) ? answer.tick - reference :
            reference - answer.tick;
        if (volume == 0) continue;
        if (!answer.found || volume > answer.volume ||
            (volume == answer.volume && imbalance < answer.imbalance) ||
            (volume == answer.volume && imbalance == answer.imbalance &&
             distance < best_distance)) begin
          answer = '{found: 1, tick: price, volume: volume, imbalance: imbalance};
        end
      end
    endfunction

    // The crossed range runs from the best ask to the best bid, and its levels
    // are fed at most two at a time, as the matching core does
    function automatic void plan();
      int levels[$];
      bit pass_totals;
      low  = Cfg.NumTicks;
      high = -1;
      foreach (sell[level]) if (level < low) low = level;
      foreach (buy[level]) if (level > high) high = level;
      steps.delete();
      for (int level = low; level <= high; level++) begin
        if (buy.exists(level) || sell.exists(level)) levels.push_back(level);
      end
      for (int pass = 0; pass < 2; pass++) begin
        int next = 0;
        pass_totals = (pass == 0);
        while (next < levels.size()) begin
          step_t step;
          int pattern = $urandom_range(0, 9);
          step.totals = pass_totals;
          step.valid = 2'b00;
          step.tick = '{0, 0};
          step.buy = '{0, 0};
          step.sell = '{0, 0};
          for (int lane = 0; lane < 2; lane++) begin
            step.tick[lane] = $urandom_range(0, Cfg.NumTicks - 1);
            step.buy[lane]  = 48'($urandom());
            step.sell[lane] = 48'($urandom());
          end
          if (pattern == 0) begin
            // an empty step changes nothing
          end else if (pattern == 1 || next + 1 == levels.size()) begin
            int lane = $urandom_range(0, 1);
            step.valid[lane] = 1'b1;
            step.tick[lane]  = levels[next];
            step.buy[lane]   = buy.exists(levels[next]) ? buy[levels[next]] : 0;
            step.sell[lane]  = sell.exists(levels[next]) ? sell[levels[next]] : 0;
            next++;
          end else begin
            for (int lane = 0; lane < 2; lane++) begin
              step.valid[lane] = 1'b1;
              step.tick[lane]  = levels[next];
              step.buy[lane]   = buy.exists(levels[next]) ? buy[levels[next]] : 0;
              step.sell[lane]  = sell.exists(levels[next]) ? sell[levels[next]] : 0;
              next++;
            end
          end
          steps.push_back(step);
        end
      end
    endfunction
  endclass

  function automatic qty_t random_qty();
    int unsigned kind = $urandom_range(0, 9);
    if (kind == 0) return {16'($urandom_range(0, 65535)), $urandom()};
    if (kind < 4) return 48'($urandom_range(1, 5) * 10);
    return 48'($urandom_range(1, 300));
  endfunction

  function automatic book_c random_book();
    book_c book = new();
    int base = $urandom_range(0, Cfg.NumTicks - MaxSpan - 1);
    int span = $urandom_range(1, MaxSpan - 1);
    int density = $urandom_range(10, 90);
    for (int level = base; level <= base + span; level++) begin
      if ($urandom_range(0, 99) < density) book.buy[level] = random_qty();
      if ($urandom_range(0, 99) < density) book.sell[level] = random_qty();
    end
    // Make sure the book crosses
    book.sell[base] = random_qty();
    book.buy[base+span] = random_qty();
    case ($urandom_range(
        0, 3
    ))
      0: book.reference = 0;
      1: book.reference = Cfg.NumTicks - 1;
      default: book.reference = base + $urandom_range(0, span);
    endcase
    book.find_answer();
    book.plan();
    return book;
  endfunction

  function automatic book_c review_book(int reference);
    book_c book = new();
    book.buy[110]  = 100;
    book.buy[105]  = 50;
    book.sell[100] = 100;
    book.sell[108] = 50;
    book.reference = reference;
    book.find_answer();
    book.plan();
    return book;
  endfunction

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  // One scan per lane and one lane per pipeline stage, so a step enters on
  // every cycle and each lane's result returns just in time for its next step
  book_c            lane_book          [Lanes];
  crl_auction_ctx_t lane_ctx           [Lanes];
  int               lane_step          [Lanes];
  bit               lane_pending       [Lanes];
  int unsigned      started_books = 0;
  int unsigned      finished_books = 0;
  book_c            queue              [    $];

  task automatic check_lane(int lane);
    book_c book = lane_book[lane];
    crl_auction_ctx_t result = lane_ctx[lane];
    answer_t answer = book.answer;
    qty_t sells = 0;
    foreach (book.sell[level]) if (level <= book.high) sells += book.sell[level];
    checked++;
    if (result.found !== answer.found ||
        (answer.found && (result.best_tick !== tick_t'(answer.tick) ||
                          result.best_volume !== answer.volume ||
                          result.best_imbalance !== answer.imbalance)) ||
        result.buy_above !== '0 || result.sell_below !== sells) begin
      errors++;
      $error(
          "tb_crl_auction: book %0d..%0d ref %0d: got found %0d tick %0d volume %0d imbalance %0d, expected found %0d tick %0d volume %0d imbalance %0d",
          book.low, book.high, book.reference, result.found, result.best_tick, result.best_volume,
          result.best_imbalance, answer.found, answer.tick, answer.volume, answer.imbalance);
    end
  endtask

  task automatic drive_idle();
    step_valid <= 1'b0;
    totals     <= 1'b0;
    tick_valid <= '0;
    ctx_in     <= '0;
    ref_tick   <= '0;
    tick       <= '0;
    buy_qty    <= '0;
    sell_qty   <= '0;
  endtask

  task automatic drive_step(int lane);
    step_t step = lane_book[lane].steps[lane_step[lane]];
    step_valid <= 1'b1;
    totals     <= step.totals;
    ctx_in     <= lane_ctx[lane];
    ref_tick   <= tick_t'(lane_book[lane].reference);
    tick_valid <= step.valid;
    for (int index = 0; index < 2; index++) begin
      tick[index]     <= tick_t'(step.tick[index]);
      buy_qty[index]  <= step.buy[index];
      sell_qty[index] <= step.sell[index];
    end
    lane_step[lane]++;
    lane_pending[lane] = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  int unsigned review_expected [4];
  int          review_reference[4];

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("iterations=%d", iterations));
    void'($urandom(seed));
    drive_idle();

    // Occupied levels at 100, 105, 108 and 110 with the best range 106 to 107
    // between them
    review_reference = '{106, 107, 0, 400};
    review_expected  = '{106, 107, 106, 107};
    for (int index = 0; index < 4; index++) begin
      book_c book;
      book = review_book(review_reference[index]);
      if (!book.answer.found || book.answer.tick != review_expected[index] ||
          book.answer.volume != 100 || book.answer.imbalance != 0) begin
        errors++;
        $error("tb_crl_auction: brute force misses the flat range at reference %0d",
               review_reference[index]);
      end
      queue.push_back(book);
    end
    for (int index = 0; index < iterations; index++) begin
      queue.push_back(random_book());
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int lane = 0; lane < Lanes; lane++) begin
      lane_book[lane] = null;
      lane_pending[lane] = 1'b0;
    end

    while (finished_books < queue.size()) begin
      int lane;
      @(negedge clk);
      lane = cycle % Lanes;
      if (out_valid) begin
        if (!lane_pending[lane]) begin
          errors++;
          $error("tb_crl_auction: result in cycle %0d for idle lane %0d", cycle, lane);
        end
        lane_ctx[lane] = ctx_out;
        lane_pending[lane] = 1'b0;
      end else if (lane_pending[lane]) begin
        errors++;
        $error("tb_crl_auction: lane %0d result missing in cycle %0d", lane, cycle);
        lane_pending[lane] = 1'b0;
      end
      if (lane_book[lane] != null && !lane_pending[lane] &&
          lane_step[lane] == lane_book[lane].steps.size()) begin
        check_lane(lane);
        finished_books++;
        lane_book[lane] = null;
      end
      if (lane_book[lane] == null && started_books < queue.size()) begin
        lane_book[lane] = queue[started_books];
        started_books++;
        lane_ctx[lane]  = '0;
        lane_step[lane] = 0;
      end
      if (lane_book[lane] != null && lane_step[lane] < lane_book[lane].steps.size()) begin
        drive_step(lane);
      end else begin
        drive_idle();
      end
    end

    if (errors == 0 && checked == queue.size()) begin
      $display("tb_crl_auction: %0d books checked", checked);
      $display("TEST PASSED");
    end else begin
      $error("tb_crl_auction: %0d errors, %0d of %0d books checked", errors, checked, queue.size());
    end
    $finish;
  end

endmodule
