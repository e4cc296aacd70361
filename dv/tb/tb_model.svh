// ============================================================================
// tb_model.svh : transaction-level reference model of the scan path
// ============================================================================

// ----------------------------------------------------------------------------
// Transactions
// ----------------------------------------------------------------------------

class tb_fevent;
  bit adopt;
  int start;
  int stop;
  bit [31:0] header;
  bit [7:0] seq;
  bit first;
  bit last;
  bit bank;
  int count;
  bit prov;
  int miss;
  bit miss_unknown;
  bit crc_ok;
  tb_bank cfg;
  int source;
  // The pins were given up inside the frame, or the event is a lone CUT record
  bit cut;
  bit cut_only;
  // The record has no status header to stand for it, so it owes a record frame
  bit unmatched;

  function string describe();
    if (cut_only) return $sformatf("CUT record RSEQ %0d", seq);
    return $sformatf(
        "SEQ %0d%s%s%s bank %0d COUNT %0d beats %0d..%0d%s%s",
        seq,
        first ? " FIRST" : "",
        last ? " LAST" : "",
        prov ? " PROV" : "",
        bank,
        count,
        start,
        stop - 1,
        adopt ? " adopted" : "",
        cut ? " cut" : ""
    );
  endfunction
endclass

class tb_record;
  bit [7:0] seq;
  bit crc_error;
  bit overrun;
  bit compare_fail;
  bit adopt;
  bit cut;
  int miss;
  int capture;
  int source;
  bit flush;
  bit unmatched;
  // CMPF is taken as seen, where a node clear raced the commit
  bit compare_fail_open;

  // Status header bits 28 and 26:8 with RV set
  function bit [31:0] header_bits();
    return {
      3'b0, cut, 1'b0, 2'(capture), 4'(miss), adopt, compare_fail, overrun, crc_error, 1'b1, seq, 8'h00
    };
  endfunction

  function string describe();
    return $sformatf(
        "RSEQ %0d CAP %0d MISS %0d ADOPT %0b CMPF %0b OVR %0b CRCE %0b CUT %0b",
        seq,
        capture,
        miss,
        adopt,
        compare_fail,
        overrun,
        crc_error,
        cut
    );
  endfunction
endclass

// With outputs set, the vector holds output fails of compressed compare mode
typedef struct {
  int pattern;
  int shift;
  chains_t vector;
  bit outputs;
} tb_log_entry_t;

class tb_egress_expect;
  bit prov;
  bit [7:0] seq;
  beat_t payload[$];
  int source;
endclass

// Counter order of the register map from FRAMES_OK
typedef enum int {
  CNT_FRAMES_OK,
  CNT_CRC_ERR,
  CNT_MISSING,
  CNT_LOCK_LOSS,
  CNT_CAPTURES,
  CNT_SUPPRESSED,
  CNT_OVERRUNS,
  CNT_TIMEOUTS,
  CNT_ADOPTED,
  CNT_ABANDONED,
  CNT_HDR_REJECT,
  CNT_NUM
} counter_e;

// What the framer held at the last give-up of the pins
typedef enum int {
  HELD_NOTHING,
  HELD_FRAME,
  HELD_PROV,
  HELD_PROV_TRACKED,
  HELD_ADOPTING,
  HELD_SYNC
} pin_held_e;

// Source of the fill beats that complete what the framer holds when the pins are given up
localparam int FILL_SOURCE = -3;
localparam int PIN_TIMEOUT_RESET = 1024;
localparam int PIN_LIMIT_MIN = 8;

typedef enum int {
  FR_HUNT,
  FR_FRAME,
  FR_GAP
} framer_mode_e;

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------

class tb_model;
  tb_log log;

  // Configuration timeline, tagged with the ingress beat it takes effect at
  tb_cfg_version versions[$];
  int seq_window = 8;
  int hunt_limit = 65536;
  int chain_length[NODES][CHAINS];
  bit touched[NODES];
  // Nodes enabled in a compressed mode in some programmed bank
  bit compressed[NODES];

  // Ingress beats after idle removal
  beat_t in_beats[$];
  int in_source[$];
  int in_index[$];
  longint in_cycle[$];

  // Main tracker
  framer_mode_e mode;
  int hunt_pos;
  int bound;
  tb_fevent current;
  bit in_adopt;
  bit has_ref;
  bit [7:0] ref_seq;
  bit [7:0] prev_seq;
  bit open_copy;
  bit open_copy_bank;
  longint hunt_start;
  int delivered_end;

  // Second tracker while a provisional frame runs
  bit second_active;
  framer_mode_e second_mode;
  int second_hunt;
  int second_bound;
  tb_fevent second_frame;
  bit [7:0] second_prev;
  // Last frame of the second tracker, while it passed and no candidate has failed since
  tb_fevent second_held;

  tb_fevent events[$];
  bit debug;

  // Cycles of output delay owed by adoptions (section 6.4), below zero as credit
  int owed;
  int gap_counted = -1;
  int refused_adoptions;

  // Pin wait of the in-system source, counted at the pins
  int pin_timeout = PIN_TIMEOUT_RESET;
  bit pin_waiting;
  int pin_count;
  bit pins_off;
  longint cut_cycle = -1;
  int cut_fill;
  // The last beat pushed came while a tracker was inside a frame
  bit beat_framed;
  pin_held_e cut_held;
  int cuts;
  // Records that owe a record frame: CUT records with CRCE clear and unmatched ADOPT records
  int unmatched_records;
  // From the verdict of a failed provisional frame that was not cut to the next delivered
  // frame's acceptance, the failed frame's header stands for the first ADOPT record
  bit adopt_window;
  int window_adopts;

  // Pattern tracker
  bit pattern_open;
  bit pattern_bank;
  int pattern_total;
  bit pattern_clean;
  int pattern_length;
  int pattern_sources[$];
  int shift_serial;
  int capture_serial;

  // Nodes and cores
  bit chain[NODES][CHAINS][$];
  bit fault[NODES][CHAINS][$];
  ack_mode_e core_mode[NODES];
  bit marker;
  bit unload[NODES];
  bit timeout_flag[NODES];
  int pattern_number[NODES];
  int fail_count[NODES][CHAINS];
  bit counted[NODES][CHAINS];
  int out_fail_count[NODES][CH_MAX];
  bit out_counted[NODES][CH_MAX];
  tb_log_entry_t fail_log[NODES][$];
  bit [RING_BITS-1:0] ring[NODES];
  // Shift index k of each node, restarted at a delivered FIRST frame and advanced by its own
  // shifts only, so it departs from the packet number where a node sat out frames of a bank
  int shift_index[NODES];

  // Results
  int counter[CNT_NUM];
  tb_record records[$];
  chains_t expect_shift[NODES][$];
  int expect_shift_serial[NODES][$];
  tb_capture_event expect_capture[NODES][$];
  // Shifts of a node before each of its captures
  int shift_total[NODES];
  int expect_capture_shifts[NODES][$];
  int captures_done;
  int captures_of_pattern[int];

  // Ground truth from the stimulus
  bit frame_corrupted[int];
  int frame_pattern[int];
  bit check_truth;

  function new(tb_log log);
    tb_cfg_version version = new();
    this.log = log;
    version.tag = 0;
    version.bank[0] = new();
    version.bank[1] = new();
    versions.push_back(version);
    for (int n = 0; n < NODES; n++) core_mode[n] = ACK_RANDOM;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  function tb_cfg_version version_at(int beat);
    for (int i = versions.size() - 1; i >= 0; i--) if (versions[i].tag <= beat) return versions[i];
    return versions[0];
  endfunction

  // A version takes effect at the next beat, or at an earlier one not yet received
  function void set_bank(int index, tb_bank bank, int beat = -1);
    tb_cfg_version last = versions[$];
    tb_cfg_version version = new();
    version.tag = (beat < 0) ? in_beats.size() : beat;
    version.bank[0] = last.bank[0];
    version.bank[1] = last.bank[1];
    version.bank[index] = bank.copy();
    versions.push_back(version);
    if (debug)
      $display(
          "[%0t] BANK %0d from beat %0d: %s valid %0b",
          $time,
          index,
          version.tag,
          bank.describe(),
          bank.valid
      );
    for (int n = 0; n < NODES; n++) begin
      if (bank.enable[n]) touched[n] = 1;
      if (bank.enable[n] && bank.compress[n]) compressed[n] = 1;
    end
  endfunction

  function void invalidate_banks();
    tb_cfg_version version = new();
    version.tag = in_beats.size();
    version.bank[0] = versions[$].bank[0].copy();
    version.bank[1] = versions[$].bank[1].copy();
    version.bank[0].valid = 0;
    version.bank[1].valid = 0;
    versions.push_back(version);
  endfunction

  // Validation rules in order, node rules per enabled node ascending
  function void validate(tb_bank bank, output int code, output int node);
    code = 0;
    node = 0;
    if (bank.packet_width < W || bank.packet_width > SW_CFG.packet_max) begin
      code = 1;
      return;
    end
    if (bank.pattern_length == 0) begin
      code = 2;
      return;
    end
    for (int n = 0; n < NODES; n++) begin
      if (!bank.enable[n]) continue;
      node = n;
      if (bank.count[n] < 1 || bank.count[n] > CHAINS) begin
        code = 3;
        return;
      end
      if (bank.compress[n] && (bank.channels[n] < 1 || bank.channels[n] > CH_MAX)) begin
        code = 7;
        return;
      end
      if (bank.compress[n] && (bank.outputs(n) > CH_MAX || bank.outputs(n) > bank.count[n])) begin
        code = 8;
        return;
      end
      if (bank.offset[n] + bank.slot_width(n) > bank.packet_width) begin
        code = 4;
        return;
      end
      for (int m = 0; m < NODES; m++) begin
        if (m == n || !bank.enable[m]) continue;
        if (bank.offset[n] < bank.offset[m] + bank.slot_width(
                m
            ) && bank.offset[m] < bank.offset[n] + bank.slot_width(
                n
            )) begin
          code = 5;
          return;
        end
      end
      for (int c = 0; c < bank.count[n]; c++) begin
        if (chain_length[n][c] > bank.pattern_length) begin
          code = 6;
          return;
        end
      end
    end
    node = 0;
  endfunction

  // Replica of the core contents, taken from the core models at start and after reset
  function void load_chains(tb_cores cores);
    for (int n = 0; n < NODES; n++)
    for (int c = 0; c < CHAINS; c++) begin
      chain[n][c] = cores.chain[n][c];
      fault[n][c] = cores.fault[n][c];
    end
    for (int n = 0; n < NODES; n++) core_mode[n] = cores.mode[n];
    marker = cores.marker;
  endfunction

  // --------------------------------------------------------------------------
  // Reset and clears
  // --------------------------------------------------------------------------

  function void reset();
    in_beats.delete();
    in_source.delete();
    in_index.delete();
    in_cycle.delete();
    versions.delete();
    begin
      tb_cfg_version version = new();
      version.tag = 0;
      version.bank[0] = new();
      version.bank[1] = new();
      versions.push_back(version);
    end
    mode = FR_HUNT;
    hunt_pos = 0;
    hunt_start = 0;
    hunt_limit = 65536;
    in_adopt = 0;
    has_ref = 0;
    delivered_end = 0;
    owed = 0;
    gap_counted = -1;
    refused_adoptions = 0;
    open_copy = 0;
    second_active = 0;
    events.delete();
    pin_timeout = PIN_TIMEOUT_RESET;
    pin_waiting = 0;
    pin_count = 0;
    pins_off = 0;
    cut_cycle = -1;
    cut_fill = 0;
    unmatched_records = 0;
    adopt_window = 0;
    window_adopts = 0;
    pattern_open = 0;
    seq_window   = 8;
    for (int n = 0; n < NODES; n++) begin
      unload[n] = 0;
      timeout_flag[n] = 0;
      ring[n] = '0;
      shift_index[n] = 0;
      shift_total[n] = 0;
      clear_node(n);
      for (int c = 0; c < CHAINS; c++) chain_length[n][c] = 0;
    end
    for (int i = 0; i < CNT_NUM; i++) begin
      counter[i] = 0;
      cleared[i] = 0;
    end
    records.delete();
  endfunction

  function void clear_node(int node);
    pattern_number[node] = 0;
    fail_log[node].delete();
    for (int c = 0; c < CHAINS; c++) begin
      fail_count[node][c] = 0;
      counted[node][c] = 0;
    end
    for (int j = 0; j < CH_MAX; j++) begin
      out_fail_count[node][j] = 0;
      out_counted[node][j] = 0;
    end
  endfunction

  // Interrupt status outlives a counter clear
  int cleared[CNT_NUM];

  function void clear_counters();
    for (int i = 0; i < CNT_NUM; i++) begin
      cleared[i] += counter[i];
      counter[i] = 0;
    end
  endfunction

  function bit ever(counter_e index);
    return counter[index] + cleared[index] > 0;
  endfunction

  function void invalidate_all();
    for (int n = 0; n < NODES; n++) unload[n] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Framer
  // --------------------------------------------------------------------------

  function bit [31:0] field(int start);
    bit [31:0] value = 0;
    for (int j = 0; j < FIELD_BEATS; j++) value |= 32'(in_beats[start+j]) << (j * W);
    return value;
  endfunction

  function int frame_beats(int count, int packet_width);
    return 3 * FIELD_BEATS + (count * packet_width + W - 1) / W;
  endfunction

  // HUNT_LIMIT is judged in the cycle of the candidate's last header beat. The count runs
  // from reset or the loss of lock, through failed provisional and adopted frames.
  function bit limit_expired(int start);
    return in_cycle[start+2*FIELD_BEATS-1] - hunt_start > hunt_limit;
  endfunction

  // Missing count of a frame adopted at this beat
  function void adopted_miss(tb_fevent frame, int beat);
    frame.miss_unknown = !has_ref || in_cycle[beat] - hunt_start > hunt_limit;
    frame.miss = frame.miss_unknown ? 0 : int'(8'(frame.seq - ref_seq - 1));
  endfunction

  function bit hunt_expired(longint now);
    return mode == FR_HUNT && now - hunt_start > hunt_limit;
  endfunction

  // Candidate at a beat boundary: locked applies SEQ = previous + 1, else the hunt window.
  // The second tracker's boundary applies both, and its missing count is from the reference.
  function bit candidate(int start, bit locked, bit [7:0] previous, bit bank_rule,
                         output tb_fevent frame, input bit second = 0);
    bit [31:0] header;
    tb_cfg_version version;
    tb_bank bank;
    bit [7:0] distance;
    bit waived;
    frame = null;
    if (field(start) != SYNC_WORD) return 0;
    // A header that holds a fill beat is broken, whatever its bits
    for (int j = FIELD_BEATS; j < 2 * FIELD_BEATS; j++)
      if (in_source[start+j] == FILL_SOURCE) return 0;
    header = field(start + FIELD_BEATS);
    if (header_crc(header) != header[7:0]) return 0;
    if (header[31]) return 0;
    version = version_at(start);
    bank = version.bank[header[30]];
    if (!bank.valid) return 0;
    if (int'(header[19:8]) > bank.limit) return 0;
    frame = new();
    frame.start = start;
    frame.header = header;
    frame.bank = header[30];
    frame.last = header[29];
    frame.first = header[28];
    frame.seq = header[27:20];
    frame.count = header[19:8];
    frame.cfg = bank;
    frame.stop = start + frame_beats(frame.count, bank.packet_width);
    frame.source = (in_index[start] == 0) ? in_source[start] : -1;
    waived = has_ref && limit_expired(start);
    if (locked && frame.seq != 8'(previous + 1)) return 0;
    if (locked && !second) begin
      frame.miss = 0;
    end else if (waived) begin
      frame.miss_unknown = 1;
    end else if (has_ref) begin
      distance = frame.seq - ref_seq;
      if (distance < 1 || int'(distance) > seq_window) return 0;
      frame.miss = 8'(distance - 1);
    end else begin
      frame.miss_unknown = 1;
    end
    // The second tracker's boundary is judged as in LOCKED, so the bank rule applies there
    // whatever the missing count. A candidate refused there is found again by the hunt from
    // the same beat, where the rule needs a missing count of zero.
    if (bank_rule && open_copy && !frame.first && frame.bank != open_copy_bank &&
        (locked || (!frame.miss_unknown && frame.miss == 0)))
      return 0;
    return 1;
  endfunction

  function bit frame_crc_ok(tb_fevent frame);
    bit [31:0] crc = 32'hFFFF_FFFF;
    crc = crc32c_word(crc, field(frame.start + FIELD_BEATS), 32);
    for (int b = frame.start + 2 * FIELD_BEATS; b < frame.stop - FIELD_BEATS; b++)
    crc = crc32c_word(crc, 32'(in_beats[b]), W);
    return (crc ^ 32'hFFFF_FFFF) == field(frame.stop - FIELD_BEATS);
  endfunction

  function void track_open_copy(tb_fevent frame);
    if (frame.miss_unknown || frame.miss != 0) open_copy = 0;
    if (frame.first) begin
      open_copy = 1;
      open_copy_bank = frame.bank;
    end
    if (frame.last) open_copy = 0;
  endfunction

  function void start_frame(tb_fevent frame, bit provisional);
    if (owed < 0) owed = 0;
    adopt_window = 0;
    current = frame;
    current.prov = provisional;
    mode = FR_FRAME;
    track_open_copy(frame);
    if (provisional) begin
      second_active = 1;
      second_mode   = FR_HUNT;
      second_hunt   = frame.start + 1;
      second_held   = null;
    end
  endfunction

  function void hunt_scan(int beat);
    tb_fevent frame;
    while (hunt_pos + 2 * FIELD_BEATS - 1 <= beat) begin
      if (candidate(hunt_pos, 0, 0, 1, frame)) begin
        hunt_pos++;
        // A frame whose first beats went out inside a failed frame can only be adopted
        if (frame.start < delivered_end) begin
          adopted_miss(frame, beat);
          adopt_frame(frame);
          return;
        end
        start_frame(frame, 1);
        return;
      end
      gap_beat(hunt_pos);
      hunt_pos++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Make-up of adoption delay
  // --------------------------------------------------------------------------

  // Idle input cycles before the beat of the given cycle, down to the credit floor
  function void idle_make_up(longint cycle);
    longint idle;
    if (in_cycle.size() == 0) return;
    idle = cycle - in_cycle[$] - 1;
    if (idle <= 0) return;
    owed = (owed - idle < 1 - 64 / W) ? 1 - 64 / W : int'(owed - idle);
  endfunction

  // A beat that no delivered frame holds, counted once
  function void gap_beat(int beat);
    if (beat < delivered_end || beat <= gap_counted) return;
    gap_counted = beat;
    if (owed > 0) owed--;
  endfunction

  // Judged at the provisional frame's last beat, before that verdict adds to the count
  function bit adoption_allowed(string what);
    if (owed <= 0) return 1;
    if (debug) $display("[%0t] ADOPTION of %s refused, %0d cycles owed", $time, what, owed);
    refused_adoptions++;
    return 0;
  endfunction

  // A provisional or adopted frame that fails its CRC was never locked
  function void go_hunt(int beat, int not_before);
    mode = FR_HUNT;
    hunt_pos = beat - 2 * FIELD_BEATS + 2;
    if (hunt_pos < not_before) hunt_pos = not_before;
  endfunction

  function void second_step(int beat);
    tb_fevent frame;
    case (second_mode)
      FR_HUNT:
      while (second_hunt + 2 * FIELD_BEATS - 1 <= beat) begin
        if (candidate(second_hunt, 0, 0, 1, frame, 1)) begin
          second_hunt++;
          second_frame = frame;
          second_mode  = FR_FRAME;
          break;
        end
        second_hunt++;
      end
      FR_FRAME:
      if (beat == second_frame.stop - 1) begin
        if (frame_crc_ok(second_frame)) begin
          second_held  = second_frame;
          second_prev  = second_frame.seq;
          second_mode  = FR_GAP;
          second_bound = second_frame.stop;
        end else begin
          second_held = null;
          second_mode = FR_HUNT;
          second_hunt = second_frame.stop;
        end
      end
      FR_GAP:
      if (beat == second_bound + 2 * FIELD_BEATS - 1) begin
        if (candidate(second_bound, 1, second_prev, 1, frame, 1)) begin
          second_held  = null;
          second_frame = frame;
          second_mode  = FR_FRAME;
        end else begin
          second_held = null;
          second_mode = FR_HUNT;
          second_hunt = second_bound;
          second_step(beat);
        end
      end
    endcase
  endfunction

  function void end_frame(int beat);
    bit good = frame_crc_ok(current) && !current.cut;
    if (in_adopt) begin
      in_adopt = 0;
      if (good) begin
        current.adopt  = 1;
        current.crc_ok = 1;
        mark_adopt(current);
        events.push_back(current);
        has_ref = 1;
        ref_seq = current.seq;
        prev_seq = current.seq;
        mode = FR_GAP;
        bound = current.stop;
      end else begin
        go_hunt(beat, current.start + 1);
      end
      return;
    end
    current.crc_ok = good;
    events.push_back(current);
    delivered_end = current.stop;

    // A cut provisional frame fails as a false sync, adopts nothing and keeps the reference
    if (current.prov && current.cut) begin
      second_active = 0;
      mode = FR_HUNT;
      hunt_pos = current.stop;
      return;
    end
    if (current.prov && !good) begin
      adopt_window  = 1;
      window_adopts = 0;
      if (second_active && second_mode == FR_FRAME && second_frame.stop - 1 > beat) begin
        tb_fevent adopted = second_frame;
        if (!adoption_allowed(adopted.describe()))
          log.error($sformatf("refused adoption of %s in flight is not modelled",
                              adopted.describe()));
        if (second_frame.stop - 1 == beat + 1) owed++;
        adopted_miss(adopted, beat);
        adopt_frame(adopted);
      end else if (second_active && second_mode == FR_GAP && second_held != null) begin
        // Refused, the framer hunts on from the held frame's boundary as if nothing were held
        if (adoption_allowed(second_held.describe())) begin
          owed += 2;
          adopt_held(second_held, beat);
        end else begin
          mode = FR_HUNT;
          hunt_pos = second_bound;
        end
      end else begin
        go_hunt(beat, current.start + 1);
      end
      second_active = 0;
      return;
    end
    second_active = 0;
    has_ref = 1;
    ref_seq = current.seq;
    prev_seq = current.seq;
    mode = FR_GAP;
    bound = current.stop;
  endfunction

  // Only the first ADOPT record of the window has a status header
  function void mark_adopt(tb_fevent frame);
    frame.unmatched = !adopt_window || window_adopts > 0;
    if (adopt_window) window_adopts++;
    if (frame.unmatched) unmatched_records++;
  endfunction

  // Adopted frames are tracked to their CRC without delivery
  function void adopt_frame(tb_fevent frame);
    current = frame;
    in_adopt = 1;
    mode = FR_FRAME;
    track_open_copy(frame);
  endfunction

  // The held frame has passed, so its record is due now and LOCKED resumes at its end
  function void adopt_held(tb_fevent held, int beat);
    held.adopt = 1;
    held.crc_ok = 1;
    adopted_miss(held, beat);
    track_open_copy(held);
    mark_adopt(held);
    events.push_back(held);
    has_ref = 1;
    ref_seq = held.seq;
    prev_seq = held.seq;
    mode = FR_GAP;
    bound = held.stop;
  endfunction

  // Beats pushed without a cycle, as from the in-system source, take the time of the last one
  function void push_beat(beat_t data, int source, int index, longint cycle = -1);
    int beat = in_beats.size();
    tb_fevent frame;
    if (cycle < 0) cycle = (in_cycle.size() > 0) ? in_cycle[$] : 0;
    idle_make_up(cycle);
    beat_framed = in_frame();
    in_beats.push_back(data);
    in_source.push_back(source);
    in_index.push_back(index);
    in_cycle.push_back(cycle);
    if (second_active) second_step(beat);
    case (mode)
      FR_HUNT:  hunt_scan(beat);
      FR_GAP:
      if (beat == bound + 2 * FIELD_BEATS - 1) begin
        // After a held frame the sync word can begin inside the failed provisional frame.
        // LOCKED has returned at the held frame, so the waiver is over and MISS stays 0.
        if (candidate(bound, 1, prev_seq, 1, frame)) begin
          if (frame.start < delivered_end) adopt_frame(frame);
          else start_frame(frame, 0);
        end else begin
          if (field(bound) == SYNC_WORD) counter[CNT_HDR_REJECT]++;
          counter[CNT_LOCK_LOSS]++;
          mode = FR_HUNT;
          hunt_start = cycle;
          hunt_pos = bound;
          hunt_scan(beat);
        end
      end
      FR_FRAME: begin
        // The last beat of an adopted frame that passes carries its record
        if (in_adopt && (beat < current.stop - 1 || !frame_crc_ok(current) || current.cut))
          gap_beat(beat);
        if (beat == current.stop - 1) end_frame(beat);
      end
    endcase
  endfunction

  function bit locked();
    return mode != FR_HUNT;
  endfunction

  // From a header's acceptance to its frame's CRC beat, in either tracker
  function bit in_frame();
    return mode == FR_FRAME || (second_active && second_mode == FR_FRAME);
  endfunction

  // --------------------------------------------------------------------------
  // Pins given up by the in-system source
  // --------------------------------------------------------------------------

  function int pin_limit();
    return (pin_timeout > PIN_LIMIT_MIN) ? pin_timeout : PIN_LIMIT_MIN;
  endfunction

  // One cycle of the source's wait. Only a pin beat taken inside a frame restarts the count.
  // Returns 1 on the give-up.
  function bit pin_step(bit framed_beat, longint cycle);
    if (!pin_waiting || pins_off) return 0;
    if (framed_beat) begin
      pin_count = 0;
      return 0;
    end
    pin_count++;
    if (pin_count < pin_limit()) return 0;
    pin_waiting = 0;
    pins_off = 1;
    cut_cycle = cycle;
    cut_fill = cut_pins(cycle);
    return 1;
  endfunction

  // The newest beats since the end of the last frame begin a sync word, or hold a whole sync
  // word and part of a header
  function bit sync_in_progress();
    int size = in_beats.size();
    int floor = (mode == FR_GAP) ? bound : hunt_pos;
    for (int held = 1; held < 2 * FIELD_BEATS; held++) begin
      int start = size - held;
      bit match = 1;
      if (start < floor || start < 0) break;
      for (int j = 0; j < FIELD_BEATS && j < held; j++)
        if (in_beats[start+j] != beat_t'(SYNC_WORD >> (j * W))) match = 0;
      if (match) return 1;
    end
    return 0;
  endfunction

  function bit holds_pin_state();
    return mode == FR_FRAME || sync_in_progress();
  endfunction

  // The framer feeds itself fill beats until it holds no pin state. Returns their number.
  function int cut_pins(longint cycle);
    int fed = 0;
    cuts++;
    cut_held = (mode == FR_FRAME) ? (in_adopt ? HELD_ADOPTING : HELD_FRAME) :
        holds_pin_state() ? HELD_SYNC : HELD_NOTHING;
    if (cut_held == HELD_FRAME && current.prov)
      cut_held = (second_active && second_mode == FR_FRAME) ? HELD_PROV_TRACKED : HELD_PROV;
    if (mode == FR_FRAME && !in_adopt) begin
      current.cut = 1;
      second_active = 0;
    end else if (holds_pin_state()) begin
      tb_fevent note = new();
      note.cut = 1;
      note.cut_only = 1;
      note.unmatched = 1;
      note.source = FILL_SOURCE;
      if (mode == FR_FRAME) begin
        note.seq = current.seq;
        note.source = current.source;
        current.cut = 1;
      end
      events.push_back(note);
      unmatched_records++;
    end
    if (debug)
      $display("[%0t] PINS given up at cycle %0d, %s: %s", $time, cycle, cut_held.name(),
               (mode == FR_FRAME) ? current.describe() : "");
    while (holds_pin_state()) begin
      push_beat('0, FILL_SOURCE, -1, cycle + 1 + fed);
      fed++;
    end
    if (owed > 0) owed = 0;
    return fed;
  endfunction

  // --------------------------------------------------------------------------
  // Sequencer, nodes and egress
  // --------------------------------------------------------------------------

  function void note_missing(tb_fevent frame);
    if (frame.miss_unknown || frame.miss != 0) begin
      if (pattern_open) begin
        counter[CNT_ABANDONED]++;
        pattern_open = 0;
      end
      invalidate_all();
    end
  endfunction

  function void open_pattern(tb_fevent frame, bit clean);
    if (pattern_open) begin
      counter[CNT_ABANDONED]++;
      invalidate_all();
    end
    pattern_open   = 1;
    pattern_bank   = frame.bank;
    pattern_total  = 0;
    pattern_clean  = clean;
    pattern_length = frame.cfg.pattern_length;
    pattern_sources.delete();
  endfunction

  function void shift_chain(int node, int index, bit data);
    if (chain[node][index].size() == 0) return;
    void'(chain[node][index].pop_back());
    chain[node][index].push_front(data);
  endfunction

  function int close_pattern(tb_fevent frame, bit clean_frame);
    int outcome;
    if (pattern_open && pattern_clean && clean_frame && pattern_total == pattern_length) begin
      bit any_timeout = 0;
      tb_bank cfg = frame.cfg;
      counter[CNT_CAPTURES]++;
      for (int n = 0; n < NODES; n++) begin
        if (!cfg.enable[n]) begin
          unload[n] = 0;
          continue;
        end
        begin
          tb_capture_event event_item = new();
          event_item.serial = capture_serial;
          for (int c = 0; c < CHAINS; c++) event_item.load[c] = chain[n][c];
          expect_capture[n].push_back(event_item);
          expect_capture_shifts[n].push_back(shift_total[n]);
        end
        if (core_mode[n] != ACK_NEVER)
          for (int c = 0; c < CHAINS; c++) begin
            tb_capture(chain[n][c], n, c, marker);
            for (int i = 0; i < chain[n][c].size(); i++) chain[n][c][i] ^= fault[n][c][i];
          end
        if (core_mode[n] == ACK_RANDOM || core_mode[n] == ACK_FIXED) begin
          unload[n] = 1;
        end else begin
          unload[n] = 0;
          timeout_flag[n] = 1;
          any_timeout = 1;
        end
      end
      capture_serial++;
      captures_done++;
      if (check_truth) check_capture_truth();
      if (any_timeout) counter[CNT_TIMEOUTS]++;
      outcome = any_timeout ? SW_CAP_TIMEOUT : SW_CAP_CAPTURED;
    end else begin
      counter[CNT_SUPPRESSED]++;
      invalidate_all();
      outcome = SW_CAP_SUPPRESSED;
    end
    pattern_open = 0;
    return outcome;
  endfunction

  // Every frame of a captured pattern must be an intact frame of one generated pattern
  function void check_capture_truth();
    int pattern = -1;
    foreach (pattern_sources[i]) begin
      int source = pattern_sources[i];
      if (source < 0) begin
        log.error("capture on a pattern that holds a false frame");
        return;
      end
      if (frame_corrupted.exists(source)) begin
        log.error($sformatf("capture on a pattern that holds corrupted frame %0d", source));
        return;
      end
      if (pattern < 0) pattern = frame_pattern[source];
      else if (frame_pattern[source] != pattern) begin
        log.error("capture on frames of different patterns");
        return;
      end
    end
    if (pattern >= 0) captures_of_pattern[pattern]++;
  endfunction

  function void push_record(tb_fevent frame, bit overrun, bit compare_fail, int outcome);
    tb_record record = new();
    record.seq = frame.seq;
    record.crc_error = !frame.crc_ok;
    record.overrun = overrun;
    record.compare_fail = compare_fail;
    record.adopt = frame.adopt;
    record.cut = frame.cut;
    record.miss = frame.miss_unknown ? 15 : (frame.miss > 15 ? 15 : frame.miss);
    record.capture = frame.last ? outcome : 0;
    record.source = frame.source;
    record.unmatched = frame.unmatched;
    records.push_back(record);
    counter[CNT_MISSING] += frame.miss_unknown ? 1 : frame.miss;
    if (frame.crc_ok) counter[CNT_FRAMES_OK]++;
    else counter[CNT_CRC_ERR]++;
  endfunction

  // A CUT record without a delivered frame
  function void process_cut(tb_fevent frame);
    tb_record record = new();
    if (pattern_open) pattern_clean = 0;
    invalidate_all();
    record.seq = frame.seq;
    record.cut = 1;
    record.source = frame.source;
    record.unmatched = frame.unmatched;
    records.push_back(record);
  endfunction

  function void process_adopted(tb_fevent frame);
    int outcome = 0;
    note_missing(frame);
    if (frame.first) open_pattern(frame, 0);
    if (pattern_open) pattern_clean = 0;
    invalidate_all();
    counter[CNT_ADOPTED]++;
    if (frame.last) outcome = close_pattern(frame, 0);
    push_record(frame, 0, 0, outcome);
  endfunction

  // One shift of a node in a compressed mode: ring, phase shifter, compactor and the slot
  // bits out. Chains with their X-mask bit set never reach an output.
  function void shift_compressed(int node, tb_bank cfg, int length, int slot,
                                 ref bit bits_in[$], ref bit bits_out[$],
                                 output chains_t scan_in, output chains_t fails);
    bit [RING_CHANNELS-1:0] inputs = '0;
    bit [CH_MAX-1:0] compacted = '0;
    int m = cfg.channels[node];
    int q = cfg.outputs(node);
    scan_in = '0;
    fails = '0;

    // Ring and phase shifter
    for (int i = 0; i < m && i < CH_MAX; i++) inputs[i] = bits_in[slot+i];
    ring[node] = ring_next(ring[node], shift_index[node] == 0, inputs, m);
    for (int c = 0; c < cfg.count[node] && c < CHAINS; c++)
    if (shift_index[node] >= length - chain_length[node][c])
      scan_in[c] = ring_phase(ring[node], c);

    // Compactor
    for (int c = 0; c < cfg.count[node] && c < CHAINS; c++) begin
      bit response = (chain[node][c].size() > 0) ? chain[node][c][$] : 1'b0;
      if (cfg.xmask[node][c] || shift_index[node] >= chain_length[node][c]) continue;
      compacted[c%q] ^= response;
    end

    // Slot bits out
    if (cfg.compare[node]) begin
      for (int i = 0; i < m; i++) bits_out[slot+i] = 0;
      for (int j = 0; j < q; j++) begin
        bit expected = bits_in[slot+m+2*j];
        bit mask = bits_in[slot+m+2*j+1];
        fails[j] = unload[node] && mask && compacted[j] != expected;
        bits_out[slot+m+2*j] = compacted[j];
        bits_out[slot+m+2*j+1] = fails[j];
      end
    end else begin
      for (int j = 0; j < cfg.slot_width(node); j++)
      bits_out[slot+j] = (j < q) ? compacted[j] : 1'b0;
    end
  endfunction

  // Observed egress beats give the shifted packet count where overruns are allowed
  function tb_egress_expect process_delivered(tb_fevent frame, beat_t observed[$],
                                              bit overrun_allowed);
    tb_egress_expect result = new();
    tb_bank cfg = frame.cfg;
    int width = cfg.packet_width;
    int nbeats = frame.stop - frame.start - 3 * FIELD_BEATS;
    int shifted = frame.count;
    int length;
    bit bits_in[$];
    bit bits_out[$];
    bit overrun;
    bit compare_fail;
    int outcome = 0;
    tb_log_entry_t pending[NODES][$];

    result.prov = frame.prov;
    result.seq = frame.seq;
    result.source = frame.source;
    for (int b = 0; b < nbeats; b++) begin
      beat_t data = in_beats[frame.start+2*FIELD_BEATS+b];
      for (int i = 0; i < W; i++) bits_in.push_back(data[i]);
    end
    bits_out = bits_in;

    if (overrun_allowed && marker && cfg.enable[0] && !cfg.compress[0] &&
        observed.size() == frame.stop - frame.start)
      for (int k = 0; k < frame.count; k++) begin
        int position = k * width + cfg.offset[0];
        if (!observed[2*FIELD_BEATS+position/W][position%W]) begin
          shifted = k;
          break;
        end
      end

    // Frame start
    note_missing(frame);
    if (frame.first) begin
      open_pattern(frame, 1);
      for (int n = 0; n < NODES; n++) begin
        pattern_number[n] = (pattern_number[n] + 1) % 65536;
        shift_index[n] = 0;
        for (int c = 0; c < CHAINS; c++) counted[n][c] = 0;
        for (int j = 0; j < CH_MAX; j++) out_counted[n][j] = 0;
      end
    end
    if (pattern_open) pattern_sources.push_back(frame.source);
    length = pattern_open ? pattern_length : cfg.pattern_length;

    // Packets
    for (int k = 0; k < frame.count; k++) begin
      int base = k * width;
      if (k >= shifted) begin
        for (int n = 0; n < NODES; n++)
        if (cfg.enable[n])
          for (int j = 0; j < cfg.slot_width(n); j++) bits_out[base+cfg.offset[n]+j] = 0;
        continue;
      end
      for (int n = 0; n < NODES; n++) begin
        chains_t scan_in = '0;
        chains_t fails = '0;
        int slot = base + cfg.offset[n];
        if (!cfg.enable[n]) continue;
        if (cfg.compress[n]) begin
          shift_compressed(n, cfg, length, slot, bits_in, bits_out, scan_in, fails);
        end else begin
          for (int c = 0; c < CHAINS; c++) begin
            int chain_len = chain_length[n][c];
            bit response = (chain[n][c].size() > 0) ? chain[n][c][$] : 1'b0;
            bit returned = (shift_index[n] < chain_len) ? response : 1'b0;
            if (c < cfg.count[n]) begin
              if (cfg.compare[n]) begin
                bit expected = bits_in[slot+3*c+1];
                bit mask = bits_in[slot+3*c+2];
                bit fail = unload[n] && shift_index[n] < chain_len && mask && response != expected;
                scan_in[c] = (shift_index[n] >= length - chain_len) ? bits_in[slot+3*c] : 1'b0;
                bits_out[slot+3*c] = returned;
                bits_out[slot+3*c+1] = fail;
                bits_out[slot+3*c+2] = 0;
                fails[c] = fail;
              end else begin
                scan_in[c] = (shift_index[n] >= length - chain_len) ? bits_in[slot+c] : 1'b0;
                bits_out[slot+c] = returned;
              end
            end
          end
        end
        for (int c = 0; c < CHAINS; c++) shift_chain(n, c, scan_in[c]);
        expect_shift[n].push_back(scan_in);
        expect_shift_serial[n].push_back(shift_serial);
        shift_total[n]++;
        if (fails != 0) begin
          tb_log_entry_t entry;
          entry.pattern = pattern_number[n];
          entry.shift   = shift_index[n] % 65536;
          entry.vector  = fails;
          entry.outputs = cfg.compress[n];
          pending[n].push_back(entry);
        end
        shift_index[n]++;
      end
      shift_serial++;
    end

    // Pattern accounting
    overrun = shifted < frame.count;
    if (pattern_open) begin
      pattern_total += frame.count;
      if (pattern_total > pattern_length) pattern_clean = 0;
      if (overrun || !frame.crc_ok) pattern_clean = 0;
    end
    if (overrun) begin
      counter[CNT_OVERRUNS]++;
      invalidate_all();
    end

    // Verdict
    compare_fail = 0;
    for (int n = 0; n < NODES; n++) begin
      if (!frame.crc_ok || !unload[n] || pending[n].size() == 0) continue;
      compare_fail = 1;
      for (int e = 0; e < pending[n].size(); e++) begin
        if (pending[n][e].outputs) begin
          for (int j = 0; j < CH_MAX; j++)
          if (pending[n][e].vector[j] && !out_counted[n][j]) begin
            out_counted[n][j] = 1;
            if (out_fail_count[n][j] < 255) out_fail_count[n][j]++;
          end
        end else begin
          for (int c = 0; c < CHAINS; c++)
          if (pending[n][e].vector[c] && !counted[n][c]) begin
            counted[n][c] = 1;
            if (fail_count[n][c] < 255) fail_count[n][c]++;
          end
        end
        if (fail_log[n].size() < LOG_DEPTH) fail_log[n].push_back(pending[n][e]);
      end
    end
    // A provisional frame that fails its CRC was a false sync and closes nothing. A cut one
    // still gets a record, with MISS and CAP zero.
    if (frame.cut) invalidate_all();
    if (frame.prov && !frame.crc_ok) begin
      invalidate_all();
      if (frame.cut) begin
        tb_record record = new();
        record.seq = frame.seq;
        record.crc_error = 1;
        record.cut = 1;
        record.overrun = overrun;
        record.source = frame.source;
        records.push_back(record);
        counter[CNT_CRC_ERR]++;
      end
    end else begin
      if (frame.last) outcome = close_pattern(frame, frame.crc_ok);
      push_record(frame, overrun, compare_fail, outcome);
    end

    for (int b = 0; b < nbeats; b++) begin
      beat_t data;
      for (int i = 0; i < W; i++) data[i] = bits_out[b*W+i];
      result.payload.push_back(data);
    end
    return result;
  endfunction
endclass
