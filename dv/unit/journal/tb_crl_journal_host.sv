// ============================================================================
// tb_crl_journal_host.sv
// Host memory model, AXI4 slave with stalls
// ============================================================================

module tb_crl_journal_host (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  crl_pkg::crl_axi_req_t        axi_req_i,
    output crl_pkg::crl_axi_rsp_t        axi_rsp_o,
    input  logic                  [63:0] ring_base_i,
    input  logic                  [31:0] ring_size_i,
    input  logic                  [31:0] host_read_ptr_i,

    // Percent chance of a stall per cycle on each channel
    input int unsigned aw_stall_i,
    input int unsigned w_stall_i,
    input int unsigned b_stall_i,

    // Cycles a read burst that opens a page waits before its first beat
    input int unsigned page_read_delay_i,

    // Per-mille chance that a burst answers SLVERR, or every burst when forced
    input int unsigned error_rate_i,
    input logic        error_force_i,
    input logic        read_error_i,

    output int unsigned bursts_o,
    output int unsigned beats_o,
    output int unsigned errors_o,
    output int unsigned protocol_errors_o
);

  import crl_pkg::*;

  localparam int unsigned UnitShift = 4;
  localparam int unsigned PageBits = 12;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BDelayMax = 6;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    int unsigned due;
  } burst_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned due;
  } response_t;

  // Unit-addressed memory, read by the testbench through unit_read()
  logic        [AxiDataW-1:0] memory       [logic [59:0]];

  burst_t                     aw_queue     [$];
  burst_t                     ar_queue     [$];
  bit                         okayed       [logic [59:0]];
  logic        [        31:0] released_ptr;
  int unsigned                read_beat;
  response_t                  b_queue      [$];
  logic        [AxiDataW-1:0] burst_data   [$];
  int unsigned                cycle;

  function automatic logic [AxiDataW-1:0] unit_read(logic [63:0] addr);
    if (memory.exists(addr[63:UnitShift])) begin
      return memory[addr[63:UnitShift]];
    end
    return 'x;
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) begin
      protocol_errors_o++;
      $error("tb_crl_journal_host: %s", message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------

  initial begin
    bursts_o          = 0;
    beats_o           = 0;
    errors_o          = 0;
    protocol_errors_o = 0;
    cycle             = 0;
  end

  // Every output changes just after the rising edge, so the DUT samples
  // stable values and each side sees one handshake per edge.
  always @(posedge clk_i or negedge rst_ni) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      aw_queue.delete();
      ar_queue.delete();
      okayed.delete();
      released_ptr = host_read_ptr_i;
      read_beat = 0;
      b_queue.delete();
      burst_data.delete();
      axi_rsp_o <= '0;
    end else begin
      // Response handshake of the previous cycle
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        void'(b_queue.pop_front());
      end

      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        burst_t burst;
        logic [63:0] last_addr;
        burst.addr  = axi_req_i.aw.addr;
        burst.beats = int'(axi_req_i.aw.len) + 1;
        last_addr   = burst.addr + (64'(burst.beats - 1) << UnitShift);
        check(burst.beats <= MaxBeats, "burst longer than 16 beats");
        check(axi_req_i.aw.size == 3'(UnitShift), "beat size is not 16 bytes");
        check(axi_req_i.aw.burst == AxiBurstIncr, "burst type is not INCR");
        check(burst.addr[UnitShift-1:0] == '0, "unaligned burst address");
        check(burst.addr[63:PageBits] == last_addr[63:PageBits], "burst crosses 4 KB");
        check(burst.addr >= ring_base_i && last_addr < ring_base_i + 64'(ring_size_i),
              "burst outside the ring");
        aw_queue.push_back(burst);
      end

      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        check(aw_queue.size() != 0, "write data without an address");
        check(axi_req_i.w_strb == '1, "partial write strobe");
        burst_data.push_back(axi_req_i.w_data);
        beats_o <= beats_o + 1;
        if (aw_queue.size() != 0) begin
          check(axi_req_i.w_last == (burst_data.size() == aw_queue[0].beats),
                "w_last not on the burst's last beat");
          if (burst_data.size() == aw_queue[0].beats) begin
            response_t response;
            burst_t    burst;
            logic      fail;
            burst = aw_queue.pop_front();
            fail  = error_force_i || ($urandom_range(999) < error_rate_i);
            // A failed burst leaves garbage behind, so only the retry can
            // make the ring right. A unit that got OKAY belongs to the host
            // until its read pointer passes it and must not be written again.
            for (int beat = 0; beat < burst.beats; beat++) begin
              logic [63:0] addr;
              addr = burst.addr + 64'(beat << UnitShift);
              check(!okayed.exists(addr[63:UnitShift]), $sformatf(
                    "unit at %0h written again after its OKAY", addr));
              if (!fail) begin
                okayed[addr[63:UnitShift]] = 1'b1;
              end
              memory[addr[63:UnitShift]] = fail ? {$urandom, $urandom, $urandom, $urandom}
                                                : burst_data[beat];
            end
            burst_data.delete();
            response.resp = fail ? AxiRespSlvErr : AxiRespOkay;
            response.due  = cycle + $urandom_range(BDelayMax);
            b_queue.push_back(response);
            bursts_o <= bursts_o + 1;
            if (fail) begin
              errors_o <= errors_o + 1;
            end
          end
        end
      end

      // Response drive
      if (b_queue.size() != 0 && b_queue[0].due <= cycle && $urandom_range(99) >= b_stall_i) begin
        axi_rsp_o.b_valid <= 1'b1;
        axi_rsp_o.b_resp  <= b_queue[0].resp;
        axi_rsp_o.b_id    <= '0;
      end else if (!(axi_rsp_o.b_valid && !axi_req_i.b_ready)) begin
        axi_rsp_o.b_valid <= 1'b0;
      end

      // Read channels, in order
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        burst_t burst;
        logic [63:0] last_addr;
        burst.addr  = axi_req_i.ar.addr;
        burst.beats = int'(axi_req_i.ar.len) + 1;
        burst.due   = (burst.addr[PageBits-1:0] == '0) ? cycle + page_read_delay_i : cycle;
        last_addr   = burst.addr + (64'(burst.beats - 1) << UnitShift);
        check(axi_req_i.ar.size == 3'(UnitShift), "read beat size is not 16 bytes");
        check(axi_req_i.ar.burst == AxiBurstIncr, "read burst type is not INCR");
        check(burst.addr[63:PageBits] == last_addr[63:PageBits], "read burst crosses 4 KB");
        check(burst.addr >= ring_base_i && last_addr < ring_base_i + 64'(ring_size_i),
              "read burst outside the ring");
        ar_queue.push_back(burst);
      end

      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        read_beat++;
        if (read_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          read_beat = 0;
        end
      end
      if (axi_rsp_o.r_valid && !axi_req_i.r_ready) begin
        // hold
      end else if (ar_queue.size() != 0 && ar_queue[0].due <= cycle && $urandom_range(
              99
          ) >= w_stall_i) begin
        logic [63:0] addr;
        addr = ar_queue[0].addr + 64'(read_beat << UnitShift);
        axi_rsp_o.r_valid <= 1'b1;
        axi_rsp_o.r_data  <= unit_read(addr);
        axi_rsp_o.r_last  <= (read_beat + 1 == ar_queue[0].beats);
        axi_rsp_o.r_resp  <= read_error_i ? AxiRespSlvErr : AxiRespOkay;
        axi_rsp_o.r_id    <= '0;
      end else begin
        axi_rsp_o.r_valid <= 1'b0;
      end

      while (released_ptr != host_read_ptr_i) begin
        logic [63:0] addr;
        addr = ring_base_i + 64'(released_ptr);
        okayed.delete(addr[63:UnitShift]);
        released_ptr = (released_ptr + (1 << UnitShift)) & (ring_size_i - 1);
      end

      // Ready drive
      axi_rsp_o.ar_ready <= ($urandom_range(99) >= aw_stall_i);
      axi_rsp_o.aw_ready <= ($urandom_range(99) >= aw_stall_i);
      axi_rsp_o.w_ready  <= ($urandom_range(99) >= w_stall_i) && (aw_queue.size() != 0);
    end
  end

endmodule
