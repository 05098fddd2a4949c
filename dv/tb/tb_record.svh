class tb_record;
  string kind;  // "H W", "E B", "F SLVERR" and so on
  int unsigned line;
  string port;
  longint unsigned address;
  longint unsigned value;
  longint unsigned mask;
  longint unsigned count;
  byte unsigned bytes[$];
  byte unsigned masks[$];  // E M: the bits of each byte that are compared
endclass
