// ============================================================================
// crl_formal_stamp_keys.svh
// Timestamp and rank compares of the release proofs
// ============================================================================

// The includer defines PortW.
  function automatic logic [2:0] halves(logic [63:0] stamp_a, logic [63:0] stamp_b);
    return {
      stamp_a[63:32] < stamp_b[63:32],
      stamp_a[63:32] == stamp_b[63:32],
      stamp_a[31:0] < stamp_b[31:0]
    };
  endfunction

  // Registered halves agree with the compare they stand for. They leave
  // reset as zero, which is right for the equal stamps of reset.
  function automatic logic halves_agree(logic high_lt, logic high_eq, logic low_lt,
                                        logic [63:0] stamp_a, logic [63:0] stamp_b);
    return (stamp_a == stamp_b) || ((high_lt | high_eq & low_lt) == (stamp_a < stamp_b));
  endfunction

  function automatic logic key_le(logic [63:0] stamp_a, logic [PortW-1:0] rank_a,
                                  logic [63:0] stamp_b, logic [PortW-1:0] rank_b);
    return (stamp_a < stamp_b) || (stamp_a == stamp_b && rank_a <= rank_b);
  endfunction
