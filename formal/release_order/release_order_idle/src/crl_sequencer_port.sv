// ============================================================================
// crl_sequencer_port.sv
// Port queue with late check and watermark
// ============================================================================

module crl_sequencer_port #(
    parameter crl_pkg::crl_cfg_t Cfg  = crl_pkg::CfgDefault,
    parameter int unsigned       Port = 0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] idle_bound_i,

    // Entries from ingress
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  crl_pkg::crl_port_entry_t in_entry_i,

    // Head of the queue towards the merge tree
    output logic                                     head_valid_o,
    input  logic                                     head_pop_i,
    output crl_pkg::crl_frame_t                      head_frame_o,
    output logic                                     head_late_o,
    output logic                [crl_pkg::PortW-1:0] head_rank_o,
    output logic                [              63:0] bound_o,

    // Lowest timestamp the port can still queue, for checks only
    output logic [63:0] floor_o,
    output logic        late_o
);

  import crl_pkg::*;

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned NumInputs = Cfg.NumPorts + 1;
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [PortW-1:0] rank;
    logic             late;
    crl_frame_t       frame;
  } queue_entry_t;

  // Rank of the port at a timestamp: the low bits are folded into
  // [0, NumInputs) by a fixed chain of compare-subtract steps, then the port
  // order is rotated by the result. The chain is evaluated at elaboration into
  // a 64-entry table, so only a table lookup is built.
  typedef logic [(1 << PortW)-1:0][PortW-1:0] rank_table_t;

  function automatic rank_table_t build_rank_table();
    rank_table_t table_value;
    for (int unsigned bits = 0; bits < (1 << PortW); bits++) begin
      logic [PortW-1:0] base;
      base = PortW'(bits);
      for (int unsigned step = 0; step < (1 << PortW) / NumInputs; step++) begin
        if (base >= PortW'(NumInputs)) base = base - PortW'(NumInputs);
      end
      table_value[bits] = (PortW'(Port) >= base) ? PortW'(Port) - base :
                                                   PortW'(Port) + PortW'(NumInputs) - base;
    end
    return table_value;
  endfunction

  localparam rank_table_t RankTable = build_rank_table();

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    StageIdle,
    StageCompare,
    StagePush
  } stage_e;

  stage_e                 stage_q;
  crl_port_entry_t        entry_q;
  logic            [63:0] latest_q;
  logic                   queue_ready;
  logic                   push_done;
  logic                   queue_push;

  // Halves of the three compares behind the late raise
  logic                   ts_latest_hi_lt_q;
  logic                   ts_latest_hi_eq_q;
  logic                   ts_latest_lo_lt_q;
  logic                   ts_idle_hi_lt_q;
  logic                   ts_idle_hi_eq_q;
  logic                   ts_idle_lo_lt_q;
  logic                   latest_idle_hi_lt_q;
  logic                   latest_idle_hi_eq_q;
  logic                   latest_idle_lo_lt_q;
  logic            [63:0] idle_q;

  logic                   ts_below_latest;
  logic                   ts_below_idle;
  logic                   latest_below_idle;
  logic            [63:0] effective;
  logic                   late;

  // An entry is taken only when the queue has room for it, so the late
  // check always runs in the cycles just before the push.
  localparam logic [CountBits-1:0] FullCount = CountBits'(QueueDepth);

  logic [CountBits-1:0] queue_count;
  logic [CountBits-1:0] queue_after_push;

  assign push_done        = (stage_q == StagePush);
  assign queue_push       = push_done & ~entry_q.heartbeat;
  assign queue_after_push = queue_count + CountBits'(queue_push);
  assign in_ready_o       = ((stage_q == StageIdle) | push_done) & (queue_after_push < FullCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= StageIdle;
    end else if (in_valid_i && in_ready_o) begin
      stage_q <= StageCompare;
    end else if (stage_q == StageCompare) begin
      stage_q <= StagePush;
    end else if (push_done) begin
      stage_q <= StageIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      entry_q <= in_entry_i;
    end
  end

  // Compare halves
  always_ff @(posedge clk_i) begin
    if (stage_q == StageCompare) begin
      ts_latest_hi_lt_q   <= entry_q.frame.timestamp[63:32] < latest_q[63:32];
      ts_latest_hi_eq_q   <= entry_q.frame.timestamp[63:32] == latest_q[63:32];
      ts_latest_lo_lt_q   <= entry_q.frame.timestamp[31:0] < latest_q[31:0];
      ts_idle_hi_lt_q     <= entry_q.frame.timestamp[63:32] < idle_bound_i[63:32];
      ts_idle_hi_eq_q     <= entry_q.frame.timestamp[63:32] == idle_bound_i[63:32];
      ts_idle_lo_lt_q     <= entry_q.frame.timestamp[31:0] < idle_bound_i[31:0];
      latest_idle_hi_lt_q <= latest_q[63:32] < idle_bound_i[63:32];
      latest_idle_hi_eq_q <= latest_q[63:32] == idle_bound_i[63:32];
      latest_idle_lo_lt_q <= latest_q[31:0] < idle_bound_i[31:0];
      idle_q              <= idle_bound_i;
    end
  end

  // Raise to the watermark
  assign ts_below_latest   = ts_latest_hi_lt_q | ts_latest_hi_eq_q & ts_latest_lo_lt_q;
  assign ts_below_idle     = ts_idle_hi_lt_q | ts_idle_hi_eq_q & ts_idle_lo_lt_q;
  assign latest_below_idle = latest_idle_hi_lt_q | latest_idle_hi_eq_q & latest_idle_lo_lt_q;
  assign late              = ts_below_latest | ts_below_idle;

  always_comb begin
    if (!late) begin
      effective = entry_q.frame.timestamp;
    end else if (latest_below_idle) begin
      effective = idle_q;
    end else begin
      effective = latest_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
    end else if (push_done) begin
      latest_q <= effective;
    end
  end

  assign late_o = queue_push & late;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  queue_entry_t queue_in;
  queue_entry_t queue_out;

  always_comb begin
    queue_in                 = '0;
    queue_in.frame           = entry_q.frame;
    queue_in.frame.timestamp = effective;
    queue_in.late            = late;
    queue_in.rank            = RankTable[effective[PortW-1:0]];
  end

  crl_fifo #(
      .T    (queue_entry_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign head_frame_o = queue_out.frame;
  assign head_late_o  = queue_out.late;
  assign head_rank_o  = queue_out.rank;

  // --------------------------------------------------------------------------
  // Watermark
  // --------------------------------------------------------------------------

  // The bound lags the watermark by two cycles. Both inputs only grow, so a
  // late copy is still a lower bound on every entry the port can queue.
  logic        mark_hi_lt_q;
  logic        mark_hi_eq_q;
  logic        mark_lo_lt_q;
  logic [63:0] mark_latest_q;
  logic [63:0] mark_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_hi_lt_q  <= 1'b0;
      mark_hi_eq_q  <= 1'b0;
      mark_lo_lt_q  <= 1'b0;
      mark_latest_q <= '0;
      mark_idle_q   <= '0;
      bound_o       <= '0;
    end else begin
      mark_hi_lt_q  <= latest_q[63:32] < idle_bound_i[63:32];
      mark_hi_eq_q  <= latest_q[63:32] == idle_bound_i[63:32];
      mark_lo_lt_q  <= latest_q[31:0] < idle_bound_i[31:0];
      mark_latest_q <= latest_q;
      mark_idle_q   <= idle_bound_i;
      bound_o       <= (mark_hi_lt_q | mark_hi_eq_q & mark_lo_lt_q) ? mark_idle_q : mark_latest_q;
    end
  end

  always_comb begin
    floor_o = (latest_q > idle_bound_i) ? latest_q : idle_bound_i;
    if (stage_q == StagePush && !entry_q.heartbeat && effective < floor_o) begin
      floor_o = effective;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i);

  // The control port stamps its frames with the running time, so the stamp
  // is left out here.
  a_in_entry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> $stable(
      in_entry_i.heartbeat
  ) && $stable(
      in_entry_i.frame.header
  ) && $stable(
      in_entry_i.frame.body
  ));

  a_latest_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_done |-> effective >= latest_q);

  a_effective_not_below_stamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q == StagePush |-> effective >= entry_q.frame.timestamp);

  a_bound_below_watermark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound_o <= floor_o);

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready);

  a_pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop_i |-> head_valid_o);
`endif

endmodule
