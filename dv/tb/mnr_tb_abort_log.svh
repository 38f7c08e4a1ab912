// Abort arrivals at the receive units

class mnr_tb_abort_log;
  typedef struct {
    string unit;
    longint unsigned cycle;
    bit start;
    bit arrival;
    bit abort;
    bit busy;
    bit report;
    bit ready;
  } event_t;

  static event_t events[$];

  static function void clear();
    events.delete();
  endfunction

  static function void record(string unit, longint unsigned cycle, bit start, bit arrival,
                              bit aborted, bit busy, bit report, bit ready);
    event_t entry;
    entry.unit = unit;
    entry.cycle = cycle;
    entry.start = start;
    entry.arrival = arrival;
    entry.abort = aborted;
    entry.busy = busy;
    entry.report = report;
    entry.ready = ready;
    events.push_back(entry);
  endfunction

  // Find the first abort that reached a unit, or return 0
  static function bit first_abort(string unit, output event_t found);
    foreach (events[index])
    if (events[index].unit == unit && events[index].abort) begin
      found = events[index];
      return 1;
    end
    return 0;
  endfunction

  // Collect the clocks of one kind of event of a unit
  static function void clocks(string unit, string kind, ref longint unsigned found[$]);
    found.delete();
    foreach (events[index]) begin
      event_t entry = events[index];
      if (entry.unit != unit) continue;
      if ((kind == "start" && entry.start) || (kind == "arrival" && entry.arrival) ||
          (kind == "abort" && entry.abort) || (kind == "report" && entry.report) ||
          (kind == "ready" && entry.ready))
        found.push_back(entry.cycle);
    end
  endfunction
endclass
