// Test log and verdict

class mnr_tb_log;
  static string test_name = "none";
  static int error_count = 0;
  static int error_limit = 20;
  static string first_error = "";
  static bit done = 0;
  static longint unsigned cycle = 0;
  static longint unsigned watchdog_limit = 3_000_000;

  static function void info(string tag, string message);
    $display("[%0d] %s: %s", cycle, tag, message);
  endfunction

  static function void error(string tag, string message);
    error_count++;
    $display("[%0d] %s: ERROR %s", cycle, tag, message);
    if (first_error == "") first_error = $sformatf("%s: %s", tag, message);
    if (error_count >= error_limit)
      fail($sformatf("%0d errors, first %s", error_count, first_error));
  endfunction

  static function void fail(string reason);
    if (done) return;
    done = 1;
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "test failed");
  endfunction

  // Close the test with one verdict line
  static function void finish();
    if (done) return;
    if (error_count != 0) begin
      fail($sformatf("%0d errors, first %s", error_count, first_error));
      return;
    end
    done = 1;
    $display("TEST PASSED %s", test_name);
    $finish;
  endfunction
endclass
