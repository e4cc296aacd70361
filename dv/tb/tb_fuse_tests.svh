// ============================================================================
// tb_fuse_tests.svh : fuse controller tests at the top level
// ============================================================================

class tb_fuse_tests extends tb_mem_tests;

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
