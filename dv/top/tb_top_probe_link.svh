// ============================================================================
// tb_top_probe_link.svh
// Probes of sessions, the journal and the ports
// ============================================================================

function automatic bit probe_link_test(string name);
  return 1'b0;
endfunction

task automatic probe_link_run(crl_tb_env env, string name, int unsigned seed);
endtask
