class tb_log;
  static int unsigned errors;
  static int unsigned checks;
  static bit verbose;

  static function void error(string text);
    errors++;
    $display("[%0t] ERROR %s", $time, text);
    $error("%s", text);
  endfunction

  static function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  static function void note(string text);
    if (verbose) $display("[%0t] %s", $time, text);
  endfunction

  static function void info(string text);
    $display("[%0t] %s", $time, text);
  endfunction
endclass
