// ib_tcm_pin_log: the record of the TCM macro-input monitors (ib_tcm_pin_monitor, one bound
// into every bank of both TCMs). Each monitor registers itself at time 0 with its instance
// path; it then reports every change of a macro input (request, write enable, address, write
// codeword) that does not happen at a rising edge of its clock, and counts the core's writes
// into its bank at the rising edges. Static: the monitors are modules, the tests classes.
class ib_tcm_pin_log;
  localparam int unsigned MaxReported = 8;
  localparam int unsigned MaxTimes = 100000;

  static string           names[$];
  static bit              is_itcm[$];
  static longint unsigned off_edge[$];
  static longint unsigned core_writes[$];
  static longint unsigned total_off_edge = 0;
  static string           first_error = "";
  static time             change_times[$];  // of every reported change (the first MaxTimes)
  static bit              enabled = 1'b0;  // set by a test that checks the macro inputs
  static time             last_rise = 0;  // the last rising edge of clk_i a monitor saw

  // A new monitor; returns its index.
  static function int unsigned register_bank(string name);
    names.push_back(name);
    is_itcm.push_back(name.len() > 0 && has_text(name, "u_itcm"));
    off_edge.push_back(0);
    core_writes.push_back(0);
    return names.size() - 1;
  endfunction

  static function bit has_text(string s, string part);
    for (int i = 0; i + part.len() <= s.len(); i++) begin
      if (s.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An input of monitor id changed at time now, last_rise being the last rising edge seen.
  static function void note_off_edge(int unsigned id, string input_name, time now, time last_rise);
    if (!enabled) return;
    off_edge[id]++;
    total_off_edge++;
    if (change_times.size() < MaxTimes) change_times.push_back(now);
    if (total_off_edge == 1) begin
      first_error = $sformatf(
        "%s: %s changed at %0t ps, %0t ps after the rising edge of clk_i",
        names[id],
        input_name,
        now,
        now - last_rise
      );
    end
    if (total_off_edge <= 64'(MaxReported)) begin
      $display("[%0t] tcm pins: ERROR %s: %s changed %0t ps after the rising edge", now, names[id],
               input_name, now - last_rise);
    end
  endfunction

  static function void note_core_write(int unsigned id);
    if (enabled) core_writes[id]++;
  endfunction

  // The core's writes counted at the edges, over the banks of one TCM.
  static function longint unsigned writes_of(bit itcm);
    longint unsigned n;
    n = 0;
    foreach (names[i]) if (is_itcm[i] == itcm) n += core_writes[i];
    return n;
  endfunction

  static function int unsigned banks_of(bit itcm);
    int unsigned n;
    n = 0;
    foreach (names[i]) if (is_itcm[i] == itcm) n++;
    return n;
  endfunction
endclass
