// ============================================================================
// crl_fifo.sv
// Synchronous FIFO with registered output
// ============================================================================

module crl_fifo #(
    parameter  type         T           = logic,
    parameter  int unsigned Depth       = 2,
    localparam int unsigned CountBits   = $clog2(Depth + 1),
    localparam int unsigned PointerBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  T                     in_data_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_data_o,
    output logic [CountBits-1:0] count_o
);

  typedef logic [PointerBits-1:0] pointer_t;

  localparam pointer_t LastEntry = pointer_t'(Depth - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  // ----------------------------------------------------------------------------
  // Control
  // ----------------------------------------------------------------------------

  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  logic     push;
  logic     pop;

  assign in_ready_o  = (count_o != FullCount);
  assign out_valid_o = (count_o != '0);
  assign push        = in_valid_i & in_ready_o;
  assign pop         = out_valid_o & out_ready_i;

  // A flush discards the stored words and any push or pop in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_o         <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_o         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_o <= count_o + 1'b1;
      end else if (pop && !push) begin
        count_o <= count_o - 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------

  // Flop storage, meant for short queues. A deep queue belongs in crl_ram_1r1w.
  T storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data_i;
    end
  end

  assign out_data_o = storage_q[read_pointer_q];

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "crl_fifo: Depth must be at least 1");
  end

  if ((2 ** CountBits) - 1 > Depth) begin : gen_count_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= FullCount);
  end

  a_pointers_meet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_pointer_q == read_pointer_q) == (count_o == '0 || count_o == FullCount));

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o && !flush_i |=> in_valid_i);

  a_in_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o && !flush_i |=> $stable(
      in_data_i
  ));

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o);

  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> $stable(
      out_data_o
  ));
`endif

endmodule
