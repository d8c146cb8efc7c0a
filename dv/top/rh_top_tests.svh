  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_unsupported_opcodes();
    int opcodes[4] = '{OP_FILTER, OP_PARTITION, OP_SORT, OP_SMJ};
    engine_enable();
    setup_ring(0, 8);
    foreach (opcodes[i]) begin
      longint unsigned param = new_param(64'h1234);
      void'(post_job(0, opcodes[i], JOIN_INNER, param, allocate(4096), 4096, 1'b0, 1'b0, 1'b0,
                     CODE_UNSUPPORTED));
    end
    doorbell(0);
    complete_jobs(4);
    poll_jobs_done(0, 4);
    check_jobs_done();
  endtask

  task automatic run_test(string name);
    case (name)
      "unsupported_opcodes": test_unsupported_opcodes();
      default: error($sformatf("unknown test %s", name));
    endcase
  endtask
