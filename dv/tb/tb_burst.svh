class tb_burst;
  int unsigned id;
  longint unsigned address;
  int unsigned length;  // beats
  int unsigned beat;  // next beat to move
  longint unsigned due;  // cycle of the first beat or of the response
  bit [1:0] response;
  bit hang;
  bit [63:0] error_beats;  // write beats that broke a rule, for the message
endclass
