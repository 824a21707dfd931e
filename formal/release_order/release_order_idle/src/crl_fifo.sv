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

`ifdef SYNTHESIS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * $bits(T) > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_flops
    T storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (push) begin
        storage_q[write_pointer_q] <= in_data_i;
      end
    end

    assign out_data_o = storage_q[read_pointer_q];

  end else begin : gen_ram
    // The RAM answers a read one cycle late, so the two oldest words are
    // kept in flops. A push goes to the flops while the RAM part is empty and
    // they have room, and the RAM refills them one word per cycle, which keeps
    // the first-word latency and the full rate of the flop version.
    localparam int unsigned FrontDepth = 2;

    typedef logic [1:0] front_count_t;

    T             [FrontDepth-1:0] front_q;
    front_count_t                  front_count_q;
    logic                          read_q;
    pointer_t                      ram_write_q;
    pointer_t                      ram_read_q;
    logic         [ CountBits-1:0] ram_count_q;
    T                              ram_rdata;
    T             [FrontDepth-1:0] joined;
    T             [FrontDepth-1:0] shifted;
    T             [FrontDepth-1:0] front_next;
    front_count_t                  held;
    front_count_t                  kept;
    front_count_t                  filled;
    logic                          push_front;
    logic                          push_ram;
    logic                          read;

    // Flop words, then the word arriving from the RAM
    always_comb begin
      for (int unsigned index = 0; index < FrontDepth; index++) begin
        joined[index] = (front_count_t'(index) < front_count_q) ? front_q[index] : ram_rdata;
      end
    end

    assign held       = front_count_q + front_count_t'(read_q);
    assign kept       = held - front_count_t'(pop);
    assign push_front = push & (ram_count_q == '0) & (kept < front_count_t'(FrontDepth));
    assign push_ram   = push & ~push_front;
    assign filled     = kept + front_count_t'(push_front);
    assign read       = (ram_count_q != '0) & (filled < front_count_t'(FrontDepth));

    always_comb begin
      shifted[0] = pop ? joined[1] : joined[0];
      shifted[1] = joined[1];
      front_next = shifted;
      if (push_front) begin
        front_next[kept[0]] = in_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_count_q <= '0;
        read_q        <= 1'b0;
        ram_write_q   <= '0;
        ram_read_q    <= '0;
        ram_count_q   <= '0;
      end else if (flush_i) begin
        front_count_q <= '0;
        read_q        <= 1'b0;
        ram_write_q   <= '0;
        ram_read_q    <= '0;
        ram_count_q   <= '0;
      end else begin
        front_count_q <= filled;
        read_q        <= read;
        if (push_ram) begin
          ram_write_q <= (ram_write_q == LastEntry) ? '0 : ram_write_q + 1'b1;
        end
        if (read) begin
          ram_read_q <= (ram_read_q == LastEntry) ? '0 : ram_read_q + 1'b1;
        end
        ram_count_q <= ram_count_q + CountBits'(push_ram) - CountBits'(read);
      end
    end

    always_ff @(posedge clk_i) begin
      front_q <= front_next;
    end

    crl_ram_1r1w #(
        .Depth(Depth),
        .Width($bits(T))
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i(ram_read_q),
        .rdata_o(ram_rdata),
        .we_i   (push_ram),
        .waddr_i(ram_write_q),
        .wdata_i(in_data_i)
    );

    assign out_data_o = (front_count_q != '0) ? front_q[0] : ram_rdata;

`ifndef SYNTHESIS
    a_front_holds_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_o != '0 |-> held != '0);

    a_front_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held <= front_count_t'(FrontDepth));

    a_count_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(count_o) == 32'(held) + 32'(ram_count_q));
`endif
  end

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
