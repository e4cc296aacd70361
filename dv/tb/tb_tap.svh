// ============================================================================
// tb_tap.svh : TAP host with split scans and readback checks
// ============================================================================

// ----------------------------------------------------------------------------
// Readback CRC, bit-serial as the specification states it
// ----------------------------------------------------------------------------

function automatic bit [7:0] readback_crc(bit [19:0] address, bit [31:0] data);
  bit [7:0] crc;
  bit feedback;
  crc = 8'hFF;
  for (int i = 0; i < 52; i++) begin
    feedback = crc[7] ^ ((i < 20) ? address[i] : data[i-20]);
    crc = crc << 1;
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

// ----------------------------------------------------------------------------
// TAP host
// ----------------------------------------------------------------------------

class tb_tap_host extends sw_tap_driver;
  bit pending_open[];
  int unsigned ir_length_errors;

  function new(virtual sw_tap_if vif, int unsigned num_nodes, int unsigned num_groups);
    super.new(vif, num_nodes, num_groups);
    pending_open  = new[mailboxes];
    release_edges = 2;
  endfunction

  function int unsigned node_mailbox(int unsigned node);
    return 1 + node;
  endfunction

  function int unsigned group_mailbox(int unsigned group);
    return 1 + num_nodes + group;
  endfunction

  // IR scan behind a random prefix that must leave after exactly IR_W bits
  task ir_scan_checked(bit [IR_W-1:0] code, output bit [IR_W-1:0] captured, output bit length_ok);
    bit in  [$];
    bit out [$];
    bit tdo;
    for (int unsigned i = 0; i < PREFIX_W; i++) in.push_back(1'($urandom));
    for (int unsigned i = 0; i < IR_W; i++) in.push_back(code[i]);
    goto_select_dr();
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    foreach (in[i]) begin
      clock(i == in.size() - 1, in[i], tdo);
      out.push_back(tdo);
    end
    clock_tms(1'b1);
    instruction = code;
    for (int unsigned i = 0; i < IR_W; i++) captured[i] = out[i];
    length_ok = 1'b1;
    for (int unsigned i = 0; i < PREFIX_W; i++) if (out[IR_W+i] !== in[i]) length_ok = 1'b0;
    if (!length_ok) ir_length_errors++;
  endtask

  // --------------------------------------------------------------------------
  // CONFIG scan split at Exit1-DR
  // --------------------------------------------------------------------------

  // Shifts one CONFIG scan and stops in Exit1-DR with TCK low. The caller
  // decides when update() clocks the Update-DR edge.
  task shift_config(bit next_open[], sw_tap_mb_cmd_t cmd[], output sw_tap_mb_status_t status[],
                    output bit length_ok);
    bit content[$];
    bit in[$];
    bit out[$];
    bit tdo;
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
    for (int unsigned i = 0; i < PREFIX_W; i++) in.push_back(1'($urandom));
    foreach (content[i]) in.push_back(content[i]);

    goto_select_dr();
    clock_tms(1'b0);
    clock_tms(1'b0);
    foreach (in[i]) begin
      clock(i == in.size() - 1, in[i], tdo);
      out.push_back(tdo);
    end
    length_ok = 1'b1;
    for (int unsigned i = 0; i < PREFIX_W; i++)
      if (out[content.size()+i] !== in[i]) length_ok = 1'b0;
    if (!length_ok) length_errors++;

    position = 0;
    foreach (open[i]) begin
      status[i].sib = out[position++];
      if (open[i]) begin
        bit [19:0] field = '0;
        status[i].busy  = out[position++];
        status[i].error = out[position++];
        for (int unsigned b = 0; b < offset_width(i); b++) field[b] = out[position++];
        for (int unsigned b = 0; b < DATA_W; b++) status[i].data[b] = out[position++];
        status[i].crc        = field[7:0];
        status[i].reset      = field[8];
        status[i].lost       = field[9];
        status[i].spare_zero = (field[19:10] == '0);
      end
    end
    foreach (open[i]) pending_open[i] = next_open[i];
  endtask

  task update();
    clock_tms(1'b1);
    foreach (open[i]) open[i] = pending_open[i];
  endtask

  // --------------------------------------------------------------------------
  // Operations on several mailboxes
  // --------------------------------------------------------------------------

  // Polls with GO clear until no mailbox with go set in cmd is busy
  task wait_done(sw_tap_mb_cmd_t cmd[], int unsigned gap, output sw_tap_mb_status_t result[],
                 output int unsigned polls);
    sw_tap_mb_status_t status[];
    bit length_ok;
    bit waiting;
    result = new[mailboxes];
    polls  = 0;
    do begin
      rti(gap);
      capture(status, length_ok);
      polls++;
      waiting = 1'b0;
      foreach (cmd[i]) if (cmd[i].go && status[i].busy) waiting = 1'b1;
    end while (waiting && polls < max_polls);
    if (waiting) poll_timeouts++;
    foreach (cmd[i]) result[i] = status[i];
  endtask

  task run_ops(sw_tap_mb_cmd_t cmd[], output sw_tap_mb_status_t result[]);
    bit length_ok;
    int unsigned polls;
    issue(cmd, length_ok);
    wait_done(cmd, 12, result, polls);
  endtask

  function int unsigned counted_errors();
    return tdo_en_errors + tdo_unknown + length_errors + crc_errors + poll_timeouts +
        ir_length_errors;
  endfunction

  function string describe_errors();
    return $sformatf(
        "tdo_en %0d, tdo unknown %0d, DR length %0d, IR length %0d, CRC %0d, poll time-outs %0d",
        tdo_en_errors,
        tdo_unknown,
        length_errors,
        ir_length_errors,
        crc_errors,
        poll_timeouts
    );
  endfunction
endclass
