// ============================================================================
// tb_top_sess.svh
// Session redefinition while retire is stalled
// ============================================================================

// Scoreboard monitor, compiled into every build with this file
`include "tb_top_monitor.svh"

function automatic bit sess_test(string name);
  return name == "top_session_redefine_stalled";
endfunction

// A definition is journaled when its beat enters the retire register, which
// can be many cycles before the formatter takes the beat. Reports are held
// back here so that the first frames after the definition arrive in that
// window.
task automatic sess_redefine_stalled(crl_tb_env env);
  int          target;
  int          others[$];
  int unsigned define_cycle;

  target = 12;
  others = '{0, 1, 2, 3, 7, 8, 9, 10, 11};
  env.configure();

  // Disconnect
  env.submit(target, make_header(MsgSessionDown, 0, 0));
  env.drain(100_000, "the session-down");

  // Fill the formatter
  env.backpressure(0, 0, 100, 0);
  for (int i = 0; i < 48; i++) begin
    env.submit(others[i % others.size()], env.limit((i % 2) * 3, SideBuy, 2 + i % 8, 1));
  end
  env.wait_cycles(3000);

  // Define again with reports trickling out
  env.backpressure(3, 0, 100, 0);
  env.session_table[target].cancel_on_disconnect = 1'b1;
  env.admin(make_session_define(target, env.session_table[target]));
  while (scoreboard.admin.size() != 0) @(tick);
  define_cycle = cycle;
  $display("sess: session %0d definition journaled at cycle %0d", target, define_cycle);

  // First frames of the defined session
  env.links[target].next_seq = 1;
  for (int seq = 1; seq <= 4; seq++) begin
    env.submit(target, env.limit(0, SideBuy, 3, 1), 0);
  end
  env.wait_cycles(2000);
  env.backpressure(100, 0, 100, 0);
endtask

task automatic sess_run(crl_tb_env env, string name, int unsigned seed);
  env.seed               = seed;
  env.rng                = new(longint'(seed));
  env.skew_ns            = 2000;
  env.offset_max_ns      = 0;
  env.link_delay_max     = 0;
  env.heartbeat_interval = 40;
  env.port_timeout       = 1_000_000;
  env.build_tables();
  env.randomize_links();
  for (int port = 0; port < int'(NumPorts); port++) begin
    port_heartbeat_interval[port] = env.heartbeat_interval;
    port_heartbeat_offset[port]   = 0;
    port_slow_interval[port]      = 0;
  end
  env.backpressure(100, 0, 100, 0);
  fork
    env.host_pointer_loop();
  join_none
  env.apply_reset();
  case (name)
    "top_session_redefine_stalled": sess_redefine_stalled(env);
    default:                        $fatal(1, "unknown test %s", name);
  endcase
  env.drain(200_000, "the end of the test");
  check_report_drop(env, "sess");
  scoreboard.finish();
endtask
