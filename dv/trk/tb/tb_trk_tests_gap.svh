// =============================================================================
// tb_trk_tests_gap.svh : tests of untested tracking bank cases
// =============================================================================

class trk_tests_gap extends trk_tests_mut;

  task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask

endclass
