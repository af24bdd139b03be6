// Failure bookkeeping shared by every component
class tb_report;
  static int unsigned errors = 0;
  static string first_reason = "";
  static int unsigned notes = 0;
  static string missed[$];

  static function void fail(string reason);
    if (errors == 0) first_reason = reason;
    errors++;
    if (errors <= 50) $display("[%0d] ERROR %s", tb_cycle, reason);
  endfunction

  // A missed target figure is kept apart from the errors, so that the verdict can say
  // whether a run failed on its figures alone. The key names the figure and never changes.
  static function void miss(string key, string measured, int unsigned limit);
    bit known = 1'b0;
    foreach (missed[i]) if (missed[i] == key) known = 1'b1;
    if (!known) missed.push_back(key);
    $display("[%0d] MISS %s measured %s limit %0d", tb_cycle, key, measured, limit);
  endfunction

  static function void note(string text);
    notes++;
    $display("[%0d] %s", tb_cycle, text);
  endfunction

  static function void clear();
    errors = 0;
    first_reason = "";
    missed.delete();
  endfunction

  // the figure keys of the misses, in the order first missed
  static function string missed_keys();
    string keys = "";
    foreach (missed[i]) keys = {keys, i == 0 ? "" : " ", missed[i]};
    return keys;
  endfunction
endclass
