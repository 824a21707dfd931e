// ============================================================================
// crl_formal_release_node.sv
// Proof wrapper for one sequencer merge node
// ============================================================================

module crl_formal_release_node (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0]                     child_valid_i,
    input logic [1:0][              63:0] child_stamp_i,
    input logic [1:0][crl_pkg::PortW-1:0] child_rank_i,
    input logic [1:0][              63:0] child_bound_i,
    input logic                           out_pop_i
);

  import crl_pkg::*;

  logic [      1:0] child_pop;
  logic             out_valid;
  logic [     63:0] out_stamp;
  logic [PortW-1:0] out_rank;
  logic [     63:0] out_bound;

  crl_sequencer_node #(
      .entry_t(logic [PortW-1:0])
  ) u_node (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .child_valid_i(child_valid_i),
      .child_stamp_i(child_stamp_i),
      .child_rank_i (child_rank_i),
      .child_bound_i(child_bound_i),
      .child_entry_i(child_rank_i),
      .child_pop_o  (child_pop),
      .out_valid_o  (out_valid),
      .out_entry_o  (),
      .out_stamp_o  (out_stamp),
      .out_rank_o   (out_rank),
      .out_bound_o  (out_bound),
      .out_pop_i    (out_pop_i)
  );

  `include "crl_formal_stamp_keys.svh"

  function automatic logic [63:0] max_of(logic [63:0] value_a, logic [63:0] value_b);
    return (value_a > value_b) ? value_a : value_b;
  endfunction

  // --------------------------------------------------------------------------
  // Slot contract
  // --------------------------------------------------------------------------

  // A slot (port queue or node buffer) keeps its head until it is popped,
  // pops in key order, and every head lies at or above the largest bound it
  // showed while it was empty. The children are assumed to keep it and the
  // node must keep it towards its parent.
  logic [2:0]                  slot_valid;
  logic [2:0][           63:0] slot_stamp;
  logic [2:0][      PortW-1:0] slot_rank;
  logic [2:0][           63:0] slot_bound;
  logic [2:0]                  slot_pop;

  assign slot_valid = {out_valid, child_valid_i};
  assign slot_stamp = {out_stamp, child_stamp_i};
  assign slot_rank  = {out_rank, child_rank_i};
  assign slot_bound = {out_bound, child_bound_i};
  assign slot_pop   = {out_pop_i, child_pop};

  logic [2:0]                  held_valid_q;
  logic [2:0][           63:0] held_stamp_q;
  logic [2:0][      PortW-1:0] held_rank_q;
  logic [2:0]                  have_pop_q;
  logic [2:0][           63:0] pop_stamp_q;
  logic [2:0][      PortW-1:0] pop_rank_q;
  logic [2:0][           63:0] empty_bound_q;
  logic [2:0][           63:0] empty_bound;
  logic [2:0][           63:0] lowest;
  logic [2:0]                  slot_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q  <= '0;
      held_stamp_q  <= '0;
      held_rank_q   <= '0;
      have_pop_q    <= '0;
      pop_stamp_q   <= '0;
      pop_rank_q    <= '0;
      empty_bound_q <= '0;
    end else begin
      for (int slot = 0; slot < 3; slot++) begin
        held_valid_q[slot] <= slot_valid[slot] && !slot_pop[slot];
        held_stamp_q[slot] <= slot_stamp[slot];
        held_rank_q[slot]  <= slot_rank[slot];
        if (slot_pop[slot]) begin
          have_pop_q[slot]  <= 1'b1;
          pop_stamp_q[slot] <= slot_stamp[slot];
          pop_rank_q[slot]  <= slot_rank[slot];
        end
        empty_bound_q[slot] <= empty_bound[slot];
      end
    end
  end

  // Lowest stamp a slot can still show
  always_comb begin
    for (int slot = 0; slot < 3; slot++) begin
      empty_bound[slot] = slot_valid[slot] ? empty_bound_q[slot] :
                                             max_of(empty_bound_q[slot], slot_bound[slot]);
      lowest[slot] = max_of(empty_bound[slot], have_pop_q[slot] ? pop_stamp_q[slot] : '0);
      if (slot_valid[slot]) lowest[slot] = slot_stamp[slot];
      slot_ok[slot] =
          (!held_valid_q[slot] ||
           slot_valid[slot] && slot_stamp[slot] == held_stamp_q[slot] &&
           slot_rank[slot] == held_rank_q[slot]) &&
          (!slot_valid[slot] || !have_pop_q[slot] ||
           key_le(pop_stamp_q[slot], pop_rank_q[slot], slot_stamp[slot], slot_rank[slot])) &&
          (!slot_valid[slot] || empty_bound_q[slot] <= slot_stamp[slot]);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  logic node_ok;

  always_comb begin
    node_ok = out_bound <= lowest[0] && out_bound <= lowest[1] &&
              empty_bound_q[2] <= lowest[0] && empty_bound_q[2] <= lowest[1];
    for (int side = 0; side < 2; side++) begin
      node_ok &= u_node.floor_q[side] <= lowest[side];
      if (out_valid) begin
        node_ok &= !child_valid_i[side] ||
                   key_le(out_stamp, out_rank, child_stamp_i[side], child_rank_i[side]);
        node_ok &= child_valid_i[side] ||
                   (have_pop_q[side] &&
                    key_le(out_stamp, out_rank, pop_stamp_q[side], pop_rank_q[side])) ||
                   out_stamp < empty_bound[side];
      end
      if (have_pop_q[2]) begin
        node_ok &= !child_valid_i[side] ||
                   key_le(pop_stamp_q[2], pop_rank_q[2], child_stamp_i[side], child_rank_i[side]);
        node_ok &= child_valid_i[side] ||
                   (have_pop_q[side] &&
                    key_le(pop_stamp_q[2], pop_rank_q[2], pop_stamp_q[side], pop_rank_q[side])) ||
                   pop_stamp_q[2] < empty_bound[side];
      end
      if (!out_valid && u_node.snap_valid_q[1-side] && !u_node.snap_valid_q[side] &&
          u_node.under_bound[1-side]) begin
        node_ok &= child_stamp_i[1-side] < empty_bound[side];
      end
    end
    if (!out_valid) begin
      node_ok &= (u_node.snap_valid_q & ~child_valid_i) == '0;
      if (u_node.snap_valid_q == 2'b11) begin
        node_ok &= {u_node.key_hi_lt_q, u_node.key_hi_eq_q, u_node.key_lo_lt_q} ==
                   halves(child_stamp_i[0], child_stamp_i[1]) &&
                   u_node.key_lo_eq_q == (child_stamp_i[0][31:0] == child_stamp_i[1][31:0]) &&
                   u_node.key_rank_lt_q == (child_rank_i[0] < child_rank_i[1]);
      end
    end
    if (have_pop_q[2] && out_valid) begin
      node_ok &= key_le(pop_stamp_q[2], pop_rank_q[2], out_stamp, out_rank);
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (!rst_ni) begin
      assume (child_valid_i == '0 && child_bound_i == '0);
    end
    assume (!out_pop_i || out_valid);
  end

  // Children keep the contract, and so must the node
  always_comb begin
    if (rst_ni) begin
      assume (slot_ok[0] && slot_ok[1]);
      a_node_ok : assert (node_ok);
      a_contract : assert (slot_ok[2]);
      a_pop_has_head : assert ((child_pop & ~child_valid_i) == '0);
    end
  end

  always_comb begin
    c_second_pop : cover (rst_ni && out_pop_i && have_pop_q[2] && have_pop_q[0] && have_pop_q[1]);
  end
`endif

endmodule
