  task automatic run_perf_acquisition(output bit found);
    found = 1;
    case (test_name)
      default: found = 0;
    endcase
  endtask
