// =============================================================================
// tb_trk_tests_mut.svh : tests aimed at deliberate test bugs of the bank
// =============================================================================

class trk_tests_mut extends trk_tests_cov;

  task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask

endclass
