// ============================================================================
// crl_skid.sv
// Two-entry skid buffer with registered ready
// ============================================================================

module crl_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  // ----------------------------------------------------------------------------
  // Control
  // ----------------------------------------------------------------------------

  logic main_load;
  logic skid_valid_q;
  T     skid_data_q;

  // The main register takes the skid entry first. The skid entry fills only
  // when the main register is stalled, and its valid bit is the ready.
  assign in_ready_o = ~skid_valid_q;
  assign main_load  = out_ready_i | ~out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_load) begin
      out_valid_o  <= skid_valid_q | in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      skid_valid_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Data
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (main_load) begin
      out_data_o <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!main_load && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_skid_needs_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_o);

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i);

  a_in_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> $stable(
      in_data_i
  ));

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o);

  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> $stable(
      out_data_o
  ));
`endif

endmodule
