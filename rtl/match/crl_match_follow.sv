// ============================================================================
// crl_match_follow.sv
// Level tick of a follower op at c2
// ============================================================================

module crl_match_follow (
    input  crl_match_pkg::op_t                       op_i,
    input  crl_match_pkg::op_t                       pred_i,
    input  crl_match_pkg::ctx_t                      pred_ctx_i,
    output logic                [crl_pkg::TickW-1:0] tick_o,

    // The tick comes from the predecessor's search, the low unit or the high
    output logic search_o,
    output logic low_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  // A speculative op issued 4 cycles after its predecessor reads its level
  // before the predecessor's outcome. It stays on the predecessor's tick
  // when the head order can leave the front of the queue without emptying
  // the level, and otherwise takes the next tick of the predecessor's search.
  logic             keep_tick;
  logic [TickW-1:0] next_tick;

  assign low_o     = pred_i.side == SideSell || pred_i.kind == OpSweep;
  assign next_tick = low_o ? pred_i.low_tick : pred_i.high_tick;

  always_comb begin
    unique case (pred_i.kind)
      OpFill, OpCross:
      keep_tick = (pred_i.level.count > LevelCountW'(1)) || (pred_i.level.hidden != '0);
      OpScan: begin
        if (pred_i.agg.stp_mode != StpNone && pred_i.agg.stp_group != '0) begin
          keep_tick = pred_i.at_head ? (pred_i.level.count > LevelCountW'(1)) :
                                       (pred_ctx_i.prog.count > 32'd1);
        end else begin
          keep_tick = 1'b0;
        end
      end
      default: keep_tick = !pred_i.find && (pred_i.level.count > LevelCountW'(1));
    endcase
  end

  always_comb begin
    tick_o   = op_i.tick;
    search_o = op_i.follows && op_i.side == pred_i.side && !keep_tick;
    if (op_i.follows) begin
      if (op_i.side != pred_i.side) begin
        tick_o = pred_i.top.ask_tick;
      end else begin
        tick_o = keep_tick ? pred_i.tick : next_tick;
      end
    end
  end

  // Fields of the wide structs that the tick choice does not read
  logic unused_fields;
  assign unused_fields = ^{op_i, pred_i, pred_ctx_i};

endmodule
