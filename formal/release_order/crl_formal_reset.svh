// ============================================================================
// crl_formal_reset.svh
// Start every proof trace in reset
// ============================================================================

// The solver may pick any register state in the first cycle, so reset is
// forced there. The includer has clk_i and rst_ni.
  logic trace_started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    trace_started_q <= 1'b1;
  end

  always_comb begin
    if (!trace_started_q) begin
      assume (!rst_ni);
    end
  end
