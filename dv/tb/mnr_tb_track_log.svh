// Tracking loads seen at the front

class mnr_tb_track_log;
  typedef struct {
    longint unsigned cycle;
    bit carrier_load;
    bit clock_load;
    logic signed [31:0] carrier_rate;
    logic signed [31:0] clock_rate;
  } load_t;

  // Offsets added to every acquisition rate load, from +acq_carrier_offset and +acq_clock_offset
  static int carrier_offset = 0;
  static int clock_offset = 0;
  static int forced_loads = 0;

  static load_t loads[$];
  static longint unsigned lock_losses[$];

  static function void clear();
    loads.delete();
    lock_losses.delete();
  endfunction

  static function void record(longint unsigned cycle, bit carrier_load, bit clock_load,
                              logic signed [31:0] carrier_rate, logic signed [31:0] clock_rate);
    load_t entry;
    entry.cycle = cycle;
    entry.carrier_load = carrier_load;
    entry.clock_load = clock_load;
    entry.carrier_rate = carrier_rate;
    entry.clock_rate = clock_rate;
    loads.push_back(entry);
  endfunction
endclass
