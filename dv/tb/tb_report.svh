class tb_report;
  static int unsigned errors;
  static longint cycle;

  static function void error(string msg);
    errors++;
    if (errors <= 40) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  static function void info(string msg);
    $display("INFO  @%0d: %s", cycle, msg);
  endfunction
endclass
