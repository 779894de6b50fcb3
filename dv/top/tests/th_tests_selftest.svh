// =============================================================================
// th_tests_selftest.svh : injected faults the model checks must report
// =============================================================================

  localparam line_addr_t SELFTEST_BASE      = 42'h0090_0000;
  localparam int         SELFTEST_READ_BIT  = 77;
  localparam int         SELFTEST_IMAGE_BIT = 200;

  int selftest_errors = 0;
  bit selftest_fault;

  function automatic void selftest_check(logic ok, string msg);
    if (!ok) begin
      selftest_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  function automatic logic has_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Counting and clearing the reports
  // ---------------------------------------------------------------------------

  // The same stimulus runs with and without +INJECT_FAULT. Failed checks are
  // counted from the first cycle, so a fault cannot end the run before the
  // test has compared the counts.
  task automatic selftest_start();
    checks_counted = 1'b1;
    selftest_fault = $test$plusargs("INJECT_FAULT");
    if (selftest_fault) $display("%s: fault injected", test_name);
    else $display("%s: no fault injected", test_name);
    wait_first_credit();
  endtask

  // Each of the three checks must report exactly its expected count, and an
  // assertion must have failed exactly when its count is nonzero.
  task automatic selftest_counts(int read_errors, int swmr_breaks, int image_breaks);
    $display("%s: model errors %0d (a_model failed on %0d cycles), SWMR breaks %0d (a_swmr failed on %0d cycles), image failures %0d",
             test_name, model_errors, u_check.model_fired, swmr_errors, u_check.swmr_fired,
             u_check.image_errors);
    selftest_check(model_errors == read_errors,
                   $sformatf("%0d model errors, expected %0d", model_errors, read_errors));
    selftest_check(swmr_errors == swmr_breaks,
                   $sformatf("%0d SWMR breaks, expected %0d", swmr_errors, swmr_breaks));
    selftest_check(u_check.image_errors == image_breaks,
                   $sformatf("%0d image failures, expected %0d", u_check.image_errors, image_breaks));
    selftest_check((u_check.model_fired > 0) == (read_errors > 0),
                   $sformatf("a_model failed on %0d cycles", u_check.model_fired));
    selftest_check((u_check.swmr_fired > 0) == (swmr_breaks > 0),
                   $sformatf("a_swmr failed on %0d cycles", u_check.swmr_fired));
  endtask

  // The expected reports are cleared and the checks stop on failure again,
  // so the end of the test finds nothing left and checks as every test does.
  task automatic selftest_finish();
    model_errors           = 0;
    last_error             = "";
    swmr_errors            = 0;
    swmr_message           = "";
    u_check.image_errors   = 0;
    u_check.image_message  = "";

    // Both assertions must sample the cleared counts before they stop the
    // run again, which takes up to two clock edges.
    repeat (2) @(posedge clk);
    checks_counted = 1'b0;
    if (selftest_errors != 0) $fatal(1, "%s: %0d check(s) failed", test_name, selftest_errors);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Three clusters read an untouched line in turn. With the fault, cluster 2
  // hands the model its CompData with one bit flipped and keeps the line as
  // received, so only the read check can see it.
  task automatic test_selftest_read_data();
    line_addr_t x;
    x = SELFTEST_BASE + 1;
    selftest_start();
    if (selftest_fault) u_cluster.flip_next_read(2, x, SELFTEST_READ_BIT);
    run_wait(1, CMD_READ_SHARED, x);
    run_wait(2, CMD_READ_SHARED, x);
    run_wait(3, CMD_READ_SHARED, x);
    expect_state(2, x, CS_SC);
    expect_state(3, x, CS_SC);

    selftest_check(reads_checked == 3, $sformatf("%0d reads checked, expected 3", reads_checked));
    selftest_check(u_cluster.faults_applied == int'(selftest_fault),
                   $sformatf("%0d faults applied", u_cluster.faults_applied));
    selftest_counts(int'(selftest_fault), 0, 0);
    if (selftest_fault) begin
      selftest_check(has_text(last_error, $sformatf("cluster 2 read %h (", x)),
                     $sformatf("report names another read: %s", last_error));
      selftest_check(has_text(last_error, $sformatf("matches no version in its window, latest %h",
                                                    initial_line(x))),
                     $sformatf("report gives another latest line: %s", last_error));
    end
    selftest_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Single writer, multiple readers
  // ---------------------------------------------------------------------------

  // Cluster 4 holds a line UC and cluster 5 asks for it with ReadUnique. With
  // the fault, cluster 4 answers its snoop with I but keeps the UC copy.
  task automatic test_selftest_swmr();
    line_addr_t x;
    x = SELFTEST_BASE + 2;
    selftest_start();
    run_wait(4, CMD_READ_UNIQUE, x);
    expect_state(4, x, CS_UC);
    if (selftest_fault) u_cluster.keep_next_unique(4, x);
    run_wait(5, CMD_READ_UNIQUE, x);
    expect_state(5, x, CS_UC);
    expect_state(4, x, selftest_fault ? CS_UC : CS_I);

    selftest_check(u_cluster.faults_applied == int'(selftest_fault),
                   $sformatf("%0d faults applied", u_cluster.faults_applied));
    selftest_counts(0, int'(selftest_fault), 0);
    if (selftest_fault)
      selftest_check(swmr_message == $sformatf(
                     "line %h: 2 copies, 2 unique, 0 dirty after cluster 5 went UC", x),
                     $sformatf("report: %s", swmr_message));
    selftest_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Final memory image
  // ---------------------------------------------------------------------------

  // Line x is written down by a WriteUniqueFull, which does not allocate, and
  // line y is left clean in the SLC by a WriteEvictFull. With the fault, the
  // subordinate shows the checker line x with one bit flipped.
  task automatic test_selftest_image();
    line_addr_t x;
    line_addr_t y;
    line_t      flipped;
    int         way;
    logic       dirty;
    x = SELFTEST_BASE + 3;
    y = SELFTEST_BASE + 4;
    selftest_start();
    run_wait(6, CMD_WRITE_UNIQUE_FULL, x);
    make_slc_clean(7, y);
    repeat (1000) @(posedge clk);
    way = u_check.slc_way(x, dirty);
    selftest_check(way < 0, "line x allocated in the SLC");
    way = u_check.slc_way(y, dirty);
    selftest_check(way >= 0 && !dirty, "line y not clean in the SLC");

    if (selftest_fault) u_sub.flip_peek(x, SELFTEST_IMAGE_BIT);
    u_check.check_memory_image();
    u_sub.flip_peek(x, -1);
    selftest_check(u_check.image_lines == 2 && u_check.image_slc_lines == 1,
                   $sformatf("image over %0d lines (%0d in the SLC), expected 2 (1)",
                             u_check.image_lines, u_check.image_slc_lines));
    selftest_counts(0, 0, int'(selftest_fault));
    if (selftest_fault) begin
      flipped = current_data(x);
      flipped[SELFTEST_IMAGE_BIT] = !flipped[SELFTEST_IMAGE_BIT];
      selftest_check(u_check.image_message == $sformatf(
                     "final memory image: memory line %h differs from the model", x),
                     $sformatf("report: %s", u_check.image_message));
      selftest_check(u_check.image_line == x && u_check.image_held == flipped,
                     $sformatf("report gives line %h holding %h", u_check.image_line,
                               u_check.image_held));
    end
    selftest_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("selftest_read_data"); test_selftest_read_data(); end
  initial begin select_test("selftest_swmr");      test_selftest_swmr();      end
  initial begin select_test("selftest_image");     test_selftest_image();     end
