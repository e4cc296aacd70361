// ============================================================================
// tb_regs_pkg.sv : register block unit testbench classes
// ============================================================================

package tb_regs_pkg;

  import sw_pkg::*;

  localparam sw_cfg_t CFG = sw_build_pkg::SW_CFG;
  localparam int unsigned NUM_COUNTERS = 11;
  localparam int unsigned READY_LIMIT = 64;
  localparam int unsigned WATCHDOG = 200;

  // Global register offsets
  localparam bit [11:0] OFS_ID = 12'h000;
  localparam bit [11:0] OFS_BUILD = 12'h004;
  localparam bit [11:0] OFS_CTRL = 12'h008;
  localparam bit [11:0] OFS_STATUS = 12'h00C;
  localparam bit [11:0] OFS_IRQ_STATUS = 12'h010;
  localparam bit [11:0] OFS_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] OFS_SEQ_WINDOW = 12'h020;
  localparam bit [11:0] OFS_HUNT_LIMIT = 12'h024;
  localparam bit [11:0] OFS_LAST_RECORD = 12'h028;
  localparam bit [11:0] OFS_COUNTERS = 12'h040;

  // Address of a unit register that the unit model refuses
  localparam bit [11:0] OFS_UNIT_REFUSED = 12'hFFC;

  typedef struct {
    bit        write;
    bit [19:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } access_t;

  // ==========================================================================
  // Environment
  // ==========================================================================

  class regs_env;
    virtual regs_if        vif;
    int                    passed;
    int                    failed;
    longint                cycle;

    // global register model
    bit             [ 8:0] irq_status;
    bit             [ 8:0] irq_enable;
    bit             [ 7:0] seq_window;
    bit             [23:0] hunt_limit;
    bit                    rec_ovf;
    bit             [31:0] counter        [NUM_COUNTERS];
    bit                    irq_expected;
    int                    local_writes;

    // global write in flight
    bit                    global_pending;
    access_t               global_access;

    // unit model
    bit             [31:0] unit_mem[bit                   [19:0]];
    int                    unit_delay_max;
    int                    bus_starts;
    bit             [ 7:0] bus_windows    [           $];
    bit                    unit_err;
    bit             [31:0] unit_rdata;

    // events
    int                    event_percent;
    bit                    manual_events;
    sw_events_t            manual_value;

    function new(virtual regs_if vif);
      this.vif = vif;
      unit_delay_max = 6;
    endfunction

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
      end
    endfunction

    function void reset_model();
      irq_status   = '0;
      irq_enable   = '0;
      seq_window   = 8'd8;
      hunt_limit   = 24'd65536;
      rec_ovf      = 1'b0;
      irq_expected = 1'b0;
      foreach (counter[i]) counter[i] = '0;
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] m;
      for (int i = 0; i < 4; i++) m[8*i+:8] = {8{strb[i]}};
      return m;
    endfunction

    // ------------------------------------------------------------------------
    // Decode rules
    // ------------------------------------------------------------------------

    static function bit in_unit(bit [19:0] addr);
      bit [7:0] window;
      window = addr[19:12];
      return window == 8'h01 || window == 8'h60 || window == 8'h70 ||
          (window >= 8'h10 && int'(window) < 16 + int'(CFG.num_nodes)) ||
          (window >= 8'h40 && int'(window) < 64 + int'(CFG.num_groups));
    endfunction

    static function int global_kind(bit [11:0] offset);
      // 0 unmapped, 1 read-only, 2 writable
      case (offset)
        OFS_ID, OFS_BUILD, OFS_STATUS, OFS_LAST_RECORD: return 1;
        OFS_CTRL, OFS_IRQ_STATUS, OFS_IRQ_ENABLE, OFS_SEQ_WINDOW, OFS_HUNT_LIMIT: return 2;
        default:
        return (offset >= OFS_COUNTERS && offset < OFS_COUNTERS + 12'(4 * NUM_COUNTERS) &&
                offset[1:0] == 2'b00) ? 1 : 0;
      endcase
    endfunction

    function bit [31:0] global_value(bit [11:0] offset);
      case (offset)
        OFS_ID: return 32'h5357_0100;
        OFS_BUILD:
        return {8'(CFG.num_groups), 8'(CFG.max_chains), 8'(CFG.num_nodes), 8'(CFG.bus_width)};
        OFS_CTRL: return '0;
        OFS_STATUS:
        return {
          26'b0,
          vif.hunt_expired,
          rec_ovf,
          vif.capture_active,
          vif.pattern_open,
          vif.prov,
          vif.locked
        };
        OFS_IRQ_STATUS: return 32'(irq_status);
        OFS_IRQ_ENABLE: return 32'(irq_enable);
        OFS_SEQ_WINDOW: return 32'(seq_window);
        OFS_HUNT_LIMIT: return 32'(hunt_limit);
        OFS_LAST_RECORD: return vif.last_record;
        default: return counter[(offset-OFS_COUNTERS)/4];
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Cycle model, sampled before the edge updates the design
    // ------------------------------------------------------------------------

    task monitor();
      forever begin
        sw_events_t        ev;
        bit         [ 8:0] set_bits;
        bit         [ 8:0] clear_bits;
        bit                clear;
        bit         [31:0] mask;

        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) continue;

        check(vif.irq == irq_expected, $sformatf("irq %b, expected %b", vif.irq, irq_expected));
        check(vif.seq_window == seq_window && vif.hunt_limit == hunt_limit,
              "seq_window or hunt_limit output");
        irq_expected = |(irq_status & irq_enable);

        ev           = vif.events;
        clear        = 1'b0;
        clear_bits   = '0;
        if (vif.local_write) begin
          local_writes++;
          check(global_pending, "global register write with none in flight");
          mask = strobe_mask(global_access.strb);
          case (global_access.addr[11:0])
            OFS_CTRL: clear = global_access.strb[0] && global_access.data[0];
            OFS_IRQ_STATUS: clear_bits = 9'(global_access.data & mask);
            OFS_IRQ_ENABLE:
            irq_enable = 9'((32'(irq_enable) & ~mask) | (global_access.data & mask));
            OFS_SEQ_WINDOW:
            seq_window = 8'((32'(seq_window) & ~mask) | (global_access.data & mask));
            OFS_HUNT_LIMIT:
            hunt_limit = 24'((32'(hunt_limit) & ~mask) | (global_access.data & mask));
            default: ;
          endcase
        end

        set_bits = {
          ev.missing,
          ev.adopted,
          ev.rec_ovf,
          ev.bank_done,
          ev.suppressed,
          ev.timeout,
          ev.overrun,
          ev.lock_loss,
          ev.crc_err
        };
        irq_status = (irq_status & ~clear_bits) | set_bits;

        if (clear) begin
          foreach (counter[i]) counter[i] = '0;
          rec_ovf = 1'b0;
        end else begin
          counter[0] += 32'(ev.frame_ok);
          counter[1] += 32'(ev.crc_err);
          counter[2] += 32'(ev.miss_add);
          counter[3] += 32'(ev.lock_loss);
          counter[4] += 32'(ev.capture);
          counter[5] += 32'(ev.suppressed);
          counter[6] += 32'(ev.overrun);
          counter[7] += 32'(ev.timeout);
          counter[8] += 32'(ev.adopted);
          counter[9] += 32'(ev.abandoned);
          counter[10] += 32'(ev.hdr_reject);
          if (ev.rec_ovf) rec_ovf = 1'b1;
        end
      end
    endtask

    task event_driver();
      forever begin
        sw_events_t ev;
        @(posedge vif.clk);
        if (manual_events) begin
          vif.events <= manual_value;
          continue;
        end
        ev = '0;
        if (event_percent > 0) begin
          ev = $bits(sw_events_t)'($urandom());
          if ($urandom_range(0, 99) >= event_percent) ev = '0;
        end
        vif.events <= ev;
      end
    endtask

    // ------------------------------------------------------------------------
    // Unit model on the configuration bus
    // ------------------------------------------------------------------------

    task unit_model();
      forever begin
        sw_cfg_req_t req;
        int delay;
        @(posedge vif.clk);
        vif.cfg_rsp <= '0;
        if (!(vif.rst_n && vif.cfg_req.valid)) continue;

        req = vif.cfg_req;
        bus_starts++;
        bus_windows.push_back(req.addr[19:12]);
        check(in_unit(req.addr) && req.addr[1:0] == 2'b00, $sformatf(
              "bus transaction to %h", req.addr));
        delay = $urandom_range(0, unit_delay_max);
        repeat (delay) begin
          @(posedge vif.clk);
          check(vif.cfg_req == req, "configuration request changed before ready");
        end

        unit_err   = (req.addr[11:0] == OFS_UNIT_REFUSED);
        unit_rdata = '0;
        if (!unit_err) begin
          if (req.write) begin
            bit [31:0] old;
            old = unit_mem.exists(req.addr) ? unit_mem[req.addr] : '0;
            unit_mem[req.addr] = (old & ~strobe_mask(req.strb)) |
                (req.wdata & strobe_mask(req.strb));
          end else begin
            unit_rdata = unit_mem.exists(req.addr) ? unit_mem[req.addr] : {req.addr, 12'h5A5};
          end
        end
        vif.cfg_rsp <= '{ready: 1'b1, err: unit_err, rdata: unit_rdata};
        @(posedge vif.clk);
        vif.cfg_rsp <= '0;
        check(vif.cfg_req.valid, "valid dropped before ready");
        @(posedge vif.clk);
        check(!vif.cfg_req.valid, "valid held after ready");
      end
    endtask

    // ------------------------------------------------------------------------
    // Expected completion of an access
    // ------------------------------------------------------------------------

    function void expect_result(access_t a, bit err, bit [31:0] rdata, int starts_before,
                                string who);
      bit [11:0] offset;
      bit        exp_err;
      bit [31:0] exp_rdata;
      offset    = a.addr[11:0];
      exp_rdata = '0;
      if (a.addr[1:0] != 2'b00) exp_err = 1'b1;
      else if (a.addr[19:12] == 8'h00) begin
        exp_err = (global_kind(offset) == 0) || (a.write && global_kind(offset) != 2);
        if (!exp_err && !a.write) exp_rdata = global_value(offset);
      end else if (in_unit(a.addr)) begin
        exp_err = (offset == OFS_UNIT_REFUSED);
        if (!a.write) exp_rdata = unit_rdata;
      end else begin
        exp_err = 1'b1;
      end
      check(err == exp_err, $sformatf(
            "%s %s %h: error %b, expected %b", who, a.write ? "write" : "read", a.addr, err, exp_err
            ));
      if (!exp_err && !a.write)
        check(rdata == exp_rdata, $sformatf(
              "%s read %h: %h, expected %h", who, a.addr, rdata, exp_rdata));
      check(bus_starts - starts_before == int'(in_unit(a.addr) && a.addr[1:0] == 2'b00), $sformatf(
            "%s %h: %0d bus transactions", who, a.addr, bus_starts - starts_before));
    endfunction

    // ------------------------------------------------------------------------
    // Requesters
    // ------------------------------------------------------------------------

    task apb_access(access_t a, output bit err, output bit [31:0] rdata, input bit check_it);
      int waited;
      int starts_before;
      starts_before = bus_starts;
      if (a.addr[19:12] == 8'h00 && a.write) begin
        global_pending = 1'b1;
        global_access  = a;
      end
      vif.apb_req <= '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: a.write,
          paddr: a.addr,
          pwdata: a.data,
          pstrb: a.write ? a.strb : 4'h0,
          pprot: 3'b010
      };
      @(posedge vif.clk);
      vif.apb_req.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.apb_rsp.pready && waited < WATCHDOG);
      err   = vif.apb_rsp.pslverr;
      rdata = vif.apb_rsp.prdata;
      vif.apb_req <= '0;
      check(waited <= READY_LIMIT, $sformatf("APB %h: PREADY after %0d cycles", a.addr, waited));
      if (check_it) expect_result(a, err, rdata, starts_before, "APB");
      global_pending = 1'b0;
    endtask

    task tap_access(access_t a, bit hold_valid, output bit err, output bit [31:0] rdata,
                    input bit check_it);
      int waited;
      int starts_before;
      starts_before = bus_starts;
      if (a.addr[19:12] == 8'h00 && a.write) begin
        global_pending = 1'b1;
        global_access  = a;
      end
      vif.tap_req <= '{valid: 1'b1, write: a.write, addr: a.addr, wdata: a.data, strb: a.strb};
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.tap_rsp.ready && waited < WATCHDOG);
      err   = vif.tap_rsp.err;
      rdata = vif.tap_rsp.rdata;
      if (!hold_valid) vif.tap_req <= '0;
      check(waited < WATCHDOG, $sformatf("TAP %h: no answer", a.addr));
      if (check_it) expect_result(a, err, rdata, starts_before, "TAP");
      global_pending = 1'b0;
    endtask

    task access (access_t a, bit use_tap);
      bit err;
      bit [31:0] rdata;
      if (use_tap) tap_access(a, 1'b0, err, rdata, 1'b1);
      else apb_access(a, err, rdata, 1'b1);
    endtask

    task read_global(bit [11:0] offset, bit use_tap);
      access_t a;
      a = '{write: 1'b0, addr: {8'h00, offset}, data: '0, strb: '0};
      access (a, use_tap);
    endtask

    task write_global(bit [11:0] offset, bit [31:0] data, bit [3:0] strb, bit use_tap);
      access_t a;
      a = '{write: 1'b1, addr: {8'h00, offset}, data: data, strb: strb};
      access (a, use_tap);
    endtask

    // ------------------------------------------------------------------------
    // Stimulus helpers
    // ------------------------------------------------------------------------

    function access_t random_access();
      access_t a;
      int pick;
      a.write = 1'($urandom());
      a.data  = $urandom();
      a.strb  = 4'($urandom());
      pick    = $urandom_range(0, 9);
      case (pick)
        0, 1, 2: begin
          bit [11:0] list[14];
          list = '{
              OFS_ID,
              OFS_BUILD,
              OFS_CTRL,
              OFS_STATUS,
              OFS_IRQ_STATUS,
              OFS_IRQ_ENABLE,
              OFS_SEQ_WINDOW,
              OFS_HUNT_LIMIT,
              OFS_LAST_RECORD,
              OFS_COUNTERS,
              OFS_COUNTERS + 12'h00C,
              OFS_COUNTERS + 12'h028,
              12'h018,
              12'h06C
          };
          a.addr = {8'h00, list[$urandom_range(0, 13)]};
          // Clears are kept rare so that the counters grow
          if (a.addr[11:0] == OFS_CTRL && $urandom_range(0, 3) != 0) a.data[0] = 1'b0;
        end
        3: a.addr = {8'h00, 12'($urandom_range(0, 1023) * 4)};
        4: begin
          bit [7:0] unit[4];
          unit   = '{8'h01, 8'h60, 8'h70, 8'(64 + $urandom_range(0, CFG.num_groups - 1))};
          a.addr = {unit[$urandom_range(0, 3)], 12'($urandom_range(0, 1023) * 4)};
        end
        5: a.addr = {8'(16 + $urandom_range(0, CFG.num_nodes - 1)), 12'($urandom_range(0, 7) * 4)};
        6: a.addr = {8'(16 + $urandom_range(0, CFG.num_nodes - 1)), OFS_UNIT_REFUSED};
        7: begin
          bit [7:0] bad[7];
          bad = '{
              8'h02,
              8'h0F,
              8'(16 + CFG.num_nodes),
              8'(64 + CFG.num_groups),
              8'h50,
              8'h61,
              8'h71
          };
          a.addr = {bad[$urandom_range(0, 6)], 12'($urandom_range(0, 1023) * 4)};
        end
        8: a.addr = 20'($urandom()) | 20'($urandom_range(1, 3));
        default: a.addr = {8'h01, 12'($urandom_range(0, 7) * 4)};
      endcase
      return a;
    endfunction

    task quiet_events();
      event_percent = 0;
      repeat (2) @(posedge vif.clk);
    endtask

    task reset_design();
      vif.rst_n = 1'b0;
      repeat (3) @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b1;
      reset_model();
    endtask

    // ------------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------------

    task test_reset_values();
      bit [11:0] all[20];
      all = '{
          OFS_ID,
          OFS_BUILD,
          OFS_CTRL,
          OFS_STATUS,
          OFS_IRQ_STATUS,
          OFS_IRQ_ENABLE,
          OFS_SEQ_WINDOW,
          OFS_HUNT_LIMIT,
          OFS_LAST_RECORD,
          12'h040,
          12'h044,
          12'h048,
          12'h04C,
          12'h050,
          12'h054,
          12'h058,
          12'h05C,
          12'h060,
          12'h064,
          12'h068
      };
      foreach (all[i]) read_global(all[i], 1'(i % 2));
      check(vif.seq_window == 8'd8 && vif.hunt_limit == 24'd65536, "reset outputs");
    endtask

    task test_random(int operations);
      for (int i = 0; i < operations; i++) begin
        if ($urandom_range(0, 2) == 0) begin
          event_percent = $urandom_range(10, 90);
          repeat ($urandom_range(1, 40)) @(posedge vif.clk);
          quiet_events();
        end
        vif.locked         <= 1'($urandom());
        vif.prov           <= 1'($urandom());
        vif.hunt_expired   <= 1'($urandom());
        vif.pattern_open   <= 1'($urandom());
        vif.capture_active <= 1'($urandom());
        vif.last_record    <= $urandom() & 32'h17FF_FF00;
        @(posedge vif.clk);
        access (random_access(), 1'($urandom()));
      end
    endtask

    task test_clear_wins();
      // Every event fires on every cycle through the clear, so the clear
      // cycle holds an increment of every counter
      repeat (3) begin
        manual_value  = '1;
        manual_events = 1'b1;
        repeat (20) @(posedge vif.clk);
        write_global(OFS_CTRL, 32'h1, 4'h1, 1'b0);
        manual_events = 1'b0;
        quiet_events();
        for (int i = 0; i < NUM_COUNTERS; i++) read_global(OFS_COUNTERS + 12'(4 * i), 1'b1);
        read_global(OFS_STATUS, 1'b0);
      end
    endtask

    task test_w1c_race();
      sw_events_t ev;
      write_global(OFS_IRQ_ENABLE, 32'h1FF, 4'h3, 1'b0);
      ev            = '0;
      ev.crc_err    = 1'b1;
      ev.overrun    = 1'b1;
      manual_value  = ev;
      manual_events = 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      // crc_err keeps firing through the clear, overrun stops first
      ev.overrun   = 1'b0;
      manual_value = ev;
      write_global(OFS_IRQ_STATUS, 32'h1FF, 4'h3, 1'b1);
      read_global(OFS_IRQ_STATUS, 1'b0);
      check(irq_status[0] && !irq_status[2], "W1C with a new event in the same cycle");
      manual_events = 1'b0;
      quiet_events();
      write_global(OFS_IRQ_STATUS, 32'h1FF, 4'h3, 1'b0);
      read_global(OFS_IRQ_STATUS, 1'b1);
      check(irq_status == '0, "W1C without new events");
      repeat (3) @(posedge vif.clk);
      check(vif.irq == 1'b0, "irq low with no status bit");
    endtask

    task test_strobes();
      write_global(OFS_HUNT_LIMIT, 32'hAABB_CCDD, 4'b0010, 1'b0);
      read_global(OFS_HUNT_LIMIT, 1'b1);
      write_global(OFS_HUNT_LIMIT, 32'h1122_3344, 4'b0101, 1'b1);
      read_global(OFS_HUNT_LIMIT, 1'b0);
      write_global(OFS_SEQ_WINDOW, 32'h0000_0033, 4'b0000, 1'b0);
      read_global(OFS_SEQ_WINDOW, 1'b0);
      write_global(OFS_SEQ_WINDOW, 32'h0000_0033, 4'b0001, 1'b0);
      read_global(OFS_SEQ_WINDOW, 1'b1);
      write_global(OFS_IRQ_ENABLE, 32'h0000_01FF, 4'b0010, 1'b0);
      read_global(OFS_IRQ_ENABLE, 1'b0);
      check(irq_enable == 9'h100 && seq_window == 8'h33 && hunt_limit == 24'h22CC44,
            "strobe results");
    endtask

    task test_arbitration(int each);
      int first_start;
      first_start = bus_windows.size();
      fork
        begin
          for (int i = 0; i < each; i++) begin
            access_t a;
            bit err;
            bit [31:0] rdata;
            a = '{
                write: 1'($urandom()),
                addr: {8'h01, 12'(4 * i)},
                data: $urandom(),
                strb: 4'hF
            };
            apb_access(a, err, rdata, 1'b0);
            check(!err, "APB access during arbitration");
          end
        end
        begin
          for (int i = 0; i < each; i++) begin
            access_t a;
            bit err;
            bit [31:0] rdata;
            a = '{
                write: 1'($urandom()),
                addr: {8'h10, 12'(4 * i)},
                data: $urandom(),
                strb: 4'hF
            };
            tap_access(a, i != each - 1, err, rdata, 1'b0);
            check(!err, "TAP access during arbitration");
          end
        end
      join
      for (int i = first_start + 2; i < bus_windows.size() - 1; i++)
        check(bus_windows[i] != bus_windows[i-1], $sformatf(
              "bus transaction %0d granted twice in a row to window %h",
              i - first_start,
              bus_windows[i]
              ));
      check(bus_windows.size() - first_start == 2 * each, "arbitration transaction count");
    endtask

    task test_slow_unit();
      unit_delay_max = 40;
      repeat (10) begin
        access_t a;
        a = '{write: 1'($urandom()), addr: {8'h01, 12'h010}, data: $urandom(), strb: 4'hF};
        access (a, 1'b0);
      end
      unit_delay_max = 6;
    endtask

    task test_reset_during_access();
      int high;
      vif.apb_req <= '{
          psel: 1'b1,
          penable: 1'b0,
          pwrite: 1'b0,
          paddr: 20'h0_0000,
          pwdata: '0,
          pstrb: '0,
          pprot: '0
      };
      @(posedge vif.clk);
      vif.apb_req.penable <= 1'b1;
      #1;
      vif.rst_n = 1'b0;
      high = 0;
      repeat (5) begin
        @(posedge vif.clk);
        #1;
        if (vif.apb_rsp.pready) high++;
      end
      check(high == 0, "PREADY while rst_n is low");
      vif.apb_req <= '0;
      @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b1;
      reset_model();
      global_pending = 1'b0;
      read_global(OFS_SEQ_WINDOW, 1'b0);
      read_global(OFS_HUNT_LIMIT, 1'b1);
      read_global(OFS_COUNTERS, 1'b0);
      read_global(OFS_IRQ_ENABLE, 1'b1);
    endtask

    task run();
      reset_model();
      fork
        monitor();
        event_driver();
        unit_model();
      join_none
      reset_design();
      repeat (2) @(posedge vif.clk);

      test_reset_values();
      test_strobes();
      test_random(400);
      test_clear_wins();
      test_w1c_race();
      quiet_events();
      test_arbitration(20);
      test_slow_unit();
      test_random(100);
      quiet_events();
      test_reset_during_access();
      check(local_writes > 20, $sformatf("only %0d global writes took effect", local_writes));

      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
