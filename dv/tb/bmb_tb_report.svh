// Run verdict and cycle count shared by every class
class bmb_report;
  static string case_name = "";
  static longint unsigned cycle = 0;
  static bit failed = 0;

  // Only the first failure is reported, then the run stops at once
  static function void fail(string reason);
    if (failed) return;
    failed = 1;
    $display("FAIL %s: cycle %0d: %s", case_name, cycle, reason);
    $fflush();
    $fatal(1);
  endfunction

  static function void note(string text);
    $display("note %s: cycle %0d: %s", case_name, cycle, text);
  endfunction
endclass
