// =============================================================================
// tb_tests_agree.svh : agreement with the double-precision search
// =============================================================================

class tb_tests_agree extends tb_tests_control;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    super.run(name);
  endtask

endclass
