// ============================================================================
// crl_formal_rob_order.sv
// Proof wrapper for the journal reorder buffer
// ============================================================================

module crl_formal_rob_order #(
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

    input logic                           write_request_i,
    input logic                           complete_i,
    input logic                           result_request_i,
    input logic [crl_pkg::rob_w(Cfg)-1:0] result_select_i,
    input logic                           last_request_i,
    input logic                           retire_ready_i,
    input logic                           item_ready_i
);

  import crl_pkg::*;

  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam int unsigned IndexBits = rob_w(Cfg);
  localparam int unsigned StoredResults = 2;
  localparam int unsigned OrdinalBits = 3;
  localparam int unsigned TagBits = 8;

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [OrdinalBits-1:0] ordinal_t;
  typedef logic [TagBits-1:0] tag_t;

  // --------------------------------------------------------------------------
  // Front pipeline and matching core stand-in
  // --------------------------------------------------------------------------

  // Each message carries a running tag in its gseq field, and each result
  // its ordinal within the message in the quantity field.
  index_t                        tail_q;
  logic            [IndexBits:0] credits_q;
  tag_t                          tag_q;
  logic            [Entries-1:0] open_q;
  ordinal_t        [Entries-1:0] produced_q;

  logic                          write;
  crl_rob_entry_t                entry;
  logic                          result_allowed;
  logic                          result_valid;
  crl_rob_result_t               result;
  logic                          result_stall;
  logic            [   RobW-1:0] rob_head;
  logic                          retire_msg;
  logic                          retire_valid;
  crl_retire_t                   retire;
  logic                          item_valid;
  crl_retire_t                   item;

  assign write = write_request_i && (credits_q != (IndexBits + 1)'(Entries));

  // Past two results a message must be the head, as the park rule ensures
  assign result_allowed = open_q[result_select_i] &&
                          produced_q[result_select_i] != '1 &&
                          (32'(produced_q[result_select_i]) < StoredResults ||
                           (RobW'(result_select_i) == rob_head && !result_stall));
  assign result_valid = result_request_i && result_allowed && !(write && result_select_i == tail_q);

  always_comb begin
    entry                    = '0;
    entry.rob_index          = RobW'(tail_q);
    entry.gseq               = GseqW'(tag_q);
    entry.complete           = complete_i;
    entry.result.flags.last  = complete_i;

    result                   = '0;
    result.rob_index         = RobW'(result_select_i);
    result.result.quantity   = QtyW'(produced_q[result_select_i]);
    result.result.flags.last = last_request_i || produced_q[result_select_i] == '1 - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q     <= '0;
      credits_q  <= '0;
      tag_q      <= '0;
      open_q     <= '0;
      produced_q <= '0;
    end else begin
      if (write) begin
        tail_q             <= (tail_q == index_t'(Entries - 1)) ? '0 : tail_q + 1'b1;
        tag_q              <= tag_q + 1'b1;
        open_q[tail_q]     <= !complete_i;
        produced_q[tail_q] <= ordinal_t'(complete_i);
      end

      if (result_valid) begin
        produced_q[result_select_i] <= produced_q[result_select_i] + 1'b1;
        if (result.result.flags.last) begin
          open_q[result_select_i] <= 1'b0;
        end
      end

      credits_q <= credits_q + (IndexBits + 1)'(write) - (IndexBits + 1)'(retire_msg);
    end
  end

  crl_journal_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rob_valid_i   (write),
      .rob_entry_i   (entry),
      .result_valid_i(result_valid),
      .result_i      (result),
      .result_stall_o(result_stall),
      .rob_head_o    (rob_head),
      .retire_msg_o  (retire_msg),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready_i),
      .retire_o      (retire),
      .item_valid_o  (item_valid),
      .item_ready_i  (item_ready_i),
      .item_o        (item),
      .journal_i     (1'b1)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Both streams must show every message in tag order and every result of
  // a message once, in ordinal order, with no gap
  logic     retire_taken;
  tag_t     retire_tag_q;
  ordinal_t retire_ordinal_q;
  tag_t     item_tag_q;
  ordinal_t item_ordinal_q;
  logic     retire_expected;
  logic     item_expected;

  assign retire_taken = retire_valid && retire_ready_i;

  assign retire_expected = tag_t'(retire.gseq) == retire_tag_q &&
                           ordinal_t'(retire.result.quantity) == retire_ordinal_q &&
                           retire.first == (retire_ordinal_q == '0) &&
                           retire.last == retire.result.flags.last;
  assign item_expected   = tag_t'(item.gseq) == item_tag_q &&
                           ordinal_t'(item.result.quantity) == item_ordinal_q &&
                           item.first == (item_ordinal_q == '0) &&
                           item.last == item.result.flags.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_tag_q     <= '0;
      retire_ordinal_q <= '0;
      item_tag_q       <= '0;
      item_ordinal_q   <= '0;
    end else begin
      if (retire_taken) begin
        retire_tag_q     <= retire.last ? retire_tag_q + 1'b1 : retire_tag_q;
        retire_ordinal_q <= retire.last ? '0 : retire_ordinal_q + 1'b1;
      end
      if (item_valid) begin
        item_tag_q     <= item.last ? item_tag_q + 1'b1 : item_tag_q;
        item_ordinal_q <= item.last ? '0 : item_ordinal_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  // These make the ordering properties inductive. The retire register may
  // hold the last beat of the message at the retire head while the select
  // head has moved on, so the live messages are counted from the retire
  // head and the stored ones from the select head.
  localparam int unsigned PassDepth = 8;
  localparam int unsigned PassBits = $clog2(PassDepth);

  typedef logic [PassBits-1:0] pass_index_t;

  function automatic int unsigned distance(index_t from, index_t to);
    return (to >= from) ? 32'(to - from) : 32'(to) + Entries - 32'(from);
  endfunction

  // Last flag a result of the given ordinal must carry
  function automatic logic last_of(index_t index, int unsigned ordinal);
    return !open_q[index] && ordinal + 1 == 32'(produced_q[index]);
  endfunction

  index_t                      retire_head;
  index_t                      select_head;
  int unsigned                 busy;
  int unsigned                 stored;
  logic                        moved;
  ordinal_t                    pass_base;
  logic                        window_ok;
  logic                        streams_ok;
  logic                        retire_ok;
  logic        [  Entries-1:0] entry_ok;
  logic                        head_ok;
  logic        [PassDepth-1:0] pass_ok;

  assign retire_head = index_t'(u_rob.retire_head_q);
  assign select_head = u_rob.select_head_q;
  assign moved       = (select_head != retire_head);
  assign busy        = 32'(credits_q) - 32'(u_rob.retire_msg_q);
  assign stored      = busy - 32'(moved);
  assign pass_base   = (item_ordinal_q > ordinal_t'(u_rob.stored_count_q[select_head])) ?
                       item_ordinal_q : ordinal_t'(u_rob.stored_count_q[select_head]);

  always_comb begin
    // Counters and heads
    window_ok = 32'(credits_q) <= Entries &&
                32'(credits_q) >= 32'(u_rob.retire_msg_q) &&
                distance(retire_head, tail_q) == busy % Entries &&
                moved == (retire_valid && retire.last) &&
                (!moved || (busy >= 1 && select_head == index_t'(retire_head + 1'b1))) &&
                tag_q == item_tag_q + tag_t'(stored) &&
                32'(u_rob.pass_count) <= PassDepth &&
                u_rob.u_pass.write_pointer_q ==
                pass_index_t'(u_rob.u_pass.read_pointer_q + u_rob.pass_count);

    // The journal copy leads the retire register by the beat it holds
    if (retire_valid) begin
      streams_ok = retire.last ?
          (item_tag_q == retire_tag_q + 1'b1 && item_ordinal_q == '0) :
          (item_tag_q == retire_tag_q && item_ordinal_q == retire_ordinal_q + 1'b1);
    end else begin
      streams_ok = (item_tag_q == retire_tag_q && item_ordinal_q == retire_ordinal_q);
    end
    retire_ok = !retire_valid ||
                (retire_expected && retire.last == last_of(retire_head, 32'(retire_ordinal_q)));

    // Every entry in the window holds its tag and its stored results
    for (int unsigned index = 0; index < Entries; index++) begin
      logic live;
      logic head;
      live = distance(select_head, index_t'(index)) < stored;
      head = live && index_t'(index) == select_head;
      entry_ok[index] = (u_rob.entry_valid_q[index] == live) &&
                        (!open_q[index] || live) &&
                        (!open_q[index] || produced_q[index] != '1) &&
                        (open_q[index] || !live || produced_q[index] != '0) &&
                        32'(u_rob.stored_count_q[index]) <= StoredResults &&
                        (!live || tag_t'(u_rob.gseq_q[index]) ==
                         item_tag_q + tag_t'(distance(select_head, index_t'(index)))) &&
                        (!live || head || (32'(produced_q[index]) <= StoredResults &&
                          32'(u_rob.stored_count_q[index]) == 32'(produced_q[index]))) &&
                        (!head || 32'(u_rob.stored_count_q[index]) <= 32'(produced_q[index]));
      for (int unsigned slot = 0; slot < StoredResults; slot++) begin
        if (live && slot < 32'(u_rob.stored_count_q[index])) begin
          entry_ok[index] &= ordinal_t'(u_rob.stored_q[index][slot].quantity) == ordinal_t'(slot) &&
                             u_rob.stored_q[index][slot].flags.last == last_of(index_t'(index), slot);
        end
      end
    end

    // The head's progress and the results waiting in the pass-through queue
    if (stored == 0) begin
      head_ok = u_rob.pass_count == '0 && u_rob.drained_q == '0 && !u_rob.started_q &&
                item_ordinal_q == '0;
    end else begin
      head_ok = item_ordinal_q <= produced_q[select_head] &&
                32'(u_rob.drained_q) ==
                ((32'(item_ordinal_q) < 32'(u_rob.stored_count_q[select_head])) ?
                 32'(item_ordinal_q) : 32'(u_rob.stored_count_q[select_head])) &&
                u_rob.started_q == (item_ordinal_q != '0) &&
                32'(u_rob.pass_count) == 32'(produced_q[select_head]) - 32'(pass_base);
    end
    for (int unsigned place = 0; place < PassDepth; place++) begin
      crl_result_t waiting;
      waiting = u_rob.u_pass.gen_flops.storage_q[
          pass_index_t'(u_rob.u_pass.read_pointer_q + pass_index_t'(place))];
      pass_ok[place] = stored == 0 || place >= 32'(u_rob.pass_count) ||
                       (ordinal_t'(waiting.quantity) == pass_base + ordinal_t'(place) &&
                        waiting.flags.last == last_of(select_head, 32'(pass_base) + place));
    end
  end

`ifdef FORMAL
  `include "crl_formal_reset.svh"

  always_comb begin
    if (rst_ni && retire_taken) begin
      a_retire_in_order : assert (retire_expected);
    end
    if (rst_ni && item_valid) begin
      a_item_in_order : assert (item_expected);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_window : assert (window_ok);
      a_streams : assert (streams_ok);
      a_retire_register : assert (retire_ok);
      a_entries : assert (&entry_ok);
      a_head : assert (head_ok);
      a_pass : assert (&pass_ok);
    end
  end

  always_comb begin
    c_two_messages : cover (rst_ni && retire_taken && retire.last && retire_tag_q == 8'd1);
    c_long_message : cover (rst_ni && retire_taken && retire_ordinal_q == 3'd3);
  end
`else
  a_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_ok);
  a_streams :
  assert property (@(posedge clk_i) disable iff (!rst_ni) streams_ok);
  a_retire_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ok);
  a_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &entry_ok);
  a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_ok);
  a_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &pass_ok);

  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_taken |-> retire_expected);

  a_item_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid |-> item_expected);
`endif

endmodule
