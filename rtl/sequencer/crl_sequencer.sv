// ============================================================================
// crl_sequencer.sv
// Fair sequencer with per-port queues and merge tree
// ============================================================================

module crl_sequencer #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                   [63:0] time_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the skew and replay fields are used here
    input crl_pkg::crl_settings_t        settings_i,
    // verilator lint_on UNUSEDSIGNAL

    // Port queues from ingress
    input  logic                     [Cfg.NumPorts-1:0] port_valid_i,
    output logic                     [Cfg.NumPorts-1:0] port_ready_o,
    input  crl_pkg::crl_port_entry_t [Cfg.NumPorts-1:0] port_entry_i,

    // Control port (admin frames)
    input  logic                ctl_valid_i,
    output logic                ctl_ready_o,
    input  crl_pkg::crl_frame_t ctl_frame_i,

    // Replay injection
    input  logic                  replay_valid_i,
    output logic                  replay_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the reorder buffer index is assigned here
    input  crl_pkg::crl_seq_msg_t replay_msg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Reorder buffer credit and journal stop
    input logic retire_msg_i,
    input logic stop_i,

    // Release to the front pipeline
    output logic                  release_valid_o,
    input  logic                  release_ready_i,
    output crl_pkg::crl_seq_msg_t release_o,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumInputs = NumPorts + 1;
  localparam int unsigned ControlPort = NumPorts;
  localparam int unsigned NumNodes = NumInputs - 1;
  localparam int unsigned NumSlots = 2 * NumInputs - 1;
  localparam int unsigned RobBits = rob_w(Cfg);
  localparam int unsigned CreditBits = $clog2(Cfg.MaxInFlight + 1);
  localparam int unsigned LateBits = 16;

  typedef struct packed {
    logic             late;
    logic [PortW-1:0] port;
    crl_header_t      header;
    logic [127:0]     body;
  } tree_entry_t;

  // --------------------------------------------------------------------------
  // Idle bound
  // --------------------------------------------------------------------------

  // time_i - skew, clamped at zero and kept monotonic so that a larger skew
  // written at run time cannot pull a watermark back below a passed bound.
  logic [63:0] time_q;
  logic [32:0] idle_low_q;
  logic [31:0] idle_time_high_q;
  logic [63:0] idle_candidate_q;
  logic [63:0] idle_compared_q;
  logic        idle_phase_q;
  logic        idle_hi_gt_q;
  logic        idle_hi_eq_q;
  logic        idle_lo_gt_q;
  logic [63:0] idle_bound_q;

  // The compare halves are taken on one cycle and used on the next, and the
  // bound is not written in between. time_i is registered before the
  // subtract because the port arrives late in the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q           <= '0;
      idle_low_q       <= '0;
      idle_time_high_q <= '0;
      idle_candidate_q <= '0;
      idle_compared_q  <= '0;
      idle_phase_q     <= 1'b0;
      idle_hi_gt_q     <= 1'b0;
      idle_hi_eq_q     <= 1'b0;
      idle_lo_gt_q     <= 1'b0;
      idle_bound_q     <= '0;
    end else begin
      time_q           <= time_i;
      idle_low_q       <= {1'b0, time_q[31:0]} - {19'd0, settings_i.skew_ns};
      idle_time_high_q <= time_q[63:32];
      idle_phase_q     <= ~idle_phase_q;

      if (idle_low_q[32] && idle_time_high_q == '0) begin
        idle_candidate_q <= '0;
      end else begin
        idle_candidate_q <= {idle_time_high_q - 32'(idle_low_q[32]), idle_low_q[31:0]};
      end

      if (!idle_phase_q) begin
        idle_compared_q <= idle_candidate_q;
        idle_hi_gt_q    <= idle_candidate_q[63:32] > idle_bound_q[63:32];
        idle_hi_eq_q    <= idle_candidate_q[63:32] == idle_bound_q[63:32];
        idle_lo_gt_q    <= idle_candidate_q[31:0] > idle_bound_q[31:0];
      end else if (idle_hi_gt_q || idle_hi_eq_q && idle_lo_gt_q) begin
        idle_bound_q <= idle_compared_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control port stamp
  // --------------------------------------------------------------------------

  // Admin frames take time_i when they are taken. The control watermark
  // trails that stamp by three cycles, so an admin frame is never late.
  logic [2:0][63:0] time_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_history_q <= '0;
    end else begin
      time_history_q <= {time_history_q[1:0], time_i};
    end
  end

  crl_port_entry_t ctl_entry;

  always_comb begin
    ctl_entry                 = '0;
    ctl_entry.frame           = ctl_frame_i;
    ctl_entry.frame.timestamp = time_i;
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // No input is taken while reset is asserted, and none in the cycle it ends.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Port queues
  // --------------------------------------------------------------------------

  // Heap order: node k has children 2k+1 and 2k+2, and input i sits at slot
  // NumNodes + i, so every input count from 2 up builds one tree.
  logic            [ NumSlots-1:0]            slot_valid;
  logic            [ NumSlots-1:0][     63:0] slot_stamp;
  logic            [ NumSlots-1:0][PortW-1:0] slot_rank;
  logic            [ NumSlots-1:0][     63:0] slot_bound;
  tree_entry_t     [ NumSlots-1:0]            slot_entry;
  logic            [ NumSlots-1:0]            slot_pop;

  logic            [NumInputs-1:0]            input_valid;
  logic            [NumInputs-1:0]            input_ready;
  crl_port_entry_t [NumInputs-1:0]            input_entry;
  logic            [NumInputs-1:0][     63:0] input_idle;
  logic            [NumInputs-1:0][     63:0] input_floor;
  logic            [NumInputs-1:0]            input_late;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_inputs
    assign input_valid[port]  = port_valid_i[port] & running_q;
    assign input_entry[port]  = port_entry_i[port];
    assign input_idle[port]   = idle_bound_q;
    assign port_ready_o[port] = input_ready[port] & running_q;
  end

  assign input_valid[ControlPort] = ctl_valid_i & running_q;
  assign input_entry[ControlPort] = ctl_entry;
  assign input_idle[ControlPort]  = time_history_q[2];
  assign ctl_ready_o              = input_ready[ControlPort] & running_q;

  for (genvar port = 0; port < NumInputs; port++) begin : gen_port
    localparam int unsigned Slot = NumNodes + port;

    crl_frame_t head_frame;
    logic       head_late;

    crl_sequencer_port #(
        .Cfg (Cfg),
        .Port(port)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .idle_bound_i(input_idle[port]),
        .in_valid_i  (input_valid[port]),
        .in_ready_o  (input_ready[port]),
        .in_entry_i  (input_entry[port]),
        .head_valid_o(slot_valid[Slot]),
        .head_pop_i  (slot_pop[Slot]),
        .head_frame_o(head_frame),
        .head_late_o (head_late),
        .head_rank_o (slot_rank[Slot]),
        .bound_o     (slot_bound[Slot]),
        .floor_o     (input_floor[port]),
        .late_o      (input_late[port])
    );

    assign slot_stamp[Slot]        = head_frame.timestamp;
    assign slot_entry[Slot].late   = head_late;
    assign slot_entry[Slot].port   = PortW'(port);
    assign slot_entry[Slot].header = head_frame.header;
    assign slot_entry[Slot].body   = head_frame.body;
  end

  // --------------------------------------------------------------------------
  // Merge tree
  // --------------------------------------------------------------------------

  logic root_pop;

  for (genvar node = 0; node < NumNodes; node++) begin : gen_node
    localparam int unsigned LeftSlot = 2 * node + 1;
    localparam int unsigned RightSlot = 2 * node + 2;

    logic [1:0] child_pop;

    crl_sequencer_node #(
        .Cfg    (Cfg),
        .entry_t(tree_entry_t)
    ) u_node (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .child_valid_i({slot_valid[RightSlot], slot_valid[LeftSlot]}),
        .child_stamp_i({slot_stamp[RightSlot], slot_stamp[LeftSlot]}),
        .child_rank_i ({slot_rank[RightSlot], slot_rank[LeftSlot]}),
        .child_bound_i({slot_bound[RightSlot], slot_bound[LeftSlot]}),
        .child_entry_i({slot_entry[RightSlot], slot_entry[LeftSlot]}),
        .child_pop_o  (child_pop),
        .out_valid_o  (slot_valid[node]),
        .out_entry_o  (slot_entry[node]),
        .out_stamp_o  (slot_stamp[node]),
        .out_rank_o   (slot_rank[node]),
        .out_bound_o  (slot_bound[node]),
        .out_pop_i    (slot_pop[node])
    );

    assign slot_pop[LeftSlot]  = child_pop[0];
    assign slot_pop[RightSlot] = child_pop[1];
  end

  assign slot_pop[0] = root_pop;

  // --------------------------------------------------------------------------
  // Release
  // --------------------------------------------------------------------------

  // The global sequence number is kept as two halves. A carry out of the low
  // half reaches the high half one cycle later, and no release is made in
  // that cycle.
  logic           [          31:0] gseq_low_q;
  logic           [          31:0] gseq_high_q;
  logic                            gseq_carry_q;
  logic           [   RobBits-1:0] rob_index_q;
  logic           [CreditBits-1:0] in_flight_q;
  logic                            output_free;
  logic                            may_release;
  logic                            replay_take;
  logic                            release_take;
  crl_seq_flags_t                  tree_flags;
  crl_seq_flags_t                  replay_flags;
  logic           [   RobBits-1:0] rob_index_next;

  assign output_free = ~release_valid_o | release_ready_i;
  assign may_release = running_q & output_free & ~stop_i & ~gseq_carry_q &
                       (in_flight_q != CreditBits'(Cfg.MaxInFlight));

  assign root_pop = may_release & ~settings_i.replay_mode & slot_valid[0];
  assign replay_take = may_release & settings_i.replay_mode & replay_valid_i;
  assign replay_ready_o = may_release & settings_i.replay_mode;
  assign release_take = root_pop | replay_take;

  assign rob_index_next = (rob_index_q == RobBits'(Cfg.MaxInFlight - 1)) ? '0 : rob_index_q + 1'b1;

  always_comb begin
    tree_flags            = '0;
    tree_flags.late       = slot_entry[0].late;
    tree_flags.port       = slot_entry[0].port;
    replay_flags          = crl_seq_flags_t'(replay_msg_i.frame.header.flags);
    replay_flags.replayed = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      gseq_low_q      <= 32'd1;
      gseq_high_q     <= '0;
      gseq_carry_q    <= 1'b0;
      rob_index_q     <= '0;
      in_flight_q     <= '0;
    end else begin
      if (release_take) begin
        release_valid_o <= 1'b1;
      end else if (release_ready_i) begin
        release_valid_o <= 1'b0;
      end

      gseq_carry_q <= 1'b0;
      if (gseq_carry_q) begin
        gseq_high_q <= gseq_high_q + 1'b1;
      end
      if (root_pop) begin
        gseq_low_q   <= gseq_low_q + 1'b1;
        gseq_carry_q <= (gseq_low_q == '1);
      end else if (replay_take) begin
        gseq_low_q   <= replay_msg_i.gseq[31:0] + 1'b1;
        gseq_high_q  <= replay_msg_i.gseq[63:32];
        gseq_carry_q <= (replay_msg_i.gseq[31:0] == '1);
      end

      if (release_take) begin
        rob_index_q <= rob_index_next;
      end
      if (release_take && !retire_msg_i) begin
        in_flight_q <= in_flight_q + 1'b1;
      end else if (!release_take && retire_msg_i) begin
        in_flight_q <= in_flight_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_pop) begin
      release_o.gseq               <= {gseq_high_q, gseq_low_q};
      release_o.rob_index          <= RobW'(rob_index_q);
      release_o.frame.header       <= slot_entry[0].header;
      release_o.frame.header.flags <= tree_flags;
      release_o.frame.timestamp    <= slot_stamp[0];
      release_o.frame.body         <= slot_entry[0].body;
    end else if (replay_take) begin
      release_o.gseq               <= replay_msg_i.gseq;
      release_o.rob_index          <= RobW'(rob_index_q);
      release_o.frame              <= replay_msg_i.frame;
      release_o.frame.header.flags <= replay_flags;
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  // Late frames of several ports can land in one cycle; they are queued and
  // reported one per cycle.
  logic [LateBits-1:0] late_pending_q;
  logic [LateBits-1:0] late_arrivals;

  always_comb begin
    late_arrivals = '0;
    for (int unsigned port = 0; port < NumInputs; port++) begin
      late_arrivals += LateBits'(input_late[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_pending_q <= '0;
    end else begin
      late_pending_q <= late_pending_q + late_arrivals - LateBits'(late_pending_q != '0);
    end
  end

  always_comb begin
    events_o             = '0;
    events_o.late_frame  = (late_pending_q != '0);
    events_o.release_msg = release_take;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic [PortW-1:0] rank_at(logic [PortW-1:0] stamp_bits, int unsigned port);
    int unsigned base;
    base = 32'(stamp_bits) % NumInputs;
    return PortW'((port + NumInputs - base) % NumInputs);
  endfunction

  function automatic logic key_below(logic [63:0] stamp_a, logic [PortW-1:0] rank_a,
                                     logic [63:0] stamp_b, logic [PortW-1:0] rank_b);
    return (stamp_a < stamp_b) || (stamp_a == stamp_b && rank_a < rank_b);
  endfunction

  // Nothing still inside the sequencer, and nothing a port can still queue,
  // may hold a smaller (timestamp, rank) than the message leaving the root.
  logic smaller_pending;

  always_comb begin
    smaller_pending = 1'b0;
    for (int unsigned slot = 1; slot < NumSlots; slot++) begin
      if (slot_valid[slot] && key_below(
              slot_stamp[slot], slot_rank[slot], slot_stamp[0], slot_rank[0]
          )) begin
        smaller_pending = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NumInputs; port++) begin
      if (key_below(
              input_floor[port],
              rank_at(
                  input_floor[port][PortW-1:0], port
              ),
              slot_stamp[0],
              slot_rank[0]
          )) begin
        smaller_pending = 1'b1;
      end
    end
  end

  a_release_is_smallest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_pop |-> !smaller_pending);

  a_rank_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[0] |-> slot_rank[0] == rank_at(
      slot_stamp[0][PortW-1:0], 32'(slot_entry[0].port)
  ));

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(in_flight_q) <= Cfg.MaxInFlight);

  a_no_retire_without_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_msg_i |-> in_flight_q != '0 || release_take);

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_o && !release_ready_i |=> release_valid_o && $stable(
      release_o
  ));

  a_late_counter_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_pending_q != '1);

  a_idle_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_bound_q >= $past(idle_bound_q));

  // Every root pop is released once, with the stamp and port of the root head
  /* verilator lint_off UNUSEDSIGNAL */  // only the port field is checked
  crl_seq_flags_t release_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  assign release_flags = crl_seq_flags_t'(release_o.frame.header.flags);

  a_pop_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      root_pop |-> !release_valid_o || release_ready_i);

  a_release_as_popped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      root_pop |=> release_valid_o && release_o.frame.timestamp == $past(slot_stamp[0]) &&
                   release_flags.port == $past(slot_entry[0].port));
`endif

endmodule
