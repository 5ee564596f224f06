// Checking helpers, included in a unit testbench that declares cycle, failed and fail_reason

function automatic bit chance(int per_mille);
  return $urandom_range(999, 0) < per_mille;
endfunction

// The first failure of a test is the one reported
task automatic fail(string reason);
  if (!failed) begin
    failed = 1'b1;
    fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
  end
endtask

task automatic report_result(string name);
  if (failed) begin
    $display("TEST %s FAIL %s", name, fail_reason);
  end else begin
    $display("TEST %s PASS", name);
  end
endtask
