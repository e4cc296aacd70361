// ============================================================================
// sw_egress.sv : reply merge, output queue and egress frames
// ============================================================================

module sw_egress #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type ebeat_t = sw_build_pkg::ebeat_t,
    parameter type eunload_t = sw_build_pkg::eunload_t,
    parameter type ecredit_t = sw_build_pkg::ecredit_t,
    parameter type reply_t = sw_build_pkg::reply_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  ebeat_t                                 in,
    input  eunload_t                               unload,
    input  reply_t                                 reply,
    output ecredit_t                               credit,
    input  logic                                   rec_valid,
    input  sw_pkg::sw_record_t                     rec,
    output logic                                   out_valid,
    output logic               [CFG.bus_width-1:0] out_data,
    output logic               [              1:0] in_use,
    output logic               [             31:0] last_record,
    output sw_pkg::sw_events_t                     events
);

  import sw_pkg::*;

  localparam int unsigned W = CFG.bus_width;
  localparam int unsigned FIELD_BEATS = 32 / W;
  localparam int unsigned FIELD_W = (FIELD_BEATS > 1) ? $clog2(FIELD_BEATS) : 1;
  localparam int unsigned REPLY_LAT = sw_reply_lat(CFG.tree_levels);
  localparam int unsigned REPLAY_DEPTH = CFG.egress_depth;
  localparam int unsigned OUT_DEPTH = CFG.out_depth / 2;
  localparam int unsigned FRAMES_W = $clog2(CFG.frame_depth + 1);
  localparam int unsigned RECORDS_W = $clog2(CFG.record_depth + 1);

  // Payload beat with the flag of its frame's last payload beat
  typedef struct packed {
    logic         last;
    logic [W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [SW_SEQ_W-1:0] seq;
    logic                prov;
    logic                bank;
    logic                empty;
  } frame_t;

  // A record frame has no payload and SEQ zero
  localparam frame_t RECORD_FRAME = '{seq: '0, prov: 1'b0, bank: 1'b0, empty: 1'b1};

  typedef enum logic [1:0] {
    SEND_SYNC,
    SEND_HEADER,
    SEND_PAYLOAD,
    SEND_CRC
  } send_state_e;

  // Bits of a 32-bit field left after one beat. The field is widened first
  // because a 32-bit beat would otherwise shift by the full operand width.
  function automatic logic [31:0] after_beat(input logic [31:0] field);
    return 32'({32'd0, field} >> W);
  endfunction

  // --------------------------------------------------------------------------
  // Frame queue
  // --------------------------------------------------------------------------

  frame_t frame_push;
  frame_t frame_head;
  logic [$clog2(CFG.frame_depth + 1)-1:0] frame_count;
  logic frame_empty;
  logic frame_full;
  logic frame_pop;

  always_comb begin
    frame_push       = '0;
    frame_push.seq   = in.seq;
    frame_push.prov  = in.prov;
    frame_push.bank  = in.bank;
    frame_push.empty = in.empty;
  end

  sw_ram_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(CFG.frame_depth)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in.beat && in.sof),
      .push_data(frame_push),
      .full     (frame_full),
      .pop      (frame_pop),
      .pop_data (frame_head),
      .empty    (frame_empty),
      .count    (frame_count)
  );

  // --------------------------------------------------------------------------
  // Replay queue
  // --------------------------------------------------------------------------

  logic                                 replay_push;
  beat_t                                replay_in;
  beat_t [                         1:0] replay_head;
  logic  [                         1:0] replay_valid;
  logic  [$clog2(REPLAY_DEPTH + 1)-1:0] replay_count;

  assign replay_push    = in.beat && (in.kind == SW_KIND_PAYLOAD);
  assign replay_in.last = in.last_payload;
  assign replay_in.data = in.data;

  // --------------------------------------------------------------------------
  // Unload count delay and merge
  // --------------------------------------------------------------------------

  logic  [REPLY_LAT:1][1:0] count_delay;
  logic  [        1:0]      take;
  beat_t                    ingress_first;
  beat_t                    ingress_second;
  beat_t [        1:0]      finished;
  logic  [        1:0]      finished_count;

  // The count leaves with the command and meets its reply REPLY_LAT later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_delay <= '0;
    end else begin
      count_delay[1] <= unload.count;
      for (int s = 2; s <= REPLY_LAT; s++) count_delay[s] <= count_delay[s-1];
    end
  end

  assign take = count_delay[REPLY_LAT];

  sw_pair_queue #(
      .T    (beat_t),
      .DEPTH(REPLAY_DEPTH),
      .BANKS(2)
  ) u_replay (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (replay_push),
      .push_data (replay_in),
      .count     (replay_count),
      .head      (replay_head),
      .head_valid(replay_valid),
      .pop       (take)
  );

  assign ingress_first  = replay_head[0];
  assign ingress_second = replay_head[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_count <= '0;
      finished       <= '0;
    end else begin
      finished_count <= take;
      finished[0].last <= ingress_first.last;
      finished[0].data       <= (reply.data[W-1:0] & reply.own[W-1:0]) |
          (ingress_first.data & ~reply.own[W-1:0]);
      finished[1].last <= ingress_second.last;
      finished[1].data       <= (reply.data[2*W-1:W] & reply.own[2*W-1:W]) |
          (ingress_second.data & ~reply.own[2*W-1:W]);
    end
  end

  // --------------------------------------------------------------------------
  // Output queue, even and odd banks
  // --------------------------------------------------------------------------

  logic                                   out_wr_bank;
  logic                                   out_rd_bank;
  logic  [1:0]                            out_push;
  beat_t [1:0]                            out_push_data;
  logic  [1:0]                            out_pop;
  logic  [1:0]                            out_full;
  logic  [1:0]                            out_empty;
  beat_t [1:0]                            out_head;
  logic  [1:0][$clog2(OUT_DEPTH + 1)-1:0] out_count;
  beat_t                                  out_next;
  logic                                   out_ready;
  logic                                   payload_send;

  always_comb begin
    out_push = '0;
    out_push_data = '0;
    if (finished_count != 2'd0) begin
      out_push[out_wr_bank] = 1'b1;
      out_push_data[out_wr_bank] = finished[0];
    end
    if (finished_count == 2'd2) begin
      out_push[!out_wr_bank] = 1'b1;
      out_push_data[!out_wr_bank] = finished[1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_out
    sw_ram_fifo #(
        .WIDTH($bits(beat_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (out_push[b]),
        .push_data(out_push_data[b]),
        .full     (out_full[b]),
        .pop      (out_pop[b]),
        .pop_data (out_head[b]),
        .empty    (out_empty[b]),
        .count    (out_count[b])
    );
  end

  assign out_next  = out_head[out_rd_bank];
  assign out_ready = !out_empty[out_rd_bank];

  always_comb begin
    out_pop = '0;
    out_pop[out_rd_bank] = payload_send;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_bank <= 1'b0;
      out_rd_bank <= 1'b0;
      credit      <= '0;
    end else begin
      if (finished_count[0]) out_wr_bank <= !out_wr_bank;
      if (payload_send) out_rd_bank <= !out_rd_bank;
      credit.credit <= payload_send;
    end
  end

  // --------------------------------------------------------------------------
  // Record queue
  // --------------------------------------------------------------------------

  // The mark of a record that owes a frame is read at the push only
  /* verilator lint_off UNUSEDSIGNAL */
  sw_record_t                 oldest_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [RECORDS_W-1:0] record_count;
  logic                       record_full;
  logic                       record_empty;
  logic                       record_push;
  logic                       record_pop;
  logic                       rec_ovf_pulse;

  // A record that meets a full queue is kept when a header takes one
  assign record_push = rec_valid && (!record_full || record_pop);

  sw_fifo #(
      .T    (sw_record_t),
      .DEPTH(CFG.record_depth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(rec),
      .full     (record_full),
      .pop      (record_pop),
      .pop_data (oldest_record),
      .empty    (record_empty),
      .count    (record_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_ovf_pulse <= 1'b0;
    else rec_ovf_pulse <= rec_valid && !record_push;
  end

  always_comb begin
    events         = '0;
    events.rec_ovf = rec_ovf_pulse;
  end

  // --------------------------------------------------------------------------
  // Record frames owed
  // --------------------------------------------------------------------------

  logic                 owe;
  logic                 record_start;
  logic [RECORDS_W-1:0] owed;
  logic [RECORDS_W-1:0] owed_sum;
  logic [RECORDS_W-1:0] record_count_next;

  assign owe               = record_push && rec.unmatched;
  assign owed_sum          = owed + RECORDS_W'(owe) - RECORDS_W'(record_start);
  assign record_count_next = record_count + RECORDS_W'(record_push) - RECORDS_W'(record_pop);

  // The count is held to the records that wait. A mirrored header that takes
  // a record while every waiting record is owed a frame would otherwise leave
  // a record frame with nothing to carry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else owed <= (owed_sum > record_count_next) ? record_count_next : owed_sum;
  end

  // --------------------------------------------------------------------------
  // Send side
  // --------------------------------------------------------------------------

  send_state_e               state;
  logic                      active;
  logic                      start_slot;
  logic                      record_frame;
  logic        [FIELD_W-1:0] field_beat;
  logic                      field_last;
  logic        [       31:0] field_shift;
  frame_t                    frame;
  sw_status_t                status;
  logic        [       31:0] crc;
  logic        [       31:0] crc_next;
  logic                      send;
  logic        [      W-1:0] send_data;
  logic                      frame_start;
  logic                      frame_end;

  assign field_last   = (field_beat == FIELD_W'(FIELD_BEATS - 1));
  assign payload_send = active && (state == SEND_PAYLOAD) && out_ready;
  assign frame_end    = active && (state == SEND_CRC) && field_last;

  // A frame starts in the cycle after the last CRC beat of the one before,
  // owed record frames ahead of mirrored ones
  assign start_slot   = !active || frame_end;
  assign record_start = start_slot && (owed != '0);
  assign frame_start  = start_slot && (owed == '0) && !frame_empty;
  assign frame_pop    = frame_start;
  assign record_pop   = active && (state == SEND_HEADER) && (field_beat == '0) && !record_empty;

  always_comb begin
    status              = '0;
    status.record_frame = record_frame;
    status.prov         = frame.prov;
    status.seq          = frame.seq;
    if (!record_empty) begin
      status.rec_valid = 1'b1;
      status.rec_seq   = oldest_record.seq;
      status.crc_error = oldest_record.crc_error;
      status.overrun   = oldest_record.overrun;
      status.cmp_fail  = oldest_record.cmp_fail;
      status.adopt     = oldest_record.adopt;
      status.cut       = oldest_record.cut;
      status.miss      = oldest_record.miss;
      status.cap       = oldest_record.cap;
    end
  end

  always_comb begin
    send      = 1'b0;
    send_data = '0;
    if (active) begin
      case (state)
        SEND_SYNC: begin
          send      = 1'b1;
          send_data = field_shift[W-1:0];
        end
        SEND_HEADER: begin
          send      = 1'b1;
          send_data = (field_beat == '0) ? status[W-1:0] : field_shift[W-1:0];
        end
        SEND_PAYLOAD: begin
          send      = out_ready;
          send_data = out_next.data;
        end
        default: begin
          send      = 1'b1;
          send_data = (field_beat == '0) ? ~crc[W-1:0] : field_shift[W-1:0];
        end
      endcase
    end
  end

  sw_crc32c #(
      .DATA_W(W)
  ) u_crc (
      .crc_in (crc),
      .data   (send_data),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= SEND_SYNC;
      active       <= 1'b0;
      record_frame <= 1'b0;
      field_beat   <= '0;
      field_shift  <= '0;
      frame        <= '0;
      crc          <= SW_CRC32C_INIT;
      last_record  <= '0;
    end else begin
      if (frame_start || record_start) begin
        active       <= 1'b1;
        record_frame <= record_start;
        state        <= SEND_SYNC;
        field_beat   <= '0;
        field_shift  <= SW_SYNC_WORD;
        frame        <= record_start ? RECORD_FRAME : frame_head;
        crc          <= SW_CRC32C_INIT;
      end else if (frame_end) begin
        active <= 1'b0;
      end else if (send) begin
        case (state)
          SEND_SYNC: begin
            field_shift <= after_beat(field_shift);
            field_beat  <= field_beat + 1'b1;
            if (field_last) begin
              state      <= SEND_HEADER;
              field_beat <= '0;
            end
          end
          SEND_HEADER: begin
            field_shift <= after_beat((field_beat == '0) ? status : field_shift);
            field_beat  <= field_beat + 1'b1;
            crc         <= crc_next;
            if (field_last) begin
              state      <= frame.empty ? SEND_CRC : SEND_PAYLOAD;
              field_beat <= '0;
            end
          end
          SEND_PAYLOAD: begin
            crc <= crc_next;
            if (out_next.last) begin
              state      <= SEND_CRC;
              field_beat <= '0;
            end
          end
          default: begin
            field_shift <= after_beat((field_beat == '0) ? ~crc : field_shift);
            field_beat  <= field_beat + 1'b1;
          end
        endcase
      end

      if (record_pop) last_record <= status & 32'h17FF_FF00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else begin
      out_valid <= send;
      out_data  <= send ? send_data : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Banks in use
  // --------------------------------------------------------------------------

  logic [FRAMES_W-1:0] frames      [2];
  logic [         1:0] frame_enter;
  logic [         1:0] frame_leave;

  // A bank stays in use until the CRC of its last frame has been sent
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign frame_enter[b] = in.beat && in.sof && (in.bank == 1'(b));
    assign frame_leave[b] = frame_end && !record_frame && (frame.bank == 1'(b));
    assign in_use[b]      = (frames[b] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) frames[b] <= '0;
      else frames[b] <= frames[b] + FRAMES_W'(frame_enter[b]) - FRAMES_W'(frame_leave[b]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Shadow of the record queue order, simulation only
  logic [SW_SEQ_W-1:0] record_shadow   [$];
  logic                record_order_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_shadow.delete();
      record_order_ok <= 1'b1;
    end else begin
      if (record_pop) begin
        record_order_ok <= (record_shadow.size() != 0) && (record_shadow[0] == oldest_record.seq);
        if (record_shadow.size() != 0) void'(record_shadow.pop_front());
      end else begin
        record_order_ok <= 1'b1;
      end
      if (record_push) record_shadow.push_back(rec.seq);
    end
  end

  a_frame_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in.beat && in.sof |-> !frame_full);
  a_replay_room :
  assert property (@(posedge clk) disable iff (!rst_n) replay_push |-> replay_count < ($clog2(
      REPLAY_DEPTH + 1
  ))'(REPLAY_DEPTH));
  a_replay_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n) take != 2'd0 |-> replay_valid[0]);
  a_replay_ready_second :
  assert property (@(posedge clk) disable iff (!rst_n) take == 2'd2 |-> replay_valid[1]);
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) unload.count != 2'd3);
  a_no_reply_untaken :
  assert property (@(posedge clk) disable iff (!rst_n) take == 2'd0 |-> reply.own == '0);
  a_no_second_reply_untaken :
  assert property (@(posedge clk) disable iff (!rst_n) take == 2'd1 |-> reply.own[2*W-1:W] == '0);
  a_reply_inside_own :
  assert property (@(posedge clk) disable iff (!rst_n) (reply.data & ~reply.own) == '0);
  a_output_even_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push[0] |-> !out_full[0]);
  a_output_odd_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push[1] |-> !out_full[1]);
  // Even and odd banks never differ by more than one entry
  a_output_balanced :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count[0] - out_count[1] <= 1 || out_count[1] - out_count[0] <= 1);
  a_frames_counted :
  assert property (@(posedge clk) disable iff (!rst_n) frame_count <= ($clog2(
      CFG.frame_depth + 1
  ))'(CFG.frame_depth));
  a_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count <= RECORDS_W'(CFG.record_depth));
  // Only a CUT record without CRCE and an ADOPT record can lack a header
  a_unmatched_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.unmatched |-> rec.adopt != (rec.cut && !rec.crc_error));
  a_cut_alone_unmatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec.cut && !rec.crc_error |-> rec.unmatched);
  a_owed_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= record_count);
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= RECORDS_W'(CFG.record_depth));
  a_record_frame_carries_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && record_frame && (state == SEND_HEADER) && (field_beat == '0) |-> !record_empty);
  a_record_frame_no_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && record_frame |-> state != SEND_PAYLOAD && frame.seq == '0);
  a_record_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n) owed != '0 |-> !frame_pop);
  a_record_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) record_pop |-> !record_empty);
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_order_ok);
  a_status_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) status.reserved == '0);
  a_cut_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) status.cut |-> status.rec_valid);

  for (genvar b = 0; b < 2; b++) begin : g_frames_check
    a_frames_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_leave[b] && !frame_enter[b] |-> frames[b] != '0);
    a_frames_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_enter[b] && !frame_leave[b] |-> frames[b] != FRAMES_W'(CFG.frame_depth));
  end

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
