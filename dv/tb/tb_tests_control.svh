// =============================================================================
// tb_tests_control.svh : queue, abort, error and reset tests
// =============================================================================

class tb_tests_control extends tb_tests_search;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    super.run(name);
  endtask

endclass
