// =============================================================================
// th_tests_model.svh : model counterexample and review-case tests
// =============================================================================

  task automatic run_model_test(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
