// ============================================================================
// crl_formal_release_links_node.sv
// Proof wrapper for the port field through a merge node
// ============================================================================

module crl_formal_release_links_node #(
    parameter int unsigned NumInputs = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0]                     child_valid_i,
    input logic [1:0][              63:0] child_stamp_i,
    input logic [1:0][crl_pkg::PortW-1:0] child_rank_i,
    input logic [1:0][              63:0] child_bound_i,
    input logic [1:0][crl_pkg::PortW-1:0] child_port_i,
    input logic                           out_pop_i
);

  import crl_pkg::*;

  logic [      1:0] child_pop;
  logic             out_valid;
  logic [PortW-1:0] out_port;
  logic [     63:0] out_stamp;
  logic [PortW-1:0] out_rank;

  crl_sequencer_node #(
      .entry_t(logic [PortW-1:0])
  ) u_node (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .child_valid_i(child_valid_i),
      .child_stamp_i(child_stamp_i),
      .child_rank_i (child_rank_i),
      .child_bound_i(child_bound_i),
      .child_entry_i(child_port_i),
      .child_pop_o  (child_pop),
      .out_valid_o  (out_valid),
      .out_entry_o  (out_port),
      .out_stamp_o  (out_stamp),
      .out_rank_o   (out_rank),
      .out_bound_o  (),
      .out_pop_i    (out_pop_i)
  );

  // --------------------------------------------------------------------------
  // Rank of a port at a stamp
  // --------------------------------------------------------------------------

  `include "crl_formal_rank_table.svh"

  function automatic logic ranked(logic [63:0] stamp, logic [PortW-1:0] rank,
                                  logic [PortW-1:0] port);
    return 32'(port) < NumInputs && rank == RankTable[port][stamp[PortW-1:0]];
  endfunction

  // --------------------------------------------------------------------------
  // Port field of the head
  // --------------------------------------------------------------------------

  // Each child head carries the port that its rank names at its stamp, and
  // the node head must too. The rank names one port at each stamp, so the
  // node head shows the port of the entry whose stamp and rank it shows.
  logic [1:0] child_ranked;
  logic       out_ranked;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      child_ranked[side] = ranked(child_stamp_i[side], child_rank_i[side], child_port_i[side]);
    end
    out_ranked = ranked(out_stamp, out_rank, out_port);
  end

  // A child head stays, with its stamp, rank and port, until it is popped
  logic [1:0]                  held_q;
  logic [1:0][           63:0] held_stamp_q;
  logic [1:0][      PortW-1:0] held_rank_q;
  logic [1:0][      PortW-1:0] held_port_q;
  logic [1:0]                  child_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= child_valid_i & ~child_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    held_stamp_q <= child_stamp_i;
    held_rank_q  <= child_rank_i;
    held_port_q  <= child_port_i;
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      child_held[side] = !held_q[side] ||
                         child_valid_i[side] && child_stamp_i[side] == held_stamp_q[side] &&
                         child_rank_i[side] == held_rank_q[side] &&
                         child_port_i[side] == held_port_q[side];
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (!rst_ni) begin
      assume (child_valid_i == '0);
    end
    assume (!out_pop_i || out_valid);
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      if (rst_ni && child_valid_i[side]) begin
        assume (child_ranked[side]);
      end
      if (rst_ni) begin
        assume (child_held[side]);
      end
    end
    if (rst_ni && out_valid) begin
      a_head_ranked : assert (out_ranked);
    end
    if (rst_ni) begin
      a_pop_has_head : assert ((child_pop & ~child_valid_i) == '0);
    end
  end

  always_comb begin
    c_pop_each : cover (rst_ni && out_pop_i && out_port == PortW'(NumInputs - 1));
  end
`endif

endmodule
