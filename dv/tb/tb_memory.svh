class tb_memory;
  local bit [511:0] lines[longint unsigned];

  function byte unsigned read_byte(longint unsigned address);
    longint unsigned key = address >> 6;
    bit [511:0] line;
    if (!lines.exists(key)) return 8'h00;
    line = lines[key];
    return line[(address & 63) * 8+:8];
  endfunction

  function void write_byte(longint unsigned address, byte unsigned value);
    longint unsigned key = address >> 6;
    bit [511:0] line = '0;
    if (lines.exists(key)) line = lines[key];
    line[(address & 63) * 8+:8] = value;
    lines[key] = line;
  endfunction

  // A beat never straddles a line because beats are aligned and at most 64 bytes.
  function bit [511:0] read_beat(longint unsigned address);
    longint unsigned key = address >> 6;
    bit [511:0] line = '0;
    if (lines.exists(key)) line = lines[key];
    return line >> ((address & 63) * 8);
  endfunction

  function void write_beat(longint unsigned address, bit [511:0] data, bit [63:0] strobe,
                           int unsigned bytes);
    longint unsigned key = address >> 6;
    int unsigned offset = int'(address & 63);
    bit [511:0] line = '0;
    if (lines.exists(key)) line = lines[key];
    for (int unsigned i = 0; i < bytes; i++) begin
      if (strobe[i]) line[(offset + i) * 8+:8] = data[i * 8+:8];
    end
    lines[key] = line;
  endfunction

  function void write_block(longint unsigned address, const ref byte unsigned bytes[$]);
    int unsigned index = 0;
    while (index < bytes.size()) begin
      longint unsigned key = (address + index) >> 6;
      int unsigned offset = int'((address + index) & 63);
      bit [511:0] line = '0;
      if (lines.exists(key)) line = lines[key];
      while (offset < 64 && index < bytes.size()) begin
        line[offset * 8+:8] = bytes[index];
        offset++;
        index++;
      end
      lines[key] = line;
    end
  endfunction

  function void clear();
    lines.delete();
  endfunction
endclass
