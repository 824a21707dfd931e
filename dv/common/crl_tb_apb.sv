// ============================================================================
// crl_tb_apb.sv
// APB4 host driver serving queued requests
// ============================================================================

module crl_tb_apb
  import crl_pkg::*;
  import crl_tb_pkg::*;
(
    input  logic         clk_i,
    output crl_apb_req_t apb_req_o,
    input  crl_apb_rsp_t apb_rsp_i
);

  // One server process drives the bus; callers queue requests and wait
  initial begin
    apb_req_o = '0;
    forever begin
      tb_apb_request_t request;
      int unsigned     waited;
      @(posedge clk_i);
      if (apb_requests.size() == 0) continue;
      request = apb_requests.pop_front();
      apb_req_o.psel    <= 1'b1;
      apb_req_o.penable <= 1'b0;
      apb_req_o.pwrite  <= request.write;
      apb_req_o.paddr   <= request.address;
      apb_req_o.pwdata  <= request.data;
      apb_req_o.pstrb   <= '1;
      apb_req_o.pprot   <= '0;
      @(posedge clk_i);
      apb_req_o.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk_i);
        waited++;
        if (waited > 64) $fatal(1, "APB: no PREADY at %0h", request.address);
      end while (!apb_rsp_i.pready);
      apb_responses[apb_served] = apb_rsp_i.prdata;
      if (apb_rsp_i.pslverr != request.expect_error)
        tb_error($sformatf(
                 "APB %s at %0h: PSLVERR %0b, expected %0b",
                 request.write ? "write" : "read",
                 request.address,
                 apb_rsp_i.pslverr,
                 request.expect_error
                 ));
      apb_req_o.psel    <= 1'b0;
      apb_req_o.penable <= 1'b0;
      apb_served++;
    end
  end

endmodule
