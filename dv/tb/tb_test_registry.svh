// ============================================================================
// tb_test_registry.svh : test name to test group
// ============================================================================

class tb_test_registry;

  // Returns null, with an error logged, for a name that no group owns
  static function tb_test_base create(tb_env env, string name);
    case (name)
      "model_selftest", "basic", "compare", "join_leave", "false_sync_locked",
      "false_sync_relock", "false_sync_every", "reset_mid_frame", "timeout_never",
      "timeout_late", "timeout_late_fall", "overrun", "dr1_packet_w", "dr1_short",
      "dr3_compare_loss", "dr4_last_packet", "dr7_crc", "review_a", "review_b", "review_c",
      "review_d", "bank_errors", "random", "campaign", "efficiency": begin
        tb_scan_tests group = new(env);
        return group;
      end

      "tap_idcode", "tap_sib_paths", "tap_config_scan", "tap_readback", "tap_tck_rates",
      "tap_apb_same_reg", "reset_trst_only", "reset_rst_only", "reset_both": begin
        tb_tap_tests group = new(env);
        return group;
      end

      "tap_rst_pulse_sweep", "tap_rst_pulse_twice", "tap_rst_first_update": begin
        tb_tap_pulse_tests group = new(env);
        return group;
      end

      "src_basic", "src_refetch", "src_errors", "src_4k", "src_reset", "src_mode_switch",
      "src_hold": begin
        tb_src_tests group = new(env);
        return group;
      end

      "mem_smoke", "mem_march", "mem_confirm", "mem_corners", "mem_soft_repair", "mem_reset",
      "mem_campaign": begin
        tb_mem_tests group = new(env);
        return group;
      end

      "spare_row_order": begin
        tb_spare_order_tests group = new(env);
        return group;
      end

      "transparent_keep", "transparent_programs", "transparent_read_first",
      "transparent_faults", "transparent_abort", "transparent_hold", "transparent_intact",
      "transparent_conflicts", "transparent_geometry", "transparent_cycles",
      "destructive_abort", "infield_campaign": begin
        tb_transparent_tests group = new(env);
        return group;
      end

      "fuse_clean", "fuse_single_errors", "fuse_double_one_copy", "fuse_double_both",
      "fuse_blank", "fuse_zero_record", "fuse_weak_bits", "fuse_program_cut", "fuse_merge",
      "fuse_program_again", "fuse_load_reset", "fuse_header_noise", "powerup": begin
        tb_fuse_tests group = new(env);
        return group;
      end

      "fuse_torn_reference", "fuse_torn_header": begin
        tb_torn_tests group = new(env);
        return group;
      end

      "hunt_limit_reached", "hunt_limit_within", "tap_trst_guard", "src_length_refetch",
      "src_abort_irq", "src_handover", "reset_rst_release", "reset_trst_release": begin
        tb_guard_tests group = new(env);
        return group;
      end

      "resp_window_3w2", "resp_window_pmax", "resp_one_packet", "resp_overrun_stream",
      "resp_overrun_compare", "resp_join_3w2", "resp_join_pmax", "resp_short_frames_stall",
      "resp_record_queue_full": begin
        tb_resp_tests group = new(env);
        return group;
      end

      "prov_fail_hunt", "hunt_adopt", "irq_set_and_clear", "bank_write_at_accept",
      "clear_with_commit", "record_queue_overflow": begin
        tb_cover_tests group = new(env);
        return group;
      end

      "held_adopt", "held_adopt_same", "held_forged", "held_dropped", "held_bank_write",
      "held_fail_hunt", "held_window", "held_bank_rule", "held_makeup",
      "adopted_window_write", "held_adopt_rounds": begin
        tb_held_tests group = new(env);
        return group;
      end

      "pin_model", "pin_cut_locked", "pin_cut_prov", "pin_cut_sync", "pin_cut_header",
      "pin_cut_stray", "pin_cut_adopt", "pin_cut_noise", "pin_cut_max", "pin_cut_short",
      "pin_cut_after_last", "pin_cut_abort", "pin_limit_beat",
      "pin_timeout_regs", "pin_cut_record_frames": begin
        tb_pin_tests group = new(env);
        return group;
      end

      "compress_modes", "compress_capture", "compress_alternate": begin
        tb_compress_tests group = new(env);
        return group;
      end

      "compress_xmask_join", "compress_faults", "campaign_compress": begin
        tb_compress_fault_tests group = new(env);
        return group;
      end

      "compress_random": begin
        tb_compress_random_tests group = new(env);
        return group;
      end

      "compress_switch": begin
        tb_compress_switch_tests group = new(env);
        return group;
      end

      "xmask_write_clears_valid", "xmask_write_at_accept", "bank_write_in_validation",
      "commit_both_one_refused", "err_node_early_rules": begin
        tb_bank_race_tests group = new(env);
        return group;
      end

      default: begin
        env.log.error($sformatf("unknown test %s", name));
        return null;
      end
    endcase
  endfunction

endclass
