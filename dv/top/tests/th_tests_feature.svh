// =============================================================================
// th_tests_feature.svh : atomic, exclusive, persist and error feature tests
// =============================================================================

  task automatic run_feature_test(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
