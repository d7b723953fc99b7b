// =============================================================================
// tb_trk_tests_cov.svh : coverage tests of the tracking bank
// =============================================================================

class trk_tests_cov extends trk_tests_err;

  task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask

endclass
