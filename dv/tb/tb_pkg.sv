package tb_pkg;

  int unsigned error_count;
  int unsigned error_printed;
  int unsigned error_print_limit = 60;

  function automatic void tb_error(string message);
    error_count++;
    if (error_printed < error_print_limit) begin
      $display("ERROR %0t: %s", $time, message);
      error_printed++;
      if (error_printed == error_print_limit) $display("ERROR further messages are counted only");
    end
  endfunction

  `include "tb_random.svh"
  `include "tb_memory.svh"
  `include "tb_record.svh"
  `include "tb_burst.svh"
  `include "tb_case.svh"
  `include "tb_scoreboard.svh"

  // SHARED MODEL STATE
  tb_memory memory;
  tb_case test_case;
  tb_scoreboard scoreboard;
  longint unsigned cycle;  // rising edges since time zero

  // MEASUREMENT POINTS
  bit doorbell_seen;
  longint unsigned doorbell_cycle;  // first RING_HEAD write since the last reset
  bit completion_seen;
  longint unsigned completion_cycle;  // B response of the last completion entry taken
  longint unsigned completion_detect_cycle;

  // Block counter at the first burst of each allocation's report, from the last slot
  // without a deadline, by ring index [15:0] and allocation index [7:0]
  longint unsigned report_issue_counter[bit [23:0]];

  // TRAFFIC IN FLIGHT, FOR THE RESET COVER POINTS
  int unsigned reads_in_flight[string];
  int unsigned write_beats_sent;  // beats of the write burst in progress

endpackage
