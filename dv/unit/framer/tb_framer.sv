// ============================================================================
// tb_framer.sv : framer unit testbench top
// ============================================================================

module tb_framer;

  import sw_pkg::*;
  import tb_framer_pkg::*;
  import tb_framer_tests_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  framer_if vif (.clk(clk));

  sw_framer u_dut (
      .clk         (clk),
      .rst_n       (vif.rst_n),
      .in_valid    (vif.in_valid),
      .in_data     (vif.in_data),
      .pins_cut    (vif.pins_cut),
      .bank        (vif.bank),
      .seq_window  (vif.seq_window),
      .hunt_limit  (vif.hunt_limit),
      .out         (vif.out),
      .accept_valid(vif.accept_valid),
      .accept_bank (vif.accept_bank),
      .in_use      (vif.in_use),
      .locked      (vif.locked),
      .prov        (vif.prov),
      .hunt_expired(vif.hunt_expired),
      .idle        (vif.idle),
      .framed      (vif.framed),
      .framed_late (vif.framed_late),
      .pin_state   (vif.pin_state),
      .events      (vif.events)
  );

  driver  drv;
  monitor mon;
  int     passed;
  int     failed;

  // --------------------------------------------------------------------------
  // Checksum reference
  // --------------------------------------------------------------------------

  // The check value of CRC-32C, and the RTL helpers against the testbench's own
  function automatic int check_crc(rng r);
    byte unsigned        text   [$];
    bit           [31:0] state;
    int                  errors;
    string               digits;
    errors = 0;
    digits = "123456789";
    foreach (digits[i]) text.push_back(digits[i]);
    if (ref_crc::crc32c(text) != 32'hE306_9283) begin
      $display("ERROR [crc_reference] testbench CRC-32C %h", ref_crc::crc32c(text));
      errors++;
    end
    state = SW_CRC32C_INIT;
    foreach (text[i]) state = sw_crc32c_step(state, 32'(text[i]), 8);
    if ((state ^ SW_CRC32C_XOR) != 32'hE306_9283) begin
      $display("ERROR [crc_reference] sw_crc32c_step gives %h", state ^ SW_CRC32C_XOR);
      errors++;
    end
    for (int k = 0; k < 200; k++) begin
      byte unsigned data[$];
      bit    [31:0] word;
      state = SW_CRC32C_INIT;
      for (int w = 0; w < r.range(1, 6); w++) begin
        word  = r.next();
        state = sw_crc32c_step(state, word, 32);
        for (int b = 0; b < 4; b++) data.push_back(word[8*b+:8]);
      end
      if ((state ^ SW_CRC32C_XOR) != ref_crc::crc32c(data)) errors++;
      word = r.next();
      if (sw_hcrc8(word) != ref_crc::hcrc(word)) errors++;
    end
    if (errors != 0) $display("ERROR [crc_reference] %0d mismatches", errors);
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Test runner
  // --------------------------------------------------------------------------

  task automatic report(string name, int errors, string detail = "");
    if (errors == 0) begin
      passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  task automatic run(scenario sc);
    framer_model m;
    scoreboard   sb;
    int          errors;

    sc.build();
    drv.configure(sc.cfg);
    drv.hold_reset(3);
    m = new(sc.cfg, sc.s);
    m.run();
    sb = new(sc.name);
    sb.load(m);
    sb.prefix_only = (sc.after_reset != null);
    mon.sb = sb;
    vif.rst_n = 1'b1;
    drv.play(sc.s);

    if (sc.after_reset != null) begin
      // Reset inside a frame, and a sync word in the first cycle after it
      framer_model m2;
      scoreboard   sb2;
      mon.reset_errors = 0;
      drv.hold_reset(3);
      errors = sb.errors + mon.reset_errors;
      if (mon.reset_errors != 0) $display("ERROR [%s] outputs active in reset", sc.name);
      m2 = new(sc.cfg, sc.after_reset);
      m2.run();
      sb2 = new(sc.name);
      sb2.load(m2);
      mon.sb = sb2;
      vif.rst_n = 1'b1;
      drv.play(sc.after_reset);
      m  = m2;
      sb = sb2;
    end else begin
      errors = 0;
    end

    drv.idle(60);
    sb.finish(m.mode == framer_model::M_LOCKED, m.lock_losses, m.header_rejects, vif.locked,
              vif.in_use);
    sc.check(sb, m);
    mon.sb = null;
    report(sc.name, errors + sb.errors, {"(", sb.summary(), ")"});
  endtask

  // --------------------------------------------------------------------------
  // Test list
  // --------------------------------------------------------------------------

  initial begin
    int unsigned                seed;
    rng                         r;
    sc_clean                    clean;
    sc_hit                      hit;
    sc_seq_jump                 jump;
    sc_false_sync_locked        planted;
    sc_burst_false_sync         burst;
    sc_crc_and_sync             crc_sync;
    sc_false_frame_span         span;
    sc_held_frame               held;
    sc_long_false_frame         long_false;
    sc_held_waiver              held_waiver;
    sc_held_window              held_window;
    sc_held_back_to_back        back_to_back;
    sc_held_gate_reopens        reopens;
    sc_held_gate_hunt           gate_hunt;
    sc_refused_adoption_makeup  makeup;
    sc_window_write_in_adoption window_write;
    sc_sync_in_false_header     inside_header;
    sc_seq_window_edge          edge_case;
    sc_hunt_limit               limit;
    sc_bad_header               bad;
    sc_multi_bit                multi;
    sc_reset_mid_frame          mid_reset;
    sc_quiet_after_reset        quiet_reset;
    sc_random                   random;
    sc_cut                      cut;
    sc_framed                   framed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_framer: W=%0d seed=%0d", BUS_W, seed);
    r   = new(seed);
    drv = new(vif);
    mon = new(vif);
    drv.hold_reset(2);
    fork
      mon.run();
    join_none

`ifdef FRAMER_HELD_STRESS
    // Held adoptions with no idle beat between them
    back_to_back = new("held_back_to_back", seed + 29, 6);
    run(back_to_back);
    back_to_back = new("held_back_to_back_long", seed + 31, 24);
    run(back_to_back);
    for (int k = 0; k < 4; k++) begin
      back_to_back = new($sformatf("held_back_to_back_mixed_%0d", k), seed * 1000 + 34 + k, 60, -1,
                         0, 1);
      run(back_to_back);
    end
`else
    report("crc_reference", check_crc(r));

    clean = new("clean_back_to_back", seed + 1, 0);
    run(clean);
    clean = new("idle_inside_frames", seed + 2, 30);
    run(clean);
    hit = new("crc_error_keeps_lock", seed + 3, HIT_PAYLOAD);
    run(hit);
    hit = new("sync_hit_relock", seed + 4, HIT_SYNC);
    run(hit);
    hit = new("header_hcrc_hit", seed + 5, HIT_HEADER);
    run(hit);
    jump = new("seq_jump", seed + 6);
    run(jump);
    edge_case = new("seq_window_edge", seed + 20);
    run(edge_case);
    planted = new("false_sync_in_payload_locked", seed + 7);
    run(planted);
    burst = new("burst_false_sync_once", seed + 8, 0);
    run(burst);
    burst = new("burst_false_sync_every_frame", seed + 9, 1);
    run(burst);
    span = new("false_frame_end_sweep", seed + 18);
    run(span);
    held = new("held_frame_one_beat_early", seed + 21, HELD_EARLY);
    run(held);
    held = new("held_frame_same_beat", seed + 22, HELD_SAME);
    run(held);
    held = new("held_frame_short_frame_behind", seed + 72, HELD_EARLY_SHORT, 1);
    run(held);
    held = new("held_frame_empty_frame_behind", seed + 73, HELD_EARLY_SHORT, 0);
    run(held);
    held = new("held_frame_provisional_passes", seed + 23, HELD_PROV_PASS);
    run(held);
    held = new("held_frame_boundary_fails", seed + 24, HELD_BOUNDARY_FAIL);
    run(held);
    long_false = new("long_false_frame_two_inside", seed + 70, 2);
    run(long_false);
    long_false = new("long_false_frame_three_inside", seed + 71, 3);
    run(long_false);
    held_waiver = new("held_waiver_before_accept", seed + 25, WAIVER_BEFORE_ACCEPT);
    run(held_waiver);
    held_waiver = new("held_waiver_at_verdict", seed + 26, WAIVER_AT_VERDICT);
    run(held_waiver);
    held_waiver = new("held_waiver_locked_again", seed + 30, WAIVER_LOCKED_AGAIN);
    run(held_waiver);
    held_window = new("held_boundary_outside_window", seed + 27, WINDOW_REJECTED);
    run(held_window);
    held_window = new("held_boundary_window_waived", seed + 28, WINDOW_WAIVED);
    run(held_window);
    reopens = new("held_gate_one_idle", seed + 32, 1);
    run(reopens);
    reopens = new("held_gate_reopens", seed + 33, 2);
    run(reopens);
    for (int k = 1; k <= 4; k++) begin
      gate_hunt = new($sformatf("held_gate_hunt_%0d", k), seed + 40 + k, k);
      run(gate_hunt);
    end
    makeup = new("refused_adoption_two_hunted_beats", seed + 60, MAKEUP_TWO_HUNTED);
    run(makeup);
    makeup = new("refused_adoption_idle_and_hunted_beat", seed + 61, MAKEUP_IDLE_AND_HUNTED);
    run(makeup);
    makeup = new("refused_adoption_two_idle_cycles", seed + 62, MAKEUP_TWO_IDLE);
    run(makeup);
    for (int v = 0; v <= 3; v++) begin
      window_write = new($sformatf("window_write_in_adoption_%0d", v), seed + 63 + v, v);
      run(window_write);
    end
    if (WORD_BEATS > 1) begin
      inside_header = new("sync_inside_false_header", seed + 19);
      run(inside_header);
    end
    crc_sync = new("burst_crc20_sync21", seed + 10);
    run(crc_sync);
    limit = new("hunt_limit_expiry", seed + 11);
    run(limit);
    bad = new("bank_not_valid", seed + 12, BAD_BANK_INVALID);
    run(bad);
    bad = new("count_above_limit", seed + 13, BAD_COUNT);
    run(bad);
    bad = new("pattern_bank_mismatch", seed + 14, BAD_PATTERN_BANK);
    run(bad);
    multi = new("multi_bit_crc_errors", seed + 15);
    run(multi);
    mid_reset = new("reset_mid_frame", seed + 16);
    run(mid_reset);
    quiet_reset = new("no_beat_after_reset", seed + 57, 24);
    run(quiet_reset);
    for (int k = 0; k < 3; k++) begin
      random = new($sformatf("random_%0d", k), seed * 1000 + 17 + k, 200);
      run(random);
    end
    cut = new("cut_locked_frame", seed + 50, CUT_LOCKED);
    run(cut);
    cut = new("cut_provisional_frame", seed + 51, CUT_PROV);
    run(cut);
    cut = new("cut_sync_word", seed + 52, CUT_SYNC);
    run(cut);
    if (WORD_BEATS > 1) begin
      cut = new("cut_header", seed + 53, CUT_HEADER);
      run(cut);
    end
    cut = new("cut_adoption", seed + 54, CUT_ADOPT);
    run(cut);
    cut = new("cut_no_pin_state", seed + 55, CUT_NONE);
    run(cut);
    framed = new("framed_between_frames", seed + 56);
    run(framed);
`endif

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "framer unit tests failed");
    $finish;
  end

endmodule
