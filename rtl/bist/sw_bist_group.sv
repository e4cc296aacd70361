// ============================================================================
// sw_bist_group.sv : BIST group controller with redundancy analysis
// ============================================================================

module sw_bist_group #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter int unsigned GROUP = 0,
    parameter type mem_req_t = sw_pkg::sw_mem_req_t,
    parameter type mem_rsp_t = sw_pkg::sw_mem_rsp_t,
    parameter type repair_t = sw_pkg::sw_repair_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned MEMS = CFG.mems_per_group,
    localparam int unsigned MEM_W = $clog2(MEMS),
    localparam int unsigned ADDR_W = sw_pkg::SW_MEM_ROW_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output mem_req_t [MEMS-1:0]             mem_req,
    input  mem_rsp_t [MEMS-1:0]             mem_rsp,
    input  repair_t  [MEMS-1:0]             repair,
    input  logic                            chain_busy,
    input  logic                            fuse_loading,
    output logic                            transparent_busy,
    output logic     [     1:0]             rec_valid,
    input  logic     [     1:0]             rec_ready,
    output logic     [     1:0][ MEM_W-1:0] rec_mem,
    output logic     [     1:0][       1:0] rec_elem,
    output logic     [     1:0]             rec_enable,
    output logic     [     1:0][ADDR_W-1:0] rec_addr,
    input  cfg_req_t                        cfg_req,
    output cfg_rsp_t                        cfg_rsp,
    output logic                            done_irq
);

  import sw_pkg::*;
  import sw_bist_pkg::*;

  localparam int unsigned ROW_W = SW_MEM_ROW_W;
  localparam int unsigned COL_W = SW_MEM_COL_W;
  localparam int unsigned REPEAT_W = 3;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned RESULT_W = 2;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TCOUNT_W = 6;

  localparam logic [RESULT_W-1:0] BIRA_CLEAN = 2'd1;
  localparam logic [RESULT_W-1:0] BIRA_REPAIRED = 2'd2;


  typedef enum logic [PHASE_W-1:0] {
    G_IDLE       = 4'd0,
    G_SELECT     = 4'd1,
    G_SETUP      = 4'd2,
    G_SPARE      = 4'd3,
    G_BIRA_START = 4'd4,
    G_MAIN       = 4'd5,
    G_ANALYZE    = 4'd6,
    G_REPAIR     = 4'd7,
    G_CHAIN_WAIT = 4'd8,
    G_VERIFY     = 4'd9,
    G_RECORD     = 4'd10,
    G_FINISH     = 4'd11,
    G_HOLD_WAIT  = 4'd12,
    G_PREDICT    = 4'd13,
    G_TEST       = 4'd14,
    G_RELEASE    = 4'd15
  } phase_e;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic                                start;
  logic                                abort;
  logic                                transparent;
  logic   [        15:0]               hold_limit;
  logic   [REPEAT_W-1:0]               repeats;
  logic   [         3:0]               backgrounds;
  logic   [    MEMS-1:0]               mem_select;
  logic   [ELEMENTS-1:0][  ELEM_W-1:0] program_word;
  logic                                finished;
  logic   [   MEM_W-1:0]               mem;
  logic   [   MEM_W-1:0]               tested_mem;
  phase_e                              phase;
  logic                                any_bad;
  logic   [        31:0]               fail_total;
  logic   [        31:0]               intermittent_total;
  logic   [         3:0][ COUNT_W-1:0] outcome_count;
  logic   [         4:0][TCOUNT_W-1:0] transparent_count;
  logic   [    MEMS-1:0][        23:0] mem_result;
  logic                                run_transparent;
  logic                                run_aborted;
  logic   [        31:0]               sig_predict;
  logic   [        31:0]               sig_test;

  sw_bist_regs #(
      .CFG      (CFG),
      .GROUP    (GROUP),
      .repair_t (repair_t),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_req           (cfg_req),
      .cfg_rsp           (cfg_rsp),
      .start             (start),
      .abort             (abort),
      .transparent       (transparent),
      .hold_limit        (hold_limit),
      .repeats           (repeats),
      .backgrounds       (backgrounds),
      .mem_select        (mem_select),
      .program_word      (program_word),
      .busy              (phase != G_IDLE),
      .finished          (finished),
      .fuse_loading      (fuse_loading),
      .chain_busy        (chain_busy),
      .current_mem       (tested_mem),
      .phase             (phase),
      .any_bad           (any_bad),
      .fail_total        (fail_total),
      .intermittent_total(intermittent_total),
      .summary           (outcome_count),
      .sig_predict       (sig_predict),
      .sig_test          (sig_test),
      .tsummary          ({2'b00, transparent_count}),
      .run_transparent   (run_transparent),
      .run_aborted       (run_aborted),
      .mem_result        (mem_result),
      .repair            (repair),
      .rec_valid         (rec_valid[1]),
      .rec_ready         (rec_ready[1]),
      .rec_mem           (rec_mem[1]),
      .rec_elem          (rec_elem[1]),
      .rec_enable        (rec_enable[1]),
      .rec_addr          (rec_addr[1]),
      .done_irq          (done_irq)
  );

  // --------------------------------------------------------------------------
  // March pipeline
  // --------------------------------------------------------------------------

  logic                  seq_start;
  logic     [MODE_W-1:0] seq_mode;
  logic     [   ROW_W:0] rows;
  logic     [   COL_W:0] cols;
  mem_req_t              seq_req;
  logic                  seq_busy;
  logic                  seq_done;
  logic                  fail_valid;
  logic     [ ROW_W-1:0] fail_row;
  logic     [ COL_W-1:0] fail_col;
  logic                  fail_intermittent;
  logic     [       3:0] spare_fail;
  logic                  verify_fail;
  logic                  seq_aborted;
  logic                  seq_testing;
  logic                  seq_abort;
  logic     [  MEMS-1:0] mem_active;
  logic                  hold;
  logic                  hold_ack;
  logic                  intact;
  logic                  hold_granted;
  logic                  hold_timeout;
  logic                  hold_lost;
  logic                  hold_drop;
  logic                  drop_intact;

  sw_bist_seq #(
      .mem_req_t(mem_req_t)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (seq_start),
      .mode             (seq_mode),
      .rows             (rows),
      .cols             (cols),
      .program_word     (program_word),
      .backgrounds      (backgrounds),
      .repeats          (repeats),
      .abort_run        (seq_abort),
      .stop             (hold_lost),
      .clear            ((start && (phase == G_IDLE)) || (phase == G_SETUP)),
      .req              (seq_req),
      .rdata            (mem_rsp[mem].rdata),
      .busy             (seq_busy),
      .done             (seq_done),
      .aborted          (seq_aborted),
      .testing          (seq_testing),
      .sig_predict      (sig_predict),
      .sig_test         (sig_test),
      .fail_valid       (fail_valid),
      .fail_row         (fail_row),
      .fail_col         (fail_col),
      .fail_intermittent(fail_intermittent),
      .spare_fail       (spare_fail),
      .any_fail         (verify_fail)
  );

  // --------------------------------------------------------------------------
  // Hold handshake
  // --------------------------------------------------------------------------

  sw_bist_hold u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .waiting    (phase == G_HOLD_WAIT),
      .running    ((phase == G_PREDICT) || (phase == G_TEST)),
      .drop       (hold_drop),
      .drop_intact(drop_intact),
      .hold_ack   (hold_ack),
      .limit      (hold_limit),
      .hold       (hold),
      .intact     (intact),
      .granted    (hold_granted),
      .timeout    (hold_timeout),
      .lost       (hold_lost)
  );

  // hold and intact are registered, and only the memory in its turn sees them.
  // hold_ack is picked by the one-hot turn to keep its path into the request
  // register short.
  always_comb begin
    hold_ack = 1'b0;
    for (int m = 0; m < MEMS; m++) hold_ack = hold_ack || (mem_active[m] && mem_rsp[m].hold_ack);
  end

  always_comb begin
    for (int m = 0; m < MEMS; m++) begin
      mem_req[m] = '0;
      if (mem_active[m]) begin
        mem_req[m]        = seq_req;
        mem_req[m].hold   = hold;
        mem_req[m].intact = intact;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Redundancy analysis
  // --------------------------------------------------------------------------

  logic                    bira_start;
  logic                    bira_test_done;
  logic                    bira_busy;
  logic                    bira_done;
  logic    [ RESULT_W-1:0] bira_result;
  repair_t                 bira_rec;
  repair_t                 applied;
  logic    [          3:0] spare_bad;
  logic    [SW_SPARES-1:0] row_avail;
  logic    [SW_SPARES-1:0] col_avail;

  assign row_avail = ~applied.row_en & ~spare_bad[1:0];
  assign col_avail = ~applied.col_en & ~spare_bad[3:2];

  sw_bira #(
      .CFG     (CFG),
      .repair_t(repair_t)
  ) u_bira (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (bira_start),
      .rows      (rows),
      .cols      (cols),
      .row_avail (row_avail),
      .col_avail (col_avail),
      .applied   (applied),
      .fail_valid(fail_valid && (phase == G_MAIN)),
      .fail_row  (fail_row),
      .fail_col  (fail_col),
      .test_done (bira_test_done),
      .busy      (bira_busy),
      .done      (bira_done),
      .result    (bira_result),
      .rec       (bira_rec)
  );

  // --------------------------------------------------------------------------
  // Repair records
  // --------------------------------------------------------------------------

  repair_t              chosen;
  logic    [       1:0] rec_index;
  logic                 rec_present;
  logic    [ADDR_W-1:0] rec_value;

  always_comb begin
    case (rec_index)
      2'd0: begin
        rec_present = chosen.row_en[0];
        rec_value   = chosen.row_addr[0];
      end
      2'd1: begin
        rec_present = chosen.row_en[1];
        rec_value   = chosen.row_addr[1];
      end
      2'd2: begin
        rec_present = chosen.col_en[0];
        rec_value   = ADDR_W'(chosen.col_addr[0]);
      end
      default: begin
        rec_present = chosen.col_en[1];
        rec_value   = ADDR_W'(chosen.col_addr[1]);
      end
    endcase
  end

  assign rec_valid[0] = (phase == G_REPAIR) && rec_present;
  assign rec_mem[0] = mem;
  assign rec_elem[0] = rec_index;
  assign rec_enable[0] = 1'b1;
  assign rec_addr[0] = rec_value;

  // --------------------------------------------------------------------------
  // Sequence of one memory
  // --------------------------------------------------------------------------

  logic [        1:0] geometry;
  logic [ CODE_W-1:0] code;
  logic [COUNT_W-1:0] solid_count;
  logic [COUNT_W-1:0] intermittent_count;
  logic               chain_settle;
  logic               aborting;
  logic               abort_pending;
  logic               destructive_phase;
  logic               signatures_equal;

  assign geometry = 2'((GROUP * MEMS) + 32'(mem));

  // An abort stays pending from its pulse to the end of the run
  assign aborting = abort || abort_pending;
  assign destructive_phase = (phase == G_SPARE) || (phase == G_BIRA_START) ||
      (phase == G_MAIN) || (phase == G_ANALYZE) || (phase == G_REPAIR) ||
      (phase == G_CHAIN_WAIT) || (phase == G_VERIFY);
  assign seq_abort = aborting && (destructive_phase || (phase == G_PREDICT) || (phase == G_TEST));
  assign signatures_equal = (sig_predict == sig_test);

  // The hold ends where the memory ends: at once in a hold wait or the
  // prediction phase, after the sequencer's own end in the test phase.
  always_comb begin
    hold_drop   = 1'b0;
    drop_intact = 1'b0;
    case (phase)
      G_HOLD_WAIT: begin
        hold_drop   = aborting || hold_timeout;
        drop_intact = 1'b1;
      end
      G_PREDICT, G_TEST: begin
        if (hold_lost) begin
          hold_drop = 1'b1;
        end else if (aborting && (phase == G_PREDICT) && !seq_testing) begin
          hold_drop   = 1'b1;
          drop_intact = 1'b1;
        end else if (seq_done) begin
          hold_drop   = 1'b1;
          drop_intact = seq_aborted || signatures_equal;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase              <= G_IDLE;
      mem                <= '0;
      mem_active         <= '0;
      rows               <= '0;
      cols               <= '0;
      applied            <= '0;
      spare_bad          <= '0;
      seq_start          <= 1'b0;
      seq_mode           <= MODE_SPARE;
      bira_start         <= 1'b0;
      bira_test_done     <= 1'b0;
      chosen             <= '0;
      rec_index          <= '0;
      code               <= '0;
      solid_count        <= '0;
      intermittent_count <= '0;
      chain_settle       <= 1'b0;
      finished           <= 1'b0;
      tested_mem         <= '0;
    end else begin
      seq_start      <= 1'b0;
      bira_start     <= 1'b0;
      bira_test_done <= 1'b0;
      finished       <= 1'b0;

      case (phase)
        G_IDLE: begin
          if (start) begin
            phase      <= G_SELECT;
            mem        <= '0;
            tested_mem <= '0;
          end
        end

        // STATUS.MEMORY follows the memories tested, not the search for the next one
        G_SELECT: begin
          if (aborting) phase <= G_FINISH;
          else if (mem_select[mem]) begin
            phase      <= G_SETUP;
            tested_mem <= mem;
          end else if (mem == MEM_W'(MEMS - 1)) phase <= G_FINISH;
          else mem <= mem + 1'b1;
        end

        G_SETUP: begin
          if (aborting) phase <= G_FINISH;
          else if (run_transparent) phase <= G_HOLD_WAIT;
          else begin
            seq_mode  <= MODE_SPARE;
            seq_start <= 1'b1;
            phase     <= G_SPARE;
          end
          rows               <= CFG.geom_rows[geometry];
          cols               <= CFG.geom_cols[geometry];
          applied            <= repair[mem];
          mem_active         <= aborting ? '0 : MEMS'(1) << mem;
          solid_count        <= '0;
          intermittent_count <= '0;
          spare_bad          <= '0;
        end

        G_HOLD_WAIT: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RELEASE;
          end else if (hold_granted) begin
            seq_mode  <= MODE_TRANSPARENT;
            seq_start <= 1'b1;
            phase     <= G_PREDICT;
          end else if (hold_timeout) begin
            code  <= CODE_HOLD_TIMEOUT;
            phase <= G_RELEASE;
          end
        end

        G_PREDICT, G_TEST: begin
          if (hold_lost) begin
            code  <= CODE_HOLD_LOST;
            phase <= G_RELEASE;
          end else if ((aborting && (phase == G_PREDICT) && !seq_testing) ||
                       (seq_done && seq_aborted)) begin
            code  <= CODE_ABORTED;
            phase <= G_RELEASE;
          end else if (seq_done) begin
            code  <= signatures_equal ? CODE_PASS : CODE_FAIL;
            phase <= G_RELEASE;
          end else if (seq_testing) begin
            phase <= G_TEST;
          end
        end

        G_SPARE: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (seq_done) begin
            spare_bad <= spare_fail;
            phase     <= G_BIRA_START;
          end
        end

        G_BIRA_START: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else begin
            bira_start <= 1'b1;
            seq_mode   <= MODE_MAIN;
            seq_start  <= 1'b1;
            phase      <= G_MAIN;
          end
        end

        G_MAIN: begin
          if (fail_valid) begin
            if (fail_intermittent) begin
              if (intermittent_count != '1) intermittent_count <= intermittent_count + 1'b1;
            end else if (solid_count != '1) begin
              solid_count <= solid_count + 1'b1;
            end
          end
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (seq_done) begin
            bira_test_done <= 1'b1;
            phase          <= G_ANALYZE;
          end
        end

        G_ANALYZE: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (bira_done) begin
            chosen    <= bira_rec;
            rec_index <= '0;
            if (bira_result == BIRA_REPAIRED) phase <= G_REPAIR;
            else begin
              code  <= (bira_result == BIRA_CLEAN) ? CODE_CLEAN : CODE_UNREPAIRABLE;
              phase <= G_RECORD;
            end
          end
        end

        // A record that the chain takes in the cycle of an abort stands
        G_REPAIR: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (!rec_present || rec_ready[0]) begin
            rec_index <= rec_index + 1'b1;
            if (rec_index == 2'd3) begin
              phase        <= G_CHAIN_WAIT;
              chain_settle <= 1'b0;
            end
          end
        end

        // The chain shows busy from the cycle after it takes a record
        G_CHAIN_WAIT: begin
          chain_settle <= 1'b1;
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (chain_settle && !chain_busy) begin
            seq_mode  <= MODE_VERIFY;
            seq_start <= 1'b1;
            phase     <= G_VERIFY;
          end
        end

        G_VERIFY: begin
          if (aborting) begin
            code  <= CODE_ABORTED;
            phase <= G_RECORD;
          end else if (seq_done) begin
            code  <= verify_fail ? CODE_VERIFY_FAIL : CODE_REPAIRED;
            phase <= G_RECORD;
          end
        end

        // hold is low here for the first time since the memory's turn
        G_RECORD, G_RELEASE: begin
          mem_active <= '0;
          if (aborting || (mem == MEM_W'(MEMS - 1))) phase <= G_FINISH;
          else begin
            mem   <= mem + 1'b1;
            phase <= G_SELECT;
          end
        end

        G_FINISH: begin
          finished <= 1'b1;
          phase    <= G_IDLE;
        end

        default: phase <= G_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Run mode and abort
  // --------------------------------------------------------------------------

  // STATUS.ABORTED is set as BUSY clears, and an abort that meets the cycle
  // after the run has ended has no effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_transparent  <= 1'b0;
      run_aborted      <= 1'b0;
      abort_pending    <= 1'b0;
      transparent_busy <= 1'b0;
    end else if (start && (phase == G_IDLE)) begin
      run_transparent  <= transparent;
      run_aborted      <= 1'b0;
      abort_pending    <= 1'b0;
      transparent_busy <= transparent;
    end else if (phase != G_IDLE) begin
      if (abort) abort_pending <= 1'b1;
      if (phase == G_FINISH) begin
        run_aborted      <= aborting;
        transparent_busy <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Results and counts
  // --------------------------------------------------------------------------

  logic recording;

  assign recording = (phase == G_RECORD) || (phase == G_RELEASE);

  // START arrives only while the group is idle
  sw_bist_results #(
      .MEMS(MEMS)
  ) u_results (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (start),
      .fail_valid        (fail_valid && (phase == G_MAIN)),
      .fail_intermittent (fail_intermittent),
      .record            (recording),
      .transparent       (phase == G_RELEASE),
      .mem               (mem),
      .code              (code),
      .solid_count       (solid_count),
      .intermittent_count(intermittent_count),
      .spare_bad         (spare_bad),
      .mem_result        (mem_result),
      .fail_total        (fail_total),
      .intermittent_total(intermittent_total),
      .outcome_count     (outcome_count),
      .transparent_count (transparent_count),
      .any_bad           (any_bad)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [MEMS-1:0] hold_bits;
  always_comb begin
    for (int m = 0; m < MEMS; m++) hold_bits[m] = mem_req[m].hold;
  end

  a_one_memory_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mem_active));
  a_one_hold_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_bits));
  a_fail_only_in_main :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> phase == G_MAIN);
  a_bira_not_busy_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> !bira_busy);
  a_record_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[0] && !rec_ready[0] && !aborting |=> rec_valid[0] && $stable(
      {rec_elem[0], rec_addr[0]}
  ));
  a_start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> phase == G_IDLE);
  a_seq_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> !seq_busy);
  a_request_only_to_active :
  assert property (@(posedge clk) disable iff (!rst_n) seq_req.en |-> mem_active != '0);
  a_destructive_without_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !run_transparent |-> hold_bits == '0);
  a_no_records_in_transparent :
  assert property (@(posedge clk) disable iff (!rst_n) run_transparent |-> rec_valid[0] == 1'b0);

  for (genvar m = 0; m < MEMS; m++) begin : g_handshake
    a_request_needs_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_transparent && mem_req[m].en |-> mem_req[m].hold && $past(
        mem_rsp[m].hold_ack
    ));
    a_hold_rises_while_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        mem_req[m].hold
    ) |-> $past(
        !mem_rsp[m].hold_ack
    ));
    a_intact_as_hold_falls :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_req[m].intact |-> !mem_req[m].hold && $past(
        mem_req[m].hold
    ));
  end
`endif

endmodule
