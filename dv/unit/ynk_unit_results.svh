// Unit test results

  int passed = 0;
  int failed = 0;

  // Count one test by the errors it added
  task automatic count_test(string name, int test_errors, string detail = "");
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s%s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // The suite runner reads this line. A run cut short counts as one more failure.
  task automatic print_totals(bit cut_short = 1'b0);
    $display("%0d passed, %0d failed", passed, failed + int'(cut_short));
  endtask
