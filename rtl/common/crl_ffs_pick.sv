// ============================================================================
// crl_ffs_pick.sv
// Log-depth pick of the lowest valid entry
// ============================================================================

module crl_ffs_pick #(
    parameter  int unsigned Count   = 16,
    parameter  int unsigned InBits  = 1,
    localparam int unsigned OutBits = $clog2(Count) + InBits
) (
    input  logic [  Count-1:0]             valid_i,
    input  logic [  Count-1:0][InBits-1:0] payload_i,
    output logic                           found_o,
    output logic [OutBits-1:0]             index_o
);

  localparam int unsigned Levels = $clog2(Count);

  typedef logic [OutBits-1:0] index_t;

  // ----------------------------------------------------------------------------
  // Binary tree
  // ----------------------------------------------------------------------------

  // Each level halves the node count. The lower child wins, and taking the
  // upper child sets the level's own index bit above the payload.
  for (genvar level = 0; level <= Levels; level++) begin : gen_level
    localparam int unsigned Nodes = Count >> level;

    logic   [Nodes-1:0] node_found;
    index_t [Nodes-1:0] node_index;

    if (level == 0) begin : gen_leaf
      assign node_found = valid_i;
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        assign node_index[node] = index_t'(payload_i[node]);
      end
    end else begin : gen_merge
      localparam index_t UpperBit = index_t'(1) << (InBits + level - 1);

      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        logic   lower_found;
        logic   upper_found;
        index_t lower_index;
        index_t upper_index;

        assign lower_found      = gen_level[level-1].node_found[2*node];
        assign upper_found      = gen_level[level-1].node_found[2*node+1];
        assign lower_index      = gen_level[level-1].node_index[2*node];
        assign upper_index      = gen_level[level-1].node_index[2*node+1];
        assign node_found[node] = lower_found | upper_found;
        assign node_index[node] = lower_found ? lower_index : (upper_index | UpperBit);
      end
    end
  end

  assign found_o = gen_level[Levels].node_found[0];
  assign index_o = gen_level[Levels].node_index[0];

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Count >= 2 && (Count & (Count - 1)) == 0)
    else $fatal(1, "crl_ffs_pick: Count must be a power of two of at least 2");
  end
`endif

endmodule
