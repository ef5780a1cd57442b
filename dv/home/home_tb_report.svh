class home_report;
  static int unsigned errors;
  static longint cycle;

  static function void error(string message);
    errors++;
    if (errors <= 40) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  static function void info(string message);
    $display("INFO  @%0d: %s", cycle, message);
  endfunction

  static function void perf(string name, real value);
    $display("PERF %s=%0.3f", name, value);
  endfunction
endclass
