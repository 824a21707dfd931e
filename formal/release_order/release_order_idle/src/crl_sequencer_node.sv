// ============================================================================
// crl_sequencer_node.sv
// Two-input merge node with one-entry buffer
// ============================================================================

module crl_sequencer_node #(
    /* verilator lint_off UNUSEDPARAM */  // kept for the common parameter list
    parameter crl_pkg::crl_cfg_t Cfg     = crl_pkg::CfgDefault,
    // verilator lint_on UNUSEDPARAM
    parameter type               entry_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Children
    input  logic   [1:0]                     child_valid_i,
    input  logic   [1:0][              63:0] child_stamp_i,
    input  logic   [1:0][crl_pkg::PortW-1:0] child_rank_i,
    input  logic   [1:0][              63:0] child_bound_i,
    input  entry_t [1:0]                     child_entry_i,
    output logic   [1:0]                     child_pop_o,

    // Towards the parent
    output logic                        out_valid_o,
    output entry_t                      out_entry_o,
    output logic   [              63:0] out_stamp_o,
    output logic   [crl_pkg::PortW-1:0] out_rank_o,
    output logic   [              63:0] out_bound_o,
    input  logic                        out_pop_i
);

  import crl_pkg::*;

  localparam int unsigned Left = 0;
  localparam int unsigned Right = 1;

  // --------------------------------------------------------------------------
  // Snapshot compares
  // --------------------------------------------------------------------------

  // Every 64-bit compare is split into halves here and joined in the next
  // cycle. The snapshot is never stale for a head: a child head only leaves
  // through this node, and the node decides again only after its own buffer
  // was taken by the parent, which is at least two cycles later.
  logic [1:0]       snap_valid_q;
  logic             key_hi_lt_q;
  logic             key_hi_eq_q;
  logic             key_lo_lt_q;
  logic             key_lo_eq_q;
  logic             key_rank_lt_q;
  logic [1:0]       under_hi_lt_q;
  logic [1:0]       under_hi_eq_q;
  logic [1:0]       under_lo_lt_q;
  logic             floor_hi_lt_q;
  logic             floor_hi_eq_q;
  logic             floor_lo_lt_q;
  logic [1:0][63:0] floor_q;
  logic [1:0][63:0] floor;

  // A child's floor is its head stamp, or its bound when it has no head
  for (genvar side = 0; side < 2; side++) begin : gen_floor
    assign floor[side] = child_valid_i[side] ? child_stamp_i[side] : child_bound_i[side];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q  <= '0;
      key_hi_lt_q   <= 1'b0;
      key_hi_eq_q   <= 1'b0;
      key_lo_lt_q   <= 1'b0;
      key_lo_eq_q   <= 1'b0;
      key_rank_lt_q <= 1'b0;
      under_hi_lt_q <= '0;
      under_hi_eq_q <= '0;
      under_lo_lt_q <= '0;
      floor_hi_lt_q <= 1'b0;
      floor_hi_eq_q <= 1'b0;
      floor_lo_lt_q <= 1'b0;
      floor_q       <= '0;
    end else begin
      snap_valid_q  <= child_valid_i;

      // left key below right key
      key_hi_lt_q   <= child_stamp_i[Left][63:32] < child_stamp_i[Right][63:32];
      key_hi_eq_q   <= child_stamp_i[Left][63:32] == child_stamp_i[Right][63:32];
      key_lo_lt_q   <= child_stamp_i[Left][31:0] < child_stamp_i[Right][31:0];
      key_lo_eq_q   <= child_stamp_i[Left][31:0] == child_stamp_i[Right][31:0];
      key_rank_lt_q <= child_rank_i[Left] < child_rank_i[Right];

      // each head strictly below the other side's bound
      for (int unsigned side = 0; side < 2; side++) begin
        under_hi_lt_q[side] <= child_stamp_i[side][63:32] < child_bound_i[1-side][63:32];
        under_hi_eq_q[side] <= child_stamp_i[side][63:32] == child_bound_i[1-side][63:32];
        under_lo_lt_q[side] <= child_stamp_i[side][31:0] < child_bound_i[1-side][31:0];
      end

      // left floor below right floor
      floor_hi_lt_q <= floor[Left][63:32] < floor[Right][63:32];
      floor_hi_eq_q <= floor[Left][63:32] == floor[Right][63:32];
      floor_lo_lt_q <= floor[Left][31:0] < floor[Right][31:0];
      floor_q       <= floor;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  logic       left_first;
  logic [1:0] under_bound;
  logic [1:0] take;

  assign left_first = key_hi_lt_q | key_hi_eq_q & (key_lo_lt_q | key_lo_eq_q & key_rank_lt_q);

  for (genvar side = 0; side < 2; side++) begin : gen_under
    assign under_bound[side] = under_hi_lt_q[side] | under_hi_eq_q[side] & under_lo_lt_q[side];
  end

  assign take[Left] = ~out_valid_o & snap_valid_q[Left] &
                      (snap_valid_q[Right] ? left_first : under_bound[Left]);
  assign take[Right] = ~out_valid_o & snap_valid_q[Right] &
                       (snap_valid_q[Left] ? ~left_first : under_bound[Right]);

  assign child_pop_o = take;

  // --------------------------------------------------------------------------
  // Buffer and bound
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_bound_o <= '0;
    end else begin
      if (take != '0) begin
        out_valid_o <= 1'b1;
      end else if (out_pop_i) begin
        out_valid_o <= 1'b0;
      end
      out_bound_o <= (floor_hi_lt_q | floor_hi_eq_q & floor_lo_lt_q) ? floor_q[Left] :
                                                                        floor_q[Right];
    end
  end

  always_ff @(posedge clk_i) begin
    if (take[Left]) begin
      out_entry_o <= child_entry_i[Left];
      out_stamp_o <= child_stamp_i[Left];
      out_rank_o  <= child_rank_i[Left];
    end else if (take[Right]) begin
      out_entry_o <= child_entry_i[Right];
      out_stamp_o <= child_stamp_i[Right];
      out_rank_o  <= child_rank_i[Right];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take));

  a_take_has_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take & ~child_valid_i) == '0);

  a_pop_needs_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop_i |-> out_valid_o);

  a_no_pop_on_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop_i |-> take == '0);

  a_buffer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_pop_i |=> out_valid_o && $stable(
      out_stamp_o
  ) && $stable(
      out_rank_o
  ));

  // The bound never passes a head that is still below it
  a_bound_not_above_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (child_valid_i[Left] -> out_bound_o <= child_stamp_i[Left]) &&
      (child_valid_i[Right] -> out_bound_o <= child_stamp_i[Right]));
`endif

endmodule
