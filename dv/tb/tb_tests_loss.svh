// =============================================================================
// tb_tests_loss.svh : implementation loss and signal invariants
// =============================================================================

class tb_tests_loss extends tb_tests_agree;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  virtual task run(string name);
    super.run(name);
  endtask

endclass
