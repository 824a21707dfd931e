// ============================================================================
// crl_journal_replay.sv
// Replay reader, input injection and result compare
// ============================================================================

module crl_journal_replay #(
    /* verilator lint_off UNUSEDPARAM */  // common parameter list, the ring layout does not depend on it
    parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type               axi_req_t = crl_pkg::crl_axi_req_t,
    parameter type               axi_rsp_t = crl_pkg::crl_axi_rsp_t
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ring and replay fields of the settings are read
    input crl_pkg::crl_settings_t settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read channels only
    output axi_req_t axi_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the write channels belong to the writer
    input  axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  replay_valid_o,
    input  logic                  replay_ready_i,
    output crl_pkg::crl_seq_msg_t replay_msg_o,

    // Regenerated results on the retire stream
    input logic                 retire_fire_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the input record and pool bookkeeping are not compared
    input crl_pkg::crl_retire_t retire_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        active_o,
    output logic        divergence_o,
    output logic        mismatch_o,
    output logic        wait_o,
    output logic [63:0] seq_o,

    // Ring position at the end of a clean replay, for the writer
    output logic        done_o,
    output logic [31:0] end_ptr_o,
    output logic [55:0] record_count_o,
    output logic [63:0] next_gseq_o
);

  import crl_pkg::*;

  localparam int unsigned PtrW = 32;
  localparam int unsigned UnitBytes = 16;
  localparam int unsigned UnitShift = 4;
  localparam int unsigned PageBits = 12;
  localparam int unsigned PageUnitW = PageBits - UnitShift;
  localparam int unsigned PageUnits = 1 << PageUnitW;
  localparam int unsigned MaxBurst = 8;
  localparam int unsigned BurstCountW = $clog2(MaxBurst + 1);
  localparam int unsigned ReadDepth = 16;
  localparam int unsigned ReadCountW = $clog2(ReadDepth + 1);
  localparam int unsigned CompareDepth = 8;
  localparam int unsigned CompareCountW = $clog2(CompareDepth + 1);
  localparam int unsigned RecordCountW = 56;
  localparam int unsigned PendingW = 8;
  localparam int unsigned UnitW = AxiDataW;

  localparam logic [2:0] AxiSizeUnit = 3'(UnitShift);
  localparam logic [3:0] AxiCacheRead = 4'b0011;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [PageUnitW-1:0] page_unit_t;

  localparam page_unit_t HeaderLowUnit = page_unit_t'(0);
  localparam page_unit_t HeaderHighUnit = page_unit_t'(1);

  typedef struct packed {
    logic [GseqW-1:0] gseq;
    crl_jrn_result_t  record;
    logic             first;
  } expected_t;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  logic active_q;
  logic halted_q;
  logic divergence_q;
  logic start;
  logic mismatch;
  logic read_error;
  logic fetch_done;
  logic parse_done;
  logic finish;
  ptr_t ring_mask_q;
  ptr_t fetch_ptr_q;
  ptr_t parse_ptr_q;
  logic [ReadCountW-1:0] outstanding_q;
  logic compare_valid;
  logic [PendingW-1:0] pending_q;
  logic orphan;

  assign start = !active_q && ready_i && settings_i.replay_mode && settings_i.replay_start;

  // A divergence or read error halts fetch and injection at once, but the
  // unit stays active until every read already issued has returned. A clean
  // replay ends once every injected message has retired.
  assign finish = active_q && (halted_q ? (outstanding_q == '0) :
                               (parse_done && !compare_valid && pending_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      halted_q     <= 1'b0;
      divergence_q <= 1'b0;
      ring_mask_q  <= '0;
    end else begin
      ring_mask_q <= settings_i.ring_size - 1'b1;
      if (start) begin
        active_q     <= 1'b1;
        halted_q     <= 1'b0;
        divergence_q <= 1'b0;
      end else if (finish) begin
        active_q <= 1'b0;
      end
      if (active_q && (mismatch || orphan || read_error)) begin
        halted_q     <= 1'b1;
        divergence_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------

  logic                   ar_valid_q;
  logic [           63:0] ar_addr_q;
  logic [            7:0] ar_len_q;
  logic                   ar_load;
  logic [ ReadCountW-1:0] read_count;
  logic                   fetch_fresh_q;
  logic                   fetch_staged_q;
  logic [BurstCountW-1:0] fetch_beats_q;
  logic [           32:0] fetch_low_q;
  ptr_t                   fetch_left_q;
  ptr_t                   page_left_q;
  logic [BurstCountW-1:0] fetch_beats;
  ptr_t                   page_left;

  // Bursts stop at the page end and at the replay end. The length takes two
  // register stages after the fetch pointer moves, which limits reads to one
  // burst every third cycle.
  assign fetch_done = (fetch_ptr_q == settings_i.replay_end);
  assign page_left = (fetch_left_q < page_left_q) ? fetch_left_q : page_left_q;
  assign fetch_beats = BurstCountW'((page_left < ptr_t'(MaxBurst)) ? page_left : ptr_t'(MaxBurst));

  // Reads are issued only with room in the read queue for every beat,
  // because r_ready is held high while replay is active.
  assign ar_load = active_q && !halted_q && !fetch_done && fetch_fresh_q &&
                   (32'(outstanding_q) + 32'(read_count) + 32'(fetch_beats_q) <= ReadDepth) &&
                   (!ar_valid_q || axi_rsp_i.ar_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q    <= 1'b0;
      fetch_ptr_q   <= '0;
      fetch_staged_q <= 1'b0;
      fetch_fresh_q  <= 1'b0;
      outstanding_q  <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (axi_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end

      if (start) begin
        fetch_ptr_q <= settings_i.replay_begin;
      end else if (ar_load) begin
        fetch_ptr_q <= (fetch_ptr_q + (ptr_t'(fetch_beats_q) << UnitShift)) & ring_mask_q;
      end
      fetch_staged_q <= !start && !ar_load;
      fetch_fresh_q <= fetch_staged_q && !start && !ar_load;

      outstanding_q <= outstanding_q + (ar_load ? ReadCountW'(fetch_beats_q) : '0) -
                       ReadCountW'(axi_rsp_i.r_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_left_q  <= ((settings_i.replay_end - fetch_ptr_q) & ring_mask_q) >> UnitShift;
    page_left_q   <= ptr_t'(PageUnits) - ptr_t'(fetch_ptr_q[PageBits-1:UnitShift]);
    fetch_beats_q <= fetch_beats;
    fetch_low_q   <= {1'b0, settings_i.ring_base[31:0]} + {1'b0, fetch_ptr_q};
    if (ar_load) begin
      ar_addr_q[31:0]  <= fetch_low_q[31:0];
      ar_addr_q[63:32] <= settings_i.ring_base[63:32] + 32'(fetch_low_q[32]);
      ar_len_q         <= 8'(fetch_beats_q - 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic             unit_valid;
  logic             unit_pop;
  logic [UnitW-1:0] unit_data;
  logic             read_push_ready;

  assign read_error = axi_rsp_i.r_valid && axi_rsp_i.r_resp[1];

  // Beats of a halted replay are still taken, and dropped.
  crl_fifo #(
      .T    (logic [UnitW-1:0]),
      .Depth(ReadDepth)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (halted_q),
      .in_valid_i (axi_rsp_i.r_valid && !halted_q),
      .in_ready_o (read_push_ready),
      .in_data_i  (axi_rsp_i.r_data),
      .out_valid_o(unit_valid),
      .out_ready_i(unit_pop),
      .out_data_o (unit_data),
      .count_o    (read_count)
  );

  // --------------------------------------------------------------------------
  // Record parser
  // --------------------------------------------------------------------------

  page_unit_t                      page_unit;
  logic                            unit_is_header;
  logic                            unit_is_pad;
  logic                            unit_is_result;
  logic                            unit_take;
  logic                            input_high_q;
  logic         [       UnitW-1:0] input_low_q;
  logic                            after_input_q;
  logic                            synced_q;
  logic         [RecordCountW-1:0] record_count_q;
  logic         [       GseqW-1:0] next_gseq_q;
  logic                            msg_valid_q;
  logic                            msg_free;
  crl_seq_msg_t                    msg_q;
  logic                            compare_ready;
  logic                            compare_push;
  logic                            msg_load;
  expected_t                       expected_in;

  // Units are classed by position first: the two header units open every
  // page, and an input record never crosses a page.
  assign page_unit      = parse_ptr_q[PageBits-1:UnitShift];
  assign parse_done     = (parse_ptr_q == settings_i.replay_end);
  assign unit_is_header = (page_unit == HeaderLowUnit) || (page_unit == HeaderHighUnit);
  assign unit_is_pad    = !unit_is_header && !input_high_q && (unit_data[7:0] == JrnHeaderTag);
  assign unit_is_result = !unit_is_header && !input_high_q && !unit_is_pad && unit_data[7];
  assign msg_free       = !msg_valid_q || replay_ready_i;

  always_comb begin
    if (unit_is_header || unit_is_pad) begin
      unit_take = 1'b1;
    end else if (input_high_q) begin
      unit_take = msg_free;
    end else if (unit_is_result) begin
      unit_take = compare_ready || !synced_q;
    end else begin
      unit_take = 1'b1;
    end
  end

  assign unit_pop           = active_q && !halted_q && unit_valid && unit_take;
  assign msg_load           = unit_pop && !unit_is_header && input_high_q;
  // Results ahead of the first input record belong to a message that began
  // before the replay range and are skipped.
  assign compare_push       = unit_pop && unit_is_result && synced_q;

  assign expected_in.gseq   = next_gseq_q - 1'b1;
  assign expected_in.record = unit_data;
  assign expected_in.first  = after_input_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_ptr_q    <= '0;
      input_high_q   <= 1'b0;
      after_input_q  <= 1'b0;
      synced_q       <= 1'b0;
      record_count_q <= '0;
      next_gseq_q    <= '0;
      msg_valid_q    <= 1'b0;
    end else begin
      if (replay_ready_i || start) begin
        msg_valid_q <= 1'b0;
      end
      if (msg_load) begin
        msg_valid_q <= 1'b1;
      end

      if (start) begin
        parse_ptr_q   <= settings_i.replay_begin;
        input_high_q  <= 1'b0;
        after_input_q <= 1'b0;
        synced_q      <= 1'b0;
      end else if (unit_pop) begin
        parse_ptr_q <= (parse_ptr_q + ptr_t'(UnitBytes)) & ring_mask_q;
        if (page_unit == HeaderLowUnit) begin
          record_count_q <= unit_data[RecordCountW+7:8];
        end else if (page_unit == HeaderHighUnit) begin
          next_gseq_q <= unit_data[GseqW-1:0];
        end else if (input_high_q) begin
          input_high_q   <= 1'b0;
          after_input_q  <= 1'b1;
          synced_q       <= 1'b1;
          next_gseq_q    <= next_gseq_q + 1'b1;
          record_count_q <= record_count_q + 1'b1;
        end else if (unit_is_result) begin
          after_input_q  <= 1'b0;
          record_count_q <= record_count_q + 1'b1;
        end else if (!unit_is_pad) begin
          input_high_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (unit_pop && !input_high_q) begin
      input_low_q <= unit_data;
    end
    if (msg_load) begin
      msg_q.gseq      <= next_gseq_q;
      msg_q.rob_index <= '0;
      msg_q.frame     <= {unit_data, input_low_q};
    end
  end

  // A message parsed before a halt is never injected
  assign replay_valid_o = msg_valid_q && !halted_q;
  assign replay_msg_o   = msg_q;

  // --------------------------------------------------------------------------
  // Result compare
  // --------------------------------------------------------------------------

  logic                                compare_pop;
  expected_t                           expected;
  crl_jrn_result_t                     regenerated;
  /* verilator lint_off UNUSEDSIGNAL */  // the parser paces itself on valid and ready
  logic            [CompareCountW-1:0] compare_count;
  /* verilator lint_on UNUSEDSIGNAL */

  crl_fifo #(
      .T    (expected_t),
      .Depth(CompareDepth)
  ) u_compare_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (start),
      .in_valid_i (compare_push),
      .in_ready_o (compare_ready),
      .in_data_i  (expected_in),
      .out_valid_o(compare_valid),
      .out_ready_i(compare_pop),
      .out_data_o (expected),
      .count_o    (compare_count)
  );

  always_comb begin
    regenerated          = '0;
    regenerated.tag      = JrnResultTag | 8'(retire_i.result.kind);
    regenerated.reason   = retire_i.result.reason;
    regenerated.flags    = retire_i.result.flags;
    regenerated.order_id = retire_i.result.order_id;
    regenerated.price    = retire_i.result.price;
    regenerated.quantity = retire_i.result.quantity;
  end

  // A regenerated result with nothing journaled to meet it is a divergence
  // too. The retire stream is held on wait_o until the parser has read the
  // whole range, so this is reached by an extra result at the end of the
  // range or by a beat already presented when replay started.
  assign compare_pop = retire_fire_i && active_q && !halted_q && compare_valid;
  assign mismatch    = retire_fire_i && active_q && !halted_q &&
                       (!compare_valid || expected.record != regenerated ||
                        expected.first != retire_i.first || expected.gseq != retire_i.gseq);

  // A journaled result left over once every injected message has retired
  // was never regenerated.
  assign orphan = active_q && !halted_q && compare_valid && pending_q == '0;

  // Messages parsed and not yet retired
  logic retire_end;

  assign retire_end = retire_fire_i && active_q && !halted_q && retire_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (start) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(msg_load) - PendingW'(retire_end);
    end
  end

  // Sequence number of the last message retired in replay, or of the one
  // whose result diverged. A missing or extra result meets a record of the
  // neighbouring message, so the lower of the two numbers is kept, one cycle
  // after the mismatch.
  logic [GseqW-1:0] seq_q;
  logic [GseqW-1:0] seq_other_q;
  logic             seq_settle_q;
  logic             seq_other_lower;

  assign seq_other_lower = $signed(seq_other_q[31:0] - seq_q[31:0]) < 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= '0;
      seq_other_q  <= '0;
      seq_settle_q <= 1'b0;
    end else begin
      seq_settle_q <= 1'b0;
      if (active_q && !halted_q) begin
        if (mismatch) begin
          seq_q        <= retire_i.gseq;
          seq_other_q  <= compare_valid ? expected.gseq : retire_i.gseq;
          seq_settle_q <= 1'b1;
        end else if (orphan) begin
          seq_q <= expected.gseq;
        end else if (retire_fire_i) begin
          seq_q <= retire_i.gseq;
        end
      end else if (seq_settle_q && seq_other_lower) begin
        seq_q <= seq_other_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar.id    = '0;
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = ar_len_q;
    axi_req_o.ar.size  = AxiSizeUnit;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar.cache = AxiCacheRead;
    axi_req_o.r_ready  = active_q;
  end

  assign active_o       = active_q;
  assign divergence_o   = divergence_q;
  assign mismatch_o     = active_q && !halted_q && (mismatch || orphan || read_error);
  assign wait_o         = active_q && !halted_q && !compare_valid && !parse_done;
  assign seq_o          = seq_q;
  assign done_o         = finish && !halted_q;
  assign end_ptr_o      = parse_ptr_q;
  assign record_count_o = record_count_q;
  assign next_gseq_o    = next_gseq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid && !halted_q |-> read_push_ready);

  a_read_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> outstanding_q != '0);

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  a_replay_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_valid_o && !replay_ready_i |=> halted_q || replay_valid_o && $stable(
      replay_msg_o
  ));

  a_pending_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(retire_end && pending_q == '0 && !msg_load));

  a_burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_load |-> fetch_beats_q != '0 && ptr_t'(fetch_beats_q) <= page_left_q);
`endif

endmodule
