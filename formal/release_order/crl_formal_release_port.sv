// ============================================================================
// crl_formal_release_port.sv
// Proof wrapper for one sequencer port queue
// ============================================================================

module crl_formal_release_port #(
    parameter int unsigned Port = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     [63:0] idle_bound_i,
    input logic                            in_valid_i,
    input crl_pkg::crl_port_entry_t        in_entry_i,
    input logic                            head_pop_i
);

  import crl_pkg::*;

  localparam crl_cfg_t Cfg = '{
      NumPorts: 2,
      NumSessions: 16,
      NumInstruments: 2,
      NumTicks: 64,
      NumOrders: 1024,
      MaxInFlight: 4,
      EnAuction: 1'b1,
      EnIceberg: 1'b1,
      EnStp: 1'b1,
      EnPriceBand: 1'b1
  };
  localparam int unsigned NumInputs = Cfg.NumPorts + 1;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);

  logic             in_ready;
  logic             head_valid;
  crl_frame_t       head_frame;
  logic [PortW-1:0] head_rank;
  logic [     63:0] bound;
  logic [     63:0] floor;

  crl_sequencer_port #(
      .Cfg (Cfg),
      .Port(Port)
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .idle_bound_i(idle_bound_i),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_entry_i  (in_entry_i),
      .head_valid_o(head_valid),
      .head_pop_i  (head_pop_i),
      .head_frame_o(head_frame),
      .head_late_o (),
      .head_rank_o (head_rank),
      .bound_o     (bound),
      .floor_o     (floor),
      .late_o      ()
  );

  function automatic logic [PortW-1:0] rank_of(logic [63:0] stamp);
    return PortW'((Port + NumInputs - 32'(stamp[PortW-1:0]) % NumInputs) % NumInputs);
  endfunction

  `include "crl_formal_stamp_keys.svh"

  // --------------------------------------------------------------------------
  // Slot contract
  // --------------------------------------------------------------------------

  logic             held_valid_q;
  logic [     63:0] held_stamp_q;
  logic [PortW-1:0] held_rank_q;
  logic             have_pop_q;
  logic [     63:0] pop_stamp_q;
  logic [     63:0] empty_bound_q;
  logic [     63:0] empty_bound;
  logic [     63:0] idle_last_q;
  logic             contract_ok;

  assign empty_bound = (!head_valid && bound > empty_bound_q) ? bound : empty_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q  <= 1'b0;
      held_stamp_q  <= '0;
      held_rank_q   <= '0;
      have_pop_q    <= 1'b0;
      pop_stamp_q   <= '0;
      empty_bound_q <= '0;
      idle_last_q   <= '0;
    end else begin
      held_valid_q  <= head_valid && !head_pop_i;
      held_stamp_q  <= head_frame.timestamp;
      held_rank_q   <= head_rank;
      if (head_pop_i) begin
        have_pop_q  <= 1'b1;
        pop_stamp_q <= head_frame.timestamp;
      end
      empty_bound_q <= empty_bound;
      idle_last_q   <= idle_bound_i;
    end
  end

  // Stamps of one port carry one rank each, so stamp order is key order
  assign contract_ok =
      (!held_valid_q ||
       head_valid && head_frame.timestamp == held_stamp_q && head_rank == held_rank_q) &&
      (!head_valid || !have_pop_q || pop_stamp_q <= head_frame.timestamp) &&
      (!head_valid || empty_bound_q <= head_frame.timestamp) &&
      (!head_valid || head_rank == rank_of(head_frame.timestamp));

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  typedef logic [QueueBits-1:0] queue_index_t;

  logic [QueueDepth-1:0]       row_valid;
  logic [QueueDepth-1:0][63:0] row_stamp;
  logic [QueueDepth-1:0][PortW-1:0] row_rank;
  queue_index_t                read_pointer;
  int unsigned                 count;
  logic [63:0]                 latest;
  logic                        port_ok;

  assign read_pointer = u_port.u_queue.read_pointer_q;
  assign count        = 32'(u_port.u_queue.count_o);
  assign latest       = u_port.latest_q;

  for (genvar row = 0; row < QueueDepth; row++) begin : gen_row
    assign row_valid[row] = 32'(queue_index_t'(queue_index_t'(row) - read_pointer)) < count;
    assign row_stamp[row] = u_port.u_queue.gen_flops.storage_q[row].frame.timestamp;
    assign row_rank[row]  = u_port.u_queue.gen_flops.storage_q[row].rank;
  end

  always_comb begin
    port_ok = count <= QueueDepth &&
              u_port.u_queue.write_pointer_q == queue_index_t'(read_pointer + queue_index_t'(count)) &&
              idle_last_q <= idle_bound_i &&
              latest <= floor &&
              u_port.mark_latest_q <= latest &&
              u_port.mark_idle_q <= idle_bound_i &&
              halves_agree(u_port.mark_hi_lt_q, u_port.mark_hi_eq_q, u_port.mark_lo_lt_q,
                           u_port.mark_latest_q, u_port.mark_idle_q) &&
              (bound <= u_port.mark_latest_q || bound <= u_port.mark_idle_q) &&
              bound <= floor &&
              empty_bound_q <= floor &&
              (!have_pop_q || pop_stamp_q <= floor);
    if (u_port.stage_q == 2'd2) begin
      port_ok &= u_port.idle_q <= idle_bound_i &&
                 {u_port.ts_latest_hi_lt_q, u_port.ts_latest_hi_eq_q, u_port.ts_latest_lo_lt_q} ==
                 halves(u_port.entry_q.frame.timestamp, latest) &&
                 {u_port.ts_idle_hi_lt_q, u_port.ts_idle_hi_eq_q, u_port.ts_idle_lo_lt_q} ==
                 halves(u_port.entry_q.frame.timestamp, u_port.idle_q) &&
                 {u_port.latest_idle_hi_lt_q, u_port.latest_idle_hi_eq_q,
                  u_port.latest_idle_lo_lt_q} == halves(latest, u_port.idle_q);
    end
    port_ok &= u_port.stage_q != 2'd3;
    for (int unsigned row = 0; row < QueueDepth; row++) begin
      if (row_valid[row]) begin
        port_ok &= row_stamp[row] <= latest && row_rank[row] == rank_of(row_stamp[row]) &&
                   empty_bound_q <= row_stamp[row] &&
                   (!have_pop_q || pop_stamp_q <= row_stamp[row]);
        for (int unsigned later = 0; later < QueueDepth; later++) begin
          if (row_valid[later] &&
              queue_index_t'(queue_index_t'(row) - read_pointer) <
              queue_index_t'(queue_index_t'(later) - read_pointer)) begin
            port_ok &= row_stamp[row] <= row_stamp[later];
          end
        end
      end
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (!rst_ni) begin
      assume (idle_bound_i == '0);
    end
    assume (!head_pop_i || head_valid);
  end

  // The idle bound never falls
  always_comb begin
    if (rst_ni) begin
      assume (idle_last_q <= idle_bound_i);
      a_port_ok : assert (port_ok);
      a_contract : assert (contract_ok);
    end
  end

  always_comb begin
    c_second_pop : cover (rst_ni && head_pop_i && have_pop_q);
  end
`endif

endmodule
