// ============================================================================
// tb_guard_tests.svh : reset, handover and guard tests at the top level
// ============================================================================

class tb_guard_tests extends tb_fuse_tests;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask

endclass
