// =============================================================================
// th_tests_flow.svh : flow tests with sequence checks
// =============================================================================

  task automatic run_flow_test(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
