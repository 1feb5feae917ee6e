// Check counter and verdict

class tb_log;
  static int checks = 0;
  static int failures = 0;
  static string first_failure = "";
  static int shown = 0;
  static int max_shown = 20;
  static bit expecting = 0;
  static int caught = 0;

  static function void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  static function void fail(string what);
    if (expecting) begin
      caught++;
      $display("[%0t] expected failure caught: %s", $time, what);
      return;
    end
    failures++;
    if (first_failure == "") first_failure = what;
    if (shown < max_shown) $display("[%0t] CHECK FAILED: %s", $time, what);
    shown++;
  endfunction

  static function void note(string what);
    $display("[%0t] %s", $time, what);
  endfunction

  // Print the verdict once
  static function void verdict();
    $display("%0d checks, %0d failed", checks, failures);
    if (failures > 0) $display("TEST FAILED: %s", first_failure);
    else if (checks == 0) $display("TEST FAILED: no checks were made");
    else $display("TEST PASSED");
  endfunction
endclass
