// ============================================================================
// crl_formal_rank_table.svh
// Rank of each sequencer input at each stamp code
// ============================================================================

// The ranks rotate with the timestamp as in the port rank tables, and are
// tabled at elaboration, so a proof sees no modulo of signals. The includer
// defines NumInputs.
  localparam int unsigned StampCodes = 1 << PortW;

  typedef logic [NumInputs-1:0][StampCodes-1:0][PortW-1:0] rank_table_t;

  function automatic rank_table_t build_rank_table();
    rank_table_t table_value;
    for (int unsigned port = 0; port < NumInputs; port++) begin
      for (int unsigned code = 0; code < StampCodes; code++) begin
        table_value[port][code] = PortW'((port + NumInputs - code % NumInputs) % NumInputs);
      end
    end
    return table_value;
  endfunction

  localparam rank_table_t RankTable = build_rank_table();
