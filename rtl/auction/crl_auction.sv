// ============================================================================
// crl_auction.sv
// Uncross price evaluation over scanned levels
// ============================================================================

module crl_auction #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                               step_valid_i,
    input logic                                                               totals_i,
    input crl_pkg::crl_auction_ctx_t                                          ctx_i,
    input logic                      [crl_pkg::TickW-1:0]                     ref_tick_i,
    input logic                      [               1:0]                     tick_valid_i,
    input logic                      [               1:0][crl_pkg::TickW-1:0] tick_i,
    input logic                      [               1:0][              47:0] buy_qty_i,
    input logic                      [               1:0][              47:0] sell_qty_i,

    output logic                      step_valid_o,
    output crl_pkg::crl_auction_ctx_t ctx_o
);

  import crl_pkg::*;

  // A sum of one side never exceeds the whole pool, so the sums are exact
  // in fewer bits than the context keeps
  localparam int unsigned QtyBits = pool_qty_w(Cfg);
  localparam int unsigned NumCandidates = 4;
  // The running best takes entry 0 of the final pick
  localparam int unsigned NumEntries = NumCandidates + 1;

  typedef logic [QtyBits-1:0] qty_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [TickW:0] wide_tick_t;

  // Candidate order is gap 0, tick 0, gap 1, tick 1, which is also price order
  localparam int unsigned Gap0 = 0;
  localparam int unsigned Point0 = 1;
  localparam int unsigned Gap1 = 2;
  localparam int unsigned Point1 = 3;

  function automatic tick_t nearest(tick_t reference, tick_t low, tick_t high);
    if (reference < low) return low;
    if (reference > high) return high;
    return reference;
  endfunction

  function automatic tick_t distance(tick_t a, tick_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: running sums and candidate ranges
  // --------------------------------------------------------------------------

  qty_t                           buy0;
  qty_t                           buy1;
  qty_t                           sell0;
  qty_t                           sell1;
  logic                           eval0;
  logic                           eval1;
  tick_t                          cursor1;
  logic                           started1;
  wide_tick_t                     next0;
  wide_tick_t                     next1;

  qty_t                           sell_below;
  qty_t                           buy_above;
  logic       [NumCandidates-1:0] present;
  tick_t      [NumCandidates-1:0] low;
  tick_t      [NumCandidates-1:0] high;
  tick_t      [NumCandidates-1:0] point;

  assign eval0           = tick_valid_i[0] & ~totals_i;
  assign eval1           = tick_valid_i[1] & ~totals_i;
  assign buy0            = tick_valid_i[0] ? qty_t'(buy_qty_i[0]) : '0;
  assign buy1            = tick_valid_i[1] ? qty_t'(buy_qty_i[1]) : '0;
  assign sell0           = eval0 ? qty_t'(sell_qty_i[0]) : '0;
  assign sell1           = eval1 ? qty_t'(sell_qty_i[1]) : '0;
  assign sell_below      = qty_t'(ctx_i.sell_below);
  assign buy_above       = qty_t'(ctx_i.buy_above);

  assign cursor1         = eval0 ? tick_i[0] : ctx_i.cursor;
  assign started1        = ctx_i.started | eval0;
  assign next0           = {1'b0, ctx_i.cursor} + 1'b1;
  assign next1           = {1'b0, cursor1} + 1'b1;

  assign present[Gap0]   = eval0 & ctx_i.started & ({1'b0, tick_i[0]} > next0);
  assign low[Gap0]       = tick_t'(next0);
  assign high[Gap0]      = tick_i[0] - 1'b1;
  assign present[Point0] = eval0;
  assign low[Point0]     = tick_i[0];
  assign high[Point0]    = tick_i[0];
  assign present[Gap1]   = eval1 & started1 & ({1'b0, tick_i[1]} > next1);
  assign low[Gap1]       = tick_t'(next1);
  assign high[Gap1]      = tick_i[1] - 1'b1;
  assign present[Point1] = eval1;
  assign low[Point1]     = tick_i[1];
  assign high[Point1]    = tick_i[1];

  // Upper bits of the level totals that this build never sets
  logic unused_upper_bits;
  assign unused_upper_bits = ^{buy_qty_i, sell_qty_i};

  for (genvar candidate = 0; candidate < NumCandidates; candidate++) begin : gen_point
    assign point[candidate] = nearest(ref_tick_i, low[candidate], high[candidate]);
  end

  logic                                 s1_valid_q;
  logic                                 s1_totals_q;
  crl_auction_ctx_t                     s1_ctx_q;
  qty_t                                 s1_sell_q;
  qty_t                                 s1_sell_after0_q;
  qty_t                                 s1_sell_after1_q;
  qty_t                                 s1_buy_q;
  qty_t                                 s1_buy_after0_q;
  qty_t                                 s1_buy_after1_q;
  qty_t                                 s1_buy_total_q;
  logic             [NumCandidates-1:0] s1_present_q;
  tick_t            [NumCandidates-1:0] s1_point_q;
  tick_t            [NumCandidates-1:0] s1_distance_q;
  tick_t                                s1_best_distance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_totals_q        <= totals_i;
    s1_ctx_q           <= ctx_i;
    s1_sell_q          <= sell_below;
    s1_sell_after0_q   <= sell_below + sell0;
    s1_sell_after1_q   <= sell_below + sell0 + sell1;
    s1_buy_q           <= buy_above;
    s1_buy_after0_q    <= buy_above - buy0;
    s1_buy_after1_q    <= buy_above - buy0 - buy1;
    s1_buy_total_q     <= buy_above + buy0 + buy1;
    s1_present_q       <= present;
    s1_point_q         <= point;
    s1_best_distance_q <= distance(ctx_i.best_tick, ref_tick_i);
    for (int candidate = 0; candidate < NumCandidates; candidate++) begin
      s1_distance_q[candidate] <= distance(point[candidate], ref_tick_i);
    end
    if (!totals_i && (eval0 || eval1)) begin
      s1_ctx_q.started <= 1'b1;
      s1_ctx_q.cursor  <= eval1 ? tick_i[1] : tick_i[0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: volume and imbalance per candidate
  // --------------------------------------------------------------------------

  qty_t [NumCandidates-1:0] candidate_buy;
  qty_t [NumCandidates-1:0] candidate_sell;

  assign candidate_buy[Gap0]    = s1_buy_q;
  assign candidate_sell[Gap0]   = s1_sell_q;
  assign candidate_buy[Point0]  = s1_buy_q;
  assign candidate_sell[Point0] = s1_sell_after0_q;
  assign candidate_buy[Gap1]    = s1_buy_after0_q;
  assign candidate_sell[Gap1]   = s1_sell_after0_q;
  assign candidate_buy[Point1]  = s1_buy_after0_q;
  assign candidate_sell[Point1] = s1_sell_after1_q;

  logic                                 s2_valid_q;
  crl_auction_ctx_t                     s2_ctx_q;
  logic             [NumCandidates-1:0] s2_present_q;
  qty_t             [NumCandidates-1:0] s2_volume_q;
  qty_t             [NumCandidates-1:0] s2_imbalance_q;
  tick_t            [NumCandidates-1:0] s2_point_q;
  tick_t            [NumCandidates-1:0] s2_distance_q;
  tick_t                                s2_best_distance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_ctx_q           <= s1_ctx_q;
    s2_point_q         <= s1_point_q;
    s2_distance_q      <= s1_distance_q;
    s2_best_distance_q <= s1_best_distance_q;
    if (s1_totals_q) begin
      s2_ctx_q.buy_above <= LevelQtyW'(s1_buy_total_q);
      s2_present_q       <= '0;
    end else begin
      s2_ctx_q.buy_above  <= LevelQtyW'(s1_buy_after1_q);
      s2_ctx_q.sell_below <= LevelQtyW'(s1_sell_after1_q);
      s2_present_q        <= s1_present_q;
    end
    for (int candidate = 0; candidate < NumCandidates; candidate++) begin
      if (candidate_buy[candidate] >= candidate_sell[candidate]) begin
        s2_volume_q[candidate]    <= candidate_sell[candidate];
        s2_imbalance_q[candidate] <= candidate_buy[candidate] - candidate_sell[candidate];
      end else begin
        s2_volume_q[candidate]    <= candidate_buy[candidate];
        s2_imbalance_q[candidate] <= candidate_sell[candidate] - candidate_buy[candidate];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: pick the best of the running best and four candidates
  // --------------------------------------------------------------------------

  // Every pair is compared at once and the entry that beats all others is
  // taken, so the stage holds one volume compare instead of a chain of four.
  logic  [NumEntries-1:0] entry_live;
  qty_t  [NumEntries-1:0] entry_volume;
  qty_t  [NumEntries-1:0] entry_imbalance;
  tick_t [NumEntries-1:0] entry_tick;
  tick_t [NumEntries-1:0] entry_distance;

  assign entry_live[0]      = s2_ctx_q.found;
  assign entry_volume[0]    = qty_t'(s2_ctx_q.best_volume);
  assign entry_imbalance[0] = qty_t'(s2_ctx_q.best_imbalance);
  assign entry_tick[0]      = s2_ctx_q.best_tick;
  assign entry_distance[0]  = s2_best_distance_q;

  for (genvar candidate = 0; candidate < NumCandidates; candidate++) begin : gen_entry
    assign entry_live[candidate+1]      = s2_present_q[candidate] & (s2_volume_q[candidate] != '0);
    assign entry_volume[candidate+1]    = s2_volume_q[candidate];
    assign entry_imbalance[candidate+1] = s2_imbalance_q[candidate];
    assign entry_tick[candidate+1]      = s2_point_q[candidate];
    assign entry_distance[candidate+1]  = s2_distance_q[candidate];
  end

  logic [NumEntries-1:0][NumEntries-1:0] beats;
  logic [NumEntries-1:0]                 winner;

  always_comb begin
    beats = '0;
    for (int first = 0; first < NumEntries; first++) begin
      for (int second = 0; second < NumEntries; second++) begin
        if (first != second) begin
          beats[first][second] =
              (entry_volume[first] > entry_volume[second]) |
              ((entry_volume[first] == entry_volume[second]) &
               ((entry_imbalance[first] < entry_imbalance[second]) |
                ((entry_imbalance[first] == entry_imbalance[second]) &
                 ((entry_distance[first] < entry_distance[second]) |
                  ((entry_distance[first] == entry_distance[second]) &
                   (entry_tick[first] < entry_tick[second]))))));
        end
      end
    end
    for (int first = 0; first < NumEntries; first++) begin
      winner[first] = entry_live[first];
      for (int second = 0; second < NumEntries; second++) begin
        if (first != second) begin
          winner[first] &= ~entry_live[second] | beats[first][second];
        end
      end
    end
  end

  crl_auction_ctx_t result;

  always_comb begin
    result = s2_ctx_q;
    result.found = |winner;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (winner[entry]) begin
        result.best_volume    = LevelQtyW'(entry_volume[entry]);
        result.best_imbalance = LevelQtyW'(entry_imbalance[entry]);
        result.best_tick      = entry_tick[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_o <= 1'b0;
    end else begin
      step_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_o <= result;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned Latency = 3;

  initial begin
    assert (Latency == AuctionLatency)
    else $fatal(1, "crl_auction: latency %0d differs from crl_pkg::AuctionLatency", Latency);
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> ##Latency step_valid_o);

  a_ascending_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && (&tick_valid_i) |-> tick_i[1] > tick_i[0]);

  a_ascending_cursor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i && !totals_i && ctx_i.started && tick_valid_i[0] |-> tick_i[0] > ctx_i.cursor);

  a_tick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i |-> (!tick_valid_i[0] || 32'(tick_i[0]) < Cfg.NumTicks) &&
                       (!tick_valid_i[1] || 32'(tick_i[1]) < Cfg.NumTicks));

  function automatic logic fits(input logic [47:0] value);
    return value == 48'(qty_t'(value));
  endfunction

  a_level_qty_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i |-> (!tick_valid_i[0] || (fits(
      buy_qty_i[0]
  ) && (totals_i || fits(
      sell_qty_i[0]
  )))) && (!tick_valid_i[1] || (fits(
      buy_qty_i[1]
  ) && (totals_i || fits(
      sell_qty_i[1]
  )))));

  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> $onehot0(winner));

  a_found_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_o && ctx_o.found |-> ctx_o.best_volume != '0);
`endif

endmodule
