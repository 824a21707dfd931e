// ============================================================================
// tb_crl_dispatch_props.sv
// Random run of the dispatcher proof wrapper
// ============================================================================

module tb_crl_dispatch_props;

  import crl_pkg::*;

  localparam crl_cfg_t Cfg = '{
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
  };
  localparam int unsigned Cycles = 200_000;

  typedef logic [rob_w(Cfg)-1:0] index_t;
  localparam int unsigned MinIssues = 10_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        release_request;
  logic        release_skip;
  logic        release_instrument;
  logic        release_barrier;
  logic        issue_ready;
  logic        idle_request;
  logic        finish_request;
  index_t      finish_index;
  logic        finish_park;
  logic        retire_request;
  int unsigned seed = 1;
  int unsigned issues = 0;
  int unsigned resumes = 0;
  int unsigned barriers = 0;

  always #1 clk = ~clk;

  crl_formal_dispatch #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .release_request_i   (release_request),
      .release_skip_i      (release_skip),
      .release_instrument_i(release_instrument),
      .release_barrier_i   (release_barrier),
      .issue_ready_i       (issue_ready),
      .idle_request_i      (idle_request),
      .finish_request_i    (finish_request),
      .finish_index_i      (finish_index),
      .finish_park_i       (finish_park),
      .retire_request_i    (retire_request)
  );

  // The wrapper's own assertions check every handshake
  always @(posedge clk) begin
    if (rst_n && u_props.handshake) begin
      issues++;
      if (u_props.issue.resume) resumes++;
      if (u_props.issue.msg.barrier) barriers++;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    {release_request, release_skip, release_instrument, release_barrier} = '0;
    {issue_ready, idle_request, finish_request, finish_park, retire_request} = '0;
    finish_index = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      release_request    = $urandom_range(0, 2) == 0;
      release_skip       = $urandom_range(0, 5) == 0;
      release_instrument = 1'($urandom_range(0, 1));
      release_barrier    = $urandom_range(0, 9) == 0;
      issue_ready        = $urandom_range(0, 3) != 0;
      idle_request       = $urandom_range(0, 3) != 0;
      finish_request     = $urandom_range(0, 1) == 0;
      finish_index       = index_t'($urandom_range(0, Cfg.MaxInFlight - 1));
      finish_park        = $urandom_range(0, 3) == 0;
      retire_request     = $urandom_range(0, 1) == 0;
    end
    if (issues < MinIssues || resumes == 0 || barriers == 0) begin
      $error("tb_crl_dispatch_props: only %0d issues, %0d resumes, %0d barriers", issues, resumes,
             barriers);
    end else begin
      $display("tb_crl_dispatch_props: %0d issues, %0d resumes, %0d barriers", issues, resumes,
               barriers);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
