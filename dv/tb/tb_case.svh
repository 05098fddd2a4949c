class tb_case;
  string path;
  int unsigned layers, antennas, prbs, allocs;
  bit have_params;

  // model settings and their defaults
  int unsigned latency_min = 150;
  int unsigned latency_max = 400;
  int unsigned wready_percent = 90;
  int unsigned awready_percent = 70;
  int unsigned arready_percent = 75;
  int unsigned b_latency_min = 2;
  int unsigned b_latency_max = 40;
  longint unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  bit reseed_at_reset;  // memory models and host restart their random streams at a hard reset

  tb_record host[$];
  tb_record faults[$];  // SLVERR, DECERR, HANG, WSLVERR
  tb_record late[$];  // M records of F LATE groups, value holds the cycle
  tb_record writes[$];  // E W
  tb_record contents[$];  // E B, E M, E T, E Z
  tb_record hits[$];  // E HITS
  longint unsigned cycle_limit;
  bit have_cycle_limit;
  longint unsigned deadline_reports;  // reports that must meet the deadline rule
  bit have_deadline_reports;
  longint signed deadline_lag_low;  // every lag in this range must be seen once at least
  longint signed deadline_lag_high;
  bit have_deadline_lags;

  int unsigned errors;
  local int unsigned line_number;
  local bit in_late;
  local longint unsigned late_cycle;

  // TOKENS AND NUMBERS
  local function void split(string text, ref string words[$]);
    int start = -1;
    int stop = text.len();
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == "#") begin
        stop = i;
        break;
      end
    end
    for (int i = 0; i <= stop; i++) begin
      byte character = (i == stop) ? " " : text.getc(i);
      bit blank = character == " " || character == "\t" || character == "\n" || character == "\r";
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        words.push_back(text.substr(start, i - 1));
        start = -1;
      end
    end
  endfunction

  local function int nibble(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  local function bit hex(string word, output longint unsigned value);
    value = 0;
    if (word.len() == 0 || word.len() > 16) return 0;
    for (int i = 0; i < word.len(); i++) begin
      int digit = nibble(word.getc(i));
      if (digit < 0) return 0;
      value = (value << 4) | longint'(digit);
    end
    return 1;
  endfunction

  local function bit decimal(string word, output longint unsigned value);
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 0;
    for (int i = 0; i < word.len(); i++) begin
      byte character = word.getc(i);
      if (character < "0" || character > "9") return 0;
      value = value * 10 + longint'(character - "0");
    end
    return 1;
  endfunction

  local function bit signed_decimal(string word, output longint signed value);
    longint unsigned magnitude;
    bit negative = word.len() > 1 && word.getc(0) == "-";
    value = 0;
    if (!decimal(negative ? word.substr(1, word.len() - 1) : word, magnitude)) return 0;
    value = negative ? -longint'(magnitude) : longint'(magnitude);
    return 1;
  endfunction

  local function bit byte_string(string word, ref byte unsigned bytes[$]);
    bytes.delete();
    if (word.len() == 0 || word.len() % 2 != 0 || word.len() > 512) return 0;
    for (int i = 0; i < word.len(); i += 2) begin
      int high = nibble(word.getc(i));
      int low = nibble(word.getc(i + 1));
      if (high < 0 || low < 0) return 0;
      bytes.push_back(byte'(high * 16 + low));
    end
    return 1;
  endfunction

  local function void reject(string text, string why);
    errors++;
    $display("CASE ERROR %s:%0d: %s: '%s'", path, line_number, why, text);
  endfunction

  // RECORDS
  local function bit parse(string text, string words[$], tb_memory memory);
    tb_record record = new;
    longint unsigned a, b, c;
    record.line = line_number;

    case (words[0])
      "P": begin
        if (words.size() != 5 || !decimal(words[1], a) || !decimal(words[2], b)) return 0;
        layers = a;
        antennas = b;
        if (!decimal(words[3], a) || !decimal(words[4], b)) return 0;
        prbs = a;
        allocs = b;
        have_params = 1;
      end

      "C": begin
        if (words.size() < 3) return 0;
        case (words[1])
          "LAT": begin
            if (words.size() != 4 || !decimal(words[2], a) || !decimal(words[3], b) || a > b)
              return 0;
            latency_min = a;
            latency_max = b;
          end
          "WREADY": begin
            if (words.size() != 3 || !decimal(words[2], a) || a == 0 || a > 100) return 0;
            wready_percent = a;
          end
          "AWREADY": begin
            if (words.size() != 3 || !decimal(words[2], a) || a == 0 || a > 100) return 0;
            awready_percent = a;
          end
          "ARREADY": begin
            if (words.size() != 3 || !decimal(words[2], a) || a == 0 || a > 100) return 0;
            arready_percent = a;
          end
          "BLAT": begin
            if (words.size() != 4 || !decimal(words[2], a) || !decimal(words[3], b) || a > b)
              return 0;
            b_latency_min = a;
            b_latency_max = b;
          end
          "SEED": begin
            if (words.size() != 3 || !decimal(words[2], a)) return 0;
            seed = a;
          end
          "RESEED": begin
            if (words.size() != 3 || !decimal(words[2], a) || a > 1) return 0;
            reseed_at_reset = a != 0;
          end
          "MAXCYCLES": begin
            if (words.size() != 3 || !decimal(words[2], a)) return 0;
            max_cycles = a;
          end
          default: return 0;
        endcase
      end

      "M": begin
        if (words.size() != 3 || !hex(words[1], a) || !byte_string(words[2], record.bytes)) return 0;
        record.kind = "M";
        record.address = a;
        record.value = late_cycle;
        if (in_late) late.push_back(record);
        else memory.write_block(a, record.bytes);
      end

      "F": begin
        if (words.size() < 2) return 0;
        record.kind = {"F ", words[1]};
        case (words[1])
          "SLVERR", "DECERR", "HANG": begin
            if (words.size() != 4 || !(words[2] inside {"a", "b", "c"}) || !hex(words[3], a))
              return 0;
            record.port = words[2];
            record.address = a;
            faults.push_back(record);
          end
          "WSLVERR": begin
            if (words.size() != 3 || !hex(words[2], a)) return 0;
            record.address = a;
            faults.push_back(record);
          end
          "LATE": begin
            if (words.size() != 3 || !decimal(words[2], a) || in_late) return 0;
            late_cycle = a;
            in_late = 1;
          end
          "ENDLATE": begin
            if (words.size() != 2 || !in_late) return 0;
            in_late = 0;
          end
          default: return 0;
        endcase
      end

      "H": begin
        if (words.size() < 2) return 0;
        record.kind = {"H ", words[1]};
        case (words[1])
          "W": begin
            if (words.size() != 4 || !hex(words[2], a) || !hex(words[3], b)) return 0;
            record.address = a;
            record.value = b;
            record.mask = 'hF;
          end
          "WS": begin
            if (words.size() != 5 || !hex(words[2], a) || !hex(words[3], b) || !hex(words[4], c))
              return 0;
            record.address = a;
            record.value = b;
            record.mask = c;
          end
          "R": begin
            if (words.size() != 5 || !hex(words[2], a) || !hex(words[3], b) || !hex(words[4], c))
              return 0;
            record.address = a;
            record.value = b;
            record.mask = c;
          end
          "RW": begin
            longint unsigned d;
            if (words.size() != 6 || !hex(words[2], a) || !hex(words[3], b) || !hex(words[4], c)
                || !hex(words[5], d))
              return 0;
            record.address = a;
            record.value = b;
            record.count = c;  // expected value of the read
            record.mask = d;
          end
          "SET_DEADLINE": begin
            longint signed lag;
            if (words.size() != 6 || !hex(words[2], a) || !decimal(words[3], b)
                || !decimal(words[4], c) || !signed_decimal(words[5], lag))
              return 0;
            record.address = a;
            record.mask = b;  // ring index
            record.count = c;  // allocation index
            record.value = longint'(lag);
          end
          "WAIT_CQ", "WAIT_TAIL", "DELAY", "SOFT_RESET_RING", "SOFT_RESET_HELD": begin
            if (words.size() != 3 || !decimal(words[2], a)) return 0;
            record.count = a;
          end
          "SOFT_RESET", "HARD_RESET", "CYCLE", "END": begin
            if (words.size() != 2) return 0;
          end
          default: return 0;
        endcase
        host.push_back(record);
      end

      "E": begin
        if (words.size() < 3) return 0;
        record.kind = {"E ", words[1]};
        case (words[1])
          "W", "Z": begin
            if (words.size() != 4 || !hex(words[2], a) || !decimal(words[3], b) || b == 0) return 0;
            record.address = a;
            record.count = b;
            if (words[1] == "W") writes.push_back(record);
            else contents.push_back(record);
          end
          "B": begin
            if (words.size() != 4 || !hex(words[2], a) || !byte_string(words[3], record.bytes))
              return 0;
            record.address = a;
            contents.push_back(record);
          end
          "M": begin
            if (words.size() != 5 || !hex(words[2], a) || !byte_string(words[3], record.bytes)
                || !byte_string(words[4], record.masks) || record.masks.size() != record.bytes.size())
              return 0;
            record.address = a;
            contents.push_back(record);
          end
          "T": begin
            if (words.size() != 5 || !hex(words[2], a) || !decimal(words[3], b)
                || !byte_string(words[4], record.bytes))
              return 0;
            record.address = a;
            record.value = b;
            contents.push_back(record);
          end
          "CYCLES": begin
            if (words.size() != 3 || !decimal(words[2], a)) return 0;
            cycle_limit = a;
            have_cycle_limit = 1;
          end
          "DEADLINE_LAGS": begin
            longint signed low, high;
            if (words.size() != 4 || !signed_decimal(words[2], low) || !signed_decimal(words[3], high)
                || low > high)
              return 0;
            deadline_lag_low = low;
            deadline_lag_high = high;
            have_deadline_lags = 1;
          end
          "DEADLINE_REPORTS": begin
            if (words.size() != 3 || !decimal(words[2], a)) return 0;
            deadline_reports = a;
            have_deadline_reports = 1;
          end
          "HITS": begin
            if (words.size() != 5 || !(words[2] inside {"a", "b", "c"}) || !hex(words[3], a)
                || !decimal(words[4], b))
              return 0;
            record.port = words[2];
            record.address = a;
            record.count = b;
            hits.push_back(record);
          end
          default: return 0;
        endcase
      end

      default: return 0;
    endcase
    return 1;
  endfunction

  function bit load(string file_path, tb_memory memory);
    int handle;
    string text;
    string words[$];
    path = file_path;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      errors++;
      $display("CASE ERROR cannot open case file '%s'", path);
      return 0;
    end
    line_number = 0;
    while ($fgets(text, handle)) begin
      line_number++;
      split(text, words);
      if (words.size() == 0) continue;
      if (line_number > 0 && !have_params && words[0] != "P")
        reject(text, "the first record must be P");
      else if (!parse(text, words, memory)) reject(text, "record not understood");
    end
    $fclose(handle);
    if (in_late) begin
      errors++;
      $display("CASE ERROR %s: F LATE without F ENDLATE", path);
    end
    if (!have_params) begin
      errors++;
      $display("CASE ERROR %s: no P record", path);
    end
    return errors == 0;
  endfunction

  // FAULT LOOKUP
  // Response of a read burst on port ("a", "b" or "c") covering [low, high). The count of a
  // read fault record holds the bursts that hit it.
  function void read_fault(string port, longint unsigned low, longint unsigned high,
                           output bit [1:0] response, output bit hang);
    response = 2'b00;
    hang = 0;
    foreach (faults[i]) begin
      if (faults[i].port != port || faults[i].address < low || faults[i].address >= high) continue;
      faults[i].count++;
      case (faults[i].kind)
        "F SLVERR": response = 2'b10;
        "F DECERR": response = 2'b11;
        "F HANG": hang = 1;
        default: ;
      endcase
    end
  endfunction

  // Every read fault with the bursts that hit it, and each E HITS against them
  function void check_hits();
    foreach (faults[i]) begin
      string kind = faults[i].kind.substr(2, faults[i].kind.len() - 1);
      if (faults[i].port == "") continue;
      $display("MEASURE fault_hits %s %s %0h %0d", kind, faults[i].port, faults[i].address,
               faults[i].count);
    end
    foreach (hits[i]) begin
      longint unsigned seen = 0;
      bit found = 0;
      foreach (faults[j]) begin
        if (faults[j].port != hits[i].port || faults[j].address != hits[i].address) continue;
        seen += faults[j].count;
        found = 1;
      end
      if (!found)
        tb_error($sformatf("E HITS at line %0d: no read fault at %s %0h", hits[i].line,
                           hits[i].port, hits[i].address));
      else if (seen != hits[i].count)
        tb_error($sformatf("E HITS at line %0d: %0d read bursts hit %s %0h, expected %0d",
                           hits[i].line, seen, hits[i].port, hits[i].address, hits[i].count));
    end
  endfunction

  function bit write_fault(longint unsigned low, longint unsigned high);
    foreach (faults[i]) begin
      if (faults[i].kind == "F WSLVERR" && faults[i].address >= low && faults[i].address < high)
        return 1;
    end
    return 0;
  endfunction
endclass
