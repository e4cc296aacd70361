// ============================================================================
// sw_fuse_ctrl.sv : fuse controller, port sharing and read pipeline
// ============================================================================

module sw_fuse_ctrl #(
    parameter sw_pkg::sw_cfg_t CFG = sw_build_pkg::SW_CFG,
    parameter type fuse_req_t = sw_build_pkg::fuse_req_t,
    parameter type fuse_rsp_t = sw_build_pkg::fuse_rsp_t,
    parameter type cfg_req_t = sw_pkg::sw_cfg_req_t,
    parameter type cfg_rsp_t = sw_pkg::sw_cfg_rsp_t,
    localparam int unsigned GROUPS = CFG.num_groups,
    localparam int unsigned LOCAL_W = $clog2(CFG.mems_per_group),
    localparam int unsigned ADDR_W = sw_pkg::SW_MEM_ROW_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    output fuse_req_t                            fuse_req,
    input  fuse_rsp_t                            fuse_rsp,
    output logic      [ GROUPS-1:0]              rec_valid,
    input  logic      [ GROUPS-1:0]              rec_ready,
    output logic      [LOCAL_W-1:0]              rec_mem,
    output logic      [        1:0]              rec_elem,
    output logic      [ ADDR_W-1:0]              rec_addr,
    output logic                                 collect_start,
    input  logic      [ GROUPS-1:0]              collect_busy,
    input  logic      [ GROUPS-1:0]              col_valid,
    output logic      [ GROUPS-1:0]              col_ready,
    input  logic      [ GROUPS-1:0][LOCAL_W-1:0] col_mem,
    input  logic      [ GROUPS-1:0][        1:0] col_elem,
    input  logic      [ GROUPS-1:0][ ADDR_W-1:0] col_addr,
    input  cfg_req_t                             cfg_req,
    output cfg_rsp_t                             cfg_rsp,
    input  logic                                 transparent_busy,
    output logic                                 load_done,
    output logic                                 load_fail,
    output logic                                 irq
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned FUSE_WORDS = CFG.fuse_bits / 64;
  localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS);
  localparam int unsigned HALF = FUSE_WORDS / 2;
  localparam int unsigned INDEX_W = $clog2(HALF) + 1;
  localparam int unsigned BUF_ADDR_W = $clog2(HALF);
  localparam int unsigned DATA_W = 56;
  localparam int unsigned MEM_IDX_W = $clog2(CFG.num_mems);
  localparam int unsigned RECORD_W = 20;
  localparam int unsigned COUNT_W = 8;

  // --------------------------------------------------------------------------
  // Operation select
  // --------------------------------------------------------------------------

  logic                   load_start;
  logic                   program_start;
  logic                   image_start;
  logic [FUSE_ADDR_W-1:0] image_index;
  logic                   busy;
  logic                   load_busy;
  logic                   program_busy;
  logic                   image_busy;
  logic                   load_go;
  logic                   program_go;
  logic                   image_go;

  assign busy       = load_busy || program_busy || image_busy;
  assign load_go    = load_start && !busy;
  assign program_go = program_start && !busy && !load_start;
  assign image_go   = image_start && !busy && !load_start && !program_start;

  // --------------------------------------------------------------------------
  // Fuse port
  // --------------------------------------------------------------------------

  // Only one of the three users holds a request at a time.
  logic                   load_read;
  logic [FUSE_ADDR_W-1:0] load_addr;
  logic                   program_read;
  logic                   program_burn;
  logic [FUSE_ADDR_W-1:0] program_addr;
  logic [           63:0] program_wdata;
  logic                   image_read;
  logic [FUSE_ADDR_W-1:0] image_addr;

  always_comb begin
    fuse_req = '0;
    if (load_read) begin
      fuse_req.read = 1'b1;
      fuse_req.addr = load_addr;
    end
    if (program_read || program_burn) begin
      fuse_req.read  = program_read;
      fuse_req.burn  = program_burn;
      fuse_req.addr  = program_addr;
      fuse_req.wdata = program_wdata;
    end
    if (image_read) begin
      fuse_req.read = 1'b1;
      fuse_req.addr = image_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------

  logic [      63:0] raw_word;
  logic              raw_valid;
  logic [DATA_W-1:0] decoded;
  logic              decoded_corrected;
  logic              decoded_bad;
  logic              word_valid;
  logic [DATA_W-1:0] word_data;
  logic              word_corrected;
  logic              word_bad;
  logic              word_blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      raw_word  <= '0;
    end else begin
      raw_valid <= fuse_rsp.rvalid;
      if (fuse_rsp.rvalid) raw_word <= fuse_rsp.rdata;
    end
  end

  sw_secded_dec u_decoder (
      .word         (raw_word),
      .data         (decoded),
      .corrected    (decoded_corrected),
      .uncorrectable(decoded_bad)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid     <= 1'b0;
      word_data      <= '0;
      word_corrected <= 1'b0;
      word_bad       <= 1'b0;
      word_blank     <= 1'b0;
    end else begin
      word_valid <= raw_valid;
      if (raw_valid) begin
        word_data      <= decoded;
        word_corrected <= decoded_corrected;
        word_bad       <= decoded_bad;
        word_blank     <= raw_word == '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Image buffer
  // --------------------------------------------------------------------------

  logic                  load_wr_en;
  logic [BUF_ADDR_W-1:0] load_wr_addr;
  logic [    DATA_W-1:0] load_wr_data;
  logic                  load_rd_en;
  logic [BUF_ADDR_W-1:0] load_rd_addr;
  logic                  program_wr_en;
  logic [BUF_ADDR_W-1:0] program_wr_addr;
  logic [    DATA_W-1:0] program_wr_data;
  logic                  program_rd_en;
  logic [BUF_ADDR_W-1:0] program_rd_addr;
  logic                  send_rd_en;
  logic [BUF_ADDR_W-1:0] send_rd_addr;
  logic                  buf_wr_en;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic [    DATA_W-1:0] buf_wr_data;
  logic                  buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [    DATA_W-1:0] buf_rd_data;

  always_comb begin
    buf_wr_en   = load_wr_en || program_wr_en;
    buf_wr_addr = load_wr_en ? load_wr_addr : program_wr_addr;
    buf_wr_data = load_wr_en ? load_wr_data : program_wr_data;
    buf_rd_en   = load_rd_en || program_rd_en || send_rd_en;
    buf_rd_addr = send_rd_addr;
    if (load_rd_en) buf_rd_addr = load_rd_addr;
    if (program_rd_en) buf_rd_addr = program_rd_addr;
  end

  // The read data follows one cycle after the read enable.
  sw_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(HALF)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // --------------------------------------------------------------------------
  // Load
  // --------------------------------------------------------------------------

  logic               load_clear;
  logic               load_send;
  logic [INDEX_W-1:0] load_limit;
  logic               append_done;
  logic [INDEX_W-1:0] append_next;
  logic [INDEX_W-1:0] next_free;
  logic               load_event_done;
  logic               load_event_fail;
  logic [COUNT_W-1:0] corrected_a;
  logic [COUNT_W-1:0] corrected_b;
  logic [COUNT_W-1:0] uncorrectable_a;
  logic [COUNT_W-1:0] uncorrectable_b;
  logic [COUNT_W-1:0] insertions;
  logic [COUNT_W-1:0] retries;
  logic [COUNT_W-1:0] words_read;
  logic               send_done;

  sw_fuse_load #(
      .CFG(CFG)
  ) u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (load_go),
      .busy           (load_busy),
      .clear          (load_clear),
      .req_read       (load_read),
      .req_addr       (load_addr),
      .req_ready      (fuse_rsp.ready),
      .word_valid     (word_valid),
      .word_data      (word_data),
      .word_corrected (word_corrected),
      .word_bad       (word_bad),
      .word_blank     (word_blank),
      .buf_wr_en      (load_wr_en),
      .buf_wr_addr    (load_wr_addr),
      .buf_wr_data    (load_wr_data),
      .buf_rd_en      (load_rd_en),
      .buf_rd_addr    (load_rd_addr),
      .buf_rd_data    (buf_rd_data),
      .send_start     (load_send),
      .send_limit     (load_limit),
      .send_done      (send_done),
      .append_done    (append_done),
      .append_next    (append_next),
      .next_free      (next_free),
      .load_done      (load_done),
      .load_fail      (load_fail),
      .event_done     (load_event_done),
      .event_fail     (load_event_fail),
      .corrected_a    (corrected_a),
      .corrected_b    (corrected_b),
      .uncorrectable_a(uncorrectable_a),
      .uncorrectable_b(uncorrectable_b),
      .insertions     (insertions),
      .retries        (retries),
      .words_read     (words_read)
  );

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  logic                collect_active;
  logic                collect_flush;
  logic                pair_valid;
  logic [RECORD_W-1:0] pair_second;
  logic [RECORD_W-1:0] pair_first;
  logic                collect_idle;
  logic                mark_start;
  logic [ INDEX_W-1:0] mark_limit;
  logic                program_done;
  logic                program_fail;
  logic                full;
  logic                program_event_done;
  logic                program_event_fail;
  logic                program_event_full;
  logic [ INDEX_W-1:0] program_start_word;
  logic [ COUNT_W-1:0] verify_corrected;

  sw_fuse_program #(
      .CFG(CFG)
  ) u_program (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (program_go),
      .busy              (program_busy),
      .next_free         (next_free),
      .append_done       (append_done),
      .append_next       (append_next),
      .collect_start     (collect_start),
      .collect_active    (collect_active),
      .collect_flush     (collect_flush),
      .pair_valid        (pair_valid),
      .pair_second       (pair_second),
      .pair_first        (pair_first),
      .collect_idle      (collect_idle),
      .req_read          (program_read),
      .req_burn          (program_burn),
      .req_addr          (program_addr),
      .req_wdata         (program_wdata),
      .req_ready         (fuse_rsp.ready),
      .word_valid        (word_valid),
      .word_data         (word_data),
      .word_corrected    (word_corrected),
      .word_bad          (word_bad),
      .buf_wr_en         (program_wr_en),
      .buf_wr_addr       (program_wr_addr),
      .buf_wr_data       (program_wr_data),
      .buf_rd_en         (program_rd_en),
      .buf_rd_addr       (program_rd_addr),
      .buf_rd_data       (buf_rd_data),
      .mark_start        (mark_start),
      .mark_limit        (mark_limit),
      .mark_done         (send_done),
      .program_done      (program_done),
      .program_fail      (program_fail),
      .full              (full),
      .event_done        (program_event_done),
      .event_fail        (program_event_fail),
      .event_full        (program_event_full),
      .program_start_word(program_start_word),
      .verify_corrected  (verify_corrected)
  );

  // --------------------------------------------------------------------------
  // Broadcast and image membership
  // --------------------------------------------------------------------------

  logic                 held_set;
  logic [MEM_IDX_W+1:0] held_index;
  logic [  COUNT_W-1:0] records;
  logic [  COUNT_W-1:0] collected;
  logic [  COUNT_W-1:0] new_records;

  sw_fuse_send #(
      .CFG(CFG)
  ) u_send (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (load_clear),
      .start      (load_send || mark_start),
      .mark_only  (mark_start),
      .limit      (mark_start ? mark_limit : load_limit),
      .done       (send_done),
      .buf_rd_en  (send_rd_en),
      .buf_rd_addr(send_rd_addr),
      .buf_records(buf_rd_data[2*RECORD_W-1:0]),
      .rec_valid  (rec_valid),
      .rec_ready  (rec_ready),
      .rec_mem    (rec_mem),
      .rec_elem   (rec_elem),
      .rec_addr   (rec_addr),
      .held_set   (held_set),
      .held_index (held_index),
      .records    (records)
  );

  sw_fuse_collect #(
      .CFG(CFG)
  ) u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (program_go),
      .active      (collect_active),
      .flush       (collect_flush),
      .collect_busy(collect_busy),
      .col_valid   (col_valid),
      .col_ready   (col_ready),
      .col_mem     (col_mem),
      .col_elem    (col_elem),
      .col_addr    (col_addr),
      .held_clear  (load_clear),
      .held_set    (held_set),
      .held_index  (held_index),
      .pair_valid  (pair_valid),
      .pair_second (pair_second),
      .pair_first  (pair_first),
      .idle        (collect_idle),
      .collected   (collected),
      .new_records (new_records)
  );

  // --------------------------------------------------------------------------
  // Raw word read
  // --------------------------------------------------------------------------

  logic        image_valid;
  logic [63:0] image_word;

  assign image_addr = image_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_busy  <= 1'b0;
      image_read  <= 1'b0;
      image_valid <= 1'b0;
      image_word  <= '0;
    end else begin
      if (image_read && fuse_rsp.ready) image_read <= 1'b0;
      if (image_go) begin
        image_busy  <= 1'b1;
        image_read  <= 1'b1;
        image_valid <= 1'b0;
      end else if (image_busy && word_valid) begin
        image_busy  <= 1'b0;
        image_valid <= 1'b1;
        image_word  <= raw_word;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register window
  // --------------------------------------------------------------------------

  sw_fuse_regs #(
      .CFG      (CFG),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_req(cfg_req),
      .cfg_rsp(cfg_rsp),
      .load_start(load_start),
      .program_start(program_start),
      .image_start(image_start),
      .image_index(image_index),
      .busy(busy),
      .transparent_busy(transparent_busy),
      .load_done(load_done),
      .load_fail(load_fail),
      .program_done(program_done),
      .program_fail(program_fail),
      .full(full),
      .image_valid(image_valid),
      .next_free(8'(next_free)),
      .error_counts({uncorrectable_b, uncorrectable_a, corrected_b, corrected_a}),
      .load_info({words_read, retries, records, insertions}),
      .program_info({8'(program_start_word), verify_corrected, new_records, collected}),
      .image_word(image_word),
      .events({
        program_event_full, program_event_fail, program_event_done, load_event_fail, load_event_done
      }),
      .irq(irq)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_read, program_read || program_burn, image_read}
  ));
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_busy, program_busy, image_busy}
  ));
  a_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fuse_req.read || fuse_req.burn) && !fuse_rsp.ready |=>
      $stable(
      {fuse_req.read, fuse_req.burn, fuse_req.addr, fuse_req.wdata}
  ));
  a_no_request_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_valid || word_valid |-> !fuse_req.read && !fuse_req.burn);
  a_one_buffer_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_wr_en && program_wr_en));
  a_one_buffer_reader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_rd_en, program_rd_en, send_rd_en}
  ));
  a_nothing_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) load_fail |-> !(|rec_valid));
`endif

endmodule
