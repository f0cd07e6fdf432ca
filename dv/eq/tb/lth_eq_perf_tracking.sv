  task automatic run_perf_tracking(output bit found);
    found = 1;
    case (test_name)
      default: found = 0;
    endcase
  endtask
