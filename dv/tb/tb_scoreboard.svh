class tb_scoreboard;
  // Counts are kept per 64-byte line as masks. Only bytes covered or written more than
  // once get an entry of their own.
  local bit [63:0] expected[longint unsigned];
  local int unsigned expected_extra[longint unsigned];
  local bit [63:0] written[longint unsigned];
  local int unsigned written_extra[longint unsigned];
  local longint unsigned response_cycle[longint unsigned];  // last B response per line

  int unsigned outside_bytes;
  int unsigned repeated_bytes;
  longint unsigned bytes_written;

  // EXPECTATIONS
  function void expect_range(longint unsigned address, longint unsigned length);
    for (longint unsigned byte_address = address; byte_address < address + length;
         byte_address++) begin
      longint unsigned key = byte_address >> 6;
      int unsigned bit_index = int'(byte_address & 63);
      bit [63:0] mask = '0;
      if (expected.exists(key)) mask = expected[key];
      if (mask[bit_index]) begin
        if (expected_extra.exists(byte_address)) expected_extra[byte_address]++;
        else expected_extra[byte_address] = 1;
      end else begin
        mask[bit_index] = 1'b1;
        expected[key] = mask;
      end
    end
  endfunction

  function int unsigned expected_count(longint unsigned byte_address);
    longint unsigned key = byte_address >> 6;
    bit [63:0] mask = '0;
    if (expected.exists(key)) mask = expected[key];
    if (!mask[byte_address & 63]) return 0;
    return 1 + (expected_extra.exists(byte_address) ? expected_extra[byte_address] : 0);
  endfunction

  function int unsigned written_count(longint unsigned byte_address);
    longint unsigned key = byte_address >> 6;
    bit [63:0] mask = '0;
    if (written.exists(key)) mask = written[key];
    if (!mask[byte_address & 63]) return 0;
    return 1 + (written_extra.exists(byte_address) ? written_extra[byte_address] : 0);
  endfunction

  // WRITES
  // Called for every accepted write beat; the beat lies inside one line.
  function void write(longint unsigned address, bit [63:0] strobe, int unsigned bytes);
    longint unsigned key = address >> 6;
    int unsigned offset = int'(address & 63);
    bit [63:0] incoming = '0;
    bit [63:0] allowed = '0;
    bit [63:0] seen = '0;
    for (int unsigned i = 0; i < bytes; i++) incoming[offset + i] = strobe[i];
    if (incoming == 0) return;
    if (expected.exists(key)) allowed = expected[key];
    if (written.exists(key)) seen = written[key];
    bytes_written += $countones(incoming);

    // fast path: first write of expected bytes
    if ((incoming & ~allowed) == 0 && (incoming & seen) == 0) begin
      written[key] = seen | incoming;
      return;
    end

    for (int unsigned i = 0; i < 64; i++) begin
      longint unsigned byte_address = (key << 6) + i;
      if (!incoming[i]) continue;
      if (!allowed[i]) begin
        outside_bytes++;
        tb_error($sformatf("write outside every E W range at %010h", byte_address));
      end
      if (seen[i]) begin
        int unsigned count = written_count(byte_address) + 1;
        if (written_extra.exists(byte_address)) written_extra[byte_address]++;
        else written_extra[byte_address] = 1;
        if (allowed[i] && count > expected_count(byte_address)) begin
          repeated_bytes++;
          tb_error($sformatf("byte %010h written %0d times, expected %0d", byte_address,
                                     count, expected_count(byte_address)));
        end
      end
      seen[i] = 1'b1;
    end
    written[key] = seen;
  endfunction

  function void response(longint unsigned address, longint unsigned length,
                         longint unsigned cycle);
    for (longint unsigned key = address >> 6; key <= (address + length - 1) >> 6; key++)
      response_cycle[key] = cycle;
  endfunction

  function longint unsigned response_cycle_of(longint unsigned address);
    if (!response_cycle.exists(address >> 6)) return 0;
    return response_cycle[address >> 6];
  endfunction

  function bit range_written(longint unsigned address, longint unsigned length);
    for (longint unsigned i = 0; i < length; i++)
      if (written_count(address + i) == 0) return 0;
    return 1;
  endfunction

  // A reset starts a new run; bytes written before it no longer count.
  function void forget_writes();
    written.delete();
    written_extra.delete();
    response_cycle.delete();
  endfunction

  // FINAL CHECKS
  function void check_ranges(tb_record ranges[$]);
    foreach (ranges[r]) begin
      longint unsigned good = 0;
      longint unsigned missing = 0;
      longint unsigned extra = 0;
      for (longint unsigned i = 0; i < ranges[r].count; i++) begin
        longint unsigned byte_address = ranges[r].address + i;
        int unsigned want = expected_count(byte_address);
        int unsigned seen = written_count(byte_address);
        if (seen == want) good++;
        else if (seen < want) begin
          missing++;
          tb_error($sformatf("byte %010h written %0d times, expected %0d", byte_address,
                                     seen, want));
        end else extra++;
      end
      $display("RANGE %010h %0d bytes: %0d exact, %0d short, %0d over (line %0d)",
               ranges[r].address, ranges[r].count, good, missing, extra, ranges[r].line);
    end
  endfunction

  function void check_contents(tb_record checks[$], tb_memory memory);
    foreach (checks[r]) begin
      int unsigned bad = 0;
      case (checks[r].kind)
        "E B":
        foreach (checks[r].bytes[i]) begin
          byte unsigned seen = memory.read_byte(checks[r].address + i);
          if (seen != checks[r].bytes[i]) begin
            bad++;
            tb_error($sformatf("E B at %010h: expected %02h, seen %02h",
                                       checks[r].address + i, checks[r].bytes[i], seen));
          end
        end
        "E M":
        foreach (checks[r].bytes[i]) begin
          byte unsigned seen = memory.read_byte(checks[r].address + i);
          byte unsigned mask = checks[r].masks[i];
          if ((seen & mask) != (checks[r].bytes[i] & mask)) begin
            bad++;
            tb_error($sformatf("E M at %010h: expected %02h under mask %02h, seen %02h",
                               checks[r].address + i, checks[r].bytes[i], mask, seen));
          end
        end
        "E T":
        foreach (checks[r].bytes[i]) begin
          byte seen = byte'(memory.read_byte(checks[r].address + i));
          byte want = byte'(checks[r].bytes[i]);
          int difference = int'(seen) - int'(want);
          if (difference > int'(checks[r].value) || -difference > int'(checks[r].value)) begin
            bad++;
            tb_error($sformatf("E T at %010h: expected %0d +-%0d, seen %0d",
                                       checks[r].address + i, want, checks[r].value, seen));
          end
        end
        "E Z":
        for (longint unsigned i = 0; i < checks[r].count; i++) begin
          byte unsigned seen = memory.read_byte(checks[r].address + i);
          if (seen != 0) begin
            bad++;
            tb_error($sformatf("E Z at %010h: expected 00, seen %02h",
                                       checks[r].address + i, seen));
          end
        end
        default: ;
      endcase
      if (bad != 0) begin
        string want = "";
        string seen = "";
        for (int unsigned i = 0; i < 32 && i < checks[r].bytes.size(); i++) begin
          want = {want, $sformatf("%02h", checks[r].bytes[i])};
          seen = {seen, $sformatf("%02h", memory.read_byte(checks[r].address + i))};
        end
        $display("CONTENTS %s at %010h (line %0d): %0d bytes differ", checks[r].kind,
                 checks[r].address, checks[r].line, bad);
        if (checks[r].kind != "E Z") $display("  expected %s\n  seen     %s", want, seen);
      end
    end
  endfunction
endclass
