// ============================================================================
// tb_crl_auction.sv
// Auction unit against a tick-by-tick uncross search
// ============================================================================

module tb_crl_auction;

  import crl_pkg::*;

  // The large ladder puts ticks over the whole tick width
  localparam crl_cfg_t Cfg = CfgLarge;
  localparam int unsigned SumW = QtyW + SlotW + 1;
  localparam int unsigned NumLanes = 3;
  localparam int unsigned MaxSpan = 40;
  localparam int unsigned OutputCycle = 15;
  localparam int unsigned WatchdogCycles = 4_000_000;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [TickW-1:0] tick_t;

  typedef struct {
    bit     found;
    int     tick;
    longint volume;
    longint imbalance;
    int     price;
  } answer_t;

  typedef struct {
    crl_side_e side;
    bit        occupied;
    longint    visible;
    longint    hidden;
  } entry_t;

  typedef struct {
    bit      totals;
    int      low;
    int      high;
    int      next_low;
    int      next_high;
    entry_t  entries[4];
    int      num_entries;
    // Sums the context must hold after the step
    longint  buy_total;
    longint  sell_total;
    longint  buy_below;
    longint  sell_below;
    longint  buy_above;
    longint  sell_above;
    // Best of the ticks evaluated so far
    answer_t best;
  } step_t;


  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned iterations = 2000;
  string       test_name = "random";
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

  logic                    step_valid;
  logic                    totals;
  tick_t                   low_tick;
  tick_t                   high_tick;
  logic                    ref_valid;
  tick_t                   ref_tick;
  logic             [31:0] base_price;
  logic             [15:0] tick_size;
  logic                    entry_valid;
  logic                    entry_occupied;
  crl_side_e               entry_side;
  sum_t                    entry_quantity;
  crl_auction_ctx_t        ctx_in;
  tick_t                   next_low;
  tick_t                   next_high;
  logic                    out_valid;
  crl_auction_ctx_t        ctx_out;

  crl_auction #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .step_valid_i    (step_valid),
      .totals_i        (totals),
      .low_tick_i      (low_tick),
      .high_tick_i     (high_tick),
      .ref_valid_i     (ref_valid),
      .ref_tick_i      (ref_tick),
      .base_price_i    (base_price),
      .tick_size_i     (tick_size),
      .entry_valid_i   (entry_valid),
      .entry_side_i    (entry_side),
      .entry_occupied_i(entry_occupied),
      .entry_quantity_i(entry_quantity),
      .ctx_i           (ctx_in),
      .next_low_i      (next_low),
      .next_high_i     (next_high),
      .step_valid_o    (out_valid),
      .ctx_o           (ctx_out)
  );

  // --------------------------------------------------------------------------
  // Books and the tick-by-tick answer
  // --------------------------------------------------------------------------

  class book_c;
    string   name;
    bit      ref_valid;
    int      ref_tick;
    int      base;
    int      size;
    longint  buy_visible[int];
    longint  buy_hidden[int];
    longint  sell_visible[int];
    longint  sell_hidden[int];
    step_t   steps             [$];
    answer_t answer;
    int      best_ask;
    int      best_bid;

    function automatic void add(crl_side_e side, int tick, longint visible, longint hidden);
      if (side == SideBuy) begin
        if (!buy_visible.exists(tick)) begin
          buy_visible[tick] = 0;
          buy_hidden[tick]  = 0;
        end
        buy_visible[tick] += visible;
        buy_hidden[tick] += hidden;
      end else begin
        if (!sell_visible.exists(tick)) begin
          sell_visible[tick] = 0;
          sell_hidden[tick]  = 0;
        end
        sell_visible[tick] += visible;
        sell_hidden[tick] += hidden;
      end
    endfunction

    function automatic longint buy_at(int tick);
      return buy_visible.exists(tick) ? buy_visible[tick] + buy_hidden[tick] : 0;
    endfunction

    function automatic longint sell_at(int tick);
      return sell_visible.exists(tick) ? sell_visible[tick] + sell_hidden[tick] : 0;
    endfunction

    longint bids_from[];
    longint asks_upto[];

    function automatic void sum_ladder();
      bids_from = new[Cfg.NumTicks + 1];
      asks_upto = new[Cfg.NumTicks];
      bids_from[Cfg.NumTicks] = 0;
      for (int tick = int'(Cfg.NumTicks) - 1; tick >= 0; tick--) begin
        bids_from[tick] = bids_from[tick+1] + buy_at(tick);
      end
      for (int tick = 0; tick < int'(Cfg.NumTicks); tick++) begin
        asks_upto[tick] = ((tick > 0) ? asks_upto[tick-1] : 0) + sell_at(tick);
      end
    endfunction

    // Every tick from first to last that lies at or below upto or at or above
    // from is tried on its own, with the reference at tick 0 when the
    // instrument has none
    function automatic answer_t search(int first, int last, int upto, int from);
      int      reference_tick = ref_valid ? ref_tick : 0;
      answer_t best = '{found: 0, tick: 0, volume: 0, imbalance: 0, price: 0};
      for (int tick = first; tick <= last; tick++) begin
        longint bids = bids_from[tick];
        longint asks = asks_upto[tick];
        longint volume;
        longint imbalance;
        int     distance;
        int     best_distance;
        volume = (bids < asks) ? bids : asks;
        imbalance = (bids > asks) ? bids - asks : asks - bids;
        distance = (tick > reference_tick) ? tick - reference_tick : reference_tick - tick;
        best_distance = (best.tick > reference_tick) ? best.tick - reference_tick :
            reference_tick - best.tick;
        if (volume == 0 || (tick > upto && tick < from)) continue;
        if (!best.found || volume > best.volume ||
            (volume == best.volume && imbalance < best.imbalance) ||
            (volume == best.volume && imbalance == best.imbalance &&
             distance < best_distance)) begin
          best = '{found: 1, tick: tick, volume: volume, imbalance: imbalance, price: 0};
        end
      end
      best.price = best.found ? base + best.tick * size : 0;
      return best;
    endfunction

    // The entry of a side with no orders at the tick is stale, and the test
    // drives noise in its place
    function automatic entry_t entry(crl_side_e side, int tick);
      entry_t result;
      result.side = side;
      result.occupied = (side == SideBuy) ? buy_visible.exists(tick) : sell_visible.exists(tick);
      if (side == SideBuy && result.occupied) begin
        result.visible = buy_visible[tick];
        result.hidden  = buy_hidden[tick];
      end else if (result.occupied) begin
        result.visible = sell_visible[tick];
        result.hidden  = sell_hidden[tick];
      end
      return result;
    endfunction

    // Both passes walk the occupied ticks of the crossed range from its two
    // ends, as the matching core does, and read bid and ask at each tick
    function automatic void plan();
      int levels[$];
      longint buy_total = 0;
      longint sell_total = 0;
      best_ask = Cfg.NumTicks;
      best_bid = -1;
      foreach (sell_visible[tick]) if (tick < best_ask) best_ask = tick;
      foreach (buy_visible[tick]) if (tick > best_bid) best_bid = tick;
      steps.delete();
      for (int tick = best_ask; tick <= best_bid; tick++) begin
        if (buy_visible.exists(tick) || sell_visible.exists(tick)) levels.push_back(tick);
      end
      foreach (levels[index]) begin
        buy_total += buy_at(levels[index]);
        sell_total += sell_at(levels[index]);
      end
      for (int pass = 0; pass < 2; pass++) begin
        int     low = 0;
        int     high = levels.size() - 1;
        longint buy_below = 0;
        longint sell_below = 0;
        longint buy_above = 0;
        longint sell_above = 0;
        longint buy_sum = 0;
        longint sell_sum = 0;
        while (low <= high) begin
          step_t step;
          bit    buy_first = 1'($urandom_range(0, 1));
          step.totals = (pass == 0);
          step.low = levels[low];
          step.high = levels[high];
          step.next_low = (low + 1 < levels.size()) ? levels[low+1] :
              $urandom_range(0, Cfg.NumTicks - 1);
          step.next_high = (high > 0) ? levels[high-1] : $urandom_range(0, Cfg.NumTicks - 1);
          step.entries[0] = entry(buy_first ? SideBuy : SideSell, step.low);
          step.entries[1] = entry(buy_first ? SideSell : SideBuy, step.low);
          step.num_entries = 2;
          buy_below += buy_at(step.low);
          sell_below += sell_at(step.low);
          buy_sum += buy_at(step.low);
          sell_sum += sell_at(step.low);
          if (low < high) begin
            buy_first = 1'($urandom_range(0, 1));
            step.entries[2] = entry(buy_first ? SideBuy : SideSell, step.high);
            step.entries[3] = entry(buy_first ? SideSell : SideBuy, step.high);
            step.num_entries = 4;
            buy_above += buy_at(step.high);
            sell_above += sell_at(step.high);
            buy_sum += buy_at(step.high);
            sell_sum += sell_at(step.high);
          end
          if (step.totals) begin
            step.buy_total  = buy_sum;
            step.sell_total = sell_sum;
            step.buy_below  = 0;
            step.sell_below = 0;
            step.buy_above  = 0;
            step.sell_above = 0;
          end else begin
            step.buy_total  = buy_total;
            step.sell_total = sell_total;
            step.buy_below  = buy_below;
            step.sell_below = sell_below;
            step.buy_above  = buy_above;
            step.sell_above = sell_above;
          end
          // A step covers the ticks out to the next ticks of both walks, and
          // a one-tick step leaves nothing
          if (step.totals) begin
            step.best = '{found: 0, tick: 0, volume: 0, imbalance: 0, price: 0};
          end else if (low == high) begin
            step.best = answer;
          end else begin
            step.best = search(levels[0], levels[$], step.next_low - 1, step.next_high + 1);
          end
          steps.push_back(step);
          low++;
          high--;
        end
      end
    endfunction

    function automatic void finish(string label, bit reference_valid, int reference_tick);
      name = label;
      ref_valid = reference_valid;
      ref_tick = reference_tick;
      if (base == 0) base = $urandom_range(0, 1 << 30);
      if (size == 0) size = $urandom_range(1, 65535);
      sum_ladder();
      answer = search(0, Cfg.NumTicks - 1, Cfg.NumTicks - 1, Cfg.NumTicks);
      plan();
    endfunction
  endclass

  function automatic longint random_qty(int unsigned kind);
    case (kind)
      0: return longint'($urandom_range(1, 5));
      1: return longint'($urandom_range(1, 300));
      2: return longint'($urandom_range(1, 5)) * 64'd1_000_000_000;
      default: return longint'({8'($urandom_range(0, 255)), $urandom()}) << 4;
    endcase
  endfunction

  function automatic book_c random_book();
    book_c       book = new();
    int          first = $urandom_range(0, Cfg.NumTicks - MaxSpan - 1);
    int          span = $urandom_range(0, MaxSpan - 1);
    int          density = $urandom_range(10, 90);
    int unsigned kind = $urandom_range(0, 3);
    int          reference_tick;
    for (int tick = first; tick <= first + span; tick++) begin
      if ($urandom_range(0, 99) < density) begin
        book.add(SideBuy, tick, random_qty(kind), ($urandom_range(0, 3) == 0) ? random_qty(kind
                 ) : 0);
      end
      if ($urandom_range(0, 99) < density) begin
        book.add(SideSell, tick, random_qty(kind), ($urandom_range(0, 3) == 0) ? random_qty(kind
                 ) : 0);
      end
    end
    // A crossed range from first to first + span, with resting interest
    // below and above it that no step reads
    book.add(SideSell, first, random_qty(kind), 0);
    book.add(SideBuy, first + span, random_qty(kind), 0);
    if (first > 0 && $urandom_range(0, 1) == 1) book.add(SideBuy, first - 1, random_qty(kind), 0);
    if (first + span + 1 < int'(Cfg.NumTicks) && $urandom_range(0, 1) == 1) begin
      book.add(SideSell, first + span + 1, random_qty(kind), 0);
    end
    case ($urandom_range(
        0, 4
    ))
      0: reference_tick = 0;
      1: reference_tick = Cfg.NumTicks - 1;
      default: reference_tick = first + $urandom_range(0, span);
    endcase
    book.finish("random", $urandom_range(0, 5) != 0, reference_tick);
    return book;
  endfunction

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  // Each lane is one message. Its steps are 8 or more cycles apart and lanes
  // share the 4-cycle slots, so steps of different lanes overlap.
  typedef struct {
    int lane;
    int issue;
    int index;
  } flight_t;

  book_c            lane_book           [NumLanes];
  crl_auction_ctx_t lane_ctx            [NumLanes];
  int               lane_next           [NumLanes];
  int               lane_issue          [NumLanes];
  int               lane_pending        [NumLanes];
  flight_t          flights             [       $];
  book_c            queue               [       $];
  int unsigned      started_books = 0;
  int unsigned      finished_books = 0;
  int unsigned      abandoned_books = 0;
  bit               reset_done = 1'b0;
  int               issue_hold = 0;

  function automatic bit sums_differ(crl_auction_ctx_t ctx, step_t step);
    return ctx.buy_total !== sum_t'(step.buy_total) || ctx.sell_total !== sum_t'(step.sell_total) ||
        ctx.buy_below !== sum_t'(step.buy_below) || ctx.sell_below !== sum_t'(step.sell_below) ||
        ctx.buy_above !== sum_t'(step.buy_above) || ctx.sell_above !== sum_t'(step.sell_above);
  endfunction

  function automatic void check_step(flight_t flight);
    book_c   book = lane_book[flight.lane];
    step_t   step = book.steps[flight.index];
    answer_t best = step.best;
    answer_t answer = book.answer;
    if (sums_differ(ctx_out, step)) begin
      errors++;
      $error(
          "tb_crl_auction: %s book step %0d (%0d..%0d): sums %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
          book.name, flight.index, step.low, step.high, ctx_out.buy_total, ctx_out.sell_total,
          ctx_out.buy_below, ctx_out.sell_below, ctx_out.buy_above, ctx_out.sell_above,
          step.buy_total, step.sell_total, step.buy_below, step.sell_below, step.buy_above,
          step.sell_above);
    end
    if (ctx_out.found !== best.found ||
        (best.found && (ctx_out.best_tick !== tick_t'(best.tick) ||
                        ctx_out.best_volume !== sum_t'(best.volume) ||
                        ctx_out.best_imbalance !== sum_t'(best.imbalance) ||
                        ctx_out.best_price !== 32'(best.price)))) begin
      errors++;
      $error(
          "tb_crl_auction: %s book step %0d (%0d..%0d): best found %0d tick %0d volume %0d imbalance %0d, expected found %0d tick %0d volume %0d imbalance %0d",
          book.name, flight.index, step.low, step.high, ctx_out.found, ctx_out.best_tick,
          ctx_out.best_volume, ctx_out.best_imbalance, best.found, best.tick, best.volume,
          best.imbalance);
    end
    if (flight.index + 1 < book.steps.size()) return;
    checked++;
    if (ctx_out.best_volume !== sum_t'(answer.volume) ||
        ctx_out.best_imbalance !== sum_t'(answer.imbalance) ||
        ctx_out.best_price !== 32'(answer.price) || best != answer) begin
      errors++;
      $error(
          "tb_crl_auction: %s book %0d..%0d ref %0d/%0d: got tick %0d volume %0d imbalance %0d price %0d, expected found %0d tick %0d volume %0d imbalance %0d price %0d",
          book.name, book.best_ask, book.best_bid, book.ref_valid, book.ref_tick,
          ctx_out.best_tick, ctx_out.best_volume, ctx_out.best_imbalance, ctx_out.best_price,
          answer.found, answer.tick,
          answer.volume, answer.imbalance, answer.price);
    end
  endfunction

  function automatic crl_auction_ctx_t random_ctx();
    logic [($bits(crl_auction_ctx_t) + 31) / 32 * 32 - 1:0] noise;
    for (int word = 0; word < $bits(noise) / 32; word++) noise[word*32+:32] = $urandom();
    return crl_auction_ctx_t'(noise[$bits(crl_auction_ctx_t)-1:0]);
  endfunction

  function automatic void drive_noise();
    step_valid = 1'b0;
    totals = 1'($urandom());
    low_tick = tick_t'($urandom());
    high_tick = tick_t'($urandom());
    ref_valid = 1'($urandom());
    ref_tick = tick_t'($urandom());
    base_price = $urandom();
    tick_size = 16'($urandom());
    entry_valid = 1'b0;
    entry_side = crl_side_e'($urandom_range(0, 1));
    entry_occupied = 1'($urandom());
    entry_quantity = sum_t'({$urandom(), $urandom()});
    ctx_in = random_ctx();
    next_low = tick_t'($urandom());
    next_high = tick_t'($urandom());
  endfunction

  function automatic void drive_entry(entry_t entry);
    entry_valid    = 1'b1;
    entry_side     = entry.side;
    entry_occupied = entry.occupied;
    if (entry.occupied) begin
      entry_quantity = sum_t'(entry.visible + entry.hidden);
    end
  endfunction

  // Inputs of every step in flight at its own offsets from c0
  function automatic void drive_flights();
    drive_noise();
    foreach (flights[index]) begin
      flight_t flight = flights[index];
      book_c   book = lane_book[flight.lane];
      step_t   step = book.steps[flight.index];
      int      offset = int'(cycle) - flight.issue;
      case (offset)
        3: begin
          step_valid = 1'b1;
          totals     = step.totals;
          low_tick   = tick_t'(step.low);
          high_tick  = tick_t'(step.high);
          ref_valid  = book.ref_valid;
          ref_tick   = book.ref_valid ? tick_t'(book.ref_tick) : tick_t'($urandom());
          base_price = book.base;
          tick_size  = 16'(book.size);
        end
        6: drive_entry(step.entries[0]);
        7: drive_entry(step.entries[1]);
        8: ctx_in = lane_ctx[flight.lane];
        9: if (step.num_entries == 4) drive_entry(step.entries[2]);
        10: begin
          next_low  = tick_t'(step.next_low);
          next_high = tick_t'(step.next_high);
        end
        12: if (step.num_entries == 4) drive_entry(step.entries[3]);
        default: ;
      endcase
    end
  endfunction

  // Output of the step issued 14 cycles ago, which the lane keeps as its
  // context from the next cycle
  function automatic void collect();
    int found_index = -1;
    foreach (flights[index]) begin
      if (int'(cycle) - flights[index].issue == OutputCycle) found_index = index;
    end
    if (out_valid !== (found_index >= 0)) begin
      errors++;
      $error("tb_crl_auction: step output %0b in cycle %0d, expected %0b", out_valid, cycle,
             found_index >= 0);
    end
    if (found_index >= 0) begin
      flight_t flight = flights[found_index];
      check_step(flight);
      lane_ctx[flight.lane] = ctx_out;
      lane_pending[flight.lane]--;
      flights.delete(found_index);
      if (lane_pending[flight.lane] == 0 &&
          lane_next[flight.lane] == lane_book[flight.lane].steps.size()) begin
        lane_book[flight.lane] = null;
        finished_books++;
      end
    end
  endfunction

  function automatic void load_lane(int lane);
    if (lane_book[lane] == null && lane_pending[lane] == 0 && started_books < queue.size()) begin
      lane_book[lane]  = queue[started_books];
      lane_ctx[lane]   = '0;
      lane_next[lane]  = 0;
      lane_issue[lane] = -100;
      started_books++;
    end
  endfunction

  function automatic void issue_step(int lane, int issue_cycle);
    flights.push_back('{lane: lane, issue: issue_cycle, index: lane_next[lane]});
    lane_next[lane]++;
    lane_issue[lane] = issue_cycle;
    lane_pending[lane]++;
  endfunction

  // One slot every 4 cycles, given to a lane whose last step is 8 or more
  // cycles back, and sometimes left empty
  function automatic void issue();
    int start = $urandom_range(0, NumLanes - 1);
    if (cycle % OpSlotCycles != 0 || int'(cycle) < issue_hold || $urandom_range(0, 7) == 0) begin
      return;
    end
    for (int count = 0; count < NumLanes; count++) begin
      int lane = (start + count) % NumLanes;
      load_lane(lane);
      if (lane_book[lane] != null && lane_next[lane] < lane_book[lane].steps.size() &&
          int'(cycle) - lane_issue[lane] >= 8) begin
        issue_step(lane, int'(cycle));
        return;
      end
    end
  endfunction

  // Reset with steps in flight. Their books start again at the end of the
  // queue, and no step may leave the pipeline after the reset.
  task automatic reset_in_flight();
    reset_done = 1'b1;
    rst_n = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_book[lane] != null) begin
        queue.push_back(lane_book[lane]);
        lane_book[lane] = null;
        abandoned_books++;
      end
      lane_pending[lane] = 0;
      lane_next[lane]    = 0;
      lane_issue[lane]   = -100;
    end
    flights.delete();
    repeat (3) begin
      drive_noise();
      @(negedge clk);
      if (out_valid !== 1'b0) begin
        errors++;
        $error("tb_crl_auction: step output during reset in cycle %0d", cycle);
      end
    end
    rst_n = 1'b1;

    // A step enters in the first cycle after the reset, off the slot grid, and
    // the slots stay empty until its last entry has passed
    load_lane(0);
    if (lane_book[0] != null) begin
      issue_step(0, int'(cycle) - 3);
      issue_hold = int'(cycle) + 12;
    end
  endtask

  // --------------------------------------------------------------------------
  // Directed books
  // --------------------------------------------------------------------------

  // The expected answers below were worked by hand from the uncross rule and
  // guard the tick-by-tick search itself
  task automatic add_directed(book_c book, int tick, longint volume, longint imbalance);
    if (!book.answer.found || book.answer.tick != tick || book.answer.volume != volume ||
        book.answer.imbalance != imbalance) begin
      errors++;
      $error(
          "tb_crl_auction: search gives %0d x %0d (imbalance %0d) for the %s book, expected %0d x %0d (imbalance %0d)",
          book.answer.tick, book.answer.volume, book.answer.imbalance, book.name, tick, volume,
          imbalance);
    end
    queue.push_back(book);
  endtask

  // Gaps between occupied levels, priced at the tick nearest the reference
  task automatic gap_books();
    book_c book;
    int    reference[4] = '{106, 107, 0, 400};
    int    expected [4] = '{106, 107, 106, 107};

    book = new();
    book.add(SideBuy, 101, 100, 0);
    book.add(SideBuy, 99, 10, 0);
    book.add(SideSell, 99, 100, 0);
    book.add(SideSell, 101, 10, 0);
    book.finish("empty tick", 1, 95);
    add_directed(book, 100, 100, 0);

    // Occupied levels at 100, 105, 108 and 110 with the best range 106 to
    // 107 between them
    foreach (reference[index]) begin
      book = new();
      book.add(SideBuy, 110, 100, 0);
      book.add(SideBuy, 105, 50, 0);
      book.add(SideSell, 100, 100, 0);
      book.add(SideSell, 108, 50, 0);
      book.finish($sformatf("gap range ref %0d", reference[index]), 1, reference[index]);
      add_directed(book, expected[index], 100, 0);
    end
  endtask

  task automatic directed_books();
    book_c book;

    // Volume past 2^32
    book = new();
    book.add(SideBuy, 101, 64'd2_200_000_000, 0);
    book.add(SideBuy, 101, 64'd2_200_000_000, 0);
    book.add(SideSell, 99, 64'd2_200_000_000, 0);
    book.add(SideSell, 99, 64'd2_200_000_000, 0);
    book.finish("wide volume", 1, 100);
    add_directed(book, 100, 64'd4_400_000_000, 0);

    // Both asks count at the high tick
    book = new();
    book.add(SideBuy, 101, 100, 0);
    book.add(SideSell, 99, 50, 0);
    book.add(SideSell, 101, 50, 0);
    book.finish("two asks", 1, 99);
    add_directed(book, 101, 100, 0);

    // A one-tick step after the walks meet needs the bids below it
    book = new();
    book.add(SideBuy, 99, 10, 0);
    book.add(SideBuy, 100, 20, 0);
    book.add(SideBuy, 101, 100, 0);
    book.add(SideSell, 99, 100, 0);
    book.add(SideSell, 101, 10, 0);
    book.finish("middle tick", 1, 100);
    add_directed(book, 101, 100, 10);

    // Locked at one tick, with hidden quantity on both sides
    book = new();
    book.add(SideBuy, 100, 10, 20);
    book.add(SideSell, 100, 5, 15);
    book.finish("locked", 1, 300);
    add_directed(book, 100, 20, 10);

    // Reference inside a flat range
    book = new();
    book.add(SideBuy, 110, 50, 0);
    book.add(SideSell, 100, 50, 0);
    book.finish("flat range", 1, 105);
    add_directed(book, 105, 50, 0);

    // No reference price
    book = new();
    book.add(SideBuy, 110, 50, 0);
    book.add(SideSell, 100, 50, 0);
    book.finish("no reference", 0, 107);
    add_directed(book, 100, 50, 0);

    // Sums near the top of the context width
    book = new();
    for (int tick = 200; tick < 232; tick++) begin
      book.add(SideBuy, tick, 64'd1 << 44, 64'd1 << 44);
      book.add(SideSell, tick, 64'd1 << 44, 64'd1 << 44);
    end
    book.finish("wide sums", 1, 215);
    add_directed(book, 215, 64'd16 << 45, 64'd1 << 45);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("iterations=%d", iterations));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    drive_noise();

    gap_books();
    if (test_name != "gap_price") begin
      directed_books();
      for (int index = 0; index < int'(iterations); index++) begin
        queue.push_back(random_book());
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_book[lane]    = null;
      lane_pending[lane] = 0;
      lane_next[lane]    = 0;
      lane_issue[lane]   = -100;
    end

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (finished_books + abandoned_books < queue.size()) begin
      @(negedge clk);
      if (test_name != "gap_price" && !reset_done && started_books >= queue.size() / 2 &&
          flights.size() > 1) begin
        reset_in_flight();
      end
      collect();
      issue();
      drive_flights();
    end

    if (errors == 0 && (reset_done || test_name == "gap_price") &&
        checked + abandoned_books == queue.size()) begin
      $display("tb_crl_auction: %0d books checked, %0d restarted after a reset", checked,
               abandoned_books);
      $display("TEST PASSED");
    end else begin
      $error("tb_crl_auction: %0d errors, %0d of %0d books checked", errors, checked,
             queue.size());
    end
    $finish;
  end

endmodule
