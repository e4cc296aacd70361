// ============================================================================
// tb_agents.svh : core models, packet driver, egress monitor, APB driver
// ============================================================================

// ----------------------------------------------------------------------------
// Error sink
// ----------------------------------------------------------------------------

class tb_log;
  int errors;
  string first_error;
  int shown;

  function void error(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (shown < 40) begin
      $display("[%0t] ERROR %s", $time, text);
      shown++;
    end
  endfunction

  function void note(string text);
    $display("[%0t] %s", $time, text);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Core clock-controller models
// ----------------------------------------------------------------------------

typedef enum int {
  ACK_RANDOM,
  ACK_FIXED,
  ACK_NEVER,
  ACK_LATE_RISE,
  ACK_LATE_FALL
} ack_mode_e;

typedef enum int {
  HS_IDLE,
  HS_WAIT_RISE,
  HS_HIGH,
  HS_WAIT_FALL,
  HS_DEAD
} hs_state_e;

typedef struct {
  longint  cycle;
  chains_t scan_in;
} tb_shift_t;

class tb_capture_event;
  longint cycle;
  int serial;
  bit load[CHAINS][$];
endclass

class tb_cores;
  virtual sw_tb_if vif;
  tb_log log;
  tb_rng rng;
  longint cycle;
  bit marker;

  bit chain[NODES][CHAINS][$];
  bit fault[NODES][CHAINS][$];
  ack_mode_e mode[NODES];
  int fixed_latency[NODES];

  hs_state_e state[NODES];
  int timer[NODES];
  bit ack[NODES];
  bit shift_pending[NODES];
  chains_t shift_data[NODES];
  bit dirty[NODES];

  bit reset_seen;
  tb_shift_t shifts[NODES][$];
  tb_capture_event captures[NODES][$];
  int shift_total[NODES];
  int capture_total[NODES];

  // Chains whose scan_out is driven unknown, per node
  chains_t x_chains[NODES];
  int x_shifts[NODES];

  // Shift count of every capture request, kept for the tests
  int shifts_since_capture[NODES];
  int shifts_at_capture[NODES][$];

  function new(virtual sw_tb_if vif, tb_log log, tb_rng rng);
    this.vif = vif;
    this.log = log;
    this.rng = rng;
    for (int n = 0; n < NODES; n++) begin
      mode[n] = ACK_RANDOM;
      fixed_latency[n] = ACK_MAX;
      dirty[n] = 1;
    end
  endfunction

  function void set_length(int node, int index, int length);
    chain[node][index].delete();
    fault[node][index].delete();
    for (int i = 0; i < length; i++) begin
      chain[node][index].push_back(
          ((node * 5 + index * 11 + i * 3) % 7) < 3 || (marker && node == 0 && index == 0));
      fault[node][index].push_back(0);
    end
    dirty[node] = 1;
  endfunction

  function void drive_x(int node, chains_t chains);
    x_chains[node] = chains;
    dirty[node] = 1;
  endfunction

  function bit in_spec(int node);
    return mode[node] == ACK_RANDOM || mode[node] == ACK_FIXED;
  endfunction

  function int latency(int node);
    if (mode[node] == ACK_FIXED) return fixed_latency[node];
    return rng.range(1, ACK_MAX);
  endfunction

  function void do_capture(int node);
    for (int c = 0; c < CHAINS; c++) begin
      tb_capture(chain[node][c], node, c, marker);
      for (int i = 0; i < chain[node][c].size(); i++) chain[node][c][i] ^= fault[node][c][i];
    end
    dirty[node] = 1;
  endfunction

  function void record_capture(int node);
    tb_capture_event event_item = new();
    event_item.cycle = cycle;
    for (int c = 0; c < CHAINS; c++) event_item.load[c] = chain[node][c];
    captures[node].push_back(event_item);
    shifts_at_capture[node].push_back(shifts_since_capture[node]);
    shifts_since_capture[node] = 0;
    capture_total[node]++;
  endfunction

  // Sampled at the falling edge: a shift seen now takes effect at the next rising edge
  function void step();
    bit any_shift;
    bit any_open;
    string who;
    cycle++;

    // Shifts of the last rising edge
    for (int n = 0; n < NODES; n++) begin
      if (!shift_pending[n]) continue;
      for (int c = 0; c < CHAINS; c++) begin
        if (chain[n][c].size() == 0) continue;
        void'(chain[n][c].pop_back());
        chain[n][c].push_front(shift_data[n][c]);
      end
      shift_pending[n] = 0;
      dirty[n] = 1;
    end

    // Requests and handshakes
    for (int n = 0; n < NODES; n++) begin
      logic shift;
      logic request;
      shift   = vif.core_req[n].shift;
      request = vif.core_req[n].capture_req;
      if (!vif.rst_n && reset_seen && (shift !== 1'b0 || request !== 1'b0))
        log.error($sformatf("node %0d core_req active during reset", n));
      if ($isunknown(shift) || $isunknown(request)) begin
        if (vif.rst_n) log.error($sformatf("node %0d core_req unknown", n));
        continue;
      end
      // A reset ends every handshake, so a request may fall before its ack
      if (!vif.rst_n) begin
        state[n] = HS_IDLE;
        ack[n]   = 0;
        shifts_since_capture[n] = 0;
        continue;
      end
      case (state[n])
        HS_IDLE:
        if (request) begin
          record_capture(n);
          if (mode[n] == ACK_NEVER) begin
            state[n] = HS_DEAD;
          end else begin
            timer[n] = (mode[n] == ACK_LATE_RISE) ? ACK_TIMEOUT + 3 : latency(n);
            state[n] = HS_WAIT_RISE;
          end
        end
        HS_DEAD: if (!request) state[n] = HS_IDLE;
        default: ;
      endcase
      if (state[n] == HS_WAIT_RISE) begin
        timer[n]--;
        if (in_spec(n) && !request)
          log.error($sformatf("node %0d lowered capture_req prior capture_ack", n));
        if (timer[n] <= 0) begin
          do_capture(n);
          ack[n]   = 1;
          state[n] = HS_HIGH;
        end
      end else if (state[n] == HS_HIGH) begin
        if (!request) begin
          timer[n] = (mode[n] == ACK_LATE_FALL) ? ACK_TIMEOUT + 3 :
              (mode[n] == ACK_LATE_RISE) ? 2 : latency(n);
          state[n] = HS_WAIT_FALL;
        end
      end else if (state[n] == HS_WAIT_FALL) begin
        if (request && in_spec(n))
          log.error($sformatf("node %0d raised capture_req prior capture_ack fell", n));
      end
      if (state[n] == HS_WAIT_FALL) begin
        timer[n]--;
        if (timer[n] <= 0) begin
          ack[n]   = 0;
          state[n] = HS_IDLE;
        end
      end
      if (shift) begin
        tb_shift_t item;
        if (request || ack[n])
          log.error($sformatf("node %0d shift while its capture handshake is open", n));
        item.cycle   = cycle;
        item.scan_in = vif.core_req[n].scan_in;
        shifts[n].push_back(item);
        shift_total[n]++;
        shifts_since_capture[n]++;
        if (x_chains[n] != 0) x_shifts[n]++;
        shift_pending[n] = 1;
        shift_data[n] = item.scan_in;
        any_shift = 1;
      end
      if (in_spec(n) && (request || ack[n])) begin
        any_open = 1;
        who = $sformatf("%0d", n);
      end
    end
    if (any_shift && any_open)
      log.error($sformatf("a core shifts while node %s has its capture handshake open", who));
    reset_seen = !vif.rst_n;

    // Drive the responses
    for (int n = 0; n < NODES; n++) begin
      if (dirty[n]) begin
        logic [CHAINS-1:0] value = '0;
        for (int c = 0; c < CHAINS; c++) begin
          if (chain[n][c].size() > 0) value[c] = chain[n][c][$];
          if (x_chains[n][c]) value[c] = 1'bx;
        end
        vif.core_rsp[n].scan_out = value;
        dirty[n] = 0;
      end
      vif.core_rsp[n].capture_ack = ack[n];
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Packet bus driver
// ----------------------------------------------------------------------------

typedef struct {
  beat_t data;
  int frame_id;
  int index;
  longint cycle;
} tb_sent_t;

class tb_pkt_driver;
  virtual sw_tb_if vif;
  tb_rng rng;
  tb_beat_t queue[$];
  tb_sent_t sent[$];
  longint cycle;
  longint beats_sent;
  longint first_cycle[int];
  longint last_cycle[int];

  function new(virtual sw_tb_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void load(tb_stream stream);
    foreach (stream.items[i]) queue.push_back(stream.items[i]);
    stream.items.delete();
  endfunction

  function bit busy();
    return queue.size() > 0;
  endfunction

  function void flush();
    queue.delete();
  endfunction

  // Valid beats of noise on the pins while the framer listens to another input
  bit noise;
  int noise_beats;

  function void step();
    cycle++;
    if (!vif.rst_n || queue.size() == 0 || queue[0].idle > 0) begin
      if (queue.size() > 0 && vif.rst_n) queue[0].idle--;
      vif.pkt_in_valid = noise && queue.size() == 0 && vif.rst_n;
      if (vif.pkt_in_valid) noise_beats++;
      vif.pkt_in_data = beat_t'({rng.next(), rng.next()});
      return;
    end
    if (queue[0].frame_id == -2) begin
      void'(queue.pop_front());
      vif.pkt_in_valid = 0;
      return;
    end
    begin
      tb_beat_t item = queue.pop_front();
      tb_sent_t record;
      vif.pkt_in_valid = 1;
      vif.pkt_in_data = item.data;
      record.data = item.data;
      record.frame_id = item.frame_id;
      record.index = item.index;
      record.cycle = cycle;
      sent.push_back(record);
      if (!first_cycle.exists(item.frame_id)) first_cycle[item.frame_id] = cycle;
      last_cycle[item.frame_id] = cycle;
      beats_sent++;
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Egress monitor
// ----------------------------------------------------------------------------

class tb_egress_monitor;
  virtual sw_tb_if vif;
  tb_log log;
  beat_t beats[$];
  longint beat_cycle[$];
  longint cycle;
  longint last_beat_cycle;
  bit reset_seen;

  function new(virtual sw_tb_if vif, tb_log log);
    this.vif = vif;
    this.log = log;
  endfunction

  function void step();
    cycle++;
    // Checked from the edge after rst_n fell, which races with the assertion itself
    if (!vif.rst_n) begin
      if (reset_seen && vif.pkt_out_valid !== 1'b0) log.error("pkt_out_valid high during reset");
      reset_seen = 1;
      return;
    end
    reset_seen = 0;
    if ($isunknown(vif.pkt_out_valid)) begin
      log.error("pkt_out_valid unknown");
      return;
    end
    if (vif.pkt_out_valid) begin
      if ($isunknown(vif.pkt_out_data)) log.error("pkt_out_data unknown while valid");
      beats.push_back(vif.pkt_out_data);
      beat_cycle.push_back(cycle);
      last_beat_cycle = cycle;
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// APB driver
// ----------------------------------------------------------------------------

class tb_apb;
  virtual sw_tb_if vif;
  tb_log log;
  semaphore lock;
  int max_wait = 80;

  function new(virtual sw_tb_if vif, tb_log log);
    this.vif = vif;
    this.log = log;
    lock = new(1);
  endfunction

  task automatic transfer(bit write, bit [19:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit error, input bit [3:0] strobe = 4'hF, input bit setup_now = 0);
    int waited = 0;
    lock.get();
    if (!setup_now) @(negedge vif.clk);
    vif.apb_req.psel = 1;
    vif.apb_req.penable = 0;
    vif.apb_req.pwrite = write;
    vif.apb_req.paddr = addr;
    vif.apb_req.pwdata = write ? wdata : 32'h0;
    vif.apb_req.pstrb = write ? strobe : 4'h0;
    vif.apb_req.pprot = 3'b000;
    @(negedge vif.clk);
    vif.apb_req.penable = 1;
    do begin
      @(negedge vif.clk);
      waited++;
    end while (!vif.apb_done && waited < max_wait);
    if (!vif.apb_done)
      log.error($sformatf("APB %s 0x%05h: PREADY never came", write ? "write" : "read", addr));
    rdata = vif.apb_rdata;
    error = vif.apb_error;
    vif.apb_req.psel = 0;
    vif.apb_req.penable = 0;
    lock.put();
  endtask

  task automatic write(bit [19:0] addr, bit [31:0] data, bit expect_error = 0);
    bit [31:0] unused;
    bit error;
    transfer(1, addr, data, unused, error);
    if (error !== expect_error)
      log.error(
          $sformatf(
          "APB write 0x%05h = 0x%08h: PSLVERR %0b, expected %0b", addr, data, error, expect_error));
  endtask

  task automatic read(bit [19:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    transfer(0, addr, 0, data, error);
    if (error !== expect_error)
      log.error($sformatf("APB read 0x%05h: PSLVERR %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic check(bit [19:0] addr, bit [31:0] expected, string what,
                       bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      log.error(
          $sformatf(
          "%s (0x%05h): read 0x%08h, expected 0x%08h", what, addr, data & mask, expected & mask));
  endtask
endclass
