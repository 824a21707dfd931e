// ============================================================================
// crl_rr_arb.sv
// Round-robin arbiter with one-hot grant
// ============================================================================

module crl_rr_arb #(
    parameter  int unsigned NumReq    = 4,
    localparam int unsigned IndexBits = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [   NumReq-1:0] req_i,
    output logic [   NumReq-1:0] grant_o,
    output logic [IndexBits-1:0] grant_index_o,
    input  logic                 advance_i
);

  typedef logic [NumReq-1:0] vector_t;

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------

  // The mask keeps the requesters at and above the pointer. x & -x isolates
  // the lowest set bit and maps onto a log-depth carry tree.
  vector_t mask_q;
  vector_t masked_req;
  vector_t masked_pick;
  vector_t plain_pick;

  assign masked_req  = req_i & mask_q;
  assign masked_pick = masked_req & (~masked_req + 1'b1);
  assign plain_pick  = req_i & (~req_i + 1'b1);
  assign grant_o     = (masked_req != '0) ? masked_pick : plain_pick;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned index = 0; index < NumReq; index++) begin
      grant_index_o |= grant_o[index] ? IndexBits'(index) : '0;
    end
  end

  // ----------------------------------------------------------------------------
  // Pointer
  // ----------------------------------------------------------------------------

  // After a grant to requester k the mask keeps k+1 and above. Granting the
  // top requester leaves an empty mask, which falls back to the plain pick.
  vector_t next_mask;

  always_comb begin
    for (int unsigned index = 0; index < NumReq; index++) begin
      next_mask[index] = (index > 32'(grant_index_o));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && req_i != '0) begin
      mask_q <= next_mask;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == (grant_o != '0));

  a_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o != '0 |-> grant_o[grant_index_o]);
`endif

endmodule
