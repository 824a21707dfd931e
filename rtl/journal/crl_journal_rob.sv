// ============================================================================
// crl_journal_rob.sv
// Reorder buffer and in-order retire stream
// ============================================================================

module crl_journal_rob #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    rob_valid_i,
    input crl_pkg::crl_rob_entry_t rob_entry_i,

    input  logic                     result_valid_i,
    input  crl_pkg::crl_rob_result_t result_i,
    output logic                     result_stall_o,

    output logic [crl_pkg::RobW-1:0] rob_head_o,
    output logic                     retire_msg_o,

    output logic                 retire_valid_o,
    input  logic                 retire_ready_i,
    output crl_pkg::crl_retire_t retire_o,

    // Copy of every retire beat for the journal writer
    output logic                 item_valid_o,
    input  logic                 item_ready_i,
    output crl_pkg::crl_retire_t item_o,

    // Low in replay, where the ring is read and not written
    input logic journal_i
);

  import crl_pkg::*;

  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned IndexW = rob_w(Cfg);
  localparam int unsigned Rows = 2 ** IndexW;
  localparam int unsigned StoredResults = 2;
  localparam int unsigned StoredCountW = 2;
  localparam int unsigned PassDepth = 8;
  localparam int unsigned PassReserve = 4;
  localparam int unsigned PassCountW = $clog2(PassDepth + 1);
  localparam int unsigned InputUnits = 2;
  localparam int unsigned ResultUnits = 1;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [StoredCountW-1:0] stored_count_t;

  localparam index_t LastIndex = index_t'(Entries - 1);
  localparam logic [PassCountW-1:0] PassStallCount = PassCountW'(PassDepth - PassReserve);

  function automatic index_t next_index(index_t index);
    return (index == LastIndex) ? '0 : index + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Entry storage
  // --------------------------------------------------------------------------

  // Packed arrays keep the entries as plain flops. An unpacked array would be
  // inferred as a memory, and the flow refuses memories over 4,096 bits.
  // Rows beyond MaxInFlight are never written. A full power of two keeps
  // every index in range, which Verilator needs at MaxInFlight 1.
  logic          [Rows-1:0]                    entry_valid_q;
  stored_count_t [Rows-1:0]                    stored_count_q;
  logic          [Rows-1:0][        GseqW-1:0] gseq_q;
  crl_frame_t    [Rows-1:0]                    frame_q;
  crl_result_t   [Rows-1:0][StoredResults-1:0] stored_q;

  index_t                                      select_head_q;
  index_t                                      retire_head_q;
  logic                                        started_q;
  stored_count_t                               drained_q;

  index_t                                      write_index;
  index_t                                      result_index;
  logic                                        result_to_pass;
  logic                                        result_to_store;

  assign write_index     = rob_entry_i.rob_index[IndexW-1:0];
  assign result_index    = result_i.rob_index[IndexW-1:0];
  assign result_to_pass  = result_valid_i && (result_index == select_head_q);
  assign result_to_store = result_valid_i && (result_index != select_head_q);

  logic load;
  logic beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      stored_count_q <= '0;
    end else begin
      if (rob_valid_i) begin
        entry_valid_q[write_index]  <= 1'b1;
        stored_count_q[write_index] <= stored_count_t'(rob_entry_i.complete);
      end
      if (result_to_store) begin
        stored_count_q[result_index] <= stored_count_q[result_index] + 1'b1;
      end
      if (load && beat_last) begin
        entry_valid_q[select_head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_valid_i) begin
      gseq_q[write_index]  <= rob_entry_i.gseq;
      frame_q[write_index] <= rob_entry_i.frame;
      if (rob_entry_i.complete) begin
        stored_q[write_index][0] <= rob_entry_i.result;
      end
    end
    if (result_to_store) begin
      stored_q[result_index][stored_count_q[result_index][0]] <= result_i.result;
    end
  end

  // --------------------------------------------------------------------------
  // Head pass-through
  // --------------------------------------------------------------------------

  logic                         pass_ready;
  logic                         pass_valid;
  logic                         pass_pop;
  crl_result_t                  pass_result;
  logic        [PassCountW-1:0] pass_count;

  crl_fifo #(
      .T    (crl_result_t),
      .Depth(PassDepth)
  ) u_pass (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_to_pass),
      .in_ready_o (pass_ready),
      .in_data_i  (result_i.result),
      .out_valid_o(pass_valid),
      .out_ready_i(pass_pop),
      .out_data_o (pass_result),
      .count_o    (pass_count)
  );

  assign result_stall_o = (pass_count > PassStallCount);

  // --------------------------------------------------------------------------
  // Retire selection
  // --------------------------------------------------------------------------

  // Results stored before the message became the head leave first, then
  // the pass-through queue, which only ever holds the head's results.
  logic               from_store;
  logic               beat_ready;
  logic               out_free;
  logic               out_valid_q;
  crl_result_t        beat_result;
  logic        [31:0] units_q;
  logic        [31:0] units_next;

  assign from_store = (drained_q < stored_count_q[select_head_q]);
  assign beat_result = from_store ? stored_q[select_head_q][drained_q[0]] : pass_result;
  assign beat_ready = entry_valid_q[select_head_q] && (from_store || pass_valid);
  assign beat_last = beat_result.flags.last;
  assign out_free = !out_valid_q || retire_ready_i;
  assign load = beat_ready && out_free && item_ready_i;
  assign pass_pop = load && !from_store;
  assign units_next  = units_q + (!journal_i ? 32'd0 :
                                  started_q ? 32'(ResultUnits) : 32'(InputUnits + ResultUnits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_head_q <= '0;
      started_q     <= 1'b0;
      drained_q     <= '0;
      units_q       <= '0;
    end else if (load) begin
      units_q <= units_next;
      if (beat_last) begin
        select_head_q <= next_index(select_head_q);
        started_q     <= 1'b0;
        drained_q     <= '0;
      end else begin
        started_q <= 1'b1;
        if (from_store) begin
          drained_q <= drained_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Retire register
  // --------------------------------------------------------------------------

  crl_retire_t beat;

  always_comb begin
    beat               = '0;
    beat.journal_units = units_next;
    beat.gseq          = gseq_q[select_head_q];
    beat.frame         = frame_q[select_head_q];
    beat.result        = beat_result;
    beat.first         = !started_q;
    beat.last          = beat_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (retire_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      retire_o <= beat;
    end
  end

  assign retire_valid_o = out_valid_q;

  // Push the journal copy when the beat enters the retire register, because
  // a FIFO push cannot be taken back once made.
  assign item_valid_o   = load;
  assign item_o         = beat;

  // --------------------------------------------------------------------------
  // Retired head
  // --------------------------------------------------------------------------

  // Advance the head only when the last beat is taken on the retire stream,
  // because the front and the dispatcher read the head as the retire point.
  logic retire_done;
  logic retire_msg_q;

  assign retire_done = out_valid_q && retire_ready_i && retire_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_head_q <= '0;
      retire_msg_q  <= 1'b0;
    end else begin
      retire_msg_q <= retire_done;
      if (retire_done) begin
        retire_head_q <= next_index(retire_head_q);
      end
    end
  end

  assign rob_head_o   = RobW'(retire_head_q);
  assign retire_msg_o = retire_msg_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rob_valid_i |-> 32'(rob_entry_i.rob_index) < Entries);

  a_write_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rob_valid_i |-> !entry_valid_q[write_index]);

  a_complete_is_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rob_valid_i && rob_entry_i.complete |-> rob_entry_i.result.flags.last);

  a_result_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> 32'(result_i.rob_index) < Entries);

  a_result_after_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> entry_valid_q[result_index]);

  a_result_not_with_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i && rob_valid_i |-> result_index != write_index);

  a_store_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_to_store |-> stored_count_q[result_index] < stored_count_t'(StoredResults));

  a_pass_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_to_pass |-> pass_ready);

  a_retire_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(
      retire_o
  ));

  a_heads_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_head_q == ((retire_valid_o && retire_o.last) ? next_index(
      retire_head_q
  ) : retire_head_q));
`endif

endmodule
