// ============================================================================
// crl_match_best.sv
// New best bid and ask after an op
// ============================================================================

module crl_match_best (
    input  crl_match_pkg::op_t  op_i,
    output crl_match_pkg::top_t top_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  logic             worse_found;
  logic [TickW-1:0] worse_tick;
  logic             old_valid;
  logic [TickW-1:0] old_best;
  logic             new_valid;
  logic [TickW-1:0] new_best;

  assign worse_found = (op_i.side == SideSell) ? op_i.low_found : op_i.high_found;
  assign worse_tick  = (op_i.side == SideSell) ? op_i.low_tick : op_i.high_tick;
  assign old_valid   = (op_i.side == SideSell) ? op_i.top.ask_valid : op_i.top.bid_valid;
  assign old_best    = (op_i.side == SideSell) ? op_i.top.ask_tick : op_i.top.bid_tick;

  always_comb begin
    new_valid = old_valid;
    new_best  = old_best;
    if (op_i.kind == OpPlace) begin
      if (!old_valid || !crosses(op_i.side, op_i.tick, old_best) || op_i.tick == old_best) begin
        new_valid = 1'b1;
        new_best  = op_i.tick;
      end
    end else if (op_i.emptied && (!old_valid || op_i.tick == old_best)) begin
      new_valid = worse_found;
      new_best  = worse_tick;
    end
  end

  always_comb begin
    top_o = op_i.top;
    if (op_i.side == SideSell) begin
      top_o.ask_valid = new_valid;
      top_o.ask_tick  = new_best;
    end else begin
      top_o.bid_valid = new_valid;
      top_o.bid_tick  = new_best;
    end
  end

  logic unused_fields;
  assign unused_fields = ^op_i;

endmodule
