// ============================================================================
// crl_order_pool_free.sv
// High-water slot allocator and free FIFO
// ============================================================================

module crl_order_pool_free #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Allocator
    output logic                         alloc_valid_o,
    output logic [crl_pkg::OrderIdW-1:0] alloc_id_o,
    input  logic                         alloc_pop_i,

    // Returned slots, carrying the returned ID
    input logic                         return_valid_i,
    input logic [crl_pkg::OrderIdW-1:0] return_id_i
);

  localparam int unsigned SlotBits = crl_pkg::slot_w(Cfg);
  localparam int unsigned IdSlotBits = crl_pkg::id_slot_w(Cfg);
  localparam int unsigned GenBits = crl_pkg::id_gen_w(Cfg);
  localparam int unsigned CountBits = SlotBits + 1;
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchBits = $clog2(PrefetchDepth + 1);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [crl_pkg::OrderIdW-1:0] id_t;

  // --------------------------------------------------------------------------
  // High-water counter
  // --------------------------------------------------------------------------

  count_t high_water_q;
  logic   fresh_available;
  logic   prefetch_valid;
  id_t    prefetch_id;
  logic   prefetch_pop;

  assign fresh_available = enable_i && (high_water_q != count_t'(Cfg.NumOrders));
  assign alloc_valid_o   = fresh_available || (enable_i && prefetch_valid);
  assign alloc_id_o      = fresh_available ? id_t'(high_water_q[SlotBits-1:0]) : prefetch_id;
  assign prefetch_pop    = alloc_pop_i && !fresh_available;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_water_q <= '0;
    end else if (alloc_pop_i && fresh_available) begin
      high_water_q <= high_water_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Returned slot with its next generation
  // --------------------------------------------------------------------------

  id_t                next_id;
  logic [GenBits-1:0] next_generation;

  assign next_generation = return_id_i[crl_pkg::OrderIdW-1:IdSlotBits] + 1'b1;
  assign next_id         = {next_generation, return_id_i[IdSlotBits-1:0]};

  // --------------------------------------------------------------------------
  // FIFO storage
  // --------------------------------------------------------------------------

  slot_t                     write_pointer_q;
  slot_t                     read_pointer_q;
  count_t                    stored_q;
  logic                      read_issue;
  logic                      read_pending_q;
  id_t                       ram_rdata;

  logic   [PrefetchBits-1:0] prefetch_count;
  logic                      prefetch_ready;

  assign read_issue = (stored_q != '0) &&
                      (32'(prefetch_count) + 32'(read_pending_q) < PrefetchDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      if (return_valid_i) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (return_valid_i && !read_issue) begin
        stored_q <= stored_q + 1'b1;
      end else if (read_issue && !return_valid_i) begin
        stored_q <= stored_q - 1'b1;
      end
      read_pending_q <= read_issue;
    end
  end

  crl_ram_1r1w #(
      .Depth(Cfg.NumOrders),
      .Width(crl_pkg::OrderIdW)
  ) u_free_ram (
      .clk_i  (clk_i),
      .re_i   (read_issue),
      .raddr_i(read_pointer_q),
      .rdata_o(ram_rdata),
      .we_i   (return_valid_i),
      .waddr_i(write_pointer_q),
      .wdata_i(next_id)
  );

  // --------------------------------------------------------------------------
  // Prefetch buffer
  // --------------------------------------------------------------------------

  crl_fifo #(
      .T    (id_t),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (prefetch_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (prefetch_id),
      .count_o    (prefetch_count)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop_i |-> alloc_valid_o);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_valid_i |-> 32'(stored_q) < Cfg.NumOrders);

  a_prefetch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> prefetch_ready);

  a_returned_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_valid_i |-> 32'(return_id_i[IdSlotBits-1:0]) < 32'(high_water_q));

  // Shadow of the slots held between return and allocation
  logic  [Cfg.NumOrders-1:0] held_q;
  slot_t                     return_slot;
  slot_t                     pop_slot;

  assign return_slot = slot_t'(return_id_i[IdSlotBits-1:0]);
  assign pop_slot    = slot_t'(prefetch_id[IdSlotBits-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < Cfg.NumOrders; slot++) held_q[slot] <= 1'b0;
    end else begin
      if (prefetch_pop) held_q[pop_slot] <= 1'b0;
      if (return_valid_i) held_q[return_slot] <= 1'b1;
    end
  end

  // The assertions read single bits, because Verilator samples a whole
  // array that an assertion indexes in every time step
  logic return_slot_held;
  logic pop_slot_held;

  assign return_slot_held = held_q[return_slot];
  assign pop_slot_held    = held_q[pop_slot];

  a_slot_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_valid_i |-> !return_slot_held);

  a_popped_slot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_pop |-> pop_slot_held);
`endif

endmodule
