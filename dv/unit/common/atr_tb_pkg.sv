// Check counters and the closing report shared by the unit testbenches.
package atr_tb_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned max_messages = 20;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= max_messages) begin
        $display("FAIL %s", what);
      end
    end
  endfunction

  // The last line printed is the count, so the runner reads it before any $fatal text.
  task automatic report();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  endtask

  task automatic watchdog_expired(string name, int unsigned cycles);
    failed++;
    $display("FAIL %s: watchdog expired after %0d cycles", name, cycles);
    report();
  endtask

endpackage
