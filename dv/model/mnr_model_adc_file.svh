// ADC stimulus file reader

class mnr_model_adc_file;

  string fields[string];
  mnr_model_adc_clock_t clocks[$];
  string error;

  // Split the header into key=value fields
  function bit parse_header(string line);
    int start = 0;
    if (line.len() < 10 || line.substr(0, 8) != "# mnr_adc") begin
      error = "missing '# mnr_adc' header";
      return 0;
    end
    for (int n = 0; n <= line.len(); n++) begin
      if (n == line.len() || line[n] == " " || line[n] == "\n") begin
        if (n > start) begin
          string token = line.substr(start, n - 1);
          for (int e = 0; e < token.len(); e++) begin
            if (token[e] == "=") begin
              fields[token.substr(0, e-1)] = token.substr(e + 1, token.len() - 1);
              break;
            end
          end
        end
        start = n + 1;
      end
    end
    return 1;
  endfunction

  function bit has(string key);
    return fields.exists(key);
  endfunction

  function string text(string key);
    return fields.exists(key) ? fields[key] : "";
  endfunction

  function longint number(string key);
    longint value = 0;
    string  item = text(key);
    if (item.len() > 2 && item.substr(0, 1) == "0x")
      void'($sscanf(item.substr(2, item.len() - 1), "%h", value));
    else void'($sscanf(item, "%d", value));
    return value;
  endfunction

  // One entry of a comma-separated list of reals
  function real real_value(string key, int index);
    string item = text(key);
    int start = 0;
    int count = 0;
    real value = 0.0;
    for (int n = 0; n <= item.len(); n++) begin
      if (n == item.len() || item[n] == ",") begin
        if (count == index) begin
          void'($sscanf(item.substr(start, n - 1), "%f", value));
          return value;
        end
        count++;
        start = n + 1;
      end
    end
    return value;
  endfunction

  function void code(ref int elements[$]);
    string item = text("code");
    elements.delete();
    for (int n = 0; n < item.len(); n++)
    elements.push_back((item[n] == "+") ? 1 : (item[n] == "-") ? -1 : 0);
  endfunction

  function bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    logic [TIME_WIDTH-1:0] time_base;
    int line_number = 1;
    clocks.delete();
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end
    void'($fgets(line, fd));
    if (!parse_header(line)) begin
      $fclose(fd);
      return 0;
    end
    time_base = TIME_WIDTH'(number("time0"));

    // Read one clock a line
    while ($fgets(
        line, fd
    ) > 0) begin
      mnr_model_adc_clock_t entry;
      logic [95:0] value;
      line_number++;
      if (line.len() < 24 || $sscanf(line, "%h", value) != 1) begin
        error = $sformatf("%s line %0d does not parse", path, line_number);
        $fclose(fd);
        return 0;
      end
      entry.time_base = time_base;
      entry.sample = value;
      clocks.push_back(entry);
      time_base = mnr_model_math::time_add(time_base, UNITS_PER_CLOCK);
    end
    $fclose(fd);
    if (has("clocks") && number("clocks") != clocks.size()) begin
      error =
          $sformatf("%s holds %0d clocks, header says %0d", path, clocks.size(), number("clocks"));
      return 0;
    end
    return 1;
  endfunction

endclass
