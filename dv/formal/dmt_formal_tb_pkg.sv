package dmt_formal_tb_pkg;

  import dmt_formal_pkg::*;

  // chance in percent of each bundle event in a cycle, the rest going to the walk end
  typedef struct {
    int unsigned none;
    int unsigned open;
    int unsigned commit;
    int unsigned abort;
    int unsigned drain_end;
  } event_odds_t;

  // test name, seed and run length from the plusargs
  function automatic string test_start(string default_name, int unsigned default_cycles,
                                       output int unsigned cycles);
    string       test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = default_name;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = default_cycles;
    end
    $display("TEST STARTED %s", test_name);
    return test_name;
  endfunction

  function automatic bundle_event_e draw_event(event_odds_t odds);
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < odds.none) return EVENT_NONE;
    roll -= odds.none;
    if (roll < odds.open) return EVENT_OPEN;
    roll -= odds.open;
    if (roll < odds.commit) return EVENT_COMMIT;
    roll -= odds.commit;
    if (roll < odds.abort) return EVENT_ABORT;
    roll -= odds.abort;
    if (roll < odds.drain_end) return EVENT_DRAIN_END;
    return EVENT_WALK_END;
  endfunction

  function automatic void test_verdict(string test_name, int unsigned failures, logic enough);
    if (failures != 0) begin
      $display("TEST FAILED %s %0d assertion failures", test_name, failures);
    end else if (!enough) begin
      $display("TEST FAILED %s too few events to judge", test_name);
    end else begin
      $display("TEST PASSED %s", test_name);
    end
  endfunction

endpackage
