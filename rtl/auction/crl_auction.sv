// ============================================================================
// crl_auction.sv
// Auction scan step datapath and uncross price pick
// ============================================================================

module crl_auction #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Step, c3 (after the last drop point)
    input logic                       step_valid_i,  // c3, step kept
    input logic                       totals_i,      // c3, totals pass
    input logic [ crl_pkg::TickW-1:0] low_tick_i,    // c3, low tick
    input logic [ crl_pkg::TickW-1:0] high_tick_i,   // c3, equals low for two entries
    input logic                       ref_valid_i,   // c3, dynamic row
    input logic [ crl_pkg::TickW-1:0] ref_tick_i,    // c3, dynamic row
    input logic [crl_pkg::PriceW-1:0] base_price_i,  // c3, book message
    input logic [               15:0] tick_size_i,   // c3, book message

    // Level entries, c6 and c7 (low tick), c9 and c12 (high tick)
    input logic entry_valid_i,  // c6, c7, c9, c12
    input crl_pkg::crl_side_e entry_side_i,  // with entry_valid_i
    input logic entry_occupied_i,  // with entry_valid_i, bitmap bit of the side
    input logic [crl_pkg::QtyW+crl_pkg::SlotW:0] entry_quantity_i,  // visible plus hidden

    // Running context and the next ticks of the walks
    input crl_pkg::crl_auction_ctx_t ctx_i,  // c8, as the previous step left it
    input logic [crl_pkg::TickW-1:0] next_low_i,  // c10, low unit result
    input logic [crl_pkg::TickW-1:0] next_high_i,  // c10, high unit result

    // Updated context with the best so far, c15
    output logic                      step_valid_o,  // c15
    output crl_pkg::crl_auction_ctx_t ctx_o          // c15
);

  import crl_pkg::*;

  localparam int unsigned SumW = QtyW + SlotW + 1;
  localparam int unsigned ProductW = TickW + 16;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [PriceW-1:0] price_t;
  typedef logic [ProductW-1:0] product_t;

  // Candidates in price order. The running best is entry 0 of the pick.
  localparam int unsigned NumCandidates = 4;
  localparam int unsigned NumEntries = NumCandidates + 1;
  localparam int unsigned CandLow = 0;
  localparam int unsigned CandLowGap = 1;
  localparam int unsigned CandHighGap = 2;
  localparam int unsigned CandHigh = 3;

  // Context fields carried to the pick at c14. The evaluation sums are not
  // carried, because the totals pass leaves them at zero.
  typedef struct packed {
    sum_t   buy_total;
    sum_t   sell_total;
    logic   found;
    tick_t  best_tick;
    price_t best_price;
    sum_t   best_volume;
    sum_t   best_imbalance;
  } kept_t;

  typedef struct packed {
    logic        totals;
    logic        single;
    tick_t       low;
    tick_t       high;
    tick_t       ref_tick;
    price_t      base;
    logic [15:0] size;
  } step_t;

  function automatic tick_t distance(tick_t first, tick_t second);
    return (first > second) ? first - second : second - first;
  endfunction

  function automatic tick_t nearest(tick_t target, tick_t low, tick_t high);
    if (target < low) return low;
    if (target > high) return high;
    return target;
  endfunction


  // --------------------------------------------------------------------------
  // Step pipeline
  // --------------------------------------------------------------------------

  logic  [14:4] valid_q;
  step_t        step_q  [4:14];
  step_t        step_d;

  assign step_d = '{
          totals: totals_i,
          single: low_tick_i == high_tick_i,
          low: low_tick_i,
          high: high_tick_i,
          ref_tick: ref_valid_i ? ref_tick_i : '0,
          base: base_price_i,
          size: tick_size_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[13:4], step_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    step_q[4] <= step_d;
    for (int cycle = 5; cycle <= 14; cycle++) begin
      step_q[cycle] <= step_q[cycle-1];
    end
  end

  // --------------------------------------------------------------------------
  // Prices and distances of the low and high ticks, c4 and c5
  // --------------------------------------------------------------------------

  product_t low_product_q;
  product_t high_product_q;
  tick_t    low_distance_q [5:13];
  tick_t    high_distance_q[5:13];
  price_t   low_price_q    [6:13];
  price_t   high_price_q   [6:13];

  always_ff @(posedge clk_i) begin
    low_product_q      <= product_t'(step_q[4].low) * product_t'(step_q[4].size);
    high_product_q     <= product_t'(step_q[4].high) * product_t'(step_q[4].size);
    low_distance_q[5]  <= distance(step_q[4].low, step_q[4].ref_tick);
    high_distance_q[5] <= distance(step_q[4].high, step_q[4].ref_tick);
    low_price_q[6]     <= step_q[5].base + price_t'(low_product_q);
    high_price_q[6]    <= step_q[5].base + price_t'(high_product_q);
    for (int cycle = 6; cycle <= 13; cycle++) begin
      low_distance_q[cycle]  <= low_distance_q[cycle-1];
      high_distance_q[cycle] <= high_distance_q[cycle-1];
    end
    for (int cycle = 7; cycle <= 13; cycle++) begin
      low_price_q[cycle]  <= low_price_q[cycle-1];
      high_price_q[cycle] <= high_price_q[cycle-1];
    end
  end

  // --------------------------------------------------------------------------
  // Level entries
  // --------------------------------------------------------------------------

  // An unoccupied level's entry is stale, so its bitmap bit gates the total
  sum_t entry_total;
  sum_t entry_buy;
  sum_t entry_sell;

  assign entry_total = (entry_valid_i && entry_occupied_i) ? entry_quantity_i : '0;
  assign entry_buy   = (entry_side_i == SideBuy) ? entry_total : '0;
  assign entry_sell  = (entry_side_i == SideSell) ? entry_total : '0;

  // --------------------------------------------------------------------------
  // Low tick entries, c6 and c7
  // --------------------------------------------------------------------------

  sum_t      low_first_total_q;
  crl_side_e low_first_side_q;
  sum_t      low_buy_q         [8:9];
  sum_t      low_sell_q        [8:9];

  always_ff @(posedge clk_i) begin
    low_first_total_q <= entry_total;
    low_first_side_q  <= entry_side_i;
    if (entry_side_i == SideBuy) begin
      low_buy_q[8]  <= entry_total;
      low_sell_q[8] <= low_first_total_q;
    end else begin
      low_buy_q[8]  <= low_first_total_q;
      low_sell_q[8] <= entry_total;
    end
    low_buy_q[9]  <= low_buy_q[8];
    low_sell_q[9] <= low_sell_q[8];
  end

  // --------------------------------------------------------------------------
  // Context at c8 and the first entry of the high tick, c9
  // --------------------------------------------------------------------------

  crl_auction_ctx_t ctx_q;
  kept_t            kept_q            [10:14];
  sum_t             high_first_buy_q;
  sum_t             high_first_sell_q;

  always_ff @(posedge clk_i) begin
    ctx_q <= ctx_i;
    kept_q[10] <= '{
        buy_total: ctx_q.buy_total,
        sell_total: ctx_q.sell_total,
        found: ctx_q.found,
        best_tick: ctx_q.best_tick,
        best_price: ctx_q.best_price,
        best_volume: ctx_q.best_volume,
        best_imbalance: ctx_q.best_imbalance
    };
    for (int cycle = 11; cycle <= 14; cycle++) begin
      kept_q[cycle] <= kept_q[cycle-1];
    end
    high_first_buy_q  <= entry_buy;
    high_first_sell_q <= entry_sell;
  end

  // --------------------------------------------------------------------------
  // Sums from the context, c9, and the first entry of the high tick, c10
  // --------------------------------------------------------------------------

  // Partial sums of the high tick wait for its last entry
  sum_t  buy_low_q           [10:13];
  sum_t  buy_low_gap_q       [10:13];
  sum_t  sell_low_q          [10:14];
  sum_t  sell_high_q         [10:13];
  sum_t  buy_below_q         [10:14];
  sum_t  buy_above_part_q    [10:12];
  sum_t  sell_above_part_q   [10:12];
  sum_t  sell_high_gap_part_q[10:12];
  sum_t  buy_total_part_q    [10:12];
  sum_t  sell_total_part_q   [10:12];
  tick_t best_distance_q     [10:14];

  always_ff @(posedge clk_i) begin
    buy_low_q[10]            <= ctx_q.buy_total - ctx_q.buy_below;
    buy_low_gap_q[10]        <= ctx_q.buy_total - ctx_q.buy_below - low_buy_q[9];
    sell_low_q[10]           <= ctx_q.sell_below + low_sell_q[9];
    sell_high_q[10]          <= ctx_q.sell_total - ctx_q.sell_above;
    buy_below_q[10]          <= ctx_q.buy_below + low_buy_q[9];
    buy_above_part_q[10]     <= ctx_q.buy_above;
    sell_above_part_q[10]    <= ctx_q.sell_above;
    sell_high_gap_part_q[10] <= ctx_q.sell_total - ctx_q.sell_above;
    buy_total_part_q[10]     <= ctx_q.buy_total + low_buy_q[9];
    sell_total_part_q[10]    <= ctx_q.sell_total + low_sell_q[9];
    best_distance_q[10]      <= distance(ctx_q.best_tick, step_q[9].ref_tick);
    buy_above_part_q[11]     <= buy_above_part_q[10] + high_first_buy_q;
    sell_above_part_q[11]    <= sell_above_part_q[10] + high_first_sell_q;
    sell_high_gap_part_q[11] <= sell_high_gap_part_q[10] - high_first_sell_q;
    buy_total_part_q[11]     <= buy_total_part_q[10] + high_first_buy_q;
    sell_total_part_q[11]    <= sell_total_part_q[10] + high_first_sell_q;
    buy_above_part_q[12]     <= buy_above_part_q[11];
    sell_above_part_q[12]    <= sell_above_part_q[11];
    sell_high_gap_part_q[12] <= sell_high_gap_part_q[11];
    buy_total_part_q[12]     <= buy_total_part_q[11];
    sell_total_part_q[12]    <= sell_total_part_q[11];
    for (int cycle = 11; cycle <= 13; cycle++) begin
      buy_low_q[cycle]     <= buy_low_q[cycle-1];
      buy_low_gap_q[cycle] <= buy_low_gap_q[cycle-1];
      sell_high_q[cycle]   <= sell_high_q[cycle-1];
    end
    for (int cycle = 11; cycle <= 14; cycle++) begin
      sell_low_q[cycle]      <= sell_low_q[cycle-1];
      buy_below_q[cycle]     <= buy_below_q[cycle-1];
      best_distance_q[cycle] <= best_distance_q[cycle-1];
    end
  end

  // --------------------------------------------------------------------------
  // Gap ticks from the next ticks of the walks, c10
  // --------------------------------------------------------------------------

  // The low side owns the gap up to its next tick. The high side owns the gap
  // down to its next tick only when that tick is not the low tick, because
  // the low side has then taken the same gap.
  tick_t low_next;
  tick_t high_next;
  logic  low_gap_live;
  logic  high_gap_live;
  logic  low_gap_present_q [11:13];
  logic  high_gap_present_q[11:13];
  tick_t low_gap_tick_q    [11:13];
  tick_t high_gap_tick_q   [11:13];

  assign low_next = step_q[10].low + 1'b1;
  assign high_next = step_q[10].high - 1'b1;
  assign low_gap_live = !step_q[10].single && next_low_i > low_next;
  assign high_gap_live = !step_q[10].single && next_high_i != step_q[10].low &&
                         next_high_i < high_next;

  always_ff @(posedge clk_i) begin
    low_gap_present_q[11]  <= !step_q[10].totals && low_gap_live;
    high_gap_present_q[11] <= !step_q[10].totals && high_gap_live;
    low_gap_tick_q[11]     <= nearest(step_q[10].ref_tick, low_next, next_low_i - 1'b1);
    high_gap_tick_q[11]    <= nearest(step_q[10].ref_tick, next_high_i + 1'b1, high_next);
    for (int cycle = 12; cycle <= 13; cycle++) begin
      low_gap_present_q[cycle]  <= low_gap_present_q[cycle-1];
      high_gap_present_q[cycle] <= high_gap_present_q[cycle-1];
      low_gap_tick_q[cycle]     <= low_gap_tick_q[cycle-1];
      high_gap_tick_q[cycle]    <= high_gap_tick_q[cycle-1];
    end
  end

  // --------------------------------------------------------------------------
  // Gap prices, c11 and c12, and the last entry, c12
  // --------------------------------------------------------------------------

  sum_t     buy_high_q          [13:14];
  sum_t     sell_high_gap_q;
  sum_t     sell_above_q        [13:14];
  sum_t     buy_total_q         [13:14];
  sum_t     sell_total_q        [13:14];
  product_t low_gap_product_q;
  product_t high_gap_product_q;
  tick_t    low_gap_distance_q;
  tick_t    high_gap_distance_q;
  price_t   low_gap_price_q;
  price_t   high_gap_price_q;


  always_ff @(posedge clk_i) begin
    buy_high_q[13]      <= buy_above_part_q[12] + entry_buy;
    sell_high_gap_q     <= sell_high_gap_part_q[12] - entry_sell;
    sell_above_q[13]    <= sell_above_part_q[12] + entry_sell;
    buy_total_q[13]     <= buy_total_part_q[12] + entry_buy;
    sell_total_q[13]    <= sell_total_part_q[12] + entry_sell;
    low_gap_product_q   <= product_t'(low_gap_tick_q[11]) * product_t'(step_q[11].size);
    high_gap_product_q  <= product_t'(high_gap_tick_q[11]) * product_t'(step_q[11].size);
    low_gap_distance_q  <= distance(low_gap_tick_q[12], step_q[12].ref_tick);
    high_gap_distance_q <= distance(high_gap_tick_q[12], step_q[12].ref_tick);
    low_gap_price_q     <= step_q[12].base + price_t'(low_gap_product_q);
    high_gap_price_q    <= step_q[12].base + price_t'(high_gap_product_q);
    buy_high_q[14]      <= buy_high_q[13];
    sell_above_q[14]    <= sell_above_q[13];
    buy_total_q[14]     <= buy_total_q[13];
    sell_total_q[14]    <= sell_total_q[13];
  end

  // --------------------------------------------------------------------------
  // Volume, imbalance, distance, tick and price per candidate, c13
  // --------------------------------------------------------------------------

  sum_t   [NumCandidates-1:0] buy;
  sum_t   [NumCandidates-1:0] sell;
  logic   [NumCandidates-1:0] present;
  logic   [NumCandidates-1:0] present_q;
  sum_t   [NumCandidates-1:0] volume_q;
  sum_t   [NumCandidates-1:0] imbalance_q;
  tick_t  [NumCandidates-1:0] distance_q;
  tick_t  [NumCandidates-1:0] tick_q;
  price_t [NumCandidates-1:0] price_q;

  assign buy[CandLow]         = buy_low_q[13];
  assign sell[CandLow]        = sell_low_q[13];
  assign buy[CandLowGap]      = buy_low_gap_q[13];
  assign sell[CandLowGap]     = sell_low_q[13];
  assign buy[CandHighGap]     = buy_high_q[13];
  assign sell[CandHighGap]    = sell_high_gap_q;
  assign buy[CandHigh]        = buy_high_q[13];
  assign sell[CandHigh]       = sell_high_q[13];

  assign present[CandLow]     = !step_q[13].totals;
  assign present[CandLowGap]  = low_gap_present_q[13];
  assign present[CandHighGap] = high_gap_present_q[13];
  assign present[CandHigh]    = !step_q[13].totals && !step_q[13].single;

  always_ff @(posedge clk_i) begin
    present_q               <= present;
    distance_q[CandLow]     <= low_distance_q[13];
    distance_q[CandLowGap]  <= low_gap_distance_q;
    distance_q[CandHighGap] <= high_gap_distance_q;
    distance_q[CandHigh]    <= high_distance_q[13];
    tick_q[CandLow]         <= step_q[13].low;
    tick_q[CandLowGap]      <= low_gap_tick_q[13];
    tick_q[CandHighGap]     <= high_gap_tick_q[13];
    tick_q[CandHigh]        <= step_q[13].high;
    price_q[CandLow]        <= low_price_q[13];
    price_q[CandLowGap]     <= low_gap_price_q;
    price_q[CandHighGap]    <= high_gap_price_q;
    price_q[CandHigh]       <= high_price_q[13];
    for (int candidate = 0; candidate < NumCandidates; candidate++) begin
      logic [SumW:0] buy_less_sell;
      buy_less_sell = {1'b0, buy[candidate]} - {1'b0, sell[candidate]};
      if (buy_less_sell[SumW]) begin
        volume_q[candidate]    <= buy[candidate];
        imbalance_q[candidate] <= sell[candidate] - buy[candidate];
      end else begin
        volume_q[candidate]    <= sell[candidate];
        imbalance_q[candidate] <= buy_less_sell[SumW-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pick of the running best and four candidates, c14
  // --------------------------------------------------------------------------

  logic   [NumEntries-1:0] entry_live;
  sum_t   [NumEntries-1:0] entry_volume;
  sum_t   [NumEntries-1:0] entry_imbalance;
  tick_t  [NumEntries-1:0] entry_distance;
  tick_t  [NumEntries-1:0] entry_tick;
  price_t [NumEntries-1:0] entry_price;

  assign entry_live[0]      = kept_q[14].found;
  assign entry_volume[0]    = kept_q[14].best_volume;
  assign entry_imbalance[0] = kept_q[14].best_imbalance;
  assign entry_distance[0]  = best_distance_q[14];
  assign entry_tick[0]      = kept_q[14].best_tick;
  assign entry_price[0]     = kept_q[14].best_price;

  for (genvar candidate = 0; candidate < NumCandidates; candidate++) begin : gen_entry
    assign entry_live[candidate+1]      = present_q[candidate] && volume_q[candidate] != '0;
    assign entry_volume[candidate+1]    = volume_q[candidate];
    assign entry_imbalance[candidate+1] = imbalance_q[candidate];
    assign entry_distance[candidate+1]  = distance_q[candidate];
    assign entry_tick[candidate+1]      = tick_q[candidate];
    assign entry_price[candidate+1]     = price_q[candidate];
  end

  // Every pair is compared once and in parallel, so the stage holds one level
  // of compares ahead of the select. No two entries share a tick.
  logic [NumEntries-1:0][NumEntries-1:0] beats;
  logic [NumEntries-1:0]                 winner;

  always_comb begin
    beats = '0;
    for (int first = 0; first < NumEntries; first++) begin
      for (int second = first + 1; second < NumEntries; second++) begin
        beats[first][second] =
            (entry_volume[first] > entry_volume[second]) ||
            ((entry_volume[first] == entry_volume[second]) &&
             ((entry_imbalance[first] < entry_imbalance[second]) ||
              ((entry_imbalance[first] == entry_imbalance[second]) &&
               ((entry_distance[first] < entry_distance[second]) ||
                ((entry_distance[first] == entry_distance[second]) &&
                 (entry_tick[first] < entry_tick[second]))))));
        beats[second][first] = !beats[first][second];
      end
    end
    for (int first = 0; first < NumEntries; first++) begin
      winner[first] = entry_live[first];
      for (int second = 0; second < NumEntries; second++) begin
        if (first != second) begin
          winner[first] &= !entry_live[second] || beats[first][second];
        end
      end
    end
  end

  crl_auction_ctx_t result;

  always_comb begin
    result                = '0;
    result.buy_total      = kept_q[14].buy_total;
    result.sell_total     = kept_q[14].sell_total;
    result.found          = kept_q[14].found;
    result.best_tick      = kept_q[14].best_tick;
    result.best_price     = kept_q[14].best_price;
    result.best_volume    = kept_q[14].best_volume;
    result.best_imbalance = kept_q[14].best_imbalance;
    if (step_q[14].totals) begin
      result.buy_total  = buy_total_q[14];
      result.sell_total = sell_total_q[14];
    end else begin
      result.buy_below  = buy_below_q[14];
      result.sell_below = sell_low_q[14];
      result.buy_above  = buy_high_q[14];
      result.sell_above = sell_above_q[14];
      result.found      = |winner;
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (winner[entry]) begin
          result.best_volume    = entry_volume[entry];
          result.best_imbalance = entry_imbalance[entry];
          result.best_tick      = entry_tick[entry];
          result.best_price     = entry_price[entry];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs, c15
  // --------------------------------------------------------------------------

  // Without auctions the outputs are constant, so synthesis removes the
  // datapath behind them
  if (Cfg.EnAuction) begin : gen_outputs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_valid_o <= 1'b0;
      end else begin
        step_valid_o <= valid_q[14];
      end
    end

    always_ff @(posedge clk_i) begin
      ctx_o <= result;
    end
  end else begin : gen_no_outputs
    logic unused_result;
    assign unused_result = ^{valid_q[14], result};
    assign step_valid_o  = 1'b0;
    assign ctx_o         = '0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic entry_expected;

  assign entry_expected = valid_q[6] || valid_q[7] || (valid_q[9] && !step_q[9].single) ||
                          (valid_q[12] && !step_q[12].single);

  a_tick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i |-> 32'(low_tick_i) < Cfg.NumTicks && 32'(high_tick_i) < Cfg.NumTicks);

  a_step_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> valid_q[6:4] == '0);

  a_ticks_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> low_tick_i <= high_tick_i);

  a_entry_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_i == entry_expected);

  a_entry_sides :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[7] |-> entry_side_i != low_first_side_q);

  a_next_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[10] && !step_q[10].single |->
      next_low_i > step_q[10].low && next_low_i <= step_q[10].high &&
      next_high_i < step_q[10].high && next_high_i >= step_q[10].low);

  a_sums_inside_totals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[14] && !step_q[14].totals |->
      {1'b0, result.buy_below} + {1'b0, result.buy_above} <= {1'b0, result.buy_total} &&
      {1'b0, result.sell_below} + {1'b0, result.sell_above} <= {1'b0, result.sell_total});

  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[14] |-> $onehot0(winner));

  a_found_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_o && ctx_o.found |-> ctx_o.best_volume != '0);
`endif

endmodule
