// ============================================================================
// crl_formal_release_order.sv
// Proof wrapper for the fair sequencer release order
// ============================================================================

module crl_formal_release_order #(
    parameter crl_pkg::crl_cfg_t Cfg = '{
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
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [             1:0]      time_step_i,
    input logic [             2:0]      skew_i,
    input logic [Cfg.NumPorts-1:0]      port_request_i,
    input logic [Cfg.NumPorts-1:0]      heartbeat_i,
    input logic [Cfg.NumPorts-1:0][1:0] stamp_step_i,
    input logic                         control_request_i,
    input logic                         retire_request_i,
    input logic                         stop_i,
    input logic                         release_ready_i
);

  import crl_pkg::*;

  localparam int unsigned PortCount = Cfg.NumPorts;
  localparam int unsigned NumInputs = PortCount + 1;
  localparam int unsigned CreditBits = $clog2(Cfg.MaxInFlight + 1);

  `include "crl_formal_sequencer_env.svh"

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Releases must leave in (effective timestamp, rank) order, where the rank
  // rotates with the timestamp
  `include "crl_formal_rank_table.svh"

  function automatic logic [PortW-1:0] rank_of(logic [63:0] stamp, logic [PortW-1:0] port);
    return (32'(port) < NumInputs) ? RankTable[port][stamp[PortW-1:0]] : '0;
  endfunction

  crl_seq_flags_t             release_flags;
  logic           [     63:0] release_stamp;
  logic           [PortW-1:0] release_rank;
  logic                       have_last_q;
  logic           [     63:0] last_release_stamp_q;
  logic           [PortW-1:0] last_release_rank_q;
  logic                       in_order;

  assign release_flags = crl_seq_flags_t'(release_msg.frame.header.flags);
  assign release_stamp = release_msg.frame.timestamp;
  assign release_rank = rank_of(release_stamp, release_flags.port);
  assign in_order      = !have_last_q || release_stamp > last_release_stamp_q ||
                         (release_stamp == last_release_stamp_q &&
                          release_rank >= last_release_rank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q          <= 1'b0;
      last_release_stamp_q <= '0;
      last_release_rank_q  <= '0;
    end else if (released) begin
      have_last_q          <= 1'b1;
      last_release_stamp_q <= release_stamp;
      last_release_rank_q  <= release_rank;
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  // These give the reason the release order holds. Every place that holds
  // or will hold an entry is an element: the queued rows of each port, the
  // floor below which a port will never queue again, and the buffer of
  // every merge node. Each node's buffer and bound must lie at or below
  // every element under it, and the released key below every element. Only
  // the simulation run asserts them, because they slow the bounded proof
  // several times over and k-induction over them did not finish.
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned NumNodes = NumInputs - 1;
  localparam int unsigned PortElements = QueueDepth + 1;
  localparam int unsigned NumElements = NumInputs * PortElements + NumNodes;

  typedef logic [QueueBits-1:0] queue_index_t;
  typedef logic [NumElements-1:0] element_mask_t;

  `include "crl_formal_stamp_keys.svh"

  // Heap slot of an element; node k has children 2k+1 and 2k+2
  function automatic int unsigned slot_of(int unsigned element);
    return (element < NumInputs * PortElements) ? NumNodes + element / PortElements :
                                                  element - NumInputs * PortElements;
  endfunction

  // Elements at a slot or anywhere under it
  function automatic element_mask_t subtree(int unsigned top);
    element_mask_t mask;
    mask = '0;
    for (int unsigned element = 0; element < NumElements; element++) begin
      int unsigned slot;
      slot = slot_of(element);
      while (slot > top) slot = (slot - 1) / 2;
      mask[element] = (slot == top);
    end
    return mask;
  endfunction

  logic [NumElements-1:0]            element_valid;
  logic [NumElements-1:0][     63:0] element_stamp;
  logic [NumElements-1:0][PortW-1:0] element_rank;
  logic [  NumInputs-1:0]            port_ok;
  logic [   NumNodes-1:0]            node_ok;
  logic                              release_ok;
  logic                              idle_ok;

  for (genvar port = 0; port < NumInputs; port++) begin : gen_port_elements
    localparam int unsigned First = port * PortElements;

    logic         [63:0] floor;
    logic         [63:0] latest;
    queue_index_t        read_pointer;
    int unsigned         count;

    assign floor        = u_sequencer.gen_port[port].u_port.floor_o;
    assign latest       = u_sequencer.gen_port[port].u_port.latest_q;
    assign read_pointer = u_sequencer.gen_port[port].u_port.u_queue.read_pointer_q;
    assign count        = 32'(u_sequencer.gen_port[port].u_port.u_queue.count_o);

    // Queue entries are taken by their storage row, so no read mux is built
    for (genvar row = 0; row < QueueDepth; row++) begin : gen_row
      assign element_valid[First+row] =
          32'(queue_index_t'(queue_index_t'(row) - read_pointer)) < count;
      assign element_stamp[First+row] =
          u_sequencer.gen_port[port].u_port.u_queue.gen_flops.storage_q[row].frame.timestamp;
      assign element_rank[First+row] =
          u_sequencer.gen_port[port].u_port.u_queue.gen_flops.storage_q[row].rank;
    end

    assign element_valid[First+QueueDepth] = 1'b1;
    assign element_stamp[First+QueueDepth] = floor;
    assign element_rank[First+QueueDepth]  = rank_of(floor, PortW'(port));

    logic [63:0] last_floor_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_floor_q <= '0;
      end else begin
        last_floor_q <= floor;
      end
    end

    // Queued stamps rise towards the latest one, each with the rank of its
    // port, and the bound trails the floor, which never falls
    always_comb begin
      port_ok[port] =
          count <= QueueDepth &&
          last_floor_q <= floor &&
          u_sequencer.gen_port[port].u_port.u_queue.write_pointer_q ==
          queue_index_t'(read_pointer + queue_index_t'(count)) &&
          latest <= floor &&
          u_sequencer.gen_port[port].u_port.mark_latest_q <= latest &&
          u_sequencer.gen_port[port].u_port.mark_idle_q <=
          u_sequencer.gen_port[port].u_port.idle_bound_i &&
          halves_agree(
        u_sequencer.gen_port[port].u_port.mark_hi_lt_q,
        u_sequencer.gen_port[port].u_port.mark_hi_eq_q,
        u_sequencer.gen_port[port].u_port.mark_lo_lt_q,
        u_sequencer.gen_port[port].u_port.mark_latest_q,
        u_sequencer.gen_port[port].u_port.mark_idle_q
      ) && (u_sequencer.gen_port[port].u_port.bound_o <= u_sequencer.gen_port[
            port].u_port.mark_latest_q || u_sequencer.gen_port[port].u_port.bound_o <=
            u_sequencer.gen_port[port].u_port.mark_idle_q) &&
          u_sequencer.gen_port[port].u_port.bound_o <= floor;

      // The late check halves taken in the compare stage still hold
      if (u_sequencer.gen_port[port].u_port.stage_q == 2'd2) begin
        port_ok[port] &=
            u_sequencer.gen_port[port].u_port.idle_q <=
            u_sequencer.gen_port[port].u_port.idle_bound_i &&
            {u_sequencer.gen_port[port].u_port.ts_latest_hi_lt_q,
             u_sequencer.gen_port[port].u_port.ts_latest_hi_eq_q,
             u_sequencer.gen_port[port].u_port.ts_latest_lo_lt_q} ==
            halves(
            u_sequencer.gen_port[port].u_port.entry_q.frame.timestamp, latest
        ) && {u_sequencer.gen_port[port].u_port.ts_idle_hi_lt_q,
              u_sequencer.gen_port[port].u_port.ts_idle_hi_eq_q,
              u_sequencer.gen_port[port].u_port.ts_idle_lo_lt_q} == halves(
            u_sequencer.gen_port[port].u_port.entry_q.frame.timestamp,
            u_sequencer.gen_port[port].u_port.idle_q
        ) && {u_sequencer.gen_port[port].u_port.latest_idle_hi_lt_q,
              u_sequencer.gen_port[port].u_port.latest_idle_hi_eq_q,
              u_sequencer.gen_port[port].u_port.latest_idle_lo_lt_q} == halves(
            latest, u_sequencer.gen_port[port].u_port.idle_q
        );
      end
      for (int unsigned row = 0; row < QueueDepth; row++) begin
        if (element_valid[First+row]) begin
          port_ok[port] &= element_stamp[First+row] <= latest && element_rank[First+row] == rank_of(
              element_stamp[First+row], PortW'(port)
          );
          for (int unsigned later = 0; later < QueueDepth; later++) begin
            if (element_valid[First+later] &&
                queue_index_t'(queue_index_t'(row) - read_pointer) <
                queue_index_t'(queue_index_t'(later) - read_pointer)) begin
              port_ok[port] &= element_stamp[First+row] <= element_stamp[First+later];
            end
          end
        end
      end
    end
  end

  for (genvar node = 0; node < NumNodes; node++) begin : gen_node_elements
    localparam int unsigned Element = NumInputs * PortElements + node;
    localparam element_mask_t LeftBelow = subtree(2 * node + 1);
    localparam element_mask_t RightBelow = subtree(2 * node + 2);
    localparam element_mask_t Below = LeftBelow | RightBelow;

    logic             valid;
    logic [     63:0] stamp;
    logic [PortW-1:0] rank;
    logic [     63:0] bound;
    logic [PortW-1:0] port;

    assign valid = u_sequencer.gen_node[node].u_node.out_valid_o;
    assign stamp = u_sequencer.gen_node[node].u_node.out_stamp_o;
    assign rank = u_sequencer.gen_node[node].u_node.out_rank_o;
    assign bound = u_sequencer.gen_node[node].u_node.out_bound_o;
    assign port = u_sequencer.gen_node[node].u_node.out_entry_o.port;

    assign element_valid[Element] = valid;
    assign element_stamp[Element] = stamp;
    assign element_rank[Element] = rank;

    logic [1:0]                  snap_valid;
    logic [1:0]                  child_valid;
    logic [1:0][           63:0] child_stamp;
    logic [1:0][           63:0] floor_held;
    logic [1:0]                  under_bound;
    logic [1:0][NumElements-1:0] child_below;

    assign snap_valid  = u_sequencer.gen_node[node].u_node.snap_valid_q;
    assign child_valid = u_sequencer.gen_node[node].u_node.child_valid_i;
    assign child_stamp = u_sequencer.gen_node[node].u_node.child_stamp_i;
    assign floor_held  = u_sequencer.gen_node[node].u_node.floor_q;
    assign under_bound = u_sequencer.gen_node[node].u_node.under_bound;
    assign child_below = {RightBelow, LeftBelow};

    // The buffer holds the smallest key under the node, and the bound
    // lies at or below every stamp under it. A snapshot taken while the
    // buffer is empty still describes the heads it saw, each floor held
    // lies below its side, and a head found under the other side's bound
    // lies below every stamp on that side.
    always_comb begin
      node_ok[node] = !valid || (32'(port) < NumInputs && rank == rank_of(stamp, port));
      node_ok[node] &= halves_agree(
          u_sequencer.gen_node[node].u_node.floor_hi_lt_q,
          u_sequencer.gen_node[node].u_node.floor_hi_eq_q,
          u_sequencer.gen_node[node].u_node.floor_lo_lt_q,
          floor_held[0],
          floor_held[1]
      );
      if (!valid) begin
        node_ok[node] &= (snap_valid & ~child_valid) == '0;
        if (snap_valid == 2'b11) begin
          node_ok[node] &= {u_sequencer.gen_node[node].u_node.key_hi_lt_q,
                            u_sequencer.gen_node[node].u_node.key_hi_eq_q,
                            u_sequencer.gen_node[node].u_node.key_lo_lt_q} ==
                           halves(child_stamp[0], child_stamp[1]) && u_sequencer.gen_node[
              node].u_node.key_lo_eq_q == (child_stamp[0][31:0] == child_stamp[1][31:0]) &&
              u_sequencer.gen_node[node].u_node.key_rank_lt_q ==
              (u_sequencer.gen_node[node].u_node.child_rank_i[0] <
               u_sequencer.gen_node[node].u_node.child_rank_i[1]);
        end
      end
      for (int unsigned side = 0; side < 2; side++) begin
        for (int unsigned element = 0; element < NumElements; element++) begin
          if (child_below[side][element] && element_valid[element]) begin
            node_ok[node] &= floor_held[side] <= element_stamp[element];
            if (!valid && snap_valid[1-side] && !snap_valid[side] && under_bound[1-side]) begin
              node_ok[node] &= child_stamp[1-side] < element_stamp[element];
            end
          end
        end
      end
      for (int unsigned element = 0; element < NumElements; element++) begin
        if (Below[element] && element_valid[element]) begin
          node_ok[node] &= bound <= element_stamp[element];
          if (valid) begin
            node_ok[node] &= key_le(stamp, rank, element_stamp[element], element_rank[element]);
          end
        end
      end
    end
  end

  // The message in the release register, and the last one taken, lie at or
  // below everything still inside
  always_comb begin
    release_ok = !release_valid || (32'(release_flags.port) < NumInputs);
    for (int unsigned element = 0; element < NumElements; element++) begin
      if (element_valid[element]) begin
        if (release_valid) begin
          release_ok &=
              key_le(release_stamp, release_rank, element_stamp[element], element_rank[element]);
        end
        if (have_last_q) begin
          release_ok &= key_le(
              last_release_stamp_q,
              last_release_rank_q,
              element_stamp[element],
              element_rank[element]
          );
        end
      end
    end
    if (release_valid && have_last_q) begin
      release_ok &= key_le(last_release_stamp_q, last_release_rank_q, release_stamp, release_rank);
    end
  end

  // Time and the idle bound only grow
  always_comb begin
    idle_ok = u_sequencer.time_history_q[2] <= u_sequencer.time_history_q[1] &&
              u_sequencer.time_history_q[1] <= u_sequencer.time_history_q[0] &&
              u_sequencer.time_history_q[0] <= time_q &&
              (!u_sequencer.idle_phase_q ||
               (u_sequencer.idle_hi_gt_q ==
                (u_sequencer.idle_compared_q[63:32] > u_sequencer.idle_bound_q[63:32]) &&
                u_sequencer.idle_hi_eq_q ==
                (u_sequencer.idle_compared_q[63:32] == u_sequencer.idle_bound_q[63:32]) &&
                u_sequencer.idle_lo_gt_q ==
                (u_sequencer.idle_compared_q[31:0] > u_sequencer.idle_bound_q[31:0])));
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  // A 64-bit nanosecond count does not wrap in service, so the proof rules
  // the wrap out to keep time_i from falling.
  always_comb begin
    assume (time_q + 64'(time_step_i) >= time_q);
  end

`ifdef IDLE_BOUND
  logic [63:0] idle_last_q;
  logic [63:0] control_idle_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_last_q         <= '0;
      control_idle_last_q <= '0;
    end else begin
      idle_last_q         <= u_sequencer.idle_bound_q;
      control_idle_last_q <= u_sequencer.time_history_q[2];
    end
  end

  // Idle bounds given to the ports never fall
  always_comb begin
    if (rst_ni) begin
      a_idle_ok : assert (idle_ok);
      a_idle_grows : assert (idle_last_q <= u_sequencer.idle_bound_q);
      a_control_idle_grows : assert (control_idle_last_q <= u_sequencer.time_history_q[2]);
    end
  end
`else
  // The ranks carried through the tree are the ranks of the property
  logic tables_agree;

  always_comb begin
    tables_agree = 1'b1;
    for (int unsigned code = 0; code < StampCodes; code++) begin
      tables_agree &= u_sequencer.gen_port[0].u_port.RankTable[code] == RankTable[0][code] &&
                      u_sequencer.gen_port[1].u_port.RankTable[code] == RankTable[1][code] &&
                      u_sequencer.gen_port[2].u_port.RankTable[code] == RankTable[2][code];
    end
    a_rank_tables : assert (tables_agree);
  end

  always_comb begin
    if (rst_ni && released) begin
      a_release_in_order : assert (in_order);
    end
  end

  always_comb begin
    c_second_release : cover (rst_ni && released && have_last_q);
    c_tie : cover (rst_ni && released && have_last_q && release_stamp == last_release_stamp_q);
  end
`endif
`else
  a_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &port_ok);
  a_nodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &node_ok);
  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok);
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_ok);

  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released |-> in_order);

  // Slot contract of the node and port proofs, on every slot of the tree
  localparam int unsigned NumSlots = 2 * NumInputs - 1;

  logic [NumSlots-1:0]            held_valid_q;
  logic [NumSlots-1:0][     63:0] held_stamp_q;
  logic [NumSlots-1:0][PortW-1:0] held_rank_q;
  logic [NumSlots-1:0][     63:0] empty_bound_q;
  logic [NumSlots-1:0]            have_pop_q;
  logic [NumSlots-1:0][     63:0] pop_stamp_q;
  logic [NumSlots-1:0][PortW-1:0] pop_rank_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot_contract
    logic             valid;
    logic [     63:0] stamp;
    logic [PortW-1:0] rank;
    logic [     63:0] bound;
    logic             pop;

    assign valid = u_sequencer.slot_valid[slot];
    assign stamp = u_sequencer.slot_stamp[slot];
    assign rank  = u_sequencer.slot_rank[slot];
    assign bound = u_sequencer.slot_bound[slot];
    assign pop   = u_sequencer.slot_pop[slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_valid_q[slot]  <= 1'b0;
        held_stamp_q[slot]  <= '0;
        held_rank_q[slot]   <= '0;
        empty_bound_q[slot] <= '0;
        have_pop_q[slot]    <= 1'b0;
        pop_stamp_q[slot]   <= '0;
        pop_rank_q[slot]    <= '0;
      end else begin
        held_valid_q[slot] <= valid && !pop;
        held_stamp_q[slot] <= stamp;
        held_rank_q[slot]  <= rank;
        if (!valid && bound > empty_bound_q[slot]) begin
          empty_bound_q[slot] <= bound;
        end
        if (pop) begin
          have_pop_q[slot]  <= 1'b1;
          pop_stamp_q[slot] <= stamp;
          pop_rank_q[slot]  <= rank;
        end
      end
    end

    // The hold is checked against registered copies, because the heads
    // are read through hierarchical references.
    a_slot_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_valid_q[slot] |-> valid && stamp == held_stamp_q[slot] && rank == held_rank_q[slot]);

    a_slot_pop_has_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> valid);

    a_slot_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid && have_pop_q[slot] |-> key_le(pop_stamp_q[slot], pop_rank_q[slot], stamp, rank));

    a_slot_above_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> empty_bound_q[slot] <= stamp);
  end
`endif

endmodule
