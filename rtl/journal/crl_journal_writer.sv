// ============================================================================
// crl_journal_writer.sv
// Journal ring writer on the AXI4 master
// ============================================================================

module crl_journal_writer #(
    /* verilator lint_off UNUSEDPARAM */  // common parameter list, the ring layout does not depend on it
    parameter crl_pkg::crl_cfg_t Cfg       = crl_pkg::CfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type               axi_req_t = crl_pkg::crl_axi_req_t,
    parameter type               axi_rsp_t = crl_pkg::crl_axi_rsp_t
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                   [63:0] time_i,
    input logic                          ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ring and retry fields of the settings are read
    input crl_pkg::crl_settings_t        settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                 item_valid_i,
    output logic                 item_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the journal position and pool fields are not written to the ring
    input  crl_pkg::crl_retire_t item_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output axi_req_t axi_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the read channel belongs to replay
    input  axi_rsp_t axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [31:0] write_ptr_o,
    output logic [31:0] commit_ptr_o,
    output logic [31:0] commit_units_o,
    output logic        stopped_o,
    output logic        retry_o,

    // Continue the ring where a clean replay ended
    input logic        restart_i,
    input logic [31:0] restart_ptr_i,
    input logic [55:0] restart_count_i,
    input logic [63:0] restart_gseq_i
);

  import crl_pkg::*;

  localparam int unsigned PtrW = 32;
  localparam int unsigned UnitBytes = 16;
  localparam int unsigned UnitShift = 4;
  localparam int unsigned PageBits = 12;
  localparam int unsigned PageUnitW = PageBits - UnitShift;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned BurstCountW = $clog2(MaxBurst + 1);
  localparam int unsigned BurstBeatW = $clog2(MaxBurst);
  localparam int unsigned BufferDepth = 128;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescIndexW = $clog2(DescDepth);
  localparam int unsigned DescPtrW = DescIndexW + 1;
  localparam int unsigned WFifoDepth = 4;
  localparam int unsigned WFifoCountW = $clog2(WFifoDepth + 1);
  localparam int unsigned IdleFlushCycles = 8;
  localparam int unsigned IdleCountW = $clog2(IdleFlushCycles);
  localparam int unsigned RecordCountW = 56;
  localparam int unsigned UnitW = AxiDataW;

  // Room is checked on pointers that are two cycles old, and one more unit
  // can go out in the cycle that uses the result. Four units are kept back.
  localparam int unsigned MarginBytes = 4 * UnitBytes;
  localparam int unsigned BufferLimit = BufferDepth * UnitBytes - MarginBytes;

  localparam logic [2:0] AxiSizeUnit = 3'(UnitShift);
  localparam logic [3:0] AxiCacheWrite = 4'b0011;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [DescPtrW-1:0] desc_ptr_t;
  typedef logic [DescIndexW-1:0] desc_index_t;
  typedef logic [PageUnitW-1:0] page_unit_t;

  localparam page_unit_t HeaderLowUnit = page_unit_t'(0);
  localparam page_unit_t HeaderHighUnit = page_unit_t'(1);
  localparam page_unit_t PageLastUnit = '1;

  typedef enum logic [2:0] {
    UnitHeaderLow,
    UnitHeaderHigh,
    UnitPad,
    UnitInputLow,
    UnitInputHigh,
    UnitResult
  } unit_kind_e;

  typedef enum logic [1:0] {
    PhaseInputLow,
    PhaseInputHigh,
    PhaseResult
  } phase_e;

  typedef struct packed {
    ptr_t                   start;
    ptr_t                   end_ptr;
    ptr_t                   commit_end;
    logic                   has_end;
    logic [BurstCountW-1:0] beats;
    logic [BurstCountW-1:0] records;
    logic [31:0]            addr_low;
    logic                   addr_carry;
  } desc_t;

  typedef struct packed {
    logic [UnitW-1:0] data;
    logic             last;
  } w_beat_t;

  // --------------------------------------------------------------------------
  // Settings and room
  // --------------------------------------------------------------------------

  ptr_t ring_mask_q;
  ptr_t ring_limit_q;
  ptr_t ring_used_q;
  ptr_t buffer_used_q;
  logic room_q;
  ptr_t write_ptr_q;
  ptr_t done_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_mask_q   <= '0;
      ring_limit_q  <= '0;
      ring_used_q   <= '0;
      buffer_used_q <= '0;
      room_q        <= 1'b0;
    end else begin
      ring_mask_q   <= settings_i.ring_size - 1'b1;
      ring_limit_q  <= settings_i.ring_size - ptr_t'(MarginBytes);
      ring_used_q   <= (write_ptr_q - settings_i.host_read_ptr) & ring_mask_q;
      buffer_used_q <= (write_ptr_q - done_ptr_q) & ring_mask_q;
      room_q        <= (ring_used_q < ring_limit_q) && (buffer_used_q < ptr_t'(BufferLimit));
    end
  end

  // --------------------------------------------------------------------------
  // Record serializer
  // --------------------------------------------------------------------------

  phase_e                             phase_q;
  page_unit_t                         page_unit;
  unit_kind_e                         record_kind;
  unit_kind_e                         unit_kind;
  logic                               emit;
  logic                               desc_room;
  logic                               record_unit;
  logic                               record_end;
  logic            [RecordCountW-1:0] record_count_q;
  logic            [       GseqW-1:0] next_gseq_q;
  logic            [       GseqW-1:0] header_gseq;
  logic            [       UnitW-1:0] unit_data;
  crl_jrn_result_t                    result_record;
  crl_jrn_header_t                    header_record;
  ptr_t                               write_next;

  assign page_unit = write_ptr_q[PageBits-1:UnitShift];

  always_comb begin
    if (!item_i.first) begin
      record_kind = UnitResult;
    end else begin
      unique case (phase_q)
        PhaseInputLow:  record_kind = UnitInputLow;
        PhaseInputHigh: record_kind = UnitInputHigh;
        default:        record_kind = UnitResult;
      endcase
    end
  end

  // Every page opens with a header, and an input record that would start in
  // the last unit of a page is pushed to the next page behind a pad unit.
  always_comb begin
    if (page_unit == HeaderLowUnit) begin
      unit_kind = UnitHeaderLow;
    end else if (page_unit == HeaderHighUnit) begin
      unit_kind = UnitHeaderHigh;
    end else if (page_unit == PageLastUnit && record_kind == UnitInputLow) begin
      unit_kind = UnitPad;
    end else begin
      unit_kind = record_kind;
    end
  end

  assign emit = ready_i && item_valid_i && room_q && desc_room;
  assign item_ready_o = emit && (unit_kind == UnitResult);
  assign record_unit  = (unit_kind == UnitInputLow) || (unit_kind == UnitInputHigh) ||
                        (unit_kind == UnitResult);
  assign record_end = (unit_kind != UnitHeaderLow) && (unit_kind != UnitInputLow);
  assign write_next = (write_ptr_q + ptr_t'(UnitBytes)) & ring_mask_q;
  assign header_gseq = (record_kind == UnitInputLow) ? item_i.gseq : next_gseq_q;

  always_comb begin
    result_record              = '0;
    result_record.tag          = JrnResultTag | 8'(item_i.result.kind);
    result_record.reason       = item_i.result.reason;
    result_record.flags        = item_i.result.flags;
    result_record.order_id     = item_i.result.order_id;
    result_record.price        = item_i.result.price;
    result_record.quantity     = item_i.result.quantity;

    header_record              = '0;
    header_record.tag          = JrnHeaderTag;
    header_record.record_count = record_count_q;
    header_record.gseq         = header_gseq;
    header_record.timestamp    = time_i;

    unique case (unit_kind)
      UnitHeaderLow, UnitPad: unit_data = header_record[UnitW-1:0];
      UnitHeaderHigh:         unit_data = header_record[2*UnitW-1:UnitW];
      UnitInputLow:           unit_data = item_i.frame[UnitW-1:0];
      UnitInputHigh:          unit_data = item_i.frame[2*UnitW-1:UnitW];
      default:                unit_data = result_record;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PhaseInputLow;
      write_ptr_q    <= '0;
      record_count_q <= '0;
      next_gseq_q    <= GseqW'(1);
    end else if (restart_i) begin
      phase_q        <= PhaseInputLow;
      write_ptr_q    <= restart_ptr_i;
      record_count_q <= restart_count_i;
      next_gseq_q    <= restart_gseq_i;
    end else if (emit) begin
      write_ptr_q <= write_next;
      unique case (unit_kind)
        UnitInputLow: begin
          phase_q     <= PhaseInputHigh;
          next_gseq_q <= item_i.gseq + 1'b1;
        end
        UnitInputHigh: begin
          phase_q        <= PhaseResult;
          record_count_q <= record_count_q + 1'b1;
        end
        UnitResult: begin
          phase_q        <= PhaseInputLow;
          record_count_q <= record_count_q + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Burst buffer
  // --------------------------------------------------------------------------

  logic                   buffer_read;
  logic [BufferAddrW-1:0] buffer_read_addr;
  logic [      UnitW-1:0] buffer_read_data;

  crl_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(UnitW)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (buffer_read),
      .raddr_i(buffer_read_addr),
      .rdata_o(buffer_read_data),
      .we_i   (emit),
      .waddr_i(write_ptr_q[UnitShift+:BufferAddrW]),
      .wdata_i(unit_data)
  );

  // --------------------------------------------------------------------------
  // Burst assembly
  // --------------------------------------------------------------------------

  logic                    burst_open_q;
  ptr_t                    burst_start_q;
  logic  [BurstCountW-1:0] burst_units_q;
  logic  [BurstCountW-1:0] burst_records_q;
  ptr_t                    burst_commit_end_q;
  logic                    burst_has_end_q;
  logic  [ IdleCountW-1:0] idle_count_q;

  ptr_t                    burst_start;
  logic  [BurstCountW-1:0] burst_units;
  logic  [BurstCountW-1:0] burst_records;
  ptr_t                    burst_commit_end;
  logic                    burst_has_end;
  logic                    close_full;
  logic                    close_idle;
  logic                    close;
  desc_t                   close_desc;

  assign burst_start = burst_open_q ? burst_start_q : write_ptr_q;
  assign burst_units = (burst_open_q ? burst_units_q : '0) + BurstCountW'(emit);
  assign burst_records = (burst_open_q ? burst_records_q : '0) + BurstCountW'(emit && record_unit);
  assign burst_commit_end = (emit && record_end) ? write_next : burst_commit_end_q;
  assign burst_has_end = (emit && record_end) || (burst_open_q && burst_has_end_q);

  // A burst closes at 16 beats, at a page end (which keeps it inside 4 KB and
  // inside the ring), or after the writer has been idle for eight cycles.
  assign close_full = emit && ((burst_units == BurstCountW'(MaxBurst)) ||
                               (page_unit == PageLastUnit));
  assign close_idle = burst_open_q && !emit && desc_room &&
                      (idle_count_q == IdleCountW'(IdleFlushCycles - 1));
  assign close = close_full || close_idle;

  always_comb begin
    close_desc = '0;
    close_desc.start = burst_start;
    close_desc.end_ptr = emit ? write_next : write_ptr_q;
    close_desc.commit_end = burst_commit_end;
    close_desc.has_end = burst_has_end;
    close_desc.beats = burst_units;
    close_desc.records = burst_records;
    {close_desc.addr_carry, close_desc.addr_low} = {1'b0, settings_i.ring_base[31:0]} +
                                                   {1'b0, burst_start};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q       <= 1'b0;
      burst_start_q      <= '0;
      burst_units_q      <= '0;
      burst_records_q    <= '0;
      burst_commit_end_q <= '0;
      burst_has_end_q    <= 1'b0;
      idle_count_q       <= '0;
    end else begin
      if (close) begin
        burst_open_q <= 1'b0;
      end else if (emit) begin
        burst_open_q       <= 1'b1;
        burst_start_q      <= burst_start;
        burst_units_q      <= burst_units;
        burst_records_q    <= burst_records;
        burst_commit_end_q <= burst_commit_end;
        burst_has_end_q    <= burst_has_end;
      end

      if (emit || !burst_open_q) begin
        idle_count_q <= '0;
      end else if (idle_count_q != IdleCountW'(IdleFlushCycles - 1)) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst descriptors
  // --------------------------------------------------------------------------

  // Each pointer carries one wrap bit. In ring order they are head (oldest
  // not yet committed), issue and tail.
  desc_t     [DescDepth-1:0] desc_q;
  logic      [DescDepth-1:0] desc_ok_q;
  logic      [DescDepth-1:0] desc_sent_q;
  desc_ptr_t                 tail_q;
  desc_ptr_t                 issue_q;
  desc_ptr_t                 head_q;
  desc_ptr_t                 fail_q;
  desc_ptr_t                 w_ptr_q;

  assign desc_room = ((tail_q - head_q) != desc_ptr_t'(DescDepth));

  always_ff @(posedge clk_i) begin
    if (close) begin
      desc_q[tail_q[DescIndexW-1:0]] <= close_desc;
    end
  end

  // --------------------------------------------------------------------------
  // Write address channel
  // --------------------------------------------------------------------------

  logic         error_seen_q;
  logic         stopped_q;
  logic         aw_valid_q;
  logic  [63:0] aw_addr_q;
  logic  [ 7:0] aw_len_q;
  logic         aw_load;
  logic         issue_ok;
  logic         issue_go;
  logic         issue_skip;
  /* verilator lint_off UNUSEDSIGNAL */  // the address channel reads the address fields only
  desc_t        issue_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_desc = desc_q[issue_q[DescIndexW-1:0]];
  assign issue_ok   = desc_ok_q[issue_q[DescIndexW-1:0]];
  assign issue_go   = ready_i && (issue_q != tail_q) && !error_seen_q && !stopped_q;

  // A retry sends only the bursts that have no OKAY yet and steps over the
  // rest, because the host may already have read what an OKAY covered.
  assign issue_skip = issue_go && issue_ok;
  assign aw_load    = issue_go && !issue_ok && (!aw_valid_q || axi_rsp_i.aw_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_addr_q[31:0]  <= issue_desc.addr_low;
      aw_addr_q[63:32] <= settings_i.ring_base[63:32] + 32'(issue_desc.addr_carry);
      aw_len_q         <= 8'(issue_desc.beats - 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Write data channel
  // --------------------------------------------------------------------------

  logic                      read_pending_q;
  logic                      read_last_q;
  logic    [ BurstBeatW-1:0] w_beat_q;
  logic                      read_last;
  logic                      w_skip;
  logic                      w_push_ready;
  logic                      w_valid;
  logic                      w_ready;
  w_beat_t                   w_in;
  w_beat_t                   w_out;
  logic    [WFifoCountW-1:0] w_count;
  /* verilator lint_off UNUSEDSIGNAL */  // the data channel reads the start and length only
  desc_t                     w_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_desc = desc_q[w_ptr_q[DescIndexW-1:0]];
  assign w_skip = (w_ptr_q != issue_q) && desc_ok_q[w_ptr_q[DescIndexW-1:0]];
  assign buffer_read      = (w_ptr_q != issue_q) && !desc_ok_q[w_ptr_q[DescIndexW-1:0]] &&
                            ((w_count + WFifoCountW'(read_pending_q)) < WFifoCountW'(WFifoDepth));
  assign buffer_read_addr = w_desc.start[UnitShift+:BufferAddrW] + BufferAddrW'(w_beat_q);
  assign read_last = (BurstCountW'(w_beat_q) == w_desc.beats - 1'b1);

  logic rewind;

  assign w_in.data = buffer_read_data;
  assign w_in.last = read_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ptr_q        <= '0;
      w_beat_q       <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= buffer_read;
      read_last_q    <= read_last;
      if (rewind) begin
        w_ptr_q  <= fail_q;
        w_beat_q <= '0;
      end else if (w_skip) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end else if (buffer_read) begin
        if (read_last) begin
          w_ptr_q  <= w_ptr_q + 1'b1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  crl_fifo #(
      .T    (w_beat_t),
      .Depth(WFifoDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (w_push_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_ready),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign w_ready = axi_rsp_i.w_ready;

  // --------------------------------------------------------------------------
  // Responses, commit and retry
  // --------------------------------------------------------------------------

  logic                       b_fire;
  logic                       b_error;
  logic                       commit;
  logic                       round_end;
  logic                       resume;
  logic                       retry;
  logic        [         7:0] retry_count_q;
  ptr_t                       commit_ptr_q;
  logic        [        31:0] commit_units_q;
  /* verilator lint_off UNUSEDSIGNAL */  // commit reads the pointers and record count only
  desc_t                      head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       issued_ready;
  logic                       issued_valid;
  desc_index_t                resp_index;
  logic        [DescPtrW-1:0] issued_count;

  assign b_fire    = axi_rsp_i.b_valid & ready_i;
  assign b_error   = axi_rsp_i.b_resp[1];
  assign head_desc = desc_q[head_q[DescIndexW-1:0]];
  assign commit    = (head_q != tail_q) && desc_ok_q[head_q[DescIndexW-1:0]];

  // Issued bursts in order, to match each response to its burst
  crl_fifo #(
      .T    (desc_index_t),
      .Depth(DescDepth)
  ) u_issued (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (issued_ready),
      .in_data_i  (issue_q[DescIndexW-1:0]),
      .out_valid_o(issued_valid),
      .out_ready_i(b_fire),
      .out_data_o (resp_index),
      .count_o    (issued_count)
  );

  // Writes share one ID, so responses come back in issue order. After an
  // error the writer lets every outstanding write answer and then starts
  // again from the first failed burst.
  assign round_end = error_seen_q && !stopped_q && (issued_count == '0) && !aw_valid_q;
  assign retry     = round_end && (retry_count_q < settings_i.retry_limit);
  assign resume    = stopped_q && settings_i.retry_resume;
  assign rewind    = retry || resume;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      issue_q        <= '0;
      head_q         <= '0;
      fail_q         <= '0;
      desc_ok_q      <= '0;
      desc_sent_q    <= '0;
      error_seen_q   <= 1'b0;
      stopped_q      <= 1'b0;
      retry_count_q  <= '0;
      commit_ptr_q   <= '0;
      done_ptr_q     <= '0;
      commit_units_q <= '0;
    end else begin
      if (close) begin
        tail_q                              <= tail_q + 1'b1;
        desc_ok_q[tail_q[DescIndexW-1:0]]   <= 1'b0;
        desc_sent_q[tail_q[DescIndexW-1:0]] <= 1'b0;
      end

      if (aw_load) begin
        desc_sent_q[issue_q[DescIndexW-1:0]] <= 1'b1;
      end
      if (rewind) begin
        issue_q <= fail_q;
      end else if (aw_load || issue_skip) begin
        issue_q <= issue_q + 1'b1;
      end

      if (b_fire && !b_error) begin
        desc_ok_q[resp_index] <= 1'b1;
      end
      if (b_fire && b_error && !error_seen_q) begin
        error_seen_q <= 1'b1;
        fail_q       <= {issue_q[DescIndexW] ^ (resp_index >= issue_q[DescIndexW-1:0]), resp_index};
      end

      if (rewind) begin
        error_seen_q <= 1'b0;
      end
      if (round_end && !retry) begin
        stopped_q <= 1'b1;
      end else if (resume) begin
        stopped_q <= 1'b0;
      end

      if (resume) begin
        retry_count_q <= '0;
      end else if (retry) begin
        retry_count_q <= (commit ? 8'd0 : retry_count_q) + 1'b1;
      end else if (commit) begin
        retry_count_q <= '0;
      end

      if (restart_i) begin
        commit_ptr_q <= restart_ptr_i;
        done_ptr_q   <= restart_ptr_i;
      end else if (commit) begin
        head_q         <= head_q + 1'b1;
        done_ptr_q     <= head_desc.end_ptr;
        commit_units_q <= commit_units_q + 32'(head_desc.records);
        if (head_desc.has_end) begin
          commit_ptr_q <= head_desc.commit_end;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw.id    = '0;
    axi_req_o.aw.addr  = aw_addr_q;
    axi_req_o.aw.len   = aw_len_q;
    axi_req_o.aw.size  = AxiSizeUnit;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.cache = AxiCacheWrite;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.w_data   = w_out.data;
    axi_req_o.w_strb   = '1;
    axi_req_o.w_last   = w_out.last;
    axi_req_o.b_ready  = ready_i;
  end

  assign write_ptr_o    = write_ptr_q;
  assign commit_ptr_o   = commit_ptr_q;
  assign commit_units_o = commit_units_q;
  assign stopped_o      = stopped_q;
  assign retry_o        = aw_load && desc_sent_q[issue_q[DescIndexW-1:0]];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ring_size_pow2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_i |-> settings_i.ring_size >= 32'(1 << PageBits) && $onehot(
      settings_i.ring_size
  ));

  a_ring_base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_i |-> settings_i.ring_base[PageBits-1:0] == '0);

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=>
      axi_req_o.w_valid && $stable(
      axi_req_o.w_data
  ) && $stable(
      axi_req_o.w_last
  ));

  a_w_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> w_push_ready);

  a_issued_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> issued_ready);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> issued_valid);

  a_desc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_q - head_q) <= (tail_q - head_q) && (w_ptr_q - head_q) <= (issue_q - head_q) &&
    (!error_seen_q || (fail_q - head_q) < (issue_q - head_q)));

  a_nothing_before_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ready_i |-> !axi_req_o.aw_valid && !emit);

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restart_i |-> !item_valid_i && !burst_open_q && head_q == tail_q);

  a_input_tag_below_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && unit_kind == UnitInputLow |-> item_i.frame.header.msg_type < JrnResultTag);

  a_burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close |-> (close_desc.start[PageBits-1:UnitShift] + PageUnitW'(close_desc.beats - 1'b1)) >=
              close_desc.start[PageBits-1:UnitShift]);
`endif

endmodule
