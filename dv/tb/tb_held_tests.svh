// ============================================================================
// tb_held_tests.svh : frames held during a provisional frame
// ============================================================================

class tb_held_tests extends tb_test_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run(string name);
    case (name)
      "held_adopt": held_adopt(0);
      "held_adopt_same": held_adopt(1);
      "held_forged": held_forged();
      "held_dropped": held_dropped();
      "held_bank_write": held_bank_write();
      "held_fail_hunt": held_fail_hunt();
      "held_window": held_window();
      "held_bank_rule": held_bank_rule();
      "held_makeup": held_makeup('{0, 1, 2});
      "adopted_window_write": adopted_window_write();
      "held_adopt_rounds": held_adopt_rounds();
      default: log.error($sformatf("test %s is not a held frame test", name));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  function int frame_length(tb_bank bank);
    return 3 * FIELD_BEATS + (bank.limit * bank.packet_width + W - 1) / W;
  endfunction

  // Records seen at the egress with this RSEQ
  function int seen_records(bit [7:0] seq, output bit [31:0] status);
    int hits = 0;
    status = 0;
    foreach (env.board.record_history[i])
    if (env.board.record_history[i][15:8] == seq) begin
      status = env.board.record_history[i];
      hits++;
    end
    return hits;
  endfunction

  function void expect_no_record(tb_frame frame, string what);
    bit [31:0] status;
    if (seen_records(frame.seq, status) != 0)
      log.error($sformatf("%s: frame SEQ %0d got a record (%s)", what, frame.seq,
                          env.board.decode_record(status)));
    if (env.board.egress_status.exists(frame.id))
      log.error($sformatf("%s: frame SEQ %0d got an egress frame", what, frame.seq));
  endfunction

  function void expect_adopted(tb_frame frame, int miss, int capture, string what);
    bit [31:0] status;
    int hits = seen_records(frame.seq, status);
    if (hits != 1 || !status[20] || status[17] || status[24:21] != miss || status[26:25] != capture)
      log.error($sformatf("%s: frame SEQ %0d has %0d records (%s), expected one with ADOPT MISS %0d CAP %0d",
                          what, frame.seq, hits, env.board.decode_record(status), miss, capture));
    if (env.board.egress_status.exists(frame.id))
      log.error($sformatf("%s: adopted frame SEQ %0d got an egress frame", what, frame.seq));
  endfunction

  // A delivered frame: its own egress frame with the PROV flag given, and one record
  function void expect_delivered(tb_frame frame, bit prov, int miss, string what);
    bit [31:0] status;
    int hits = seen_records(frame.seq, status);
    if (hits != 1 || status[20] || status[17] || status[24:21] != miss)
      log.error($sformatf("%s: frame SEQ %0d has %0d records (%s), expected one with MISS %0d",
                          what, frame.seq, hits, env.board.decode_record(status), miss));
    if (!env.board.egress_status.exists(frame.id))
      log.error($sformatf("%s: frame SEQ %0d has no egress frame", what, frame.seq));
    else if (env.board.egress_status[frame.id][27] != prov ||
             env.board.egress_status[frame.id][7:0] != frame.seq)
      log.error($sformatf("%s: frame SEQ %0d sent with status 0x%08h, expected PROV %0b", what,
                          frame.seq, env.board.egress_status[frame.id], prov));
  endfunction

  function void expect_capture_outcome(tb_frame frame, int capture, string what);
    bit [31:0] status;
    if (seen_records(frame.seq, status) == 1 && status[26:25] != capture)
      log.error($sformatf("%s: frame SEQ %0d reports CAP %0d, expected %0d", what, frame.seq,
                          status[26:25], capture));
  endfunction

  // Lock returns at the header of the first frame after the error that gets a record, or
  // at its verdict when it was adopted. A held frame is adopted at the false frame's verdict.
  function real lock_distance(longint error_cycle, tb_frame after[$], longint false_end,
                              int length, string what);
    foreach (after[i]) begin
      bit [31:0] status;
      longint lock;
      if (seen_records(after[i].seq, status) == 0) continue;
      if (status[20]) begin
        lock = env.driver.last_cycle[after[i].id];
        if (false_end > lock) lock = false_end;
      end else lock = env.driver.first_cycle[after[i].id] + 2 * FIELD_BEATS - 1;
      return real'(lock - error_cycle + 1) / real'(length);
    end
    log.error($sformatf("%s: no frame after the error got a record", what));
    return 99.0;
  endfunction

  // Driver cycle of a beat, from the stream of one frame and the frames behind it
  function longint beat_cycle(tb_frame frames[$], int first, int offset);
    int index = first;
    while (index < frames.size() && offset >= frames[index].beats.size()) begin
      offset -= frames[index].beats.size();
      index++;
    end
    if (index >= frames.size() || !env.driver.first_cycle.exists(frames[index].id)) begin
      log.error("beat beyond the frames sent");
      return 0;
    end
    return env.driver.first_cycle[frames[index].id] + offset;
  endfunction

  // The failing provisional frames that the stimulus was built to start, one per COUNT given
  function void expect_false_frames(int counts[$], string what);
    int found[int];
    int expected[int];
    bit differ = 0;
    foreach (counts[i]) expected[counts[i]]++;
    foreach (env.model.events[i]) begin
      tb_fevent frame = env.model.events[i];
      if (frame.source < 0 && frame.prov && !frame.crc_ok) found[frame.count]++;
    end
    foreach (expected[count]) if (!found.exists(count) || found[count] != expected[count]) differ = 1;
    foreach (found[count]) if (!expected.exists(count)) differ = 1;
    if (differ)
      log.error($sformatf("%s: failing provisional frames of COUNT %p in the model, expected %p",
                          what, found, expected));
  endfunction

  task automatic check_counter(counter_e index, int expected, string what);
    bit [31:0] value;
    env.apb.read(REG_COUNTERS + 20'(4 * index), value);
    if (value != expected)
      log.error($sformatf("%s: %s is %0d, expected %0d", what, env.counter_name(index), value,
                          expected));
  endtask

  // Patterns of one frame at the limit and shorter frames behind it
  function void split_patterns(int patterns, int counts[$], ref tb_frame all[$]);
    for (int p = 0; p < patterns; p++) begin
      tb_frame frames[$];
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      env.gen.split(item, counts, frames);
      foreach (frames[i]) all.push_back(frames[i]);
    end
  endfunction

  // Payload beat and COUNT of a header planted in the host so that the false frame ends
  // at the given beat, counted from the host's sync word
  function bit place_false_frame(tb_frame host, tb_bank bank, int stop, output int position,
                                 output int count);
    count = -1;
    for (position = 12; position * W + 64 <= host.payload.size(); position++) begin
      int target = stop - 5 * FIELD_BEATS - position;
      for (int c = 1; c <= bank.limit; c++)
      if ((c * bank.packet_width + W - 1) / W == target) begin
        count = c;
        return 1;
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // 1 Held frame adopted at the provisional verdict
  // --------------------------------------------------------------------------

  // Twice, a hit sync word drops lock and a header planted in the hit frame's payload
  // starts a false frame that passes over the next frame. The false frame's CRC ends one
  // beat after that frame, or in its last beat when same is set. Without same, the third
  // frame's sync word begins in the false frame's last beat, so it is adopted as well.
  task automatic held_adopt(bit same);
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 5, 15};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    int lost[$] = '{3, 9};
    tb_frame all[$];
    int false_count[$];
    string what = same ? "held frame adopted in the same beat" : "held frame adopted";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    split_patterns(14, counts, all);

    foreach (lost[i]) begin
      tb_frame host = all[3*lost[i]];
      tb_frame next = all[3*lost[i]+1];
      int stop = host.beats.size() + next.beats.size() + (same ? 0 : 1);
      int position;
      int count;
      if (!place_false_frame(host, bank, stop, position, count)) begin
        log.error($sformatf("%s: no COUNT ends the false frame in place", what));
        false_count.push_back(-1);
      end else begin
        plant(host, position, make_header(0, 0, 0, host.seq, count));
        false_count.push_back(count);
      end
    end
    env.queue_frames(all);
    foreach (lost[i]) env.stream.burst(sync_bit(all[3*lost[i]].id) + 4, 9, rng);
    finish_traffic();

    expect_false_frames(false_count, what);
    foreach (lost[i]) begin
      int base = 3 * lost[i];
      tb_frame after[$];
      string step = $sformatf("%s, frame SEQ %0d", what, all[base].seq);
      longint false_end;
      real distance;
      expect_no_record(all[base], step);
      expect_adopted(all[base+1], 1, 0, step);
      if (same) expect_delivered(all[base+2], 0, 0, step);
      else expect_adopted(all[base+2], 0, SW_CAP_SUPPRESSED, step);
      for (int f = base + 3; f < base + 6; f++) expect_delivered(all[f], 0, 0, step);
      expect_capture_outcome(all[base+2], SW_CAP_SUPPRESSED, step);
      if (env.model.captures_of_pattern.exists(all[base].pattern_id))
        log.error($sformatf("%s: the hit pattern was captured", step));
      for (int f = base + 1; f < base + 6; f++) after.push_back(all[f]);
      false_end = beat_cycle(all, base, all[base].beats.size() + all[base+1].beats.size() -
                             (same ? 1 : 0));
      distance = lock_distance(env.driver.first_cycle[all[base].id], after, false_end,
                               frame_length(bank), step);
      $display("RELOCK: %s, %.2f frame lengths", step, distance);
      if (distance > 2.0) log.error($sformatf("%s: lock after %.2f frame lengths", step, distance));
    end
    check_counter(CNT_ADOPTED, (same ? 1 : 2) * lost.size(), what);
    check_counter(CNT_LOCK_LOSS, lost.size(), what);
    expect_captures(14 - lost.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 2 Frame forged in noise on the other bank
  // --------------------------------------------------------------------------

  // Payload bits that make a frame's CRC field hold the given bits. The CRC is affine in the
  // payload, so the first 32 payload bits are solved over GF(2) from 32 unit responses.
  function bit solve_crc(tb_frame frame, bit [31:0] target);
    bit [31:0] base;
    bit [31:0] column[32];
    bit [31:0] rows[32];
    bit [31:0] right;
    bit [31:0] solution = 0;
    for (int i = 0; i < 32; i++) frame.payload[i] = 0;
    frame.build();
    base = frame.crc;
    for (int i = 0; i < 32; i++) begin
      frame.payload[i] = 1;
      frame.build();
      column[i] = frame.crc ^ base;
      frame.payload[i] = 0;
    end

    // Row r of the system: bit r of every column, against bit r of the target
    right = target ^ base;
    for (int r = 0; r < 32; r++) for (int i = 0; i < 32; i++) rows[r][i] = column[i][r];
    for (int i = 0; i < 32; i++) begin
      int pivot = -1;
      for (int r = i; r < 32; r++) if (rows[r][i]) begin
        pivot = r;
        break;
      end
      if (pivot < 0) return 0;
      if (pivot != i) begin
        bit [31:0] row = rows[pivot];
        bit value = right[pivot];
        rows[pivot] = rows[i];
        rows[i] = row;
        right[pivot] = right[i];
        right[i] = value;
      end
      for (int r = 0; r < 32; r++)
      if (r != i && rows[r][i]) begin
        rows[r] ^= rows[i];
        right[r] ^= right[i];
      end
    end
    solution = right;
    for (int i = 0; i < 32; i++) frame.payload[i] = solution[i];
    frame.build();
    return frame.crc == target;
  endfunction

  // Frames of one 64-bit packet. Noise forges a FIRST frame on bank 1 that the framer locks
  // on. The tester's next frame, on bank 0, is refused, and a sync word and header (FIRST,
  // COUNT 1) laid over its payload end and CRC field start a false frame of one packet. The
  // tester's empty frame behind it passes one beat (8-bit bus) or no beat (32-bit bus) ahead
  // of the false frame's verdict. On the 8-bit bus the LAST frame behind the empty one then
  // begins inside the false frame and is adopted.
  task automatic held_forged();
    bit compare_list[$] = '{0, 0, 0};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 64, 2, 1);
    tb_frame noise[$];
    tb_frame tester[$];
    tb_frame forged;
    tb_frame refused;
    tb_frame empty;
    tb_frame resumed;
    bit [31:0] header = make_header(0, 0, 1, 8'hDB, 1);
    bit [63:0] false_bits = {header, SYNC_WORD};
    int sync_beat = (W == 8) ? 13 : 3;
    int tail_bits;
    string what = "frame forged in noise";
    // On the 8-bit bus the hunt has run past HUNT_LIMIT when the false header passes, and
    // the waiver still holds at the adoption
    int forged_miss = (W == 8) ? 15 : 1;
    longint false_end;
    real distance;
    tb_frame after[$];
    power_up();
    env.model.check_truth = 1;
    set_lengths(bank, 2);
    write_lengths(bank);
    env.program_bank(0, bank);
    env.program_bank(1, bank);
    env.apb.write(REG_SEQ_WINDOW, 32'hB0);
    env.model.seq_window = 'hB0;
    env.apb.write(REG_HUNT_LIMIT, 7);
    env.model.hunt_limit = 7;

    // Forged frame and the tester's three frames
    env.gen.next_seq = 8'hA8;
    forged = env.gen.empty_frame(1, env.shadow[1], 1);
    refused = orphan_frame(0, 1);
    empty = env.gen.empty_frame(0, env.shadow[0]);
    resumed = orphan_frame(0, 1);
    resumed.last = 1;
    resumed.build();

    // False sync from beat sync_beat of the refused frame. Its bits past the CRC field are
    // the first beat of the empty frame's sync word, which the header must match.
    tail_bits = (sync_beat * W + 64) - refused.beats.size() * W;
    if (tail_bits < 0 || false_bits[63-:8] != SYNC_WORD[7:0] && tail_bits > 0)
      log.error($sformatf("%s: the false header does not fit the tester's stream", what));
    for (int b = sync_beat * W - 2 * 32; b < 64; b++)
    refused.payload[b] = false_bits[b-(sync_beat*W-2*32)];
    if (!solve_crc(refused, 32'(false_bits >> (64 - 32 - tail_bits))))
      log.error($sformatf("%s: no payload gives the CRC field", what));

    noise.push_back(forged);
    tester = '{refused, empty, resumed};
    env.queue_frames(noise);
    env.queue_frames(tester);
    for (int p = 0; p < 6; p++) begin
      tb_frame frames[$];
      int counts[$] = '{1, 1};
      tb_pattern item = env.gen.make(0, env.shadow[0]);
      env.gen.split(item, counts, frames);
      env.queue_frames(frames);
      foreach (frames[i]) tester.push_back(frames[i]);
    end
    finish_traffic();

    // Records and egress frames of the trace
    expect_false_frames('{1}, what);
    expect_delivered(forged, 1, 15, what);
    expect_no_record(refused, what);
    expect_adopted(empty, forged_miss, 0, what);
    if (W == 8) expect_adopted(resumed, 0, SW_CAP_SUPPRESSED, what);
    else expect_delivered(resumed, 0, 0, what);
    expect_capture_outcome(resumed, SW_CAP_SUPPRESSED, what);
    for (int f = 3; f < tester.size(); f++) expect_delivered(tester[f], 0, 0, what);
    check_counter(CNT_ADOPTED, (W == 8) ? 2 : 1, what);
    check_counter(CNT_LOCK_LOSS, 1, what);
    check_counter(CNT_HDR_REJECT, 1, what);
    expect_captures(6, what);

    // Lock from the end of the noise
    for (int f = 0; f < tester.size(); f++) after.push_back(tester[f]);
    false_end = beat_cycle(tester, 0, sync_beat + frame_length(bank) - 1);
    distance = lock_distance(env.driver.first_cycle[refused.id], after, false_end,
                             frame_length(bank), what);
    $display("RELOCK: %s, %.2f frame lengths", what, distance);
    if (distance > 2.0) log.error($sformatf("%s: lock after %.2f frame lengths", what, distance));
  endtask

  // --------------------------------------------------------------------------
  // 3 Held frame dropped by a failing candidate
  // --------------------------------------------------------------------------

  // As held_adopt, but the false frame ends two beats after the header of the frame behind
  // the passed one, and that header is corrupted, so the second tracker hunts with no frame
  // held when the false frame fails.
  task automatic held_dropped();
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 5, 5, 10};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    int lost[$] = '{2, 6};
    tb_frame all[$];
    int false_count[$];
    string what = "held frame dropped";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    split_patterns(10, counts, all);

    foreach (lost[i]) begin
      tb_frame host = all[4*lost[i]];
      int stop = host.beats.size() + all[4*lost[i]+1].beats.size() + 2 * FIELD_BEATS + 2;
      int position;
      int count;
      if (!place_false_frame(host, bank, stop, position, count)) begin
        log.error($sformatf("%s: no COUNT ends the false frame in place", what));
        false_count.push_back(-1);
      end else begin
        plant(host, position, make_header(0, 0, 0, host.seq, count));
        false_count.push_back(count);
      end
    end
    env.queue_frames(all);
    foreach (lost[i]) begin
      tb_frame rejected = all[4*lost[i]+2];
      env.stream.burst(sync_bit(all[4*lost[i]].id) + 4, 9, rng);
      env.stream.flip(env.stream.bit_of_frame(rejected.id, 32 + 20 + rng.range(0, 7)));
    end
    finish_traffic();

    expect_false_frames(false_count, what);
    foreach (lost[i]) begin
      int base = 4 * lost[i];
      tb_frame after[$];
      real distance;
      expect_no_record(all[base], what);
      expect_no_record(all[base+1], what);
      expect_no_record(all[base+2], what);
      expect_delivered(all[base+3], 1, 3, what);
      expect_capture_outcome(all[base+3], SW_CAP_SUPPRESSED, what);
      expect_delivered(all[base+4], 0, 0, what);
      if (env.model.captures_of_pattern.exists(all[base].pattern_id))
        log.error($sformatf("%s: the hit pattern was captured", what));
      for (int f = base + 1; f < base + 8; f++) after.push_back(all[f]);
      distance = lock_distance(env.driver.first_cycle[all[base].id], after, 0,
                               frame_length(bank), what);
      $display("RELOCK: %s, %.2f frame lengths", what, distance);
      if (distance > 2.0) log.error($sformatf("%s: lock after %.2f frame lengths", what, distance));
    end
    check_counter(CNT_ADOPTED, 0, what);
    check_counter(CNT_LOCK_LOSS, lost.size(), what);
    expect_captures(10 - lost.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 4 Bank of a held frame
  // --------------------------------------------------------------------------

  // A hit sync word drops lock in a bank 0 frame, and a header in its payload starts a false
  // frame that ends one beat after the orphan frame behind it, which names bank 1. Idle
  // cycles ahead of the next frame keep that frame held while bank 1 is written and
  // committed. After the false frame's verdict no frame uses bank 1, so a write is taken.
  task automatic held_bank_write();
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 5, 15};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    tb_bank other = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 4);
    tb_bank cleared;
    tb_frame lead[$];
    tb_frame trail[$];
    tb_frame host;
    tb_frame held;
    tb_frame behind;
    int gap = 400;
    int position;
    int count = -1;
    bit [31:0] status;
    string what = "bank of a held frame";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    env.program_bank(1, other);
    split_patterns(3, counts, lead);
    host = orphan_frame(0, 40);
    held = orphan_frame(1, 2);
    behind = orphan_frame(0, 5);
    split_patterns(3, counts, trail);
    if (!place_false_frame(host, bank, host.beats.size() + held.beats.size() + 1, position, count))
      log.error($sformatf("%s: no COUNT ends the false frame in place", what));
    else plant(host, position, make_header(0, 0, 0, host.seq, count));

    env.queue_frames(lead);
    env.queue_frames('{host, held});
    env.stream.add_idle(gap);
    env.queue_frames('{behind});
    env.queue_frames(trail);
    env.stream.burst(sync_bit(host.id) + 4, 9, rng);
    env.send();

    // Refused while held
    wait_frame_sent(held);
    env.wait_cycles(40);
    env.apb.write(bank_reg(1, 'h008), other.limit + 1, 1);
    env.apb.write(REG_BANK_CTRL, 32'h2, 1);
    env.apb.check(bank_reg(1, 'h008), other.limit, {what, ": BANK_LIMIT of bank 1 while held"});
    env.apb.read(REG_BANK_STATUS, status);
    if (!status[1] || status[3] || !status[5])
      log.error($sformatf("%s: BANK_STATUS 0x%08h while held, expected VALID1, IN_USE1, no BUSY1",
                          what, status));
    env.apb.read(REG_STATUS, status);
    if (!status[1]) log.error($sformatf("%s: STATUS.PROV clear while the frame is held", what));
    if (env.driver.first_cycle.exists(behind.id))
      log.error($sformatf("%s: the refused accesses ran past the idle gap", what));

    // Taken after the verdict
    wait_frame_sent(behind);
    env.wait_cycles(60);
    env.apb.read(REG_BANK_STATUS, status);
    if (status[5]) log.error($sformatf("%s: IN_USE1 set after the verdict", what));
    env.apb.write(bank_reg(1, 'h008), other.limit);
    cleared = other.copy();
    cleared.valid = 0;
    env.model.set_bank(1, cleared);
    env.apb.read(REG_BANK_STATUS, status);
    if (status[1]) log.error($sformatf("%s: VALID1 set after a write that was taken", what));
    env.program_bank(1, other);
    finish_traffic();

    expect_false_frames('{count}, what);
    expect_no_record(host, what);
    expect_adopted(held, 1, 0, what);
    expect_adopted(behind, 0, 0, what);
    foreach (trail[i]) expect_delivered(trail[i], 0, 0, what);
    check_counter(CNT_ADOPTED, 2, what);
    check_counter(CNT_LOCK_LOSS, 1, what);
    expect_captures(6, what);
  endtask

  // --------------------------------------------------------------------------
  // 5 Frame of the second tracker that fails
  // --------------------------------------------------------------------------

  // Twice, as held_adopt, but the second frame has a bit error, so the second tracker fails
  // it and hunts, and the framer hunts at the false frame's verdict. The false frame ends in
  // the second frame's last beat the first time, so the third frame is taken from HUNT. The
  // second time it ends one beat later, inside the third frame's sync word, so the hunt adopts
  // the third frame.
  task automatic held_fail_hunt();
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 5, 15};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    int lost[$] = '{3, 9};
    tb_frame all[$];
    int false_count[$];
    string what = "failed frame of the second tracker";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    split_patterns(14, counts, all);

    foreach (lost[i]) begin
      tb_frame host = all[3*lost[i]];
      tb_frame next = all[3*lost[i]+1];
      int stop = host.beats.size() + next.beats.size() + i;
      int position;
      int count;
      if (!place_false_frame(host, bank, stop, position, count)) begin
        log.error($sformatf("%s: no COUNT ends the false frame in place", what));
        false_count.push_back(-1);
      end else begin
        plant(host, position, make_header(0, 0, 0, host.seq, count));
        false_count.push_back(count);
      end
    end
    env.queue_frames(all);
    foreach (lost[i]) begin
      tb_frame next = all[3*lost[i]+1];
      env.stream.burst(sync_bit(all[3*lost[i]].id) + 4, 9, rng);
      env.stream.flip(env.stream.bit_of_frame(next.id, 64 + W * rng.range(
                      0, next.payload_beats() - 1) + rng.range(0, W - 1)));
    end
    finish_traffic();

    expect_false_frames(false_count, what);
    foreach (lost[i]) begin
      int base = 3 * lost[i];
      tb_frame after[$];
      string step = $sformatf("%s, frame SEQ %0d", what, all[base].seq);
      real distance;
      expect_no_record(all[base], step);
      expect_no_record(all[base+1], step);
      if (i == 0) begin
        expect_delivered(all[base+2], 1, 2, step);
        expect_capture_outcome(all[base+2], SW_CAP_SUPPRESSED, step);
      end else begin
        expect_adopted(all[base+2], 2, SW_CAP_SUPPRESSED, step);
      end
      for (int f = base + 3; f < base + 6; f++) expect_delivered(all[f], 0, 0, step);
      for (int f = base + 2; f < base + 6; f++) after.push_back(all[f]);
      distance = lock_distance(env.driver.first_cycle[all[base].id], after, 0,
                               frame_length(bank), step);
      $display("RELOCK: %s, %.2f frame lengths", step, distance);
      if (distance > 2.0) log.error($sformatf("%s: lock after %.2f frame lengths", step, distance));
    end
    check_counter(CNT_ADOPTED, 1, what);
    check_counter(CNT_LOCK_LOSS, lost.size(), what);
    expect_captures(14 - lost.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 6 Second tracker's boundary outside the HUNT window
  // --------------------------------------------------------------------------

  // SEQ_WINDOW is 2. A hit sync word drops lock in the first frame of a pattern of 40 and
  // five times 4 packets, and a header in its payload starts a false frame over the next four
  // frames. The second tracker holds the first of them, whose SEQ is 2 past the reference,
  // but the next SEQ lies outside the window, so it hunts with nothing held. The framer then
  // refuses every frame until HUNT_LIMIT has expired and takes the next one with MISS unknown.
  task automatic held_window();
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 4, 4, 4, 4, 4};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    int limit = 4 * frame_length(bank);
    tb_frame lead[$];
    tb_frame hit[$];
    tb_frame trail[$];
    int stop;
    int position;
    int count = -1;
    int taken = -1;
    longint loss;
    string what = "boundary outside the HUNT window";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    env.apb.write(REG_SEQ_WINDOW, 2);
    env.model.seq_window = 2;
    env.apb.write(REG_HUNT_LIMIT, limit);
    env.model.hunt_limit = limit;
    split_patterns(2, counts, lead);
    split_patterns(1, counts, hit);
    split_patterns(6, counts, trail);
    stop = 1;
    for (int f = 0; f < 5; f++) stop += hit[f].beats.size();
    if (!place_false_frame(hit[0], bank, stop, position, count))
      log.error($sformatf("%s: no COUNT ends the false frame in place", what));
    else plant(hit[0], position, make_header(0, 0, 0, hit[0].seq, count));
    env.queue_frames(lead);
    env.queue_frames(hit);
    env.queue_frames(trail);
    env.stream.burst(sync_bit(hit[0].id) + 4, 9, rng);
    finish_traffic();

    // Nothing held or adopted, and the hunt ends only at HUNT_LIMIT
    expect_false_frames('{count}, what);
    foreach (hit[f]) expect_no_record(hit[f], what);
    loss = env.driver.first_cycle[hit[0].id] + 2 * FIELD_BEATS - 1;
    foreach (trail[f]) begin
      bit [31:0] status;
      if (seen_records(trail[f].seq, status) == 0) continue;
      taken = f;
      break;
    end
    if (taken < 1 || taken + 1 >= trail.size()) begin
      log.error($sformatf("%s: frame %0d of the trail is the first with a record", what, taken));
    end else begin
      longint wait_time = env.driver.first_cycle[trail[taken].id] + 2 * FIELD_BEATS - 1 - loss;
      longint earlier = env.driver.first_cycle[trail[taken-1].id] + 2 * FIELD_BEATS - 1 - loss;
      $display("HUNT: limit %0d, frame taken %0d cycles after the loss", limit, wait_time);
      expect_delivered(trail[taken], 1, 15, what);
      expect_delivered(trail[taken+1], 0, 0, what);
      if (wait_time <= limit || earlier > limit)
        log.error($sformatf("%s: frame taken %0d cycles after the loss, the one before it at %0d",
                            what, wait_time, earlier));
    end
    check_counter(CNT_ADOPTED, 0, what);
    check_counter(CNT_LOCK_LOSS, 1, what);
  endtask

  // --------------------------------------------------------------------------
  // 7 Bank rule at the second tracker's boundary
  // --------------------------------------------------------------------------

  // Twice, as held_adopt, with the false header on bank 1 and FIRST, so a bank 1 pattern is
  // open while the second tracker holds the second frame. The third frame, on bank 0 and not
  // FIRST, fails the bank rule at the boundary. The hunt from that beat finds it again with a
  // missing count of 2, where the rule does not apply, and it is adopted when the false frame
  // fails. The false frame ends in the third frame's last header beat the first time and
  // three beats later the second time.
  task automatic held_bank_rule();
    bit compare_list[$] = '{0, 0, 0};
    int counts[$] = '{40, 5, 15};
    tb_bank bank = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    tb_bank other = make_bank(sample_nodes, sample_chains, compare_list, 0, 60, 40);
    int lost[$] = '{3, 9};
    tb_frame all[$];
    int false_count[$];
    string what = "bank rule at the second tracker's boundary";
    power_up();
    env.model.check_truth = 1;
    setup(bank, 60, 20);
    env.program_bank(1, other);
    split_patterns(14, counts, all);

    foreach (lost[i]) begin
      tb_frame host = all[3*lost[i]];
      tb_frame next = all[3*lost[i]+1];
      int stop = host.beats.size() + next.beats.size() + 2 * FIELD_BEATS + 3 * i;
      int position;
      int count;
      if (!place_false_frame(host, other, stop, position, count)) begin
        log.error($sformatf("%s: no COUNT ends the false frame in place", what));
        false_count.push_back(-1);
      end else begin
        plant(host, position, make_header(1, 0, 1, host.seq, count));
        false_count.push_back(count);
      end
    end
    env.queue_frames(all);
    foreach (lost[i]) env.stream.burst(sync_bit(all[3*lost[i]].id) + 4, 9, rng);
    finish_traffic();

    expect_false_frames(false_count, what);
    foreach (lost[i]) begin
      int base = 3 * lost[i];
      tb_frame after[$];
      string step = $sformatf("%s, frame SEQ %0d", what, all[base].seq);
      real distance;
      expect_no_record(all[base], step);
      expect_no_record(all[base+1], step);
      expect_adopted(all[base+2], 2, SW_CAP_SUPPRESSED, step);
      for (int f = base + 3; f < base + 6; f++) expect_delivered(all[f], 0, 0, step);
      for (int f = base + 2; f < base + 6; f++) after.push_back(all[f]);
      distance = lock_distance(env.driver.first_cycle[all[base].id], after, 0,
                               frame_length(bank), step);
      $display("RELOCK: %s, %.2f frame lengths", step, distance);
      if (distance > 2.0) log.error($sformatf("%s: lock after %.2f frame lengths", step, distance));
    end
    check_counter(CNT_ADOPTED, lost.size(), what);
    check_counter(CNT_LOCK_LOSS, lost.size(), what);
    check_counter(CNT_ABANDONED, lost.size(), what);
    expect_captures(14 - lost.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 8 Delay of an adoption made up before the next one
  // --------------------------------------------------------------------------

  // No node, P = W, L = 1 and a limit of 64, so a frame of n packets takes n payload beats
  task automatic bare_setup();
    int none[$];
    bit modes[$];
    tb_bank bank = make_bank(none, none, modes, W, 1, 64);
    power_up();
    env.model.check_truth = 1;
    env.program_bank(0, bank);
    env.apb.write(REG_SEQ_WINDOW, 40);
    env.model.seq_window = 40;
  endtask

  function void add_beat(beat_t data, int idle = 0);
    tb_beat_t item;
    item.data = data;
    item.idle = idle + env.stream.pending_idle;
    item.frame_id = -1;
    item.index = 0;
    env.stream.items.push_back(item);
    env.stream.pending_idle = 0;
  endfunction

  // Sync word and header of a false frame, two zero beats and a real frame, with the false
  // frame's claimed end on the given beat of the real frame. Returns the false COUNT.
  function int add_wrapped(bit [7:0] false_seq, tb_frame inner, int end_beat);
    int count = 2 * FIELD_BEATS + 2 + end_beat + 1 - 3 * FIELD_BEATS;
    bit [31:0] header = make_header(0, 0, 0, false_seq, count);
    for (int j = 0; j < FIELD_BEATS; j++) add_beat(beat_t'(SYNC_WORD >> (j * W)));
    for (int j = 0; j < FIELD_BEATS; j++) add_beat(beat_t'(header >> (j * W)));
    for (int j = 0; j < 2; j++) add_beat('0);
    env.stream.add_frame(inner);
    return count;
  endfunction

  function void add_orphans(int frames, int packets, ref tb_frame all[$]);
    for (int f = 0; f < frames; f++) begin
      tb_frame frame = orphan_frame(0, packets);
      env.stream.add_frame(frame);
      all.push_back(frame);
    end
  endfunction

  // Frames s and s + 1, then false frames around real ones: P (s + 3) around R (s + 4),
  // Q1 (s + 6) around S1 (s + 7) directly after R, a gap, Q2 (s + 9) around S2 (s + 10),
  // and s + 11 to s + 14. R's adoption owes two cycles and nothing is made up before Q1's
  // verdict, so S1 is refused. The gap is two hunted beats (0), an idle cycle and a hunted
  // beat (1) or two idle cycles (2), and S2 is adopted after each.
  task automatic held_makeup(int gaps[$]);
    int false_count[$];
    string what = "make-up of the adoption delay";
    string steps[$];
    tb_frame lead[$];
    tb_frame locked[$];
    tb_frame adopted[$];
    tb_frame refused[$];
    tb_frame later[$];
    tb_frame trail[$];
    bare_setup();
    add_orphans(3, 2, lead);
    env.stream.add_idle(30);

    foreach (gaps[g]) begin
      bit [7:0] s = env.gen.next_seq;
      steps.push_back($sformatf("%s, gap %s", what,
                                gaps[g] == 0 ? "of two hunted beats" :
                                gaps[g] == 1 ? "of an idle cycle and a hunted beat" :
                                "of two idle cycles"));
      add_orphans(2, 2, locked);
      env.stream.add_idle(30);
      env.gen.next_seq = s + 4;
      adopted.push_back(orphan_frame(0, 2));
      false_count.push_back(add_wrapped(s + 3, adopted[$], adopted[$].beats.size() - 1));
      env.gen.next_seq = s + 7;
      refused.push_back(orphan_frame(0, 2));
      false_count.push_back(add_wrapped(s + 6, refused[$], refused[$].beats.size() - 1));
      case (gaps[g])
        0: begin
          add_beat('0);
          add_beat('0);
        end
        1: begin
          env.stream.add_idle(1);
          add_beat('0);
        end
        default: env.stream.add_idle(2);
      endcase
      env.gen.next_seq = s + 10;
      later.push_back(orphan_frame(0, 2));
      false_count.push_back(add_wrapped(s + 9, later[$], later[$].beats.size() - 1));
      add_orphans(4, 2, trail);
      env.stream.add_idle(30);
    end
    finish_traffic();

    foreach (steps[g]) begin
      for (int f = 2 * g; f < 2 * g + 2; f++) expect_delivered(locked[f], 0, 0, steps[g]);
      expect_adopted(adopted[g], 2, 0, steps[g]);
      expect_no_record(refused[g], steps[g]);
      expect_adopted(later[g], 5, 0, steps[g]);
      for (int f = 4 * g; f < 4 * g + 4; f++) expect_delivered(trail[f], 0, 0, steps[g]);
    end

    expect_false_frames(false_count, what);
    if (env.model.refused_adoptions != gaps.size())
      log.error($sformatf("%s: the model refused %0d adoptions, the stimulus aims at %0d", what,
                          env.model.refused_adoptions, gaps.size()));
    check_counter(CNT_ADOPTED, 2 * gaps.size(), what);
    check_counter(CNT_LOCK_LOSS, 2 * gaps.size(), what);
  endtask

  // --------------------------------------------------------------------------
  // 9 SEQ_WINDOW written while an adopted frame runs
  // --------------------------------------------------------------------------

  // Four times, from LOCKED at a frame s, a false frame P (s + 2) starts at the boundary and
  // claims to end at payload beat 4 of a real frame R (s + 19) behind it, so R is adopted in
  // flight with MISS 15. SEQ_WINDOW is written with 0 to 3 during R's body and with 40 again
  // after the frames behind R.
  task automatic adopted_window_write();
    int false_count[$];
    tb_frame lead[$];
    tb_frame reference_frames[$];
    tb_frame adopted_frames[$];
    tb_frame trail[$];
    string what = "SEQ_WINDOW written during an adopted frame";
    bare_setup();
    add_orphans(3, 2, lead);
    env.stream.add_idle(30);

    for (int value = 0; value < 4; value++) begin
      tb_frame adopted;
      bit [31:0] status;
      bit [7:0] s;
      longint begun;
      string step = $sformatf("%s, SEQ_WINDOW %0d", what, value);
      add_orphans(1, 2, reference_frames);
      s = reference_frames[$].seq;
      env.gen.next_seq = s + 19;
      adopted = orphan_frame(0, 32);
      adopted_frames.push_back(adopted);
      false_count.push_back(add_wrapped(s + 2, adopted, 2 * FIELD_BEATS + 4));
      add_orphans(2, 2, trail);
      env.stream.add_idle(30);
      env.send();

      // Write during the body, after the false frame's verdict
      begun = env.cycle;
      while (!env.driver.first_cycle.exists(adopted.id) && env.cycle - begun < 10000)
        @(negedge env.vif.clk);
      while (env.driver.cycle < env.driver.first_cycle[adopted.id] + 2 * FIELD_BEATS + 20)
        @(negedge env.vif.clk);
      env.apb.write(REG_SEQ_WINDOW, value);
      env.model.seq_window = value;
      if (env.driver.cycle >= env.driver.first_cycle[adopted.id] + adopted.beats.size() -
          FIELD_BEATS)
        log.error($sformatf("%s: the write ended at R's CRC", step));
      env.drain(100);
      env.apb.read(REG_STATUS, status);
      if (!status[0]) log.error({step, ": STATUS.LOCKED clear after the adopted frame"});
      env.apb.write(REG_SEQ_WINDOW, 40);
      env.model.seq_window = 40;
    end
    finish_traffic();

    for (int value = 0; value < 4; value++) begin
      string step = $sformatf("%s, SEQ_WINDOW %0d", what, value);
      expect_delivered(reference_frames[value], 0, 0, step);
      expect_adopted(adopted_frames[value], 15, 0, step);
      for (int f = 2 * value; f < 2 * value + 2; f++) expect_delivered(trail[f], 0, 0, step);
    end

    expect_false_frames(false_count, what);
    check_counter(CNT_ADOPTED, 4, what);
    check_counter(CNT_LOCK_LOSS, 4, what);
  endtask

  // --------------------------------------------------------------------------
  // 10 Second ADOPT record in every round
  // --------------------------------------------------------------------------

  // Each round, from LOCKED at a frame s - 1: a false frame P (s + 1) at the boundary wraps
  // a frame R (s + 2) and claims to end one beat after it, so R is held and adopted at P's
  // verdict. The frame T (s + 3) behind R begins in P's last beat and is adopted in LOCKED.
  // Two frames follow. P's header can stand for R's record only, so T's record owes a record
  // frame, and a missing one leaves one more record waiting after every round.
  task automatic held_adopt_rounds();
    int rounds = 20;
    int false_count[$];
    bit [7:0] false_seq[$];
    bit [7:0] expected_seq[$];
    tb_frame lead[$];
    tb_frame held[$];
    tb_frame behind[$];
    tb_frame trail[$];
    int flush_id;
    int unmatched = 0;
    string what = "held_adopt_rounds";
    bare_setup();
    add_orphans(3, 2, lead);
    env.stream.add_idle(30);
    env.send();
    env.drain(200);

    for (int round = 0; round < rounds; round++) begin
      bit [7:0] s = env.gen.next_seq;
      bit [31:0] status;
      string step = $sformatf("%s, round %0d", what, round);

      // P around R, T from P's last beat, two frames
      false_seq.push_back(s + 1);
      env.gen.next_seq = s + 2;
      held.push_back(orphan_frame(0, 2));
      false_count.push_back(add_wrapped(s + 1, held[$], held[$].beats.size()));
      behind.push_back(orphan_frame(0, 2));
      env.stream.add_frame(behind[$]);
      add_orphans(2, 2, trail);
      env.stream.add_idle(30);
      env.send();
      env.drain(200);

      // Record queue after the round
      env.apb.read(REG_STATUS, status);
      if (status[4]) log.error({step, ": STATUS.REC_OVF set"});
      $display("RECORDS: %s: %0d waiting, %0d record frames", step, env.model.records.size(),
               env.board.record_frames);
      if (env.model.records.size() > 1)
        log.error($sformatf("%s: %0d records wait after the round, expected at most 1", step,
                            env.model.records.size()));
    end

    // One empty frame carries the last record out
    begin
      tb_frame flush[$];
      flush.push_back(env.gen.empty_frame(0, env.shadow[0]));
      flush_id = flush[0].id;
      env.flush_sources[flush_id] = 1;
      env.register_frames(flush);
      env.stream.add_frame(flush[0], 40);
      env.send();
      env.drain(200);
    end
    if (env.model.records.size() != 1 || env.model.records[0].source != flush_id)
      log.error($sformatf("%s: %0d records wait after one empty frame, expected its own alone",
                          what, env.model.records.size()));
    env.board.final_check(2, env.flush_sources);
    env.check_registers();

    // Records and egress frames of every round
    foreach (held[r]) begin
      string step = $sformatf("%s, round %0d", what, r);
      bit [31:0] status;
      if (seen_records(false_seq[r], status) != 0)
        log.error($sformatf("%s: false frame SEQ %0d got a record (%s)", step, false_seq[r],
                            env.board.decode_record(status)));
      expect_adopted(held[r], 2, 0, step);
      expect_adopted(behind[r], 0, 0, step);
      for (int f = 2 * r; f < 2 * r + 2; f++) expect_delivered(trail[f], 0, 0, step);
    end

    // Every record sent once and in frame order, the empty frame's own still waiting
    foreach (lead[f]) expected_seq.push_back(lead[f].seq);
    foreach (held[r]) begin
      expected_seq.push_back(held[r].seq);
      expected_seq.push_back(behind[r].seq);
      expected_seq.push_back(trail[2*r].seq);
      expected_seq.push_back(trail[2*r+1].seq);
    end
    if (env.board.record_history.size() != expected_seq.size())
      log.error($sformatf("%s: %0d records sent, expected %0d", what,
                          env.board.record_history.size(), expected_seq.size()));
    foreach (env.board.record_history[i])
    if (i < expected_seq.size() && env.board.record_history[i][15:8] != expected_seq[i]) begin
      log.error($sformatf("%s: record %0d has RSEQ %0d, expected %0d", what, i,
                          env.board.record_history[i][15:8], expected_seq[i]));
      break;
    end

    // One record frame for each T, and the model marks T's record alone
    foreach (env.board.matched[i]) if (env.board.matched[i].unmatched) unmatched++;
    if (unmatched != rounds)
      log.error($sformatf("%s: the model marks %0d records for a record frame, expected %0d",
                          what, unmatched, rounds));
    if (env.board.record_frames != rounds)
      log.error($sformatf("%s: %0d record frames for %0d rounds", what, env.board.record_frames,
                          rounds));
    expect_false_frames(false_count, what);
    if (env.model.refused_adoptions != 0)
      log.error($sformatf("%s: the model refused %0d adoptions", what,
                          env.model.refused_adoptions));
    check_counter(CNT_ADOPTED, 2 * rounds, what);
    check_counter(CNT_LOCK_LOSS, rounds, what);
  endtask
endclass
