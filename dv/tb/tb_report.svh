// Failure bookkeeping shared by every component
class tb_report;
  static int unsigned errors = 0;
  static string first_reason = "";
  static int unsigned notes = 0;

  static function void fail(string reason);
    if (errors == 0) first_reason = reason;
    errors++;
    if (errors <= 50) $display("[%0d] ERROR %s", tb_cycle, reason);
  endfunction

  static function void note(string text);
    notes++;
    $display("[%0d] %s", tb_cycle, text);
  endfunction

  static function void clear();
    errors = 0;
    first_reason = "";
  endfunction
endclass
