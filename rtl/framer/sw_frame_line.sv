// ============================================================================
// sw_frame_line.sv : framer delay line and output stage
// ============================================================================

module sw_frame_line #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type fstream_t = sw_build_pkg::fstream_t,
    parameter type fdesc_t = sw_build_pkg::fdesc_t,
    parameter type fentry_t = sw_build_pkg::fentry_t,
    localparam int unsigned W = CFG.bus_width,
    localparam int unsigned WORD_BEATS = 32 / W,
    localparam int unsigned WINDOW_BEATS = 2 * WORD_BEATS,
    localparam int unsigned FRESH_W = $clog2(WINDOW_BEATS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  fentry_t                push_entry,
    input  logic     [FRESH_W-1:0] pending,
    input  logic                   deliver,
    input  fdesc_t                 deliver_desc,
    input  logic                   record,
    input  fdesc_t                 record_desc,
    output fstream_t               out,
    output logic                   out_bank,
    output logic     [        1:0] adopt_banks,
    output logic                   settled
);

  import sw_pkg::*;

  // Room for the window and the stall of one adopted record
  localparam int unsigned DEPTH = (WINDOW_BEATS < 4) ? 8 : 2 * WINDOW_BEATS;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ADOPT records in the line and the output stage at once. A held adoption
  // is made only while none waits, and the frame adopted behind it ends at
  // least WORD_BEATS + 1 beats later. Any later ADOPT record needs another
  // failed provisional frame after that frame, which takes it more than
  // WINDOW_BEATS + 2 entries behind.
  localparam int unsigned ADOPT_DEPTH = 2;
  localparam int unsigned ADOPT_W = $clog2(ADOPT_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  // Every beat enters the delay line. The newest pending beats may still
  // become the sync and header of a frame and are held back. Older beats
  // leave in order, as output beats or as gaps.

  fentry_t               line_q        [      DEPTH];
  logic    [  PTR_W-1:0] wr_q;
  logic    [  DEPTH-1:0] rd_q;
  logic    [  DEPTH-1:0] rd_behind;
  logic    [  DEPTH-1:0] rd_third;
  logic    [  DEPTH-1:0] rd_d;
  logic    [        1:0] advance;
  logic    [    PTR_W:0] occupancy_q;
  logic    [    PTR_W:0] occupancy_d;
  logic    [  DEPTH-1:0] gap;
  fentry_t               head;
  fentry_t               behind;
  fentry_t               third;
  fentry_t               sel;
  logic                  head_free;
  logic                  behind_free;
  logic                  third_free;
  logic                  skip;
  logic                  skip_two;
  logic                  pop;
  fdesc_t                desc_q;
  fdesc_t                adopt_desc_q  [ADOPT_DEPTH];
  logic    [ADOPT_W-1:0] adopt_count_q;
  logic                  adopt_leave;
  fdesc_t                adopt_next;
  logic                  adopt_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < DEPTH; e++) line_q[e] <= '0;
      wr_q <= '0;
    end else if (push) begin
      // Sync and header beats of the accepted frame
      if (deliver) begin
        for (int e = 0; e < DEPTH; e++) begin
          logic [PTR_W-1:0] age;
          age = wr_q - PTR_W'(e);
          if ((age != '0) && (age < PTR_W'(WINDOW_BEATS))) begin
            line_q[e].keep <= 1'b1;
            line_q[e].kind <= (age >= PTR_W'(WORD_BEATS)) ? SW_KIND_SYNC : SW_KIND_HEADER;
            line_q[e].sof  <= (age == PTR_W'(WINDOW_BEATS - 1));
          end
        end
      end
      line_q[wr_q] <= push_entry;
      wr_q         <= wr_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------

  fstream_t out_d;
  fstream_t out_q;
  logic     out_bank_q;
  logic     vrd_hold_q;
  logic     vrd_hold_d;
  logic     vrd_ok_q;
  logic     vrd_ok_d;
  logic     vrd_cut_q;
  logic     vrd_cut_d;
  logic     record_after_q;
  logic     record_after_d;

  // The read position is one-hot and the occupancy is a register of its
  // own. The reads at the head and the two entries behind it are then
  // AND-OR trees, and no decoder or subtraction lies before the gap tests.
  function automatic logic [DEPTH-1:0] rotate(input logic [DEPTH-1:0] position,
                                              input int unsigned steps);
    return (position << steps) | (position >> (DEPTH - steps));
  endfunction

  function automatic fentry_t read_at(input logic [DEPTH-1:0] position,
                                      input fentry_t entries[DEPTH]);
    logic [$bits(fentry_t)-1:0] bits;
    bits = '0;
    for (int e = 0; e < DEPTH; e++) bits |= {$bits(fentry_t) {position[e]}} & entries[e];
    return fentry_t'(bits);
  endfunction

  // An adopted or CUT record waits one cycle when a verdict is already due.
  // The record of a held frame rides on the failed provisional frame's last
  // beat and leaves two cycles after it, after that frame's verdict, so no
  // beat or record may leave in between. A CUT record entry is no beat, and
  // its data holds the SEQ of its record.
  function automatic logic may_leave(input logic keep, input logic record_entry, input logic eof,
                                     input logic hold, input logic record_after);
    return !(record_entry && !eof && hold) && !(record_after && (keep || record_entry));
  endfunction

  // Gap flags
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      gap[e] = !line_q[e].keep && !line_q[e].adopt_rec && !line_q[e].cut;
    end
  end

  // Three candidates in parallel
  assign rd_behind = rotate(rd_q, 1);
  assign rd_third = rotate(rd_q, 2);
  assign head = read_at(rd_q, line_q);
  assign behind = read_at(rd_behind, line_q);
  assign third = read_at(rd_third, line_q);
  assign head_free = may_leave(
      head.keep, head.adopt_rec || head.cut, head.eof, vrd_hold_q, record_after_q
  );
  assign behind_free = may_leave(
      behind.keep, behind.adopt_rec || behind.cut, behind.eof, vrd_hold_q, record_after_q
  );
  assign third_free = may_leave(
      third.keep, third.adopt_rec || third.cut, third.eof, vrd_hold_q, record_after_q
  );

  // Gaps at the head leave without taking the output cycle, so that every
  // gap makes up one cycle of a stall. Two gaps are passed over at most,
  // because the stall of one adopted record is two cycles.
  assign skip = |(rd_q & gap) && (occupancy_q > (PTR_W + 1)'(pending) + (PTR_W + 1)'(1'b1));
  assign skip_two = skip && |(rd_behind & gap) &&
                    (occupancy_q > (PTR_W + 1)'(pending) + (PTR_W + 1)'(2'd2));

  // Late select
  assign sel = skip_two ? third : (skip ? behind : head);
  assign pop = (occupancy_q > (PTR_W + 1)'(pending)) &&
               (skip_two ? third_free : (skip ? behind_free : head_free));

  // The occupancy after each advance is formed from registers and push
  // alone, and the skip and pop decisions select one at the end, to keep an
  // adder off the path behind pop.
  assign advance = 2'(skip) + 2'(skip_two) + 2'(pop);

  always_comb begin
    case (advance)
      2'd0: begin
        rd_d        = rd_q;
        occupancy_d = occupancy_q + (PTR_W + 1)'(push);
      end
      2'd1: begin
        rd_d        = rd_behind;
        occupancy_d = occupancy_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(1);
      end
      2'd2: begin
        rd_d        = rd_third;
        occupancy_d = occupancy_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(2);
      end
      default: begin
        rd_d        = rotate(rd_q, 3);
        occupancy_d = occupancy_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(3);
      end
    endcase
  end

  always_comb begin
    out_d          = '0;
    vrd_hold_d     = 1'b0;
    vrd_ok_d       = vrd_ok_q;
    vrd_cut_d      = vrd_cut_q;
    record_after_d = record_after_q && vrd_hold_q;
    if (vrd_hold_q) begin
      out_d.vrd_valid  = 1'b1;
      out_d.vrd_crc_ok = vrd_ok_q;
      out_d.vrd_cut    = vrd_cut_q;
    end else if (record_after_q) begin
      out_d.desc_valid = 1'b1;
      out_d.desc       = adopt_next;
      out_d.vrd_valid  = 1'b1;
      out_d.vrd_crc_ok = 1'b1;
    end
    if (pop) begin
      if (sel.keep) begin
        out_d.beat = 1'b1;
        out_d.kind = sel.kind;
        out_d.sof  = sel.sof;
        out_d.eof  = sel.eof;
        out_d.data = sel.data;
        if (sel.sof) begin
          out_d.desc_valid = 1'b1;
          out_d.desc       = desc_q;
        end
      end
      if (sel.eof) begin
        vrd_hold_d     = 1'b1;
        vrd_ok_d       = sel.crc_ok;
        vrd_cut_d      = sel.cut;
        record_after_d = sel.adopt_rec;
      end else if (sel.adopt_rec) begin
        out_d.desc_valid = 1'b1;
        out_d.desc       = adopt_next;
        out_d.vrd_valid  = 1'b1;
        out_d.vrd_crc_ok = 1'b1;
      end else if (sel.cut) begin
        out_d.desc_valid     = 1'b1;
        out_d.desc.cut       = 1'b1;
        out_d.desc.unmatched = 1'b1;
        out_d.desc.seq       = sel.data[SW_SEQ_W-1:0];
        out_d.vrd_valid      = 1'b1;
        out_d.vrd_crc_ok     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q           <= DEPTH'(1'b1);
      occupancy_q    <= '0;
      out_q          <= '0;
      out_bank_q     <= 1'b0;
      vrd_hold_q     <= 1'b0;
      vrd_ok_q       <= 1'b0;
      vrd_cut_q      <= 1'b0;
      record_after_q <= 1'b0;
    end else begin
      rd_q           <= rd_d;
      occupancy_q    <= occupancy_d;
      out_q          <= out_d;
      out_bank_q     <= sel.bank;
      vrd_hold_q     <= vrd_hold_d;
      vrd_ok_q       <= vrd_ok_d;
      vrd_cut_q      <= vrd_cut_d;
      record_after_q <= record_after_d;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptors
  // --------------------------------------------------------------------------

  // Delivered descriptors wait for their sof beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_q <= '0;
    else if (deliver) desc_q <= deliver_desc;
  end

  // ADOPT records leave the line in the order they were made, so their
  // descriptors queue in that order. The head stays until out carries it,
  // and a record that leaves the line in that cycle reads the entry behind.
  assign adopt_leave = out_q.desc_valid && out_q.desc.adopt;
  assign adopt_next  = adopt_desc_q[adopt_leave];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ADOPT_DEPTH; e++) adopt_desc_q[e] <= '0;
      adopt_count_q <= '0;
    end else begin
      if (adopt_leave) begin
        for (int e = 0; e + 1 < ADOPT_DEPTH; e++) adopt_desc_q[e] <= adopt_desc_q[e+1];
      end
      if (record) begin
        for (int e = 0; e < ADOPT_DEPTH; e++) begin
          if (ADOPT_W'(e) == adopt_count_q - ADOPT_W'(adopt_leave)) adopt_desc_q[e] <= record_desc;
        end
      end
      adopt_count_q <= adopt_count_q + ADOPT_W'(record) - ADOPT_W'(adopt_leave);
    end
  end

  assign adopt_pending = (adopt_count_q != '0);

  // Banks named by waiting ADOPT records
  always_comb begin
    adopt_banks = '0;
    for (int e = 0; e < ADOPT_DEPTH; e++) begin
      if (ADOPT_W'(e) < adopt_count_q) adopt_banks[adopt_desc_q[e].bank] = 1'b1;
    end
  end

  assign out      = out_q;
  assign out_bank = out_bank_q;

  // No stall of an earlier adopted record is left to make up
  assign settled  = (occupancy_q <= (PTR_W + 1)'(WINDOW_BEATS)) && !adopt_pending;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic     chk_in_frame_q;
  sw_kind_e chk_kind_q;
  int       chk_run_q;
  logic     chk_desc_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_frame_q  <= 1'b0;
      chk_kind_q      <= SW_KIND_SYNC;
      chk_run_q       <= 0;
      chk_desc_busy_q <= 1'b0;
    end else begin
      if (out_q.beat) begin
        chk_in_frame_q <= !out_q.eof;
        chk_kind_q     <= out_q.kind;
        chk_run_q      <= (out_q.sof || (out_q.kind != chk_kind_q)) ? 1 : chk_run_q + 1;
      end
      if (deliver) chk_desc_busy_q <= 1'b1;
      else if (pop && sel.keep && sel.sof) chk_desc_busy_q <= 1'b0;
    end
  end

  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= (PTR_W + 1)'(DEPTH - 1));
  a_line_gated :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= (PTR_W + 1)'(WINDOW_BEATS + 2));
  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(rd_q));
  a_read_position :
  assert property (@(posedge clk) disable iff (!rst_n) rd_q[wr_q-occupancy_q[PTR_W-1:0]]);
  a_pending_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) (PTR_W + 1)'(pending) <= occupancy_q);
  a_desc_free :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> !chk_desc_busy_q);
  a_adopt_desc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    record |-> adopt_count_q < ADOPT_W'(ADOPT_DEPTH));
  a_adopt_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_d.desc_valid && out_d.desc.adopt |-> adopt_count_q > ADOPT_W'(adopt_leave));
  a_sof_is_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.beat && out_q.sof |-> !chk_in_frame_q && out_q.kind == SW_KIND_SYNC && out_q.desc_valid);
  a_beat_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.beat && !out_q.sof |-> chk_in_frame_q && out_q.kind >= chk_kind_q);
  a_word_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.beat && !out_q.sof && out_q.kind != chk_kind_q && chk_kind_q != SW_KIND_PAYLOAD
    |-> chk_run_q == WORD_BEATS);
  a_eof_is_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.beat && out_q.eof |-> out_q.kind == SW_KIND_CRC &&
    (out_q.kind == chk_kind_q ? chk_run_q + 1 : 1) == WORD_BEATS);
  a_verdict_follows_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.beat && out_q.eof |=> out_q.vrd_valid &&
    !(out_q.desc_valid && (out_q.desc.adopt || out_q.desc.cut)));
  a_verdict_has_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.vrd_valid && !(out_q.desc_valid && (out_q.desc.adopt || out_q.desc.cut)) |-> $past(
      out_q.beat && out_q.eof
  ));
  a_desc_placement :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.desc_valid |-> (out_q.beat && out_q.sof && !out_q.desc.adopt && !out_q.desc.cut) ||
    (!out_q.beat && (out_q.desc.adopt != out_q.desc.cut) && out_q.vrd_valid &&
     out_q.vrd_crc_ok && !out_q.vrd_cut));
  a_cut_only_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && push_entry.cut |-> !push_entry.keep || push_entry.eof);
  a_cut_verdict_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_q.vrd_cut |-> out_q.vrd_valid && !out_q.vrd_crc_ok);
  a_record_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_after_q && !vrd_hold_q |-> out_d.desc_valid && out_d.desc.adopt && !out_d.beat);
`endif

endmodule
