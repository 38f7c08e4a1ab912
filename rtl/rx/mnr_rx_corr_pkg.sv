// Correlator delay line shape

package mnr_rx_corr_pkg;

  import mnr_pkg::*;

  // Clocks a sample waits in the delay line before its window is complete
  function automatic int group_of_length(int length);
    return (SAMPLES_PER_ELEMENT * (length - 1) + NUM_LANES - 1) / NUM_LANES;
  endfunction

  localparam int CORR_GROUPS = group_of_length(CODE_LEN_MAX) + 1;
  localparam int CORR_TREE_STAGES = 4;
  localparam int CORR_GROUP_WIDTH = $clog2(CORR_GROUPS);

  // True where some legal code length inserts new samples
  function automatic bit is_insertion_group(int group);
    for (int length = CODE_LEN_MIN; length <= CODE_LEN_MAX; length++) begin
      if (group_of_length(length) == group) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Code length that inserts at an insertion group
  // The insertion group grows by at least two per length, so each insertion
  // group belongs to exactly one length.
  function automatic int length_of_group(int group);
    for (int length = CODE_LEN_MIN; length <= CODE_LEN_MAX; length++) begin
      if (group_of_length(length) == group) return length;
    end
    return 0;
  endfunction

  // Shortest code length whose insertion group is at or above a group
  function automatic int shortest_length_reaching(int group);
    for (int length = CODE_LEN_MIN; length <= CODE_LEN_MAX; length++) begin
      if (group_of_length(length) >= group) return length;
    end
    return CODE_LEN_MAX + 1;
  endfunction

  // Tabulate the insertion group of every length
  // Index this table in logic instead of calling the functions above, because
  // the simulator runs a call that holds a loop again on every clock.
  function automatic logic [CODE_LEN_MAX:0][CORR_GROUP_WIDTH-1:0] insertion_group_table();
    logic [CODE_LEN_MAX:0][CORR_GROUP_WIDTH-1:0] groups;
    groups = '0;
    for (int length = CODE_LEN_MIN; length <= CODE_LEN_MAX; length++) begin
      groups[length] = CORR_GROUP_WIDTH'(group_of_length(length));
    end
    return groups;
  endfunction

  localparam logic [CODE_LEN_MAX:0][CORR_GROUP_WIDTH-1:0] INSERTION_GROUP = insertion_group_table();

endpackage
