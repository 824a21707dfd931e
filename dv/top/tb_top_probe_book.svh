// ============================================================================
// tb_top_probe_book.svh
// Probes of trading, auctions and the book
// ============================================================================

function automatic bit probe_book_test(string name);
  return 1'b0;
endfunction

task automatic probe_book_run(crl_tb_env env, string name, int unsigned seed);
endtask
