// ============================================================================
// sw_tap_driver.svh : TAP host driver with SIB and mailbox access
// ============================================================================

// ----------------------------------------------------------------------------
// Mailbox transfer records
// ----------------------------------------------------------------------------

typedef struct {
  bit        go;
  bit        write;
  bit [19:0] offset;
  bit [31:0] data;
} sw_tap_mb_cmd_t;

typedef struct {
  bit        sib;
  bit        busy;
  bit        error;
  bit [7:0]  crc;
  bit        reset;
  bit        lost;
  bit        spare_zero;
  bit [31:0] data;
} sw_tap_mb_status_t;

class sw_tap_driver;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned IR_W = 4;
  localparam bit [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam bit [IR_W-1:0] IR_CONFIG = 4'b1000;
  localparam bit [IR_W-1:0] IR_BYPASS = 4'b1111;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned GLOBAL_OFFSET_W = 20;
  localparam int unsigned WINDOW_OFFSET_W = 12;
  localparam bit [19:0] NODE_BASE = 20'h1_0000;
  localparam bit [19:0] BIST_BASE = 20'h4_0000;
  localparam int unsigned PREFIX_W = 8;

  typedef enum bit [3:0] {
    TEST_LOGIC_RESET = 4'hF,
    RUN_TEST_IDLE    = 4'hC,
    SELECT_DR_SCAN   = 4'h7,
    CAPTURE_DR       = 4'h6,
    SHIFT_DR         = 4'h2,
    EXIT1_DR         = 4'h1,
    PAUSE_DR         = 4'h3,
    EXIT2_DR         = 4'h0,
    UPDATE_DR        = 4'h5,
    SELECT_IR_SCAN   = 4'h4,
    CAPTURE_IR       = 4'hE,
    SHIFT_IR         = 4'hA,
    EXIT1_IR         = 4'h9,
    PAUSE_IR         = 4'hB,
    EXIT2_IR         = 4'h8,
    UPDATE_IR        = 4'hD
  } tap_state_e;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  virtual sw_tap_if            vif;
  realtime                     tck_period;
  int unsigned                 num_nodes;
  int unsigned                 num_groups;
  int unsigned                 mailboxes;
  tap_state_e                  state;
  bit               [IR_W-1:0] instruction;
  bit                          open          [];
  int unsigned                 tdo_en_errors;
  int unsigned                 tdo_unknown;
  int unsigned                 length_errors;
  int unsigned                 crc_errors;
  int unsigned                 poll_timeouts;
  int unsigned                 max_polls;
  // Rising TCK edges after trst_n rises that the design ignores, and how
  // many of them are still to come
  int unsigned                 release_edges;
  int unsigned                 release_left;

  function new(virtual sw_tap_if vif, int unsigned num_nodes, int unsigned num_groups);
    this.vif        = vif;
    this.num_nodes  = num_nodes;
    this.num_groups = num_groups;
    mailboxes       = 1 + num_nodes + num_groups;
    open            = new[mailboxes];
    tck_period      = 50.0;
    max_polls       = 200;
    release_edges   = 0;
    release_left    = 0;
    reset_model();
  endfunction

  function void set_tck_period(realtime period);
    tck_period = period;
  endfunction

  // --------------------------------------------------------------------------
  // Pins and controller model
  // --------------------------------------------------------------------------

  function void reset_model();
    state       = TEST_LOGIC_RESET;
    instruction = IR_IDCODE;
    foreach (open[i]) open[i] = 1'b0;
  endfunction

  static function tap_state_e next_state(tap_state_e current, bit tms);
    case (current)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   return tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      default:          return tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  endfunction

  // Drives the pins idle and follows trst_n, which the testbench may
  // assert at any time
  task start();
    vif.tck    = 1'b0;
    vif.tms    = 1'b1;
    vif.tdi    = 1'b0;
    vif.trst_n = 1'b1;
    fork
      forever begin
        @(negedge vif.trst_n);
        reset_model();
        release_left = release_edges;
      end
    join_none
  endtask

  // One TCK cycle, TDO sampled just before the rising edge
  task clock(bit tms, bit tdi, output bit tdo);
    bit in_shift;
    vif.tms = tms;
    vif.tdi = tdi;
    #(tck_period / 2);
    in_shift = (state == SHIFT_DR || state == SHIFT_IR);
    if (vif.trst_n && vif.tdo_en !== in_shift) tdo_en_errors++;
    if (in_shift && $isunknown(vif.tdo)) tdo_unknown++;
    tdo     = vif.tdo;
    vif.tck = 1'b1;
    if (!vif.trst_n) reset_model();
    else if (release_left > 0) release_left--;
    else state = next_state(state, tms);
    if (state == TEST_LOGIC_RESET) reset_model();
    #(tck_period / 2);
    vif.tck = 1'b0;
  endtask

  task clock_tms(bit tms);
    bit unused;
    clock(tms, 1'b0, unused);
  endtask

  task trst_reset(realtime width);
    vif.trst_n = 1'b0;
    #(width);
    vif.trst_n = 1'b1;
  endtask

  task tms_reset();
    repeat (5) clock_tms(1'b1);
  endtask

  // Edges still ignored after trst_n, with TMS high
  task leave_release();
    while (release_left > 0) clock_tms(1'b1);
  endtask

  // Leaves the TAP in Run-Test/Idle for exactly count rising edges, the
  // last of which is taken by the next scan
  task rti(int unsigned count);
    if (count == 0) return;
    leave_release();
    repeat (count) clock_tms(1'b0);
  endtask

  task goto_select_dr();
    leave_release();
    case (state)
      TEST_LOGIC_RESET: begin
        clock_tms(1'b0);
        clock_tms(1'b1);
      end
      RUN_TEST_IDLE, UPDATE_DR, UPDATE_IR: clock_tms(1'b1);
      SELECT_DR_SCAN: ;
      default: begin
        tms_reset();
        clock_tms(1'b0);
        clock_tms(1'b1);
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Scans
  // --------------------------------------------------------------------------

  // Bit 0 is shifted first and ends next to TDO. The scan ends in Update.
  task ir_scan(bit [IR_W-1:0] code, output bit [IR_W-1:0] captured);
    bit tdo;
    goto_select_dr();
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int unsigned i = 0; i < IR_W; i++) begin
      clock(i == IR_W - 1, code[i], tdo);
      captured[i] = tdo;
    end
    clock_tms(1'b1);
    instruction = code;
  endtask

  task dr_scan(const ref bit in[$], ref bit out[$]);
    bit tdo;
    out.delete();
    goto_select_dr();
    clock_tms(1'b0);
    clock_tms(1'b0);
    foreach (in[i]) begin
      clock(i == in.size() - 1, in[i], tdo);
      out.push_back(tdo);
    end
    clock_tms(1'b1);
  endtask

  // Shifts a random prefix ahead of the content and checks that it comes
  // out after exactly the expected path length
  task dr_scan_checked(const ref bit content[$], ref bit captured[$], output bit length_ok);
    bit in[$];
    bit out[$];
    bit prefix[PREFIX_W];
    foreach (prefix[i]) begin
      prefix[i] = 1'($urandom);
      in.push_back(prefix[i]);
    end
    foreach (content[i]) in.push_back(content[i]);
    dr_scan(in, out);
    length_ok = 1'b1;
    foreach (prefix[i]) if (out[content.size()+i] !== prefix[i]) length_ok = 1'b0;
    if (!length_ok) length_errors++;
    captured.delete();
    foreach (content[i]) captured.push_back(out[i]);
  endtask

  // --------------------------------------------------------------------------
  // SIB network
  // --------------------------------------------------------------------------

  function int unsigned offset_width(int unsigned index);
    return (index == 0) ? GLOBAL_OFFSET_W : WINDOW_OFFSET_W;
  endfunction

  function bit [19:0] full_address(int unsigned index, bit [19:0] offset);
    if (index == 0) return offset;
    if (index <= num_nodes) return NODE_BASE + ((index - 1) << 12) + offset[11:0];
    return BIST_BASE + ((index - 1 - num_nodes) << 12) + offset[11:0];
  endfunction

  function int unsigned path_length();
    int unsigned length = mailboxes;
    foreach (open[i]) if (open[i]) length += 2 + offset_width(i) + DATA_W;
    return length;
  endfunction

  task ensure_config();
    bit [IR_W-1:0] captured;
    if (instruction != IR_CONFIG) ir_scan(IR_CONFIG, captured);
  endtask

  // One CONFIG scan: next_open sets every SIB, cmd fills every segment that
  // is in the path now
  task config_scan(bit next_open[], sw_tap_mb_cmd_t cmd[], output sw_tap_mb_status_t status[],
                   output bit length_ok);
    bit content[$];
    bit captured[$];
    int unsigned position;
    ensure_config();
    status = new[mailboxes];
    foreach (open[i]) begin
      content.push_back(next_open[i]);
      if (open[i]) begin
        content.push_back(cmd[i].go);
        content.push_back(cmd[i].write);
        for (int unsigned b = 0; b < offset_width(i); b++) content.push_back(cmd[i].offset[b]);
        for (int unsigned b = 0; b < DATA_W; b++) content.push_back(cmd[i].data[b]);
      end
    end
    dr_scan_checked(content, captured, length_ok);
    position = 0;
    foreach (open[i]) begin
      status[i].sib = captured[position++];
      if (open[i]) begin
        bit [19:0] field = '0;
        status[i].busy  = captured[position++];
        status[i].error = captured[position++];
        for (int unsigned b = 0; b < offset_width(i); b++) field[b] = captured[position++];
        for (int unsigned b = 0; b < DATA_W; b++) status[i].data[b] = captured[position++];
        status[i].crc        = field[7:0];
        status[i].reset      = field[8];
        status[i].lost       = field[9];
        status[i].spare_zero = (field[19:10] == '0);
      end
    end
    foreach (open[i]) open[i] = next_open[i];
  endtask

  task set_sibs(bit next_open[], output bit length_ok);
    sw_tap_mb_cmd_t    cmd   [] = new[mailboxes];
    sw_tap_mb_status_t status[];
    config_scan(next_open, cmd, status, length_ok);
  endtask

  task open_sib(int unsigned index);
    bit next_open [] = new[mailboxes];
    bit length_ok;
    if (open[index]) return;
    foreach (open[i]) next_open[i] = open[i];
    next_open[index] = 1'b1;
    set_sibs(next_open, length_ok);
  endtask

  task close_all();
    bit next_open [] = new[mailboxes];
    bit length_ok;
    set_sibs(next_open, length_ok);
  endtask

  // --------------------------------------------------------------------------
  // Mailboxes
  // --------------------------------------------------------------------------

  // CRC-8 by long division over GF(2): address bit 0 is the highest term of
  // the message, the initial value 0xFF is folded in as x^52 * 0xFF
  static function bit [7:0] crc8(bit [19:0] address, bit [31:0] data);
    bit [59:0] dividend;
    bit [ 8:0] poly = 9'h107;
    for (int unsigned i = 0; i < 20; i++) dividend[59-i] = address[i];
    for (int unsigned i = 0; i < 32; i++) dividend[39-i] = data[i];
    dividend[7:0] = '0;
    dividend[59:52] ^= 8'hFF;
    for (int i = 59; i >= 8; i--) if (dividend[i]) dividend[i-:9] ^= poly;
    return dividend[7:0];
  endfunction

  function bit crc_matches(int unsigned index, bit [19:0] offset, sw_tap_mb_status_t status);
    bit ok = (status.crc == crc8(full_address(index, offset), status.data));
    if (!ok) crc_errors++;
    return ok;
  endfunction

  // Issues one operation on every mailbox with cmd.go set, in one update
  task issue(sw_tap_mb_cmd_t cmd[], output bit length_ok);
    bit                next_open        [] = new[mailboxes];
    sw_tap_mb_status_t status           [];
    bit                need_open = 1'b0;
    foreach (open[i]) begin
      next_open[i] = open[i] || cmd[i].go;
      if (cmd[i].go && !open[i]) need_open = 1'b1;
    end
    if (need_open) set_sibs(next_open, length_ok);
    config_scan(next_open, cmd, status, length_ok);
  endtask

  task capture(output sw_tap_mb_status_t status[], output bit length_ok);
    sw_tap_mb_cmd_t cmd[] = new[mailboxes];
    config_scan(open, cmd, status, length_ok);
  endtask

  task poll(int unsigned index, int unsigned gap, output sw_tap_mb_status_t result,
            output int unsigned polls);
    sw_tap_mb_status_t status[];
    bit length_ok;
    polls = 0;
    do begin
      rti(gap);
      capture(status, length_ok);
      polls++;
    end while (status[index].busy && polls < max_polls);
    if (status[index].busy) poll_timeouts++;
    result = status[index];
  endtask

  task mailbox_op(int unsigned index, bit write, bit [19:0] offset, bit [31:0] data,
                  output sw_tap_mb_status_t result, output bit crc_ok);
    sw_tap_mb_cmd_t cmd[] = new[mailboxes];
    bit length_ok;
    int unsigned polls;
    cmd[index] = '{go: 1'b1, write: write, offset: offset, data: data};
    issue(cmd, length_ok);
    poll(index, 4, result, polls);
    crc_ok = !result.busy && crc_matches(index, offset, result);
  endtask

  task mailbox_write(int unsigned index, bit [19:0] offset, bit [31:0] data,
                     output sw_tap_mb_status_t result, output bit crc_ok);
    mailbox_op(index, 1'b1, offset, data, result, crc_ok);
  endtask

  task mailbox_read(int unsigned index, bit [19:0] offset, output sw_tap_mb_status_t result,
                    output bit crc_ok);
    mailbox_op(index, 1'b0, offset, '0, result, crc_ok);
  endtask

  // Run-Test/Idle cycles to allow per open mailbox with an operation, for a
  // bus latency of bus_cycles clk cycles
  function int unsigned rti_per_mailbox(int unsigned bus_cycles, realtime clk_period);
    real clk_share = real'(bus_cycles + 9) * clk_period / tck_period;
    int unsigned cycles = int'(clk_share);
    if (real'(cycles) < clk_share) cycles++;
    return 8 + cycles;
  endfunction

endclass
