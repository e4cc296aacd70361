// ============================================================================
// tb_resp_tests.svh : response path tests at the top level
// ============================================================================

class tb_resp_tests extends tb_guard_tests;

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
