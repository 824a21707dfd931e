// ============================================================================
// crl_tb_host_mem.sv
// Host memory AXI4 slave holding the journal ring
// ============================================================================

module crl_tb_host_mem
  import crl_pkg::*;
  import crl_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  crl_axi_req_t axi_req_i,
    output crl_axi_rsp_t axi_rsp_o
);

  localparam int unsigned BeatBytes = AxiDataW / 8;

  typedef struct {
    crl_axi_addr_t address;
    bit [AxiDataW-1:0] data[$];
    longint unsigned number;
  } tb_burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0]        response;
    longint unsigned   due;
    tb_burst_t         burst;
  } tb_response_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  crl_axi_addr_t                  addresses              [$];
  bit              [AxiDataW-1:0] beats                  [$];
  bit                             beat_last              [$];
  tb_response_t                   responses              [$];
  bit              [AxiDataW-1:0] memory                 [longint unsigned];
  int unsigned                    outstanding;
  int unsigned                    max_outstanding;
  crl_axi_addr_t                  reads                  [$];
  longint unsigned                read_due               [$];
  bit                             read_error             [$];
  int unsigned                    read_beat;

  // Read side settings, written by the testbench top
  int unsigned                    ar_ready_percent = 100;
  int unsigned                    r_valid_percent = 100;
  int unsigned                    r_delay_max = 0;
  longint unsigned                read_error_bursts      [$];
  bit                             read_error_always;
  bit                             reads_allowed;
  longint unsigned                read_bursts;
  longint unsigned                read_errors_sent;

  function automatic void poke(longint unsigned address, bit [AxiDataW-1:0] data);
    memory[address] = data;
  endfunction

  function automatic void clear();
    addresses.delete();
    beats.delete();
    beat_last.delete();
    responses.delete();
    reads.delete();
    read_due.delete();
    read_error.delete();
    outstanding = 0;
    read_beat   = 0;
  endfunction

  function automatic bit listed(longint unsigned numbers[$], longint unsigned number);
    foreach (numbers[i]) if (numbers[i] == number) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit inject(longint unsigned number);
    if (mem_error_always) return 1'b1;
    foreach (mem_error_bursts[i]) if (mem_error_bursts[i] == number) return 1'b1;
    return 1'b0;
  endfunction

  // Checks one write burst and queues its response
  function automatic void close_burst();
    tb_burst_t    burst;
    tb_response_t response;
    longint unsigned start;
    burst.address = addresses.pop_front();
    burst.number  = mem_bursts;
    mem_bursts++;
    for (int i = 0; i <= int'(burst.address.len); i++) begin
      burst.data.push_back(beats.pop_front());
      if (beat_last.pop_front() != (i == int'(burst.address.len)))
        tb_error($sformatf("journal AXI: wlast misplaced in burst at %0h", burst.address.addr));
    end
    start = burst.address.addr;
    if (burst.address.burst != AxiBurstIncr)
      tb_error($sformatf("journal AXI: burst type %0d", burst.address.burst));
    if (burst.address.size != 3'($clog2(BeatBytes)))
      tb_error($sformatf("journal AXI: beat size %0d", burst.address.size));
    if (burst.address.len > 15)
      tb_error($sformatf("journal AXI: burst of %0d beats", burst.address.len + 1));
    if (start % BeatBytes != 0) tb_error($sformatf("journal AXI: unaligned address %0h", start));
    if ((start / 4096) != ((start + (burst.address.len + 1) * BeatBytes - 1) / 4096))
      tb_error($sformatf("journal AXI: burst at %0h crosses 4 KB", start));
    response.id       = burst.address.id;
    response.response = inject(burst.number) ? AxiRespSlvErr : AxiRespOkay;
    response.due      = cycle + $urandom_range(mem_b_delay_max);
    response.burst    = burst;
    responses.push_back(response);
  endfunction

  // A burst is written to the ring only when its OKAY leaves
  function automatic void commit(tb_burst_t burst);
    foreach (burst.data[i]) begin
      longint unsigned address;
      address = burst.address.addr + i * BeatBytes;
      memory[address] = burst.data[i];
      if (scoreboard != null) begin
        if (address < mem_ring_base)
          tb_error($sformatf("journal AXI: write below the ring at %0h", address));
        else scoreboard.ring.write_unit(address - mem_ring_base, burst.data[i], cycle);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      axi_rsp_o <= '0;
      clear();
      if (cycle > 2 && (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid))
        tb_error("journal AXI: request valid during reset");
    end else begin
      crl_axi_rsp_t next;
      next = axi_rsp_o;

      // Address and data
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        addresses.push_back(axi_req_i.aw);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        beats.push_back(axi_req_i.w_data);
        beat_last.push_back(axi_req_i.w_last);
        if (axi_req_i.w_strb != '1) tb_error("journal AXI: partial write strobe");
      end
      while (addresses.size() != 0 && beats.size() > int'(addresses[0].len)) close_burst();

      // Write responses in order
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        tb_response_t done;
        done = responses.pop_front();
        outstanding--;
        if (done.response == AxiRespOkay) begin
          mem_okays_sent++;
          commit(done.burst);
        end else begin
          mem_errors_sent++;
        end
        next.b_valid = 1'b0;
      end
      if (!next.b_valid && responses.size() != 0 && responses[0].due <= cycle && $urandom_range(
              99
          ) < mem_b_ready_percent) begin
        next.b_valid = 1'b1;
        next.b_id    = responses[0].id;
        next.b_resp  = responses[0].response;
      end

      // Reads, answered from committed memory
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        crl_axi_addr_t   request;
        longint unsigned start;
        request = axi_req_i.ar;
        start   = request.addr;
        if (!reads_allowed) tb_error($sformatf("journal AXI: read at %0h outside replay", start));
        if (request.burst != AxiBurstIncr)
          tb_error($sformatf("journal AXI: read burst type %0d", request.burst));
        if (request.size != 3'($clog2(BeatBytes)))
          tb_error($sformatf("journal AXI: read beat size %0d", request.size));
        if (request.len > 7)
          tb_error($sformatf("journal AXI: read burst of %0d beats", request.len + 1));
        if (start % BeatBytes != 0)
          tb_error($sformatf("journal AXI: unaligned read address %0h", start));
        if ((start / 4096) != ((start + (request.len + 1) * BeatBytes - 1) / 4096))
          tb_error($sformatf("journal AXI: read burst at %0h crosses 4 KB", start));
        reads.push_back(request);
        read_due.push_back(cycle + $urandom_range(r_delay_max));
        read_error.push_back(read_error_always || listed(read_error_bursts, read_bursts));
        read_bursts++;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        next.r_valid = 1'b0;
        if (axi_rsp_o.r_resp != AxiRespOkay) read_errors_sent++;
        if (axi_rsp_o.r_last) begin
          void'(reads.pop_front());
          void'(read_due.pop_front());
          void'(read_error.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!next.r_valid && reads.size() != 0 && read_due[0] <= cycle && $urandom_range(
              99
          ) < r_valid_percent) begin
        longint unsigned address;
        address      = reads[0].addr + read_beat * BeatBytes;
        next.r_valid = 1'b1;
        next.r_id    = reads[0].id;
        next.r_data  = memory.exists(address) ? memory[address] : '0;
        next.r_resp  = read_error[0] ? AxiRespSlvErr : AxiRespOkay;
        next.r_last  = (read_beat == int'(reads[0].len));
      end

      next.aw_ready = ($urandom_range(99) < mem_aw_ready_percent);
      next.w_ready  = ($urandom_range(99) < mem_w_ready_percent);
      next.ar_ready = ($urandom_range(99) < ar_ready_percent);
      axi_rsp_o <= next;
    end
  end

endmodule
