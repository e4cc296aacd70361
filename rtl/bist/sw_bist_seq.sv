// ============================================================================
// sw_bist_seq.sv : March pipeline, repeat-to-confirm and transparent phases
// ============================================================================

module sw_bist_seq
  import sw_bist_pkg::*;
#(
    parameter type mem_req_t = sw_pkg::sw_mem_req_t,
    localparam int unsigned ROW_W = sw_pkg::SW_MEM_ROW_W,
    localparam int unsigned COL_W = sw_pkg::SW_MEM_COL_W,
    localparam int unsigned REPEAT_W = 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
    input  logic     [  MODE_W-1:0]             mode,
    input  logic     [     ROW_W:0]             rows,
    input  logic     [     COL_W:0]             cols,
    input  logic     [ELEMENTS-1:0][ELEM_W-1:0] program_word,
    input  logic     [         3:0]             backgrounds,
    input  logic     [REPEAT_W-1:0]             repeats,
    input  logic                                abort_run,
    input  logic                                stop,
    input  logic                                clear,
    output mem_req_t                            req,
    input  logic     [  DATA_W-1:0]             rdata,
    output logic                                busy,
    output logic                                done,
    output logic                                aborted,
    output logic                                testing,
    output logic     [        31:0]             sig_predict,
    output logic     [        31:0]             sig_test,
    output logic                                fail_valid,
    output logic     [   ROW_W-1:0]             fail_row,
    output logic     [   COL_W-1:0]             fail_col,
    output logic                                fail_intermittent,
    output logic     [         3:0]             spare_fail,
    output logic                                any_fail
);

  import sw_pkg::*;

  typedef enum logic [1:0] {
    KIND_NORMAL  = 2'd0,
    KIND_CONFIRM = 2'd1,
    KIND_NONE    = 2'd2
  } kind_e;

  typedef struct packed {
    logic                check;
    kind_e               kind;
    logic [REPEAT_W-1:0] rep;
    logic [DATA_W-1:0]   expected;
    position_t           pos;
  } tag_t;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_RUN     = 3'd1,
    ST_TAIL    = 3'd2,
    ST_CONFIRM = 3'd3,
    ST_DRAIN   = 3'd4,
    ST_END     = 3'd5
  } state_e;

  function automatic logic inverse_of(logic [11:0] ops, logic [OP_W-1:0] index);
    logic [15:0] padded;
    padded = {4'd0, ops};
    return padded[2*index+1];
  endfunction

  // --------------------------------------------------------------------------
  // Run setup and position
  // --------------------------------------------------------------------------

  state_e                   state;
  logic      [  MODE_W-1:0] run_mode;
  logic      [REPEAT_W-1:0] run_repeats;
  logic                     transparent;
  logic                     predict;
  logic                     wind_up;
  logic                     gap;
  position_t                pos_f;
  logic      [    OP_W-1:0] fail_elem_count;
  logic      [        11:0] fail_elem_ops;
  logic                     take_start;
  logic                     load_fail;
  logic                     advance;

  position_t                pos;
  logic                     next_end;
  logic                     start_empty;
  logic                     predict_end;
  logic      [     ROW_W:0] run_rows;
  logic      [     COL_W:0] run_cols;
  logic      [    BG_W-1:0] start_d0_bg;
  logic                     start_d0_inv;
  logic      [    BG_W-1:0] d0_bg;
  logic                     d0_inv;
  logic                     op_write;
  logic                     op_inverse;
  logic                     op_first;
  logic                     op_written;
  logic                     op_written_inv;
  logic                     gap_next;
  logic                     elem_end;
  logic                     elem_write;
  logic                     elem_inv;
  logic                     restore_needed;

  assign take_start  = start && (state == ST_IDLE);
  assign transparent = (run_mode == MODE_TRANSPARENT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_mode    <= MODE_MAIN;
      run_repeats <= '0;
    end else if (take_start) begin
      run_mode    <= mode;
      run_repeats <= repeats;
    end
  end

  sw_bist_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (take_start),
      .mode           (mode),
      .rows           (rows),
      .cols           (cols),
      .program_word   (program_word),
      .backgrounds    (backgrounds),
      .transparent    (transparent),
      .predict        (predict),
      .load_fail      (load_fail),
      .fail_pos       (pos_f),
      .fail_elem_count(fail_elem_count),
      .fail_elem_ops  (fail_elem_ops),
      .advance        (advance),
      .pos            (pos),
      .restore_needed (restore_needed),
      .wind_up        (wind_up || abort_run),
      .start_empty    (start_empty),
      .predict_end    (predict_end),
      .next_end       (next_end),
      .run_rows       (run_rows),
      .run_cols       (run_cols),
      .start_d0_bg    (start_d0_bg),
      .start_d0_inv   (start_d0_inv),
      .d0_bg          (d0_bg),
      .d0_inv         (d0_inv),
      .op_write       (op_write),
      .op_inverse     (op_inverse),
      .op_first       (op_first),
      .op_written     (op_written),
      .op_written_inv (op_written_inv),
      .gap_next       (gap_next),
      .elem_end       (elem_end),
      .elem_write     (elem_write),
      .elem_inv       (elem_inv)
  );

  // --------------------------------------------------------------------------
  // Request mapping
  // --------------------------------------------------------------------------

  // Crossings of spare rows and spare column groups sit behind bit 1 of the
  // row field (spare row test) or of the column field (spare column test).
  function automatic mem_req_t map_request(logic [REGION_W-1:0] region, logic [RIDX_W-1:0] row,
                                           logic [CIDX_W-1:0] col, logic write,
                                           logic [ROW_W:0] nrows, logic [COL_W:0] ncols);
    mem_req_t value;
    logic     crossing;
    value    = '0;
    value.en = 1'b1;
    value.we = write;
    if (region == REGION_MAIN) begin
      value.spare_sel = SW_SPARE_NONE;
      value.row       = row[ROW_W-1:0];
      value.col       = col[COL_W-1:0];
    end else if (region < REGION_COL0) begin
      crossing        = (col >= CIDX_W'(ncols));
      value.spare_sel = SW_SPARE_ROW;
      value.row       = ROW_W'({crossing, region == (REGION_ROW0 + 1'b1)});
      value.col       = crossing ? COL_W'(col != CIDX_W'(ncols)) : col[COL_W-1:0];
    end else begin
      crossing        = (row >= RIDX_W'(nrows));
      value.spare_sel = SW_SPARE_COL;
      value.row       = crossing ? ROW_W'(row != RIDX_W'(nrows)) : row[ROW_W-1:0];
      value.col       = COL_W'({crossing, region == (REGION_COL0 + 1'b1)});
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Confirm sequence
  // --------------------------------------------------------------------------

  position_t                fail_pos;
  logic      [    OP_W-1:0] fail_count;
  logic      [        11:0] fail_ops;
  logic      [REPEAT_W-1:0] conf_rep;
  logic      [    OP_W-1:0] conf_op;
  logic                     conf_last;
  logic      [         7:0] rep_failed;
  logic      [         1:0] wait_count;
  logic                     resume_end;

  // Step 0 of every repetition rewrites the data of the element's first
  // operation, so each repetition starts from the state the element expects.
  logic                     conf_final;
  logic                     conf_write;
  logic                     conf_inverse;

  logic      [    OP_W-1:0] conf_index;

  logic      [         1:0] conf_code;
  logic                     failed_inverse;

  assign conf_final = (conf_rep == run_repeats);
  assign conf_index = (conf_op == '0) ? '0 : conf_op - 1'b1;
  assign conf_code = op_code(fail_ops, conf_index);
  assign failed_inverse = inverse_of(fail_ops, fail_pos.op);
  assign conf_write = conf_final || (conf_op == '0) || conf_code[0];
  assign conf_inverse = conf_final ? failed_inverse : conf_code[1];
  assign conf_last = conf_final;

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  tag_t                    tag_q;
  tag_t                    tag_d;
  logic                    fail_f;
  kind_e                   kind_f;
  logic     [REPEAT_W-1:0] rep_f;
  logic                    detect;
  logic                    halt;
  logic                    issue_normal;
  logic                    issue_confirm;
  logic     [  DATA_W-1:0] pattern;
  logic     [  DATA_W-1:0] transparent_wdata;
  mem_req_t                normal_req;
  mem_req_t                conf_req;

  always_comb begin
    normal_req = map_request(pos.region, pos.row, pos.col, op_write, run_rows, run_cols);
    pattern = background(pos.bg, normal_req.row[0], normal_req.col[0]);
    if (!op_write) normal_req.wdata = '0;
    else if (transparent) normal_req.wdata = transparent_wdata;
    else normal_req.wdata = pattern ^ {DATA_W{op_inverse}};
  end

  always_comb begin
    logic [DATA_W-1:0] conf_pattern;
    conf_req =
        map_request(fail_pos.region, fail_pos.row, fail_pos.col, conf_write, run_rows, run_cols);
    conf_pattern = background(fail_pos.bg, conf_req.row[0], conf_req.col[0]);
    conf_req.wdata = conf_write ? (conf_pattern ^ {DATA_W{conf_inverse}}) : '0;
  end

  // A read compares against the background through its inverse bit
  logic [DATA_W-1:0] normal_expected;
  logic [DATA_W-1:0] conf_expected;
  assign normal_expected = pattern ^ {DATA_W{op_inverse}};
  assign conf_expected = background(
      fail_pos.bg, conf_req.row[0], conf_req.col[0]
  ) ^ {DATA_W{conf_inverse}};

  // stop and an abort_run that ends at once keep the next cycle free of requests.
  // A transparent test phase lets the current element finish instead.
  assign halt = stop || (abort_run && (!transparent || predict));
  assign issue_normal = (state == ST_RUN) && !detect && !gap && !halt;
  assign issue_confirm = (state == ST_CONFIRM) && !halt;
  assign detect = fail_f && (kind_f == KIND_NORMAL) && (run_mode == MODE_MAIN) &&
      ((state == ST_RUN) || (state == ST_TAIL));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req   <= '0;
      tag_q <= '0;
    end else begin
      req   <= '0;
      tag_q <= '0;
      if (issue_normal) begin
        req            <= normal_req;
        tag_q.check    <= !op_write && !transparent;
        tag_q.kind     <= KIND_NORMAL;
        tag_q.expected <= normal_expected;
        tag_q.pos      <= pos;
      end else if (issue_confirm) begin
        req            <= conf_req;
        tag_q.check    <= !conf_write;
        tag_q.kind     <= KIND_CONFIRM;
        tag_q.rep      <= conf_rep;
        tag_q.expected <= conf_expected;
        tag_q.pos      <= fail_pos;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transparent data path
  // --------------------------------------------------------------------------

  logic run_start;
  logic test_start;

  assign run_start  = (take_start && (mode == MODE_TRANSPARENT)) || clear;
  assign test_start = issue_normal && predict_end;

  sw_bist_transparent u_transparent (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .start_bg         (start_d0_bg),
      .start_inv        (start_d0_inv),
      .test_start       (test_start),
      .d0_bg            (d0_bg),
      .d0_inv           (d0_inv),
      .elem_bg          (pos.bg),
      .elem_write       (elem_write),
      .elem_inv         (elem_inv),
      .elem_end         (issue_normal && transparent && elem_end),
      .restore_needed   (restore_needed),
      .issue            (issue_normal && transparent),
      .issue_write      (op_write),
      .issue_predict    (predict),
      .issue_first      (op_first),
      .issue_written    (op_written),
      .issue_written_inv(op_written_inv),
      .issue_inv        (op_inverse),
      .issue_row0       (normal_req.row[0]),
      .issue_col0       (normal_req.col[0]),
      .wdata            (transparent_wdata),
      .rdata            (rdata),
      .sig_predict      (sig_predict),
      .sig_test         (sig_test)
  );

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------

  // The two operations behind a failing read have reached the memory when the
  // fail is seen. Their compares arrive during the confirm sequence, which
  // takes only confirm compares, and both are issued again on resume.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_d  <= '0;
      kind_f <= KIND_NONE;
      rep_f  <= '0;
      pos_f  <= '0;
      fail_f <= 1'b0;
    end else begin
      tag_d  <= tag_q;
      kind_f <= tag_d.kind;
      rep_f  <= tag_d.rep;
      pos_f  <= tag_d.pos;
      fail_f <= tag_d.check && (rdata != tag_d.expected);
    end
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  // The position moves without regard to stop or an abort, which end the run
  // in the same cycle, so hold_ack stays out of the advance path.
  assign load_fail = ((state == ST_RUN) || (state == ST_TAIL)) && detect;
  assign advance = ((state == ST_RUN) && !detect && !gap) ||
      ((state == ST_CONFIRM) && (conf_op == '0) && (conf_rep == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      predict    <= 1'b0;
      wind_up    <= 1'b0;
      gap        <= 1'b0;
      aborted    <= 1'b0;
      fail_pos   <= '0;
      fail_count <= '0;
      fail_ops   <= '0;
      conf_rep   <= '0;
      conf_op    <= '0;
      rep_failed <= '0;
      wait_count <= '0;
      resume_end <= 1'b0;
    end else begin
      // After the last transparent request an abort leaves the result alone
      if (abort_run && ((state == ST_RUN) || (!transparent && (state != ST_IDLE) &&
                                              (state != ST_END)))) begin
        aborted <= 1'b1;
        wind_up <= !predict;
      end

      case (state)
        ST_IDLE: begin
          if (take_start) begin
            predict <= (mode == MODE_TRANSPARENT);
            wind_up <= 1'b0;
            gap     <= 1'b0;
            aborted <= abort_run;
            if (abort_run) state <= ST_END;
            else if (start_empty) state <= ST_TAIL;
            else state <= ST_RUN;
            wait_count <= '0;
          end
        end

        ST_RUN, ST_TAIL: begin
          if (halt) begin
            state <= ST_END;
          end else if (detect) begin
            state      <= ST_CONFIRM;
            fail_pos   <= pos_f;
            fail_count <= fail_elem_count;
            fail_ops   <= fail_elem_ops;
            conf_rep   <= '0;
            conf_op    <= '0;
            rep_failed <= '0;
          end else if (state == ST_RUN) begin
            if (gap) begin
              gap <= 1'b0;
            end else if (predict_end) begin
              // The test phase follows the last prediction read at once
              predict <= 1'b0;
            end else begin
              gap <= gap_next;
              if (next_end) begin
                state      <= ST_TAIL;
                wait_count <= '0;
              end
            end
          end else begin
            // The last signature step is one cycle behind the last request
            wait_count <= wait_count + 1'b1;
            if (transparent || (wait_count == 2'd2)) state <= ST_END;
          end
        end

        ST_CONFIRM: begin
          if (conf_op == OP_W'(3'd0) && conf_rep == '0) resume_end <= next_end;
          if (halt) begin
            state <= ST_END;
          end else if (conf_last) begin
            state      <= ST_DRAIN;
            wait_count <= '0;
          end
          if (!conf_last) begin
            if (conf_op == fail_count) begin
              conf_op  <= '0;
              conf_rep <= conf_rep + 1'b1;
            end else begin
              conf_op <= conf_op + 1'b1;
            end
          end
        end

        ST_DRAIN: begin
          wait_count <= wait_count + 1'b1;
          if (halt) begin
            state <= ST_END;
          end else if (wait_count == 2'd2) begin
            if (resume_end) begin
              state      <= ST_TAIL;
              wait_count <= '0;
            end else begin
              state <= ST_RUN;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase

      if ((state == ST_CONFIRM || state == ST_DRAIN) && fail_f && kind_f == KIND_CONFIRM) begin
        rep_failed[rep_f] <= 1'b1;
      end

      // hold_ack fell: back to idle without done
      if (stop) state <= ST_IDLE;
    end
  end

  // Repeats of zero leave the fail solid
  logic solid;
  always_comb begin
    solid = 1'b1;
    for (int r = 0; r < 8; r++) begin
      if (REPEAT_W'(r) < run_repeats && !rep_failed[r]) solid = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done              <= 1'b0;
      fail_valid        <= 1'b0;
      fail_row          <= '0;
      fail_col          <= '0;
      fail_intermittent <= 1'b0;
      spare_fail        <= '0;
      any_fail          <= 1'b0;
    end else begin
      done       <= (state == ST_END) && !stop;
      fail_valid <= (state == ST_DRAIN) && (wait_count == 2'd2) && !halt;
      if ((state == ST_DRAIN) && (wait_count == 2'd2)) begin
        fail_row          <= fail_pos.row[ROW_W-1:0];
        fail_col          <= fail_pos.col[COL_W-1:0];
        fail_intermittent <= !solid;
      end
      if (take_start) begin
        spare_fail <= '0;
        any_fail   <= 1'b0;
      end else if (fail_f && (kind_f == KIND_NORMAL)) begin
        if (run_mode == MODE_SPARE) spare_fail[2'(pos_f.region-1'b1)] <= 1'b1;
        if (run_mode == MODE_VERIFY) any_fail <= 1'b1;
      end
    end
  end

  assign busy    = (state != ST_IDLE);
  assign testing = busy && transparent && !predict;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  a_one_op_per_cycle_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) issue_normal |=> req.en);
  a_hole_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n) transparent && (state == ST_RUN) && $past(
      req.en
  ) && !req.en |-> $past(
      !req.we
  ));
  a_hole_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      transparent && (state == ST_RUN) && !halt && $past(
      req.en
  ) && !req.en |=> req.en && req.we);
  a_gap_behind_first_read :
  assert property (@(posedge clk) disable iff (!rst_n) gap && (state == ST_RUN) |-> $past(
      issue_normal && op_first
  ) && op_write && (pos.op == 3'd1));
  a_no_request_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n) halt |=> !req.en);
  a_no_write_in_prediction :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_normal && transparent && predict |-> !op_write);
  a_transparent_never_compares :
  assert property (@(posedge clk) disable iff (!rst_n) transparent |-> !fail_f && !fail_valid);
  a_fail_only_in_main :
  assert property (@(posedge clk) disable iff (!rst_n) fail_valid |-> run_mode == MODE_MAIN);
  a_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      req.en && (req.spare_sel == SW_SPARE_NONE) |-> ({1'b0, req.row} < run_rows) &&
      ({1'b0, req.col} < run_cols));
  a_no_confirm_outside_main :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_CONFIRM |-> run_mode == MODE_MAIN);
  a_done_not_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop && busy |=> !done);
`endif

endmodule
