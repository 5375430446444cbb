package sr_unit_pkg;

  // TEST STATE

  string       test_name = "unnamed";
  longint      cycle = 0;
  longint      budget = 0;
  int unsigned checks = 0;

  function automatic void start_test(longint unsigned default_budget, output int unsigned seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", budget)) budget = default_budget;
    void'($urandom(seed));
    $display("%s: seed %0d, cycle budget %0d", test_name, seed, budget);
  endfunction

  // CHECKS

  function automatic void fail(string reason);
    $display("TEST FAIL %s: cycle %0d: %s", test_name, cycle, reason);
    $fatal(1, "%s failed", test_name);
  endfunction

  function automatic void check(bit ok, string reason);
    checks++;
    if (!ok) fail(reason);
  endfunction

  // A check whose failure leaves the testbench models in step is recorded and
  // the run goes on, so one test can show every kind of failure it meets.
  string       soft_first[string];
  int unsigned soft_count[string];

  function automatic void check_soft(bit ok, string kind, string reason);
    checks++;
    if (ok) return;
    if (!soft_count.exists(kind)) begin
      soft_count[kind] = 0;
      soft_first[kind] = $sformatf("cycle %0d: %s", cycle, reason);
      $display("CHECK FAILED %s: cycle %0d: %s", test_name, cycle, reason);
    end
    soft_count[kind]++;
  endfunction

  function automatic void tick();
    cycle++;
    if (budget != 0 && cycle > budget)
      fail($sformatf("cycle watchdog, budget of %0d cycles used up", budget));
  endfunction

  function automatic void finish_test();
    if (checks == 0) fail("no check was made");
    if (soft_count.size() > 0) begin
      string reason;
      reason = "";
      foreach (soft_count[kind])
        reason = {reason, $sformatf("%s[%0d times, first at %s] ", kind, soft_count[kind], soft_first[kind])};
      fail(reason);
    end
    $display("%s: %0d checks in %0d cycles", test_name, checks, cycle);
    $display("TEST PASS %s", test_name);
    $finish;
  endfunction

  // RANDOM HELPERS

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // True with the given chance in percent
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
