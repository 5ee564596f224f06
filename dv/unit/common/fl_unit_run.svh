// Test selection, included in a unit testbench that provides run_test() and failed

task automatic run_selected(string tests[$]);
  string selected;
  int seed;
  int failures;
  int ran;

  if (!$value$plusargs("seed=%d", seed)) begin
    seed = 1;
  end
  if (!$value$plusargs("test=%s", selected)) begin
    selected = "all";
  end
  void'($urandom(seed));
  $display("seed %0d, test %s", seed, selected);

  failures = 0;
  ran = 0;
  foreach (tests[i]) begin
    if ((selected == "all") || (selected == tests[i])) begin
      run_test(tests[i]);
      ran++;
      if (failed) begin
        failures++;
      end
    end
  end

  if (ran == 0) begin
    $display("TEST %s FAIL unknown test", selected);
    $fatal(1, "unknown test %s", selected);
  end
  if (failures > 0) begin
    $fatal(1, "%0d of %0d tests failed", failures, ran);
  end
  $finish;
endtask
